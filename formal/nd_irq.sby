[tasks]
message_func

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -f ../../nd_irq.f --top nd_irq_fv
prep -top nd_irq_fv
delete nd_irq_fv/t:$check nd_irq_fv/message_* nd_irq_fv/inv_* nd_irq_fv/*inv_fifo %u %u %d
# The tracker and the W queue carry no function, so their outputs are left
# free.
cutpoint nd_irq_fv/w:u_irq.irq_trk_func nd_irq_fv/w:u_irq.irq_trk_vec nd_irq_fv/w:u_irq.irq_wq_word nd_irq_fv/w:u_irq.irq_wq_lane
