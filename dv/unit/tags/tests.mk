UNIT_TESTS += tags
tags_SEEDS := 1 2 3 7
tags_PARAMS := NUM_TAGS=64 NUM_TAGS=1024
tags_INIT := random
