+incdir+rtl/include
+incdir+dv/unit
rtl/cpn_reg_axil.v
rtl/cpn_reg_ctx.v
rtl/cpn_reg_cnt64.v
rtl/cpn_reg_efifo.v
rtl/cpn_reg_fetch.v
rtl/cpn_reg_cpl.v
rtl/cpn_reg.v
rtl/sva/cpn_reg_sva.sv
dv/unit/reg/tb_reg.sv
