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

# a list read presented before the walk of its command ended can be taken by
# a host that holds AR ready low only after the command's CQE
KNOWN_FAIL += list_after_cqe_ar_stall
KNOWN_MSG_list_after_cqe_ar_stall := list_after_cqe_ar_stall: (list read 0x[0-9a-f]+ presented at [0-9]+, accepted at [0-9]+, after the CQE address|[0-9]+ list reads accepted after the CQE of their command)

# Runs of make coverage in Verilator that fail, by test or run name, where the
# same runs pass in the simulator of make test (dv/known_issues.rst), each
# with its KNOWN_MSG_name.

# a Write finished by nd_rdma while its list refill waits for a read ID still
# has list lines read after its walk ended
COV_KNOWN_FAIL += ptrwalk.NUM_TAGS-64.s3 ptrwalk.NUM_TAGS-64_NUM_VF-0.s3
KNOWN_MSG_ptrwalk.NUM_TAGS-64.s3 := list read [0-9a-f]+ of tag [0-9]+ after its walk ended|write finished while refused tag [0-9]+: list line [0-9a-f]+ read
KNOWN_CLOSING_ptrwalk.NUM_TAGS-64.s3 := ^TEST FAILED with ([0-9]+) errors
KNOWN_CHECKER_ptrwalk.NUM_TAGS-64.s3 := Assertion failed in tb[.]dut[.]
KNOWN_MSG_ptrwalk.NUM_TAGS-64_NUM_VF-0.s3 := $(KNOWN_MSG_ptrwalk.NUM_TAGS-64.s3)
KNOWN_CLOSING_ptrwalk.NUM_TAGS-64_NUM_VF-0.s3 := $(KNOWN_CLOSING_ptrwalk.NUM_TAGS-64.s3)
KNOWN_CHECKER_ptrwalk.NUM_TAGS-64_NUM_VF-0.s3 := $(KNOWN_CHECKER_ptrwalk.NUM_TAGS-64.s3)

# a data read of nd_rdma issued after its job's abort mark or read error
COV_KNOWN_FAIL += rdma.NUM_TAGS-1024.s2 rdma.NUM_TAGS-1024.s3
KNOWN_MSG_rdma.NUM_TAGS-1024.s2 := read for job [0-9]+ issued after (its abort mark|a read error)
KNOWN_MSG_rdma.NUM_TAGS-1024.s3 := $(KNOWN_MSG_rdma.NUM_TAGS-1024.s2)

# the stop phase of the nd_tags test misses the SQE drop it aims at
COV_KNOWN_FAIL += tags.NUM_TAGS-64.s2
KNOWN_MSG_tags.NUM_TAGS-64.s2 := no SQE of the stopped function was dropped
KNOWN_CLOSING_tags.NUM_TAGS-64.s2 := Assertion failed in tb[.]unnamedblk[0-9]+: ([0-9]+) errors$$
