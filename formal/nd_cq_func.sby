[tasks]
cqe_func
cqe_addr_in_ring

[options]
cqe_func: mode prove
cqe_func: depth 1
cqe_addr_in_ring: mode bmc
cqe_addr_in_ring: depth 20

[engines]
cqe_func: smtbmc bitwuzla
cqe_addr_in_ring: abc bmc3

[script]
read_slang -f ../../nd_cq_func.f --top nd_cq_func_fv
prep -top nd_cq_func_fv
cqe_func: delete nd_cq_func_fv/t:$check nd_cq_func_fv/cqe_func nd_cq_func_fv/inv_* nd_cq_func_fv/*inv_fifo %u %u %d
cqe_addr_in_ring: delete nd_cq_func_fv/t:$check nd_cq_func_fv/cqe_addr_in_ring %d
flatten
techmap t:$shiftx
setundef -anyseq
