[tasks]
finish_after_data
write_of_open_command

[options]
mode bmc
depth 17

[engines]
smtbmc yices

[script]
read_slang -f ../../nd_wdma.f --top nd_wdma_fv
prep -top nd_wdma_fv
finish_after_data: delete nd_wdma_fv/t:$check nd_wdma_fv/finish_after_data %d
write_of_open_command: delete nd_wdma_fv/t:$check nd_wdma_fv/write_of_open_command %d
