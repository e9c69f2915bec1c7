`verilator_config

// The free-tag FIFO holds every tag at most once, so it never fills
lint_off -rule UNUSEDSIGNAL -file "*rtl/tags/nd_tags_alloc.v" -match "*alloc_fifo_in_ready*"

// The back end returns only tags it was given, so bits above TAG_W of a done are zero
lint_off -rule UNUSEDSIGNAL -file "*rtl/tags/nd_tags.v" -match "*be_done_tag*"
