+incdir+rtl/include
+define+CPN_RAM_MODEL
dv/models/cpn_ram_sp_model.sv
rtl/cpn_secded_enc.v
rtl/cpn_secded_dec.v
rtl/cpn_ecc_enc.v
rtl/cpn_ecc_dec.v
rtl/cpn_ram_sp.v
rtl/cpn_wr_buf.v
rtl/sva/cpn_wr_buf_sva.sv
dv/unit/wr_buf/tb_wr_buf.sv
