UNIT_TESTS += ptrwalk
ptrwalk_SEEDS := 1 2 3
ptrwalk_PARAMS := NUM_TAGS=1024 NUM_TAGS=64
