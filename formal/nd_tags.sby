[tasks]
record_after_events induction
record_once induction
record_of_open_sqe induction
replay_answers_request pdr
dispatch_of_open_sqe induction
dispatch_after_report induction
dispatch_route induction
mailbox_of_open_sqe induction

[options]
induction: mode prove
induction: depth 1
pdr: mode prove

[engines]
induction: smtbmc bitwuzla
pdr: abc pdr

[script]
read_slang -f ../../nd_tags.f --top nd_tags_fv
prep -top nd_tags_fv
record_after_events: delete nd_tags_fv/t:$check nd_tags_fv/record_after_events nd_tags_fv/*inv_* %u %d
record_once: delete nd_tags_fv/t:$check nd_tags_fv/record_once nd_tags_fv/*inv_* %u %d
record_of_open_sqe: delete nd_tags_fv/t:$check nd_tags_fv/record_of_open_sqe nd_tags_fv/*inv_* %u %d
replay_answers_request: delete nd_tags_fv/t:$check nd_tags_fv/replay_answers_request %d
dispatch_of_open_sqe: delete nd_tags_fv/t:$check nd_tags_fv/dispatch_of_open_sqe nd_tags_fv/*inv_* %u %d
dispatch_after_report: delete nd_tags_fv/t:$check nd_tags_fv/dispatch_after_report nd_tags_fv/*inv_* %u %d
dispatch_route: delete nd_tags_fv/t:$check nd_tags_fv/dispatch_route nd_tags_fv/*inv_* %u %d
mailbox_of_open_sqe: delete nd_tags_fv/t:$check nd_tags_fv/mailbox_of_open_sqe nd_tags_fv/*inv_* %u %d
