# Top-level tests of nd_top, run with +TEST=name

MIN_BUILD := NUM_IOQ=1,NUM_TAGS=64,NUM_RD=4,NUM_VF=1

# main path
TOP_TESTS += smoke
smoke_SEEDS := 1
smoke_PARAMS := - $(MIN_BUILD) NUM_VF=0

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

# an abort scan that finds a Flush joined with its CQE still to be written
TOP_TESTS += abort_completing
abort_completing_SEEDS := 1

TOP_TESTS += msix_burst
msix_burst_SEEDS := 1

TOP_TESTS += cq_shared
cq_shared_SEEDS := 1
cq_shared_PARAMS := - $(MIN_BUILD)

# the same CQ with its head doorbell withheld in stretches through 200 completions
TOP_TESTS += cq_shared_stretches
cq_shared_stretches_SEEDS := 1 2
cq_shared_stretches_PARAMS := - $(MIN_BUILD)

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

# data pointers: SGL shapes and errors, list-fed throughput
TOP_TESTS += sgl_shapes
sgl_shapes_SEEDS := 1 2
sgl_shapes_PARAMS := - $(MIN_BUILD)

TOP_TESTS += sgl_errors
sgl_errors_SEEDS := 1
sgl_errors_PARAMS := - $(MIN_BUILD)

TOP_TESTS += sgl_straddle
sgl_straddle_SEEDS := 1

TOP_TESTS += sgl_last_segment
sgl_last_segment_SEEDS := 1

TOP_TESTS += prp_list_lengths
prp_list_lengths_SEEDS := 1
prp_list_lengths_PARAMS := - $(MIN_BUILD)

# the random mix with the SGL shapes of the known issues drawn too
TOP_TESTS += random_known
random_known_SEEDS := 1 2

# the random mix under weighted round robin, each SQ in a random class
TOP_TESTS += random_wrr
random_wrr_SEEDS := 1 2 3

# the random mix with coalescing on random vectors, set through Set Features
# and the firmware's own vector settings
TOP_TESTS += random_coal
random_coal_SEEDS := 1 2 3
random_coal_PARAMS := - $(MIN_BUILD)

# the random mix with firmware writing the abort command ID while BUSY is set
TOP_TESTS += random_abort_race
random_abort_race_SEEDS := 2

# 128 KiB commands fed from lists, with the list-wait count
TOP_TESTS += tput_rd128k_prp
tput_rd128k_prp_SEEDS := 1

TOP_TESTS += tput_wr128k_prp
tput_wr128k_prp_SEEDS := 1

TOP_TESTS += tput_rd128k_sgl
tput_rd128k_sgl_SEEDS := 1 2 3

TOP_TESTS += tput_wr128k_sgl
tput_wr128k_sgl_SEEDS := 1

# the first Write after idle on a list of short SGL segments
TOP_TESTS += sgl_write_cold
sgl_write_cold_SEEDS := 1

# interrupt coalescing
TOP_TESTS += coal_threshold
coal_threshold_SEEDS := 1

TOP_TESTS += coal_timer
coal_timer_SEEDS := 1

TOP_TESTS += coal_mix
coal_mix_SEEDS := 1 2

TOP_TESTS += coal_mask
coal_mask_SEEDS := 1

TOP_TESTS += coal_disable
coal_disable_SEEDS := 1

# arbitration
TOP_TESTS += wrr_shares
wrr_shares_SEEDS := 1

TOP_TESTS += wrr_shares_single
wrr_shares_single_SEEDS := 1

TOP_TESTS += wrr_urgent
wrr_urgent_SEEDS := 1

TOP_TESTS += rr_shares
rr_shares_SEEDS := 1

# aborts, deletion and flush
TOP_TESTS += abort_data
abort_data_SEEDS := 1

# commands submitted after an abort request was taken, and a CID reused after one
TOP_TESTS += abort_late_sq
abort_late_sq_SEEDS := 1

TOP_TESTS += abort_cid_reuse
abort_cid_reuse_SEEDS := 1

# back end data port and firmware registers
TOP_TESTS += h2d_before_cmd
h2d_before_cmd_SEEDS := 1

TOP_TESTS += fw_arb_reserved
fw_arb_reserved_SEEDS := 1

TOP_TESTS += qdel_inflight
qdel_inflight_SEEDS := 1

TOP_TESTS += qdel_recreate
qdel_recreate_SEEDS := 1

TOP_TESTS += flush_mix
flush_mix_SEEDS := 1

# CC.EN cleared with every tag and every data read in use
TOP_TESTS += cc_disable_full
cc_disable_full_SEEDS := 1
cc_disable_full_PARAMS := - NUM_TAGS=64 NUM_RD=4

