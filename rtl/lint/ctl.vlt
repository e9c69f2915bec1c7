`verilator_config

// Only the fields that the enable checks look at are read, nd_qctx loads the admin pair itself
lint_off -rule UNUSEDSIGNAL -file "*rtl/ctl/nd_ctl.v" -match "*regs_aqa*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ctl/nd_ctl.v" -match "*regs_asq*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ctl/nd_ctl.v" -match "*regs_acq*"
