[tasks]
finish_after_data
write_of_open_command
write_func

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -f ../../nd_wdma.f --top nd_wdma_fv
prep -top nd_wdma_fv
# The beat queue and the burst buffer hold only data, so their RAM outputs
# are left free.
cutpoint nd_wdma_fv/t:$mem* nd_wdma_fv/t:$mem*_v2 %u nd_wdma_fv/u_wdma.u_data_fifo.* nd_wdma_fv/u_wdma.u_burst_buf.* %u %i
finish_after_data: delete nd_wdma_fv/t:$check nd_wdma_fv/finish_after_data nd_wdma_fv/*inv_* %u %d
write_of_open_command: delete nd_wdma_fv/t:$check nd_wdma_fv/write_of_open_command nd_wdma_fv/*inv_* %u %d
write_func: delete nd_wdma_fv/t:$check nd_wdma_fv/write_func nd_wdma_fv/func_kept nd_wdma_fv/*inv_* %u %u %d
