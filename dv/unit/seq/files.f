+incdir+rtl/include
+incdir+dv/unit
rtl/cpn_seq_arb.v
rtl/cpn_seq_stage.v
rtl/cpn_seq_tile.v
rtl/cpn_seq_pass.v
rtl/cpn_seq_pass_xpose.v
rtl/cpn_seq.v
rtl/cpn_rb.v
rtl/sva/cpn_seq_pass_sva.sv
dv/unit/seq/tb_seq.sv
