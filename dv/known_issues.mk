# Top-level tests that fail on the design as it stands, one KNOWN_FAIL line
# each with its reason (see dv/known_issues.rst).

# nd_ptrwalk keeps one SGL list line ahead of the walk, which nd_rdma
# consumes in about one host read, so it waits on list lines
KNOWN_FAIL += tput_wr128k_sgl

# at NUM_RD = 4, Writes waiting for nd_rdma hold the Reads behind them from
# the back end and only 872 of 1,024 tags fill
KNOWN_FAIL += cc_disable_mixed
