# Tests that fail on the design as it stands, one KNOWN_FAIL line
# each with its reason (see dv/known_issues.rst).

# the first Write after idle on Segments of three 4 KiB blocks reads its list
# at one Segment per host read, slower than nd_rdma takes data
KNOWN_FAIL += sgl_write_cold

# Delete I/O SQ with many held Reads waiting for first lines completes later
# than the test allows since the per-tag hold (it passed with hold entries)
KNOWN_FAIL += sgl_hold_sqdel

# the idle watch of sriov_shares cannot see when a fetch slot comes back, so
# slot-bound cycles count as missed (a limit of the test)
KNOWN_FAIL += sriov_shares

# Runs of make coverage in Verilator that fail, by test or run name, where the
# same runs pass in the simulator of make test (dv/known_issues.rst). There
# are none at present.
COV_KNOWN_FAIL :=
