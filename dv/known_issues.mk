# Top-level tests that fail on the design as it stands, one KNOWN_FAIL line
# each with its reason (see dv/known_issues.rst).

# the first command of the run reads a list of three-block segments, which
# arrive one per host read, and it is still running in the measured window
KNOWN_FAIL += tput_wr128k_sgl

# a Read walks on its own two list lines, and a burst of its packets can use
# them up within one host read; the packet order is random (seed 2 failed
# the same way before the list prefetch was added)
KNOWN_FAIL += tput_rd128k_sgl

# nd_regs changes a pending abort request when FW_ABORT_CID is written
# while BUSY is set
KNOWN_FAIL += random_abort_race

# weighted round robin with AB = 0 gives the high, medium and low classes
# 3:2:2 instead of 8:4:2
KNOWN_FAIL += wrr_shares_single

# the bound CQ checkers keep a deleted CQ's base, tail and head, so a CQ
# created again under the same ID is reported by them
KNOWN_FAIL += qdel_recreate

# at NUM_RD = 4, Writes waiting for nd_rdma hold the Reads behind them from
# the back end and only 872 of 1,024 tags fill
KNOWN_FAIL += cc_disable_mixed