# the same with the Writes submitted together with the Reads
TOP_TESTS += cc_disable_mixed
cc_disable_mixed_SEEDS := 1
cc_disable_mixed_PARAMS := - NUM_TAGS=64 NUM_RD=4
# firmware port
TOP_TESTS += fw_write_rate
fw_write_rate_SEEDS := 1

# SGL Reads held until their first list line
TOP_TESTS += sgl_read_fast
sgl_read_fast_SEEDS := 1 2

TOP_TESTS += sgl_read_list_slverr
sgl_read_list_slverr_SEEDS := 1

TOP_TESTS += sgl_read_cc_disable
sgl_read_cc_disable_SEEDS := 1

# more held Reads than hold entries, one failing at load
TOP_TESTS += sgl_hold_full
sgl_hold_full_SEEDS := 1
sgl_hold_full_PARAMS := - NUM_TAGS=64

# Flush, Write and PRP Read behind full hold entries
TOP_TESTS += sgl_hold_dispatch
sgl_hold_dispatch_SEEDS := 1

# every I/O tag taken by held Reads, and a Flush, a Write and a PRP Read behind them
TOP_TESTS += sgl_hold_all
sgl_hold_all_SEEDS := 1 2
sgl_hold_all_PARAMS := - NUM_TAGS=64

# CC.EN cleared with many held Reads waiting for first lines, then enabled again
TOP_TESTS += sgl_hold_ccen
sgl_hold_ccen_SEEDS := 1
sgl_hold_ccen_PARAMS := - NUM_TAGS=64

# SQ deletion with many held Reads beside traffic on other SQs
TOP_TESTS += sgl_hold_sqdel
sgl_hold_sqdel_SEEDS := 1
sgl_hold_sqdel_PARAMS := - NUM_TAGS=64

# weighted round robin counted in commands
TOP_TESTS += wrr_ab3_trickle
wrr_ab3_trickle_SEEDS := 1

TOP_TESTS += wrr_ab0_weights
wrr_ab0_weights_SEEDS := 1

TOP_TESTS += wrr_ab7_weights
wrr_ab7_weights_SEEDS := 1

TOP_TESTS += wrr_drain_midround
wrr_drain_midround_SEEDS := 1

TOP_TESTS += wrr_no_idle
wrr_no_idle_SEEDS := 1

TOP_TESTS += wrr_latency
wrr_latency_SEEDS := 1

# virtual functions
TOP_TESTS += sriov_smoke
sriov_smoke_SEEDS := 1
sriov_smoke_PARAMS := - NUM_VF=0

TOP_TESTS += sriov_mixed
sriov_mixed_SEEDS := 1 2

TOP_TESTS += sriov_db_drop
sriov_db_drop_SEEDS := 1

TOP_TESTS += sriov_latency
sriov_latency_SEEDS := 1

TOP_TESTS += sriov_msix
sriov_msix_SEEDS := 1

TOP_TESTS += sriov_vector_move
sriov_vector_move_SEEDS := 1

TOP_TESTS += sriov_shares
sriov_shares_SEEDS := 1

TOP_TESTS += sriov_cq_withheld
sriov_cq_withheld_SEEDS := 1

TOP_TESTS += sriov_ns_detach
sriov_ns_detach_SEEDS := 1

TOP_TESTS += sriov_table_write
sriov_table_write_SEEDS := 1

TOP_TESTS += sriov_range_guard
sriov_range_guard_SEEDS := 1

TOP_TESTS += sriov_vf_reload
sriov_vf_reload_SEEDS := 1

TOP_TESTS += sriov_vf_admin
sriov_vf_admin_SEEDS := 1

TOP_TESTS += sriov_urgent_quota
sriov_urgent_quota_SEEDS := 1

TOP_TESTS += sriov_host_err
sriov_host_err_SEEDS := 1

# function reset of a VF
TOP_TESTS += flr_mid_traffic
flr_mid_traffic_SEEDS := 1 2

TOP_TESTS += flr_all_vfs
flr_all_vfs_SEEDS := 1

TOP_TESTS += vf_ccen_clear
vf_ccen_clear_SEEDS := 1

TOP_TESTS += fw_func_reset
fw_func_reset_SEEDS := 1

# FLR with CQEs parked behind a withheld head, SQEs unfetched, a full
# mailbox, 128 KiB Writes, SGL list reads, a queue deletion, firmware holding
# commands, and rst_n in mid-traffic
TOP_TESTS += flr_parked
flr_parked_SEEDS := 1

TOP_TESTS += flr_unfetched
flr_unfetched_SEEDS := 1

TOP_TESTS += flr_mailbox
flr_mailbox_SEEDS := 1

TOP_TESTS += flr_writes
flr_writes_SEEDS := 1

TOP_TESTS += flr_lists
flr_lists_SEEDS := 1

TOP_TESTS += flr_qdel
flr_qdel_SEEDS := 1

TOP_TESTS += flr_fw_held
flr_fw_held_SEEDS := 1

