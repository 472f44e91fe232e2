+incdir+rtl/include
+incdir+dv/unit
rtl/cpn_seq_pass.v
rtl/cpn_seq_pass_xpose.v
rtl/cpn_rb.v
dv/unit/seq_pass/tb_seq_pass.sv
