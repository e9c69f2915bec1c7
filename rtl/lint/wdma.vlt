`verilator_config

// SLVERR and DECERR both set bit 1 of the response, bit 0 tells them apart
lint_off -rule UNUSEDSIGNAL -file "*rtl/wdma/nd_wdma_track.v" -match "*wdma_bresp*"

// the W queue gets a read only with room for it, so it never refuses an entry
lint_off -rule UNUSEDSIGNAL -file "*rtl/wdma/nd_wdma_wr.v" -match "*wout_in_ready*"

// back-end tags are narrowed to the tags that exist in this build
lint_off -rule UNUSEDSIGNAL -file "*rtl/wdma/nd_wdma.v" -match "*d2h_beat_tid*"
