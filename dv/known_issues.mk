# Top-level tests that fail on the design as it stands, one KNOWN_FAIL line
# each with its reason (see dv/known_issues.rst).

# random start: seed 2 stops at the first clock edge on checks of the bound
# unit checkers, whose own state also starts from random values
KNOWN_FAIL += random_init reset_traffic_init

# the firmware slave takes one write per two cycles, the register map says
# one per cycle
KNOWN_FAIL += fw_write_rate
