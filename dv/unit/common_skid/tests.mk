UNIT_TESTS += common_skid
common_skid_SEEDS := 1 2 3
common_skid_PARAMS := WIDTH=12 WIDTH=1
