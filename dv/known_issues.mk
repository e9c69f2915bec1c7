# Top-level tests that fail on the design as it stands, one KNOWN_FAIL line
# each with its reason (see dv/known_issues.rst).

# the first command of the run reads a list of three-block segments, which
# arrive one per host read, and it is still running in the measured window
KNOWN_FAIL += tput_wr128k_sgl

# SGL Reads with a list SGL1 are dispatched before their first list line
KNOWN_FAIL += tput_rd128k_sgl sgl_read_fast sgl_read_list_slverr sgl_read_cc_disable
KNOWN_FAIL += sgl_hold_full
