+incdir+rtl/include
+incdir+dv/tb
dv/tb/cpn_ctl_if.sv
dv/tb/cpn_axil_if.sv
dv/tb/cpn_axi_if.sv
dv/tb/cpn_tb_pkg.sv
dv/tb/tb_model.sv
