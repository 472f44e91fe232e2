+incdir+rtl/include
-f dv/unit/ram.f
-f dv/unit/rd_wr.f
dv/unit/addr/tb_addr.sv
