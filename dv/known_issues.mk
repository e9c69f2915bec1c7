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

# a Read of a stopped VF goes on writing data to the host after x + 6
KNOWN_FAIL += flr_all_vfs
KNOWN_FAIL += vf_ccen_clear

# the CQ checkers of nd_cq keep the old tail of a VF's admin CQ over the clear
# step of its reset, so a VF enabled again after its reset fails them
KNOWN_FAIL += fw_func_reset
KNOWN_FAIL += flr_mid_traffic
KNOWN_FAIL += flr_parked
KNOWN_FAIL += flr_unfetched
KNOWN_FAIL += flr_mailbox
KNOWN_FAIL += flr_writes
KNOWN_FAIL += flr_lists
KNOWN_FAIL += flr_qdel
KNOWN_FAIL += flr_fw_held

# written for the release's rule that a VF's CC.EN 1 to 0 is only stored,
# which the function reset replaces
KNOWN_FAIL += sriov_vf_reload

# Runs of make coverage in Verilator that fail, by test or run name, where the
# same runs pass in the simulator of make test (dv/known_issues.rst). There
# are none at present.
COV_KNOWN_FAIL :=
