`verilator_config
// shared include files declare more constants than one unit uses
lint_off -rule UNUSEDPARAM -file "*rtl/include/*"
// the read ID carries the source in its upper bits, checked by the read mux
lint_off -rule UNUSEDSIGNAL -file "*rtl/sqfetch/nd_sqfetch.v" -match "*rd_rid*"
// queue bases are 4 KiB aligned
lint_off -rule UNUSEDSIGNAL -file "*rtl/sqfetch/nd_sqfetch.v" -match "*qctx_sf_base*"
// only CC.AMS is used
lint_off -rule UNUSEDSIGNAL -file "*rtl/sqfetch/nd_sqfetch.v" -match "*regs_cc*"
