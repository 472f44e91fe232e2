+incdir+rtl/include
-f dv/unit/ram.f
-f dv/unit/cbuf.f
dv/unit/cbuf/tb_cbuf.sv
