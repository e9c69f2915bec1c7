[tasks]
segment_within_req_max
segment_within_page
segment_func

[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -f ../../nd_ptrwalk.f --top nd_ptrwalk_fv
prep -top nd_ptrwalk_fv
setundef -anyseq
segment_within_req_max: delete nd_ptrwalk_fv/t:$check nd_ptrwalk_fv/*segment_within_req_max %d
segment_within_page: delete nd_ptrwalk_fv/t:$check nd_ptrwalk_fv/*segment_within_page %d
segment_func: delete nd_ptrwalk_fv/t:$check nd_ptrwalk_fv/segment_func %d
