# Top-level tests that fail on the design as it stands, one KNOWN_FAIL line
# each with its reason (see dv/known_issues.rst).

# a few segment requests of 128 KiB SGL Reads wait a host read for a later
# list line when the back end sends packets of one Read close together
KNOWN_FAIL += tput_rd128k_sgl

# Runs of make coverage in Verilator that fail, by test or run name, where the
# same runs pass in the simulator of make test (dv/known_issues.rst)

# a coalesced MSI-X of vector 1 comes about 9,000 cycles after the model's
# timer bound
COV_KNOWN_FAIL += random_coal.s2
