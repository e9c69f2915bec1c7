# Top-level tests of nd_top, run with +TEST=name

MIN_BUILD := NUM_IOQ=1,NUM_TAGS=64,NUM_RD=4

# main path
TOP_TESTS += smoke
smoke_SEEDS := 1
smoke_PARAMS := - $(MIN_BUILD)

TOP_TESTS += identify
identify_SEEDS := 1

TOP_TESTS += latency
latency_SEEDS := 1

TOP_TESTS += urgent_latency
urgent_latency_SEEDS := 1

TOP_TESTS += latency_load
latency_load_SEEDS := 1

TOP_TESTS += rw_prp
rw_prp_SEEDS := 1

TOP_TESTS += random
random_SEEDS := 1 2 3
random_PARAMS := - $(MIN_BUILD)

# the same traffic with every register of nd_top starting from random values
TOP_TESTS += random_init
random_init_TEST := random
random_init_SEEDS := 1 2 3
random_init_PARAMS := - $(MIN_BUILD)
random_init_INIT := random

# errors
TOP_TESTS += data_slverr
data_slverr_SEEDS := 1

TOP_TESTS += prp_misaligned
prp_misaligned_SEEDS := 1

TOP_TESTS += db_past_size
db_past_size_SEEDS := 1

TOP_TESTS += sqe_fetch_err
sqe_fetch_err_SEEDS := 1

# resets and control
TOP_TESTS += reset_traffic
reset_traffic_SEEDS := 1 2

TOP_TESTS += reset_traffic_init
reset_traffic_init_TEST := reset_traffic
reset_traffic_init_SEEDS := 1 2
reset_traffic_init_INIT := random

TOP_TESTS += cc_disable
cc_disable_SEEDS := 1

TOP_TESTS += shutdown_aer
shutdown_aer_SEEDS := 1

TOP_TESTS += qdel_overflow
qdel_overflow_SEEDS := 1

TOP_TESTS += drain_in_flight
drain_in_flight_SEEDS := 1

# queues and pointers
TOP_TESTS += sq_reuse
sq_reuse_SEEDS := 1

TOP_TESTS += sq_batches
sq_batches_SEEDS := 1

TOP_TESTS += db_offsets
db_offsets_SEEDS := 1

TOP_TESTS += msix_mask
msix_mask_SEEDS := 1

TOP_TESTS += fw_abort
fw_abort_SEEDS := 1

TOP_TESTS += msix_burst
msix_burst_SEEDS := 1

TOP_TESTS += cq_shared
cq_shared_SEEDS := 1
cq_shared_PARAMS := - $(MIN_BUILD)

TOP_TESTS += prp_list_chain
prp_list_chain_SEEDS := 1

TOP_TESTS += prp_list_slverr
prp_list_slverr_SEEDS := 1

TOP_TESTS += sgl_bucket
sgl_bucket_SEEDS := 1

# throughput with 1 us host latency
TOP_TESTS += tput_rd4k
tput_rd4k_SEEDS := 1

TOP_TESTS += tput_wr4k
tput_wr4k_SEEDS := 1

TOP_TESTS += tput_rd512
tput_rd512_SEEDS := 1

# interrupts, drain and shutdown races
TOP_TESTS += msix_mask_race
msix_mask_race_SEEDS := 1

TOP_TESTS += drain_burst
drain_burst_SEEDS := 1

TOP_TESTS += flush_burst
flush_burst_SEEDS := 1

TOP_TESTS += shn_open
shn_open_SEEDS := 1

# firmware port
TOP_TESTS += fw_write_rate
fw_write_rate_SEEDS := 1
