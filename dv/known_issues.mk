# Top-level tests that fail on the design as it stands, one KNOWN_FAIL line
# each with its reason (see dv/known_issues.rst).

# the first command of the run reads a list of three-block segments, which
# arrive one per host read, and it is still running in the measured window
KNOWN_FAIL += tput_wr128k_sgl

# Runs of make coverage in Verilator that fail, by test or run name, where the
# same runs pass in the simulator of make test (dv/known_issues.rst)

# a coalesced MSI-X of vector 1 comes about 9,000 cycles after the model's
# timer bound
COV_KNOWN_FAIL += random_coal.s2
