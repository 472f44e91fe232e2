+incdir+rtl/include
+incdir+dv/unit
rtl/cpn_ones.v
rtl/cpn_chk_tree.v
rtl/cpn_chk_acc.v
rtl/cpn_chk_eac.v
rtl/cpn_chk_reduce.v
rtl/cpn_residue.v
rtl/cpn_residue_csa.v
rtl/cpn_chk_xsum.v
rtl/cpn_chk.v
rtl/sva/cpn_chk_sva.sv
dv/unit/chk/tb_chk.sv
