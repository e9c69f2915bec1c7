# Top-level tests that fail on the design as it stands, one KNOWN_FAIL line
# each with its reason (see dv/known_issues.rst).

# nd_ptrwalk keeps one SGL list line ahead of the walk, which nd_rdma
# consumes in about one host read, so it waits on list lines
KNOWN_FAIL += tput_wr128k_sgl

# nd_regs changes a pending abort request when FW_ABORT_CID is written
# while BUSY is set
KNOWN_FAIL += random_abort_race

# weighted round robin with AB = 0 gives the high, medium and low classes
# 3:2:2 instead of 8:4:2
KNOWN_FAIL += wrr_shares_single

# the bound CQ checkers keep a deleted CQ's base, tail and head, so a CQ
# created again under the same ID is reported by them
KNOWN_FAIL += qdel_recreate
