UNIT_TESTS += common_arb
common_arb_SEEDS := 1 2
common_arb_PARAMS := WIDTH=8 WIDTH=1 WIDTH=3 WIDTH=129
