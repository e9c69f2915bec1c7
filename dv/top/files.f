-Irtl/include
-Idv/top
-f rtl/nd_top.f
dv/model/nd_tb_pkg.sv
dv/bfm/nd_axil_master.sv
dv/bfm/nd_pcie_sb.sv
dv/bfm/nd_host_mem.sv
dv/bfm/nd_be_model.sv
dv/bfm/nd_fw_model.sv
dv/bfm/nd_host_drv.sv
dv/model/nd_ref_model.sv
dv/sva/nd_hs_chk.sv
dv/sva/nd_common_chk.sv
dv/sva/nd_regs_chk.sv
dv/sva/nd_ctl_chk.sv
dv/sva/nd_qctx_chk.sv
dv/sva/nd_sqarb_chk.sv
dv/sva/nd_sqfetch_chk.sv
dv/sva/nd_tags_chk.sv
dv/sva/nd_ptrwalk_chk.sv
dv/sva/nd_rdma_chk.sv
dv/sva/nd_wdma_chk.sv
dv/sva/nd_cq_chk.sv
dv/sva/nd_irq_chk.sv
// posted_within_bound assumes the proofs' fast host, not this 480-cycle host
+define+ND_FV_CQ_WAIT_MAX=0
// the CQ checkers follow queue creation and deletion inside nd_top
+define+ND_CHK_QUEUE_EVENTS
dv/sva/nd_fv_props_chk.sv
dv/sva/nd_top_inv_chk.sv
dv/sva/nd_func_chk.sv
dv/sva/nd_flr_chk.sv
dv/top/nd_list_wait_mon.sv
dv/top/tb_top.sv
