[tasks]
lists_in_buffer
chain_in_buffer
segment_in_buffer
direct_in_buffer
write_in_buffer

[options]
direct_in_buffer: mode prove
direct_in_buffer: depth 6
~direct_in_buffer: mode bmc
segment_in_buffer: depth 16
lists_in_buffer: depth 26
chain_in_buffer: depth 36
write_in_buffer: depth 21

[engines]
segment_in_buffer: smtbmc bitwuzla
direct_in_buffer: smtbmc bitwuzla
write_in_buffer: smtbmc bitwuzla
lists_in_buffer: abc bmc3
chain_in_buffer: btor btormc

[script]
segment_in_buffer: read_slang -f ../../nd_buffer.f --top nd_buffer_fv
direct_in_buffer: read_slang -f ../../nd_buffer.f --top nd_buffer_fv -G COMMANDS=1 -G PROMPT=1 -G DIRECT=1 -G INDUCT=1
lists_in_buffer: read_slang -f ../../nd_buffer.f --top nd_buffer_fv -G COMMANDS=1 -G PROMPT=1
chain_in_buffer: read_slang -f ../../nd_buffer.f --top nd_buffer_fv -G COMMANDS=1 -G PROMPT=1 -G CHAIN=1
write_in_buffer: read_slang -f ../../nd_buffer.f --top nd_buffer_fv -G PAIR=1 -G COMMANDS=1 -G PROMPT=1
prep -top nd_buffer_fv
direct_in_buffer: delete nd_buffer_fv/t:$check nd_buffer_fv/*.segment_in_buffer nd_buffer_fv/*.inv_* %u %d
lists_in_buffer: flatten
lists_in_buffer: techmap t:$shiftx
lists_in_buffer: setundef -anyseq -undriven
setundef -anyseq
