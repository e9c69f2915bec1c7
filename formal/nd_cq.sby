[tasks]
tag_ownership owned cut
tag_lists lists cut
cqe_in_arrival_order ordered cut
cqe_fields fields
posted_within_bound fair
ring_slots ring

[options]
ring: mode prove
ring: depth 4
~ring: mode prove
~ring: depth 1

[engines]
ring: smtbmc yices
~ring: smtbmc bitwuzla

[script]
~fair: read_slang -f ../../nd_cq.f --top nd_cq_fv
fair: read_slang -f ../../nd_cq.f --top nd_cq_fv -G FAIR=1
prep -top nd_cq_fv
ring: delete nd_cq_fv/t:$check nd_cq_fv/cqe_in_ring nd_cq_fv/cqe_at_tail nd_cq_fv/cqe_not_over_unreleased nd_cq_fv/cqe_phase nd_cq_fv/*inv_* %u %u %u %u %d
# The two ownership tasks each prove part of the invariants and take the
# other part as proved in the cycle before (the before_* assumptions).
owned: delete nd_cq_fv/t:$check nd_cq_fv/cqe_of_queued_record nd_cq_fv/free_after_response nd_cq_fv/replay_of_parked nd_cq_fv/own_places nd_cq_fv/own_setup nd_cq_fv/*inv_fifo nd_cq_fv/inv_stop_idle nd_cq_fv/before_records nd_cq_fv/before_lists nd_cq_fv/before_wq %u %u %u %u %u %u %u %u %u %d
lists: delete nd_cq_fv/t:$check nd_cq_fv/own_records nd_cq_fv/own_lists nd_cq_fv/inv_wq nd_cq_fv/inv_aw_count nd_cq_fv/*inv_fifo nd_cq_fv/inv_stop_idle nd_cq_fv/before_places %u %u %u %u %u %u %d
ordered: delete nd_cq_fv/t:$check nd_cq_fv/cqe_in_arrival_order nd_cq_fv/arrival_order_kept nd_cq_fv/own_* nd_cq_fv/inv_wq nd_cq_fv/inv_aw_count nd_cq_fv/*inv_fifo nd_cq_fv/inv_stop_idle %u %u %u %u %u %u %d
# The order proof takes the ownership invariants as proved by tag_ownership
# and tag_lists.
ordered: chformal -assert2assume nd_cq_fv/own_* nd_cq_fv/inv_wq nd_cq_fv/inv_aw_count nd_cq_fv/*inv_fifo %u %u %u
# The ownership and order rules hold whatever the ring decides, so the full
# flag of C2 and the host doorbells are left free there, which drops the ring
# state.
cut: cutpoint nd_cq_fv/w:u_cq.cq_full_c2 nd_cq_fv/w:regs_db_cq_wr nd_cq_fv/w:regs_db_wr_qid nd_cq_fv/w:regs_db_wr_value
cut: opt_clean
cut: memory_map
cut: opt -fast
# The field and progress proofs take the ring invariants as proved by
# ring_slots and the ownership invariants as proved by tag_ownership and
# tag_lists. The fair models only force choices that the free ones may make,
# so the invariants hold there too.
fields: delete nd_cq_fv/t:$check nd_cq_fv/cqe_fields nd_cq_fv/fields_kept nd_cq_fv/*inv_* nd_cq_fv/own_* %u %u %u %d
fair: delete nd_cq_fv/t:$check nd_cq_fv/*posted_within_bound nd_cq_fv/*fair_* nd_cq_fv/*inv_* nd_cq_fv/own_* %u %u %u %d
fields: chformal -assert2assume nd_cq_fv/*inv_* nd_cq_fv/own_* %u
fair: chformal -assert2assume nd_cq_fv/*inv_* nd_cq_fv/own_* %u
