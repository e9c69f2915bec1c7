`verilator_config

// The read mux routes beats by the source field, only the slot bits name a fetch
lint_off -rule UNUSEDSIGNAL -file "*rtl/ptrwalk/nd_ptrwalk_fetch.v" -match "*rd_rid*"
// SLVERR and DECERR both set RRESP[1], which is all a list fetch needs
lint_off -rule UNUSEDSIGNAL -file "*rtl/ptrwalk/nd_ptrwalk_fetch.v" -match "*rd_rresp*"
// Bytes 12 to 14 of an SGL descriptor are reserved
lint_off -rule UNUSEDSIGNAL -file "*rtl/ptrwalk/nd_ptrwalk_decide.v" -match "*desc_w2*"
// The first-line pick reads the taken tag back by number, the one-hot bit serves callers that clear through the group
lint_off -rule UNUSEDSIGNAL -file "*rtl/ptrwalk/nd_ptrwalk_first.v" -match "*pick_onehot*"
