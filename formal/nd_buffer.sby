[tasks]
lists_in_buffer
segment_in_buffer
write_in_buffer

[options]
mode bmc
segment_in_buffer: depth 16
lists_in_buffer: depth 30
write_in_buffer: depth 21

[engines]
smtbmc bitwuzla

[script]
segment_in_buffer: read_slang -f ../../nd_buffer.f --top nd_buffer_fv
lists_in_buffer: read_slang -f ../../nd_buffer.f --top nd_buffer_fv -G COMMANDS=1 -G PROMPT=1
write_in_buffer: read_slang -f ../../nd_buffer.f --top nd_buffer_fv -G PAIR=1 -G COMMANDS=1 -G PROMPT=1
prep -top nd_buffer_fv
setundef -anyseq
