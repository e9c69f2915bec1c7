-Irtl/include
-Idv/top
-f rtl/nd_top.f
dv/model/nd_tb_pkg.sv
dv/bfm/nd_axil_master.sv
dv/bfm/nd_host_mem.sv
dv/bfm/nd_be_model.sv
dv/bfm/nd_fw_model.sv
dv/bfm/nd_host_drv.sv
dv/model/nd_ref_model.sv
dv/sva/nd_top_inv_chk.sv
dv/top/tb_top.sv
