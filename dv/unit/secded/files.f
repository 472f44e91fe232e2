+incdir+rtl/include
rtl/cpn_secded_enc.v
rtl/cpn_secded_dec.v
rtl/cpn_ecc_enc.v
rtl/cpn_ecc_dec.v
dv/unit/secded/tb_secded.sv
