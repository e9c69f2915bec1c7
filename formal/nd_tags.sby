[tasks]
record_after_events bmc
record_once bmc
record_of_open_sqe bmc
replay_answers_request prove
dispatch_of_open_sqe bmc
dispatch_route prove
mailbox_of_open_sqe bmc

[options]
prove: mode prove
bmc: mode bmc
record_after_events: depth 17
record_once: depth 23
record_of_open_sqe: depth 17
dispatch_of_open_sqe: depth 17
mailbox_of_open_sqe: depth 17

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla

[script]
read_slang -f ../../nd_tags.f --top nd_tags_fv
prep -top nd_tags_fv
record_after_events: delete nd_tags_fv/t:$check nd_tags_fv/record_after_events %d
record_once: delete nd_tags_fv/t:$check nd_tags_fv/record_once %d
record_of_open_sqe: delete nd_tags_fv/t:$check nd_tags_fv/record_of_open_sqe %d
replay_answers_request: delete nd_tags_fv/t:$check nd_tags_fv/replay_answers_request %d
dispatch_of_open_sqe: delete nd_tags_fv/t:$check nd_tags_fv/dispatch_of_open_sqe %d
dispatch_route: delete nd_tags_fv/t:$check nd_tags_fv/dispatch_route %d
mailbox_of_open_sqe: delete nd_tags_fv/t:$check nd_tags_fv/mailbox_of_open_sqe %d
