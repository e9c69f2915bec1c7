`verilator_config
// shared include files declare more constants than one unit uses
lint_off -rule UNUSEDPARAM -file "*rtl/include/*"
// only CC.AMS is used
lint_off -rule UNUSEDSIGNAL -file "*rtl/sqarb/nd_sqarb.v" -match "*regs_cc*"
// with fewer queues than a group the index has spare upper bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/sqarb/nd_sqarb_pick.v" -match "*_full*"
