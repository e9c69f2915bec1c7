`verilator_config

// Only the fields that the enable checks look at are read, nd_qctx loads the admin pair itself
lint_off -rule UNUSEDSIGNAL -file "*rtl/ctl/nd_ctl.v" -match "*regs_aqa*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ctl/nd_ctl.v" -match "*regs_asq*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ctl/nd_ctl.v" -match "*regs_acq*"
// a build without VFs has nothing for the round-robin pointer of the VF enables to pick
lint_off -rule UNUSEDSIGNAL -file "*rtl/ctl/nd_ctl.v" -match "*vs_ptr_q*"
// a build without VFs has no function reset to feed
lint_off -rule UNUSEDSIGNAL -file "*rtl/ctl/nd_ctl.v" -match "*pcie_vf_flr_req*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ctl/nd_ctl.v" -match "*regs_func_rst_*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ctl/nd_ctl.v" -match "*tags_func_count*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ctl/nd_ctl.v" -match "*_func_busy*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ctl/nd_ctl.v" -match "*qctx_*_owner*"
