+incdir+rtl/include
+define+CPN_RAM_MODEL
dv/models/cpn_ram_sp_model.sv
rtl/cpn_secded_enc.v
rtl/cpn_secded_dec.v
rtl/cpn_ecc_enc.v
rtl/cpn_ecc_dec.v
rtl/cpn_ram_sp.v
rtl/cpn_ones.v
rtl/cpn_agen.v
rtl/cpn_agen_raw.v
rtl/cpn_agen_xpose.v
rtl/cpn_cbuf_xnet.v
rtl/cpn_cbuf_lane_perm.v
rtl/cpn_cbuf_bank_perm.v
rtl/cpn_cbuf_bank_addr.v
rtl/cpn_cbuf_lane_pos.v
rtl/cpn_cbuf_rd.v
rtl/cpn_cbuf_wb.v
rtl/cpn_cbuf_sw.v
rtl/cpn_cbuf_xr_bank.v
rtl/cpn_cbuf_xr_pair.v
rtl/cpn_cbuf_xr.v
rtl/cpn_cbuf.v
rtl/cpn_tbuf.v
rtl/sva/cpn_agen_sva.sv
rtl/sva/cpn_cbuf_sva.sv
rtl/sva/cpn_cbuf_xr_sva.sv
rtl/sva/cpn_tbuf_sva.sv
rtl/sva/cpn_tbuf_table_sva.sv
dv/unit/xpose/tb_xpose.sv
