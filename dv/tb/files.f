+define+CPN_RAM_MODEL
+define+CPN_RAM_BACKDOOR
+define+CPN_FAULT_HOOKS
-f rtl/cpn_ntt_sva.f
dv/models/cpn_ram_sp_model.sv
+incdir+dv/tb
dv/tb/cpn_ctl_if.sv
dv/tb/cpn_axil_if.sv
dv/tb/cpn_axi_if.sv
dv/tb/cpn_tb_pkg.sv
dv/tb/cpn_ram_hook.sv
dv/tb/cpn_pe_hook.sv
dv/tb/cpn_rd_hook.sv
dv/tb/cpn_ls_hook.sv
dv/tb/cpn_reg_hook.sv
dv/tb/cpn_wr_hook.sv
dv/tb/cpn_idle_mon.sv
dv/tb/tb.sv
