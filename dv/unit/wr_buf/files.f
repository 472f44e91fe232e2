+incdir+rtl/include
-f dv/unit/ram.f
rtl/cpn_wr_buf.v
rtl/cpn_wr_fix.v
rtl/sva/cpn_wr_buf_sva.sv
dv/unit/wr_buf/tb_wr_buf.sv
