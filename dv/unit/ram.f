+define+CPN_RAM_MODEL
dv/models/cpn_ram_sp_model.sv
rtl/cpn_ram_sp.v
rtl/cpn_secded_enc.v
rtl/cpn_secded_dec.v
rtl/cpn_ecc_enc.v
rtl/cpn_ecc_dec.v
rtl/cpn_ones.v
