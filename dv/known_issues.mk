# Tests that fail on the design as it stands, one KNOWN_FAIL line each with
# its reason (see dv/known_issues.rst), and KNOWN_MSG_name, the regular
# expression of the one failure message that is listed. A run of the test
# that reports any other error, or does not reach its closing line, fails.

# the first Write after idle on Segments of three 4 KiB blocks reads its list
# at one Segment per host read, slower than nd_rdma takes data
KNOWN_FAIL += sgl_write_cold
KNOWN_MSG_sgl_write_cold := sgl_write_cold: [0-9]+ segment requests waited on a list line

# Delete I/O SQ with many held Reads waiting for first lines completes later
# than the test allows since the per-tag hold (it passed with hold entries)
KNOWN_FAIL += sgl_hold_sqdel
KNOWN_MSG_sgl_hold_sqdel := sgl_hold_sqdel: Delete I/O SQ took [0-9]+ cycles, bound [0-9]+

# the idle watch of sriov_shares cannot see when a fetch slot comes back, so
# slot-bound cycles count as missed (a limit of the test)
KNOWN_FAIL += sriov_shares
KNOWN_MSG_sriov_shares := sriov_shares: [0-9]+ cycles without an SQE read while an SQ was ready

# the CQE of a Read released by the host's acceptance of its list read comes
# 9 cycles after the cycle after the acceptance when two other Reads' data
# responses come in the cycle of the acceptance and the next and an MSI-X
# message offered with no slack, the first of a burst of two, meets their
# CQE addresses (R70)
KNOWN_FAIL += list_release_meeting list_release_sweep
KNOWN_MSG_list_release_meeting := list_release_meeting: (CQE address over its bound|[0-9]+ of [0-9]+ CQE addresses over 8 cycles)|model: CQE AW of SQ [0-9]+ CID [0-9]+ at [0-9]+, [0-9]+ cycles from the cycle after the host took its list read
KNOWN_MSG_list_release_sweep := list_release_sweep: (CQE address over its bound|[0-9]+ of [0-9]+ CQE addresses over 8 cycles)|model: CQE AW of SQ [0-9]+ CID [0-9]+ at [0-9]+, [0-9]+ cycles from the cycle after the host took its list read

# Runs of make coverage in Verilator that fail, by test or run name, where the
# same runs pass in the simulator of make test (dv/known_issues.rst), each
# with its KNOWN_MSG_name.

# the stop phase of the nd_tags test draws no command of the VF it stops, so
# it misses the SQE drop it aims at
COV_KNOWN_FAIL += tags.NUM_TAGS-64.s2
KNOWN_MSG_tags.NUM_TAGS-64.s2 := no SQE of the stopped function was dropped
KNOWN_CLOSING_tags.NUM_TAGS-64.s2 := Assertion failed in tb[.]unnamedblk[0-9]+: ([0-9]+) errors$$

# in the stimulus of the coverage build the data writes of Read C come after
# the CQE of the bucket Read, so the test does not build its case and times
# the CQE against the list term of the bound alone
COV_KNOWN_FAIL += bucket_cqe_ar_hold.s1
KNOWN_MSG_bucket_cqe_ar_hold.s1 := bucket_cqe_ar_hold: (the case was not built|CQE address [0-9]+ cycles from the bound at [0-9]+)
