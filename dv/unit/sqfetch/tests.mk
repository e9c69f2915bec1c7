UNIT_TESTS += sqfetch
sqfetch_SEEDS := 1 2 3
sqfetch_PARAMS := NUM_IOQ=128 NUM_IOQ=16,ERR_PCT=0
