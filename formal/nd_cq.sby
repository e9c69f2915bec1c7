[tasks]
tag_ownership owned cut
posted_within_bound bmc fair
ring_slots ring
cqe_in_arrival_order ordered cut
cqe_fields bmc

[options]
ring: mode prove
ring: depth 4
cut: mode prove
cut: depth 1
bmc: mode bmc
cqe_fields: depth 18
posted_within_bound: depth 31

[engines]
ring: smtbmc yices
cut: smtbmc bitwuzla
bmc: abc bmc3

[script]
~fair: read_slang -f ../../nd_cq.f --top nd_cq_fv
fair: read_slang -f ../../nd_cq.f --top nd_cq_fv -G FAIR=1 -G BOUND=12 -G STEP=1
prep -top nd_cq_fv
ring: delete nd_cq_fv/t:$check nd_cq_fv/cqe_in_ring nd_cq_fv/cqe_at_tail nd_cq_fv/cqe_not_over_unreleased nd_cq_fv/cqe_phase nd_cq_fv/*inv_* %u %u %u %u %d
owned: delete nd_cq_fv/t:$check nd_cq_fv/cqe_of_queued_record nd_cq_fv/free_after_response nd_cq_fv/replay_of_parked nd_cq_fv/own_* nd_cq_fv/inv_wq nd_cq_fv/inv_aw_count nd_cq_fv/*inv_fifo %u %u %u %u %u %u %d
ordered: delete nd_cq_fv/t:$check nd_cq_fv/cqe_in_arrival_order nd_cq_fv/arrival_order_kept nd_cq_fv/own_* nd_cq_fv/inv_wq nd_cq_fv/inv_aw_count nd_cq_fv/*inv_fifo %u %u %u %u %u %d
# The order proof takes the ownership invariants as proved by tag_ownership.
ordered: chformal -assert2assume nd_cq_fv/own_* nd_cq_fv/inv_wq nd_cq_fv/inv_aw_count nd_cq_fv/*inv_fifo %u %u %u
# The ownership and order rules hold whatever the ring decides, so the full
# flag of C2 and the host doorbells are left free there, which drops the ring
# state.
cut: cutpoint nd_cq_fv/w:u_cq.cq_full_c2 nd_cq_fv/w:regs_db_cq_wr nd_cq_fv/w:regs_db_wr_qid nd_cq_fv/w:regs_db_wr_value
cut: opt_clean
cut: memory_map
cut: opt -fast
cqe_fields: delete nd_cq_fv/t:$check nd_cq_fv/cqe_fields %d
fair: delete nd_cq_fv/t:$check nd_cq_fv/*posted_within_bound %d
