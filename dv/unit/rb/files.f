+incdir+rtl/include
+incdir+dv/unit
rtl/cpn_rb.v
dv/unit/rb/tb_rb.sv
