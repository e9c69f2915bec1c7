UNIT_TESTS += ptrwalk ptrwalk_refill
ptrwalk_SEEDS := 1 2 3
ptrwalk_PARAMS := NUM_TAGS=1024 NUM_TAGS=64 NUM_TAGS=64,NUM_VF=0
ptrwalk_refill_SEEDS := 1 2 3
ptrwalk_refill_PARAMS := NUM_TAGS=1024,REFILL=1 NUM_TAGS=64,REFILL=1
