`verilator_config

// SLVERR and DECERR are both errors to the completion engine, so only BRESP[1] is looked at
lint_off -rule UNUSEDSIGNAL -file "*rtl/cq/nd_cq.v" -match "*cq_bresp*"
// CQ bases are 4 KiB aligned, the low bits of the base never reach the CQE address
lint_off -rule UNUSEDSIGNAL -file "*rtl/cq/nd_cq.v" -match "*cq_base_c2*"
// The global SQID has addressed the SQ head read from C0, and the CQE takes the local one
lint_off -rule UNUSEDSIGNAL -file "*rtl/cq/nd_cq.v" -match "*cq_rec_c2*"
