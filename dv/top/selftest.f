-Irtl/include
dv/model/nd_tb_pkg.sv
dv/bfm/nd_axil_master.sv
dv/bfm/nd_host_mem.sv
dv/bfm/nd_host_drv.sv
dv/top/tb_selftest.sv
