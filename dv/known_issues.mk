# Tests that fail on the design as it stands, one KNOWN_FAIL line
# each with its reason (see dv/known_issues.rst).

# the first Write after idle on Segments of three 4 KiB blocks reads its list
# at one Segment per host read, slower than nd_rdma takes data
KNOWN_FAIL += sgl_write_cold

# a held Read that finds every hold entry taken waits in dispatch, and the
# Flushes, Writes and PRP Reads fetched after it wait for a list read
KNOWN_FAIL += sgl_hold_dispatch

# with more held Reads than hold entries, fetching stops until first lines come
# back, and the Flush, Write and PRP Read behind them wait for list reads
KNOWN_FAIL += sgl_hold_all

# Runs of make coverage in Verilator that fail, by test or run name, where the
# same runs pass in the simulator of make test (dv/known_issues.rst). There
# are none at present.
COV_KNOWN_FAIL :=
