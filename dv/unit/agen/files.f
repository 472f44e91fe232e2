+incdir+rtl/include
rtl/cpn_agen_raw.v
rtl/cpn_agen_xpose.v
rtl/cpn_agen.v
dv/unit/agen/tb_agen.sv
rtl/sva/cpn_agen_sva.sv
