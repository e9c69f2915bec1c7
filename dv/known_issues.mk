# Top-level tests that fail on the design as it stands, one KNOWN_FAIL line
# each with its reason (see dv/known_issues.rst).

# nd_ptrwalk reads the next SGL segment only once a mover asks for its first
# block, so nd_rdma waits on a list line at each segment
KNOWN_FAIL += tput_wr128k_sgl

# nd_regs changes a pending abort request when FW_ABORT_CID is written
# while BUSY is set
KNOWN_FAIL += random_abort_race
