# Top-level tests that fail on the design as it stands, one KNOWN_FAIL line
# each with its reason (see dv/known_issues.rst).

# random start: seed 2 stops at the first clock edge on checks of the bound
# unit checkers, whose own state also starts from random values
KNOWN_FAIL += random_init reset_traffic_init

# weighted round robin with AB = 0 gives the high, medium and low classes
# 3:2:2 instead of 8:4:2
KNOWN_FAIL += wrr_shares_single

# the bound CQ checkers keep a deleted CQ's base, tail and head, so a CQ
# created again under the same ID is reported by them
KNOWN_FAIL += qdel_recreate

# at NUM_RD = 4, Writes waiting for nd_rdma hold the Reads behind them from
# the back end and only 872 of 1,024 tags fill
KNOWN_FAIL += cc_disable_mixed