TOP_TESTS += flr_rst_n
flr_rst_n_SEEDS := 1

# list reads of an SGL command after its CQE, a segment past the transfer slow
TOP_TESTS += list_after_cqe_read
list_after_cqe_read_SEEDS := 1

TOP_TESTS += list_after_cqe_write
list_after_cqe_write_SEEDS := 1

TOP_TESTS += list_after_cqe_held
list_after_cqe_held_SEEDS := 1

# CQE addresses of a Read whose data response meets two Flush dones
TOP_TESTS += cqe_meeting
cqe_meeting_SEEDS := 1

# turns of the SQs of one group at a function's tag quota
TOP_TESTS += turn_flush_rr
turn_flush_rr_SEEDS := 1

TOP_TESTS += turn_quota_rr
turn_quota_rr_SEEDS := 1

TOP_TESTS += turn_quota_wrr
turn_quota_wrr_SEEDS := 1

TOP_TESTS += turn_quota_vf
turn_quota_vf_SEEDS := 1

# turns of the I/O SQs of one VF behind the PF's Flushes and the VF's admin SQ
TOP_TESTS += turn_vf_reads
turn_vf_reads_SEEDS := 1 2 3

TOP_TESTS += turn_vf_reads_ab0
turn_vf_reads_ab0_SEEDS := 1 2 3

# weighted shares with one SQ per class
TOP_TESTS += wrr_shares_one
wrr_shares_one_SEEDS := 1

# cases from the review of the dispatch, arbitration and walker mends
TOP_TESTS += be_cmd_stall_mix
be_cmd_stall_mix_SEEDS := 1 2

TOP_TESTS += fw_xfer_behind_write
fw_xfer_behind_write_SEEDS := 1

TOP_TESTS += urgent_quota_latency
urgent_quota_latency_SEEDS := 1

TOP_TESTS += list_after_cqe_ar_stall
list_after_cqe_ar_stall_SEEDS := 1 2

TOP_TESTS += list_after_cqe_ar_hold
list_after_cqe_ar_hold_SEEDS := 1

TOP_TESTS += abort_meets_free
abort_meets_free_SEEDS := 1 2 3
abort_meets_free_PARAMS := - $(MIN_BUILD)

# MSI-X bounds under bursts of Flush completions, one vector per CQ
TOP_TESTS += msix_flush_rr
msix_flush_rr_SEEDS := 1

TOP_TESTS += msix_flush_rr_two
msix_flush_rr_two_SEEDS := 1

TOP_TESTS += msix_flush_rr_four
msix_flush_rr_four_SEEDS := 1

TOP_TESTS += msix_flush_rr_short
msix_flush_rr_short_SEEDS := 1

TOP_TESTS += msix_flush_rr_slow_b
msix_flush_rr_slow_b_SEEDS := 1

# the write latency of turn_flush_rr (20 cycles) on two vectors
TOP_TESTS += msix_flush_rr_two_b20
msix_flush_rr_two_b20_SEEDS := 1

# CQE addresses of three Reads whose data responses come in consecutive cycles
TOP_TESTS += cqe_meeting_three
cqe_meeting_three_SEEDS := 1

# the same on SQs 1 to 3 beside Flushes on SQs 4 and 5, dones at most 4 apart,
# with every message timed against its bound
TOP_TESTS += cqe_sweep
cqe_sweep_SEEDS := 1

# every I/O tag holding an SGL Read whose first list line is late, the walks
# of other tags ending around them
TOP_TESTS += walk_end_all_tags
walk_end_all_tags_SEEDS := 1

# CQEs released by the host's acceptance of a list read that waited on AR,
# meeting two PRP Reads' data responses and two Flush messages
TOP_TESTS += list_release_meeting
list_release_meeting_SEEDS := 1

TOP_TESTS += list_release_sweep
list_release_sweep_SEEDS := 1

# CQE addresses of Reads whose data ends in a bit bucket: two such Reads with
# their data responses in consecutive cycles, every mix of them with 1 KiB
# Reads on four SQs, other responses held back, and random traffic
TOP_TESTS += bucket_cqe_pair
bucket_cqe_pair_SEEDS := 1

TOP_TESTS += bucket_cqe_mix
bucket_cqe_mix_SEEDS := 1

TOP_TESTS += bucket_cqe_hold
bucket_cqe_hold_SEEDS := 1

TOP_TESTS += bucket_cqe_random
bucket_cqe_random_SEEDS := 1 2 3

# a Read ending in a bucket whose list read waits behind a held SQE fetch
TOP_TESTS += bucket_cqe_ar_hold
bucket_cqe_ar_hold_SEEDS := 1

# a firmware transfer with no data write started on a tag whose earlier
# transfer waits for its last write response
TOP_TESTS += fw_xfer_same_tag
fw_xfer_same_tag_SEEDS := 1
