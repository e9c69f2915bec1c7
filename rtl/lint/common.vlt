`verilator_config

// Port-only views of the memory macros: nothing inside reads or drives the pins
lint_off -rule DECLFILENAME -file "*dv/sim/nd_macro_stubs.v"
lint_off -rule UNUSEDSIGNAL -file "*dv/sim/nd_macro_stubs.v"
lint_off -rule UNDRIVEN -file "*dv/sim/nd_macro_stubs.v"

// The W order queue never fills before the AW slice stalls, its count is not needed
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/nd_axi_wr_mux.v" -match "*order_count*"

// nd_ffs gives only the index of nd_find_first, the one-hot form is dropped
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/nd_ffs.v" -match "*ffs_onehot*"
