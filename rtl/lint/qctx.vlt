`verilator_config
// shared include files declare more constants than one unit uses
lint_off -rule UNUSEDPARAM -file "*rtl/include/*"
// queue bases are 4 KiB aligned and AQA reserved bits are ignored
lint_off -rule UNUSEDSIGNAL -file "*rtl/qctx/nd_qctx.v" -match "*regs_aqa*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qctx/nd_qctx.v" -match "*regs_asq*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qctx/nd_qctx.v" -match "*regs_acq*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qctx/nd_qctx_create.v" -match "*regs_qc_base*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qctx/nd_qctx_create.v" -match "*ctl_vf_load_aqa*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qctx/nd_qctx_create.v" -match "*ctl_vf_load_asq*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/qctx/nd_qctx_create.v" -match "*ctl_vf_load_acq*"
