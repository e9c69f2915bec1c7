[tasks]
cqe_in_ring
cqe_at_tail
cqe_not_over_unreleased
cqe_phase
cqe_of_queued_record
cqe_fields
cqe_in_arrival_order
free_after_response
replay_of_parked
posted_within_bound

[options]
mode bmc
cqe_in_ring: depth 18
cqe_at_tail: depth 18
cqe_not_over_unreleased: depth 17
cqe_phase: depth 19
cqe_of_queued_record: depth 17
cqe_fields: depth 17
cqe_in_arrival_order: depth 18
free_after_response: depth 17
replay_of_parked: depth 18
posted_within_bound: depth 32

[engines]
abc bmc3

[script]
~posted_within_bound: read_slang -f ../../nd_cq.f --top nd_cq_fv
posted_within_bound: read_slang -f ../../nd_cq.f --top nd_cq_fv -G FAIR=1 -G BOUND=20
prep -top nd_cq_fv
cqe_in_ring: delete nd_cq_fv/t:$check nd_cq_fv/cqe_in_ring %d
cqe_at_tail: delete nd_cq_fv/t:$check nd_cq_fv/cqe_at_tail %d
cqe_not_over_unreleased: delete nd_cq_fv/t:$check nd_cq_fv/cqe_not_over_unreleased %d
cqe_phase: delete nd_cq_fv/t:$check nd_cq_fv/cqe_phase %d
cqe_of_queued_record: delete nd_cq_fv/t:$check nd_cq_fv/cqe_of_queued_record %d
cqe_fields: delete nd_cq_fv/t:$check nd_cq_fv/cqe_fields %d
cqe_in_arrival_order: delete nd_cq_fv/t:$check nd_cq_fv/cqe_in_arrival_order %d
free_after_response: delete nd_cq_fv/t:$check nd_cq_fv/free_after_response %d
replay_of_parked: delete nd_cq_fv/t:$check nd_cq_fv/replay_of_parked %d
posted_within_bound: delete nd_cq_fv/t:$check nd_cq_fv/*posted_within_bound %d
