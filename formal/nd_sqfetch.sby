[tasks]
fetch_func
fetch_in_ring

[options]
fetch_func: mode prove
fetch_func: depth 1
fetch_in_ring: mode bmc
fetch_in_ring: depth 20

[engines]
fetch_func: smtbmc bitwuzla
fetch_in_ring: abc bmc3

[script]
read_slang -f ../../nd_sqfetch.f --top nd_sqfetch_fv
prep -top nd_sqfetch_fv
fetch_func: delete nd_sqfetch_fv/t:$check nd_sqfetch_fv/fetch_func nd_sqfetch_fv/inv_* nd_sqfetch_fv/*inv_fifo %u %u %d
fetch_in_ring: delete nd_sqfetch_fv/t:$check nd_sqfetch_fv/fetch_in_ring %d
flatten
techmap t:$shiftx
setundef -anyseq
