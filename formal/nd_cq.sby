[tasks]
ring_slots prove_kind
cqe_of_queued_record bmc
cqe_fields bmc
cqe_in_arrival_order bmc
free_after_response bmc
replay_of_parked bmc
posted_within_bound bmc fair
posted_per_record bmc fair

[options]
prove_kind: mode prove
prove_kind: depth 4
bmc: mode bmc
cqe_of_queued_record: depth 18
cqe_fields: depth 18
cqe_in_arrival_order: depth 18
free_after_response: depth 18
replay_of_parked: depth 18
posted_within_bound: depth 33
posted_per_record: depth 31

[engines]
prove_kind: smtbmc yices
bmc: abc bmc3

[script]
~fair: read_slang -f ../../nd_cq.f --top nd_cq_fv
posted_within_bound: read_slang -f ../../nd_cq.f --top nd_cq_fv -G FAIR=1 -G BOUND=20
posted_per_record: read_slang -f ../../nd_cq.f --top nd_cq_fv -G FAIR=1 -G BOUND=12 -G STEP=1
prep -top nd_cq_fv
ring_slots: delete nd_cq_fv/t:$check nd_cq_fv/cqe_in_ring nd_cq_fv/cqe_at_tail nd_cq_fv/cqe_not_over_unreleased nd_cq_fv/cqe_phase nd_cq_fv/*inv_* %u %u %u %u %d
cqe_of_queued_record: delete nd_cq_fv/t:$check nd_cq_fv/cqe_of_queued_record %d
cqe_fields: delete nd_cq_fv/t:$check nd_cq_fv/cqe_fields %d
cqe_in_arrival_order: delete nd_cq_fv/t:$check nd_cq_fv/cqe_in_arrival_order %d
free_after_response: delete nd_cq_fv/t:$check nd_cq_fv/free_after_response %d
replay_of_parked: delete nd_cq_fv/t:$check nd_cq_fv/replay_of_parked %d
fair: delete nd_cq_fv/t:$check nd_cq_fv/*posted_within_bound %d
