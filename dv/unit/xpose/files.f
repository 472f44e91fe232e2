+incdir+rtl/include
-f dv/unit/ram.f
rtl/cpn_agen.v
rtl/cpn_agen_raw.v
rtl/cpn_agen_xpose.v
-f dv/unit/cbuf.f
rtl/sva/cpn_agen_sva.sv
dv/unit/xpose/tb_xpose.sv
