# host memory and list walker models of the top-level testbench
UNIT_TESTS += top_selftest
top_selftest_SEEDS := 1
