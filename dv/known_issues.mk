# Top-level tests that fail on the design as it stands, one KNOWN_FAIL line
# each with its reason (see dv/known_issues.rst).

# nd_ptrwalk keeps one SGL list line ahead of the walk, which nd_rdma
# consumes in about one host read, so it waits on list lines
KNOWN_FAIL += tput_wr128k_sgl

