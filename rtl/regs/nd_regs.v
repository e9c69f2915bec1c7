// Register unit: the BAR0 slave with the controller registers of every
// function, the doorbell check against nd_qctx, the MSI-X table, the function
// table, and the firmware port with its mailbox, event queue, transfers and
// data buffer.

module nd_regs (
    clk,
    rst_n,
    bar_awvalid,
    bar_awready,
    bar_awaddr,
    bar_awuser,
    bar_wvalid,
    bar_wready,
    bar_wdata,
    bar_wstrb,
    bar_bvalid,
    bar_bready,
    bar_bresp,
    bar_arvalid,
    bar_arready,
    bar_araddr,
    bar_aruser,
    bar_rvalid,
    bar_rready,
    bar_rdata,
    bar_rresp,
    fw_awvalid,
    fw_awready,
    fw_awaddr,
    fw_wvalid,
    fw_wready,
    fw_wdata,
    fw_wstrb,
    fw_bvalid,
    fw_bready,
    fw_bresp,
    fw_arvalid,
    fw_arready,
    fw_araddr,
    fw_rvalid,
    fw_rready,
    fw_rdata,
    fw_rresp,
    fw_irq,
    regs_cc,
    regs_aqa,
    regs_asq,
    regs_acq,
    regs_shn_ack,
    ctl_csts_rdy,
    ctl_csts_cfs,
    ctl_csts_shst,
    ctl_fw_shn_req,
    ctl_fw_rst_req,
    ctl_func_rdy,
    ctl_func_cfs,
    ctl_func_shst,
    ctl_drain_busy,
    ctl_func_stop,
    ctl_func_rst_take,
    ctl_func_rip,
    ctl_func_flr,
    ctl_func_clear_valid,
    ctl_func_clear_func,
    ctl_func_clear_flr,
    ctl_func_clear_regs,
    ctl_func_clear_offline,
    regs_func_rst_valid,
    regs_func_rst_func,
    ctl_vf_cfg_rd_valid,
    ctl_vf_cfg_rd_func,
    regs_vf_cfg_cc,
    regs_vf_cfg_aqa,
    regs_vf_cfg_asq,
    regs_vf_cfg_acq,
    regs_func_qbase,
    regs_func_qcount,
    regs_func_vbase,
    regs_func_vcount,
    regs_func_tag_quota,
    regs_func_ns_attach,
    regs_func_online,
    regs_func_cc_en,
    regs_func_barrier_valid,
    regs_func_barrier_func,
    tags_func_barrier,
    regs_db_lk_valid,
    regs_db_lk_func,
    regs_db_lk_cq,
    regs_db_lk_qid,
    regs_db_lk_value,
    qctx_db_exists,
    qctx_db_value_ok,
    regs_db_sq_wr,
    regs_db_cq_wr,
    regs_db_wr_qid,
    regs_db_wr_value,
    regs_qc_valid,
    regs_qc_cq,
    regs_qc_qid,
    regs_qc_base,
    regs_qc_size,
    regs_qc_cqid,
    regs_qc_class,
    regs_qc_vec,
    regs_qc_ien,
    regs_qc_owner,
    regs_qc_local_qid,
    qctx_vec_bound,
    regs_qdel_valid,
    regs_qdel_ready,
    regs_qdel_cq,
    regs_qdel_qid,
    ctl_qdel_done_valid,
    ctl_qdel_done_cq,
    ctl_qdel_done_qid,
    regs_arb_ab,
    regs_arb_hpw,
    regs_arb_mpw,
    regs_arb_lpw,
    regs_ns_active,
    regs_coal_wr_valid,
    regs_coal_vec,
    regs_coal_thr,
    regs_coal_time,
    regs_coal_cd,
    regs_abort_valid,
    regs_abort_ready,
    regs_abort_by_cid,
    regs_abort_sqid,
    regs_abort_cid,
    tags_mb_valid,
    tags_mb_ready,
    tags_mb_tag,
    tags_mb_sqid,
    tags_mb_sqe,
    tags_mb_func,
    tags_mb_local_sqid,
    regs_post_valid,
    regs_post_ready,
    regs_post_tag,
    regs_post_dw0,
    regs_post_dw1,
    regs_post_status,
    regs_xfer_start_valid,
    regs_xfer_start_tag,
    regs_xfer_start_d2h,
    regs_xfer_func_rd_valid,
    regs_xfer_func_rd_ready,
    regs_xfer_func_rd_tag,
    tags_xfer_func_valid,
    tags_xfer_func,
    regs_pwl_valid,
    regs_pwl_ready,
    regs_pwl_tag,
    regs_pwl_dptr,
    regs_pwl_sgl,
    regs_pwl_len,
    regs_pwl_func,
    regs_rjob_valid,
    regs_rjob_ready,
    regs_rjob_tag,
    regs_rjob_len,
    regs_rjob_off,
    regs_rjob_func,
    regs_fws_tvalid,
    regs_fws_tready,
    regs_fws_tdata,
    regs_fws_tlast,
    regs_fws_tid,
    rdma_fwb_wr_valid,
    rdma_fwb_wr_addr,
    rdma_fwb_wr_data,
    rdma_fwb_wr_strb,
    rdma_fin_valid,
    rdma_fin_tag,
    rdma_fin_fw,
    rdma_fin_err,
    rdma_fin_sc,
    wdma_fin_valid,
    wdma_fin_tag,
    wdma_fin_fw,
    wdma_fin_err,
    wdma_fin_sc,
    irq_tbl_rd_valid,
    irq_tbl_rd_vec,
    regs_tbl_rd_addr,
    regs_tbl_rd_data,
    regs_tbl_rd_func,
    regs_msix_mask,
    regs_vec_clear,
    pcie_msix_enable,
    pcie_msix_func_mask,
    irq_pba,
    sqfetch_ev_valid,
    sqfetch_ev_data,
    tags_ev_valid,
    tags_ev_data,
    cq_ev_valid,
    cq_ev_data,
    irq_ev_valid,
    irq_ev_data
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_regmap.vh"

  localparam MSIX_VEC_W = 8;

  input wire clk;
  input wire rst_n;
  input wire bar_awvalid;
  output wire bar_awready;
  input wire [REG_ADDR_W-1:0] bar_awaddr;
  input wire [AXI_USER_W-1:0] bar_awuser;
  input wire bar_wvalid;
  output wire bar_wready;
  input wire [REG_DATA_W-1:0] bar_wdata;
  input wire [3:0] bar_wstrb;
  output wire bar_bvalid;
  input wire bar_bready;
  output wire [1:0] bar_bresp;
  input wire bar_arvalid;
  output wire bar_arready;
  input wire [REG_ADDR_W-1:0] bar_araddr;
  input wire [AXI_USER_W-1:0] bar_aruser;
  output wire bar_rvalid;
  input wire bar_rready;
  output wire [REG_DATA_W-1:0] bar_rdata;
  output wire [1:0] bar_rresp;
  input wire fw_awvalid;
  output wire fw_awready;
  input wire [FW_ADDR_W-1:0] fw_awaddr;
  input wire fw_wvalid;
  output wire fw_wready;
  input wire [REG_DATA_W-1:0] fw_wdata;
  input wire [3:0] fw_wstrb;
  output wire fw_bvalid;
  input wire fw_bready;
  output wire [1:0] fw_bresp;
  input wire fw_arvalid;
  output wire fw_arready;
  input wire [FW_ADDR_W-1:0] fw_araddr;
  output wire fw_rvalid;
  input wire fw_rready;
  output wire [REG_DATA_W-1:0] fw_rdata;
  output wire [1:0] fw_rresp;
  output wire fw_irq;
  output wire [31:0] regs_cc;
  output wire [31:0] regs_aqa;
  output wire [ADDR_W-1:0] regs_asq;
  output wire [ADDR_W-1:0] regs_acq;
  output wire regs_shn_ack;
  input wire ctl_csts_rdy;
  input wire ctl_csts_cfs;
  input wire [1:0] ctl_csts_shst;
  input wire ctl_fw_shn_req;
  input wire ctl_fw_rst_req;
  input wire [NUM_FUNC-1:0] ctl_func_rdy;
  input wire [NUM_FUNC-1:0] ctl_func_cfs;
  input wire [NUM_FUNC*2-1:0] ctl_func_shst;
  input wire ctl_drain_busy;
  input wire [NUM_FUNC-1:0] ctl_func_stop;
  input wire [NUM_FUNC-1:0] ctl_func_rst_take;
  input wire [NUM_FUNC-1:0] ctl_func_rip;
  input wire [NUM_FUNC-1:0] ctl_func_flr;
  input wire ctl_func_clear_valid;
  input wire [FUNC_W-1:0] ctl_func_clear_func;
  input wire ctl_func_clear_flr;
  input wire ctl_func_clear_regs;
  input wire ctl_func_clear_offline;
  output wire regs_func_rst_valid;
  output wire [FUNC_W-1:0] regs_func_rst_func;
  input wire ctl_vf_cfg_rd_valid;
  input wire [FUNC_W-1:0] ctl_vf_cfg_rd_func;
  output wire [REG_DATA_W-1:0] regs_vf_cfg_cc;
  output wire [REG_DATA_W-1:0] regs_vf_cfg_aqa;
  output wire [ADDR_W-1:0] regs_vf_cfg_asq;
  output wire [ADDR_W-1:0] regs_vf_cfg_acq;
  output wire [NUM_FUNC*QID_W-1:0] regs_func_qbase;
  output wire [NUM_FUNC*QID_W-1:0] regs_func_qcount;
  output wire [NUM_FUNC*VEC_W-1:0] regs_func_vbase;
  output wire [NUM_FUNC*VEC_W-1:0] regs_func_vcount;
  output wire [NUM_FUNC*TAG_QUOTA_W-1:0] regs_func_tag_quota;
  output wire [NUM_FUNC*NS_ATTACH_W-1:0] regs_func_ns_attach;
  output wire [NUM_FUNC-1:0] regs_func_online;
  output wire [NUM_FUNC-1:0] regs_func_cc_en;
  output wire regs_func_barrier_valid;
  output wire [FUNC_W-1:0] regs_func_barrier_func;
  input wire [NUM_FUNC-1:0] tags_func_barrier;
  output wire regs_db_lk_valid;
  output wire [FUNC_W-1:0] regs_db_lk_func;
  output wire regs_db_lk_cq;
  output wire [QID_W-1:0] regs_db_lk_qid;
  output wire [QPTR_W-1:0] regs_db_lk_value;
  input wire qctx_db_exists;
  input wire qctx_db_value_ok;
  output wire regs_db_sq_wr;
  output wire regs_db_cq_wr;
  output wire [QID_W-1:0] regs_db_wr_qid;
  output wire [QPTR_W-1:0] regs_db_wr_value;
  output wire regs_qc_valid;
  output wire regs_qc_cq;
  output wire [QID_W-1:0] regs_qc_qid;
  output wire [ADDR_W-1:0] regs_qc_base;
  output wire [QPTR_W-1:0] regs_qc_size;
  output wire [QID_W-1:0] regs_qc_cqid;
  output wire [CLS_W-1:0] regs_qc_class;
  output wire [VEC_W-1:0] regs_qc_vec;
  output wire regs_qc_ien;
  output wire [FUNC_W-1:0] regs_qc_owner;
  output wire [QID_W-1:0] regs_qc_local_qid;
  input wire [NUM_Q-1:0] qctx_vec_bound;
  output wire regs_qdel_valid;
  input wire regs_qdel_ready;
  output wire regs_qdel_cq;
  output wire [QID_W-1:0] regs_qdel_qid;
  input wire ctl_qdel_done_valid;
  input wire ctl_qdel_done_cq;
  input wire [QID_W-1:0] ctl_qdel_done_qid;
  output wire [2:0] regs_arb_ab;
  output wire [7:0] regs_arb_hpw;
  output wire [7:0] regs_arb_mpw;
  output wire [7:0] regs_arb_lpw;
  output wire [NS_MAX-1:0] regs_ns_active;
  output wire regs_coal_wr_valid;
  output wire [VEC_W-1:0] regs_coal_vec;
  output wire [7:0] regs_coal_thr;
  output wire [7:0] regs_coal_time;
  output wire regs_coal_cd;
  output wire regs_abort_valid;
  input wire regs_abort_ready;
  output wire regs_abort_by_cid;
  output wire [QID_W-1:0] regs_abort_sqid;
  output wire [15:0] regs_abort_cid;
  input wire tags_mb_valid;
  output wire tags_mb_ready;
  input wire [TAG_W-1:0] tags_mb_tag;
  input wire [QID_W-1:0] tags_mb_sqid;
  input wire [SQE_W-1:0] tags_mb_sqe;
  input wire [FUNC_W-1:0] tags_mb_func;
  input wire [QID_W-1:0] tags_mb_local_sqid;
  output wire regs_post_valid;
  input wire regs_post_ready;
  output wire [TAG_W-1:0] regs_post_tag;
  output wire [31:0] regs_post_dw0;
  output wire [31:0] regs_post_dw1;
  output wire [STATUS_W-1:0] regs_post_status;
  output wire regs_xfer_start_valid;
  output wire [TAG_W-1:0] regs_xfer_start_tag;
  output wire regs_xfer_start_d2h;
  output wire regs_xfer_func_rd_valid;
  input wire regs_xfer_func_rd_ready;
  output wire [TAG_W-1:0] regs_xfer_func_rd_tag;
  input wire tags_xfer_func_valid;
  input wire [FUNC_W-1:0] tags_xfer_func;
  output wire regs_pwl_valid;
  input wire regs_pwl_ready;
  output wire [TAG_W-1:0] regs_pwl_tag;
  output wire [DPTR_W-1:0] regs_pwl_dptr;
  output wire regs_pwl_sgl;
  output wire [LEN_W-1:0] regs_pwl_len;
  output wire [FUNC_W-1:0] regs_pwl_func;
  output wire regs_rjob_valid;
  input wire regs_rjob_ready;
  output wire [TAG_W-1:0] regs_rjob_tag;
  output wire [LEN_W-1:0] regs_rjob_len;
  output wire [FWB_OFF_W-1:0] regs_rjob_off;
  output wire [FUNC_W-1:0] regs_rjob_func;
  output wire regs_fws_tvalid;
  input wire regs_fws_tready;
  output wire [DATA_W-1:0] regs_fws_tdata;
  output wire regs_fws_tlast;
  output wire [TAG_W-1:0] regs_fws_tid;
  input wire rdma_fwb_wr_valid;
  input wire [FWB_ADDR_W-1:0] rdma_fwb_wr_addr;
  input wire [DATA_W-1:0] rdma_fwb_wr_data;
  input wire [STRB_W-1:0] rdma_fwb_wr_strb;
  input wire rdma_fin_valid;
  input wire [TAG_W-1:0] rdma_fin_tag;
  input wire rdma_fin_fw;
  input wire rdma_fin_err;
  input wire [SC_W-1:0] rdma_fin_sc;
  input wire wdma_fin_valid;
  input wire [TAG_W-1:0] wdma_fin_tag;
  input wire wdma_fin_fw;
  input wire wdma_fin_err;
  input wire [SC_W-1:0] wdma_fin_sc;
  input wire irq_tbl_rd_valid;
  input wire [VEC_W-1:0] irq_tbl_rd_vec;
  output wire [ADDR_W-1:0] regs_tbl_rd_addr;
  output wire [31:0] regs_tbl_rd_data;
  output wire [FUNC_W-1:0] regs_tbl_rd_func;
  output wire [NUM_Q-1:0] regs_msix_mask;
  output wire [NUM_Q-1:0] regs_vec_clear;
  input wire [NUM_FUNC-1:0] pcie_msix_enable;
  input wire [NUM_FUNC-1:0] pcie_msix_func_mask;
  input wire [NUM_Q-1:0] irq_pba;
  input wire sqfetch_ev_valid;
  input wire [EV_W-1:0] sqfetch_ev_data;
  input wire tags_ev_valid;
  input wire [EV_W-1:0] tags_ev_data;
  input wire cq_ev_valid;
  input wire [EV_W-1:0] cq_ev_data;
  input wire irq_ev_valid;
  input wire [EV_W-1:0] irq_ev_data;

  // BAR0 to the doorbell check and the MSI-X table
  wire bar_db_valid;
  wire bar_db_cq;
  wire [BAR_DB_QID_W-1:0] bar_db_qid;
  wire [QPTR_W-1:0] bar_db_value;
  wire bar_msix_wr_valid;
  wire [MSIX_VEC_W-1:0] bar_msix_wr_vec;
  wire [1:0] bar_msix_wr_dw;
  wire [REG_DATA_W-1:0] bar_msix_wr_data;
  wire [3:0] bar_msix_wr_strb;
  wire bar_msix_rd_valid;
  wire bar_msix_rd_ready;
  wire [MSIX_VEC_W-1:0] bar_msix_rd_vec;
  wire [1:0] bar_msix_rd_dw;
  wire [REG_DATA_W-1:0] msix_bar_rd_data;
  wire msix_bar_mask;

  // doorbell events
  wire db_ev_valid;
  wire [EV_W-1:0] db_ev_data;
  wire [FUNC_W-1:0] bar_db_func;

  // function table and vector owners
  wire [NUM_FUNC*CC_SHN_W-1:0] bar_func_shn;
  wire [NUM_Q*FUNC_W-1:0] func_vec_owner;
  wire [NUM_Q-1:0] func_vec_move;
  wire func_rej;
  wire func_bar_irq;
  wire func_rst_irq;
  wire fw_func_wr_valid;
  wire [FW_ADDR_W-1:0] fw_func_wr_reg;
  wire [REG_DATA_W-1:0] fw_func_wr_data;
  wire [FW_ADDR_W-1:0] fw_func_rd_reg;
  wire [REG_DATA_W-1:0] fw_func_rdata;

  // RDY of every function, the PF's from the release port
  reg [NUM_FUNC-1:0] func_rdy;
  reg [NUM_FUNC-1:0] func_cfs;
  reg [NUM_FUNC*2-1:0] func_shst;
  always @(*) begin
    func_rdy = ctl_func_rdy;
    func_cfs = ctl_func_cfs;
    func_shst = ctl_func_shst;
    func_rdy[0] = ctl_csts_rdy;
    func_cfs[0] = ctl_csts_cfs;
    func_shst[1:0] = ctl_csts_shst;
  end

  // The PF is never stopped, so bit 0 of the reset inputs is ignored.
  localparam [NUM_FUNC-1:0] VF_BITS = ~{{(NUM_FUNC - 1) {1'b0}}, 1'b1};
  wire [NUM_FUNC-1:0] func_stop = ctl_func_stop & VF_BITS;
  wire [NUM_FUNC-1:0] func_flr = ctl_func_flr & VF_BITS;
  wire [NUM_FUNC-1:0] func_rip = ctl_func_rip & VF_BITS;

  nd_regs_bar #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_bar (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bar_awvalid         (bar_awvalid),
      .bar_awready         (bar_awready),
      .bar_awaddr          (bar_awaddr),
      .bar_awuser          (bar_awuser),
      .bar_wvalid          (bar_wvalid),
      .bar_wready          (bar_wready),
      .bar_wdata           (bar_wdata),
      .bar_wstrb           (bar_wstrb),
      .bar_bvalid          (bar_bvalid),
      .bar_bready          (bar_bready),
      .bar_bresp           (bar_bresp),
      .bar_arvalid         (bar_arvalid),
      .bar_arready         (bar_arready),
      .bar_araddr          (bar_araddr),
      .bar_aruser          (bar_aruser),
      .bar_rvalid          (bar_rvalid),
      .bar_rready          (bar_rready),
      .bar_rdata           (bar_rdata),
      .bar_rresp           (bar_rresp),
      .regs_cc             (regs_cc),
      .regs_aqa            (regs_aqa),
      .regs_asq            (regs_asq),
      .regs_acq            (regs_acq),
      .ctl_csts_rdy        (ctl_csts_rdy),
      .ctl_csts_cfs        (ctl_csts_cfs),
      .ctl_csts_shst       (ctl_csts_shst),
      .ctl_func_rdy        (ctl_func_rdy),
      .ctl_func_cfs        (ctl_func_cfs),
      .ctl_func_shst       (ctl_func_shst),
      .ctl_func_flr        (func_flr),
      .ctl_func_clear_valid(ctl_func_clear_valid),
      .ctl_func_clear_func (ctl_func_clear_func),
      .ctl_func_clear_regs (ctl_func_clear_regs),
      .regs_func_cc_en     (regs_func_cc_en),
      .bar_func_shn        (bar_func_shn),
      .regs_func_vbase     (regs_func_vbase),
      .regs_func_vcount    (regs_func_vcount),
      .func_vec_owner      (func_vec_owner),
      .ctl_vf_cfg_rd_valid (ctl_vf_cfg_rd_valid),
      .ctl_vf_cfg_rd_func  (ctl_vf_cfg_rd_func),
      .regs_vf_cfg_cc      (regs_vf_cfg_cc),
      .regs_vf_cfg_aqa     (regs_vf_cfg_aqa),
      .regs_vf_cfg_asq     (regs_vf_cfg_asq),
      .regs_vf_cfg_acq     (regs_vf_cfg_acq),
      .irq_pba             (irq_pba),
      .bar_db_valid        (bar_db_valid),
      .bar_db_func         (bar_db_func),
      .bar_db_cq           (bar_db_cq),
      .bar_db_qid          (bar_db_qid),
      .bar_db_value        (bar_db_value),
      .bar_msix_wr_valid   (bar_msix_wr_valid),
      .bar_msix_wr_vec     (bar_msix_wr_vec),
      .bar_msix_wr_dw      (bar_msix_wr_dw),
      .bar_msix_wr_data    (bar_msix_wr_data),
      .bar_msix_wr_strb    (bar_msix_wr_strb),
      .bar_msix_rd_valid   (bar_msix_rd_valid),
      .bar_msix_rd_ready   (bar_msix_rd_ready),
      .bar_msix_rd_vec     (bar_msix_rd_vec),
      .bar_msix_rd_dw      (bar_msix_rd_dw),
      .msix_bar_rd_data    (msix_bar_rd_data),
      .msix_bar_mask       (msix_bar_mask)
  );

  nd_regs_db #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_db (
      .clk             (clk),
      .rst_n           (rst_n),
      .bar_db_valid    (bar_db_valid),
      .bar_db_func     (bar_db_func),
      .bar_db_cq       (bar_db_cq),
      .bar_db_qid      (bar_db_qid),
      .bar_db_value    (bar_db_value),
      .ctl_csts_rdy    (ctl_csts_rdy),
      .func_rdy        (func_rdy),
      .ctl_func_stop   (func_stop),
      .regs_func_qbase (regs_func_qbase),
      .regs_func_qcount(regs_func_qcount),
      .regs_db_lk_valid(regs_db_lk_valid),
      .regs_db_lk_func (regs_db_lk_func),
      .regs_db_lk_cq   (regs_db_lk_cq),
      .regs_db_lk_qid  (regs_db_lk_qid),
      .regs_db_lk_value(regs_db_lk_value),
      .qctx_db_exists  (qctx_db_exists),
      .qctx_db_value_ok(qctx_db_value_ok),
      .regs_db_sq_wr   (regs_db_sq_wr),
      .regs_db_cq_wr   (regs_db_cq_wr),
      .regs_db_wr_qid  (regs_db_wr_qid),
      .regs_db_wr_value(regs_db_wr_value),
      .db_ev_valid     (db_ev_valid),
      .db_ev_data      (db_ev_data)
  );

  nd_regs_msix #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_msix (
      .clk                (clk),
      .rst_n              (rst_n),
      .bar_msix_wr_valid  (bar_msix_wr_valid),
      .bar_msix_wr_vec    (bar_msix_wr_vec),
      .bar_msix_wr_dw     (bar_msix_wr_dw),
      .bar_msix_wr_data   (bar_msix_wr_data),
      .bar_msix_wr_strb   (bar_msix_wr_strb),
      .bar_msix_rd_valid  (bar_msix_rd_valid),
      .bar_msix_rd_ready  (bar_msix_rd_ready),
      .bar_msix_rd_vec    (bar_msix_rd_vec),
      .bar_msix_rd_dw     (bar_msix_rd_dw),
      .msix_bar_rd_data   (msix_bar_rd_data),
      .msix_bar_mask      (msix_bar_mask),
      .irq_tbl_rd_valid   (irq_tbl_rd_valid),
      .irq_tbl_rd_vec     (irq_tbl_rd_vec),
      .regs_tbl_rd_addr   (regs_tbl_rd_addr),
      .regs_tbl_rd_data   (regs_tbl_rd_data),
      .regs_tbl_rd_func   (regs_tbl_rd_func),
      .regs_msix_mask     (regs_msix_mask),
      .func_vec_owner     (func_vec_owner),
      .func_vec_move      (func_vec_move),
      .pcie_msix_enable   (pcie_msix_enable),
      .pcie_msix_func_mask(pcie_msix_func_mask),
      .ctl_func_stop      (func_stop)
  );

  nd_regs_fw #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_fw (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .fw_awvalid             (fw_awvalid),
      .fw_awready             (fw_awready),
      .fw_awaddr              (fw_awaddr),
      .fw_wvalid              (fw_wvalid),
      .fw_wready              (fw_wready),
      .fw_wdata               (fw_wdata),
      .fw_wstrb               (fw_wstrb),
      .fw_bvalid              (fw_bvalid),
      .fw_bready              (fw_bready),
      .fw_bresp               (fw_bresp),
      .fw_arvalid             (fw_arvalid),
      .fw_arready             (fw_arready),
      .fw_araddr              (fw_araddr),
      .fw_rvalid              (fw_rvalid),
      .fw_rready              (fw_rready),
      .fw_rdata               (fw_rdata),
      .fw_rresp               (fw_rresp),
      .fw_irq                 (fw_irq),
      .fw_func_wr_valid       (fw_func_wr_valid),
      .fw_func_wr_reg         (fw_func_wr_reg),
      .fw_func_wr_data        (fw_func_wr_data),
      .fw_func_rd_reg         (fw_func_rd_reg),
      .fw_func_rdata          (fw_func_rdata),
      .func_rej               (func_rej),
      .func_bar_irq           (func_bar_irq),
      .func_rst_irq           (func_rst_irq),
      .regs_cc                (regs_cc),
      .regs_shn_ack           (regs_shn_ack),
      .ctl_csts_rdy           (ctl_csts_rdy),
      .ctl_csts_cfs           (ctl_csts_cfs),
      .ctl_csts_shst          (ctl_csts_shst),
      .ctl_fw_shn_req         (ctl_fw_shn_req),
      .ctl_fw_rst_req         (ctl_fw_rst_req),
      .regs_qc_valid          (regs_qc_valid),
      .regs_qc_cq             (regs_qc_cq),
      .regs_qc_qid            (regs_qc_qid),
      .regs_qc_base           (regs_qc_base),
      .regs_qc_size           (regs_qc_size),
      .regs_qc_cqid           (regs_qc_cqid),
      .regs_qc_class          (regs_qc_class),
      .regs_qc_vec            (regs_qc_vec),
      .regs_qc_ien            (regs_qc_ien),
      .regs_qdel_valid        (regs_qdel_valid),
      .regs_qdel_ready        (regs_qdel_ready),
      .regs_qdel_cq           (regs_qdel_cq),
      .regs_qdel_qid          (regs_qdel_qid),
      .ctl_qdel_done_valid    (ctl_qdel_done_valid),
      .ctl_qdel_done_cq       (ctl_qdel_done_cq),
      .ctl_qdel_done_qid      (ctl_qdel_done_qid),
      .regs_arb_ab            (regs_arb_ab),
      .regs_arb_hpw           (regs_arb_hpw),
      .regs_arb_mpw           (regs_arb_mpw),
      .regs_arb_lpw           (regs_arb_lpw),
      .regs_ns_active         (regs_ns_active),
      .regs_coal_wr_valid     (regs_coal_wr_valid),
      .regs_coal_vec          (regs_coal_vec),
      .regs_coal_thr          (regs_coal_thr),
      .regs_coal_time         (regs_coal_time),
      .regs_coal_cd           (regs_coal_cd),
      .regs_abort_valid       (regs_abort_valid),
      .regs_abort_ready       (regs_abort_ready),
      .regs_abort_by_cid      (regs_abort_by_cid),
      .regs_abort_sqid        (regs_abort_sqid),
      .regs_abort_cid         (regs_abort_cid),
      .tags_mb_valid          (tags_mb_valid),
      .tags_mb_ready          (tags_mb_ready),
      .tags_mb_tag            (tags_mb_tag),
      .tags_mb_sqid           (tags_mb_sqid),
      .tags_mb_sqe            (tags_mb_sqe),
      .tags_mb_func           (tags_mb_func),
      .tags_mb_local_sqid     (tags_mb_local_sqid),
      .regs_post_valid        (regs_post_valid),
      .regs_post_ready        (regs_post_ready),
      .regs_post_tag          (regs_post_tag),
      .regs_post_dw0          (regs_post_dw0),
      .regs_post_dw1          (regs_post_dw1),
      .regs_post_status       (regs_post_status),
      .regs_xfer_start_valid  (regs_xfer_start_valid),
      .regs_xfer_start_tag    (regs_xfer_start_tag),
      .regs_xfer_start_d2h    (regs_xfer_start_d2h),
      .regs_xfer_func_rd_valid(regs_xfer_func_rd_valid),
      .regs_xfer_func_rd_ready(regs_xfer_func_rd_ready),
      .regs_xfer_func_rd_tag  (regs_xfer_func_rd_tag),
      .tags_xfer_func_valid   (tags_xfer_func_valid),
      .tags_xfer_func         (tags_xfer_func),
      .regs_pwl_valid         (regs_pwl_valid),
      .regs_pwl_ready         (regs_pwl_ready),
      .regs_pwl_tag           (regs_pwl_tag),
      .regs_pwl_dptr          (regs_pwl_dptr),
      .regs_pwl_sgl           (regs_pwl_sgl),
      .regs_pwl_len           (regs_pwl_len),
      .regs_pwl_func          (regs_pwl_func),
      .regs_rjob_valid        (regs_rjob_valid),
      .regs_rjob_ready        (regs_rjob_ready),
      .regs_rjob_tag          (regs_rjob_tag),
      .regs_rjob_len          (regs_rjob_len),
      .regs_rjob_off          (regs_rjob_off),
      .regs_rjob_func         (regs_rjob_func),
      .regs_fws_tvalid        (regs_fws_tvalid),
      .regs_fws_tready        (regs_fws_tready),
      .regs_fws_tdata         (regs_fws_tdata),
      .regs_fws_tlast         (regs_fws_tlast),
      .regs_fws_tid           (regs_fws_tid),
      .rdma_fwb_wr_valid      (rdma_fwb_wr_valid),
      .rdma_fwb_wr_addr       (rdma_fwb_wr_addr),
      .rdma_fwb_wr_data       (rdma_fwb_wr_data),
      .rdma_fwb_wr_strb       (rdma_fwb_wr_strb),
      .rdma_fin_valid         (rdma_fin_valid),
      .rdma_fin_tag           (rdma_fin_tag),
      .rdma_fin_fw            (rdma_fin_fw),
      .rdma_fin_err           (rdma_fin_err),
      .rdma_fin_sc            (rdma_fin_sc),
      .wdma_fin_valid         (wdma_fin_valid),
      .wdma_fin_tag           (wdma_fin_tag),
      .wdma_fin_fw            (wdma_fin_fw),
      .wdma_fin_err           (wdma_fin_err),
      .wdma_fin_sc            (wdma_fin_sc),
      .db_ev_valid            (db_ev_valid),
      .db_ev_data             (db_ev_data),
      .sqfetch_ev_valid       (sqfetch_ev_valid),
      .sqfetch_ev_data        (sqfetch_ev_data),
      .tags_ev_valid          (tags_ev_valid),
      .tags_ev_data           (tags_ev_data),
      .cq_ev_valid            (cq_ev_valid),
      .cq_ev_data             (cq_ev_data),
      .irq_ev_valid           (irq_ev_valid),
      .irq_ev_data            (irq_ev_data)
  );

  nd_regs_func #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_func (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .func_wr_valid          (fw_func_wr_valid),
      .func_wr_reg            (fw_func_wr_reg),
      .func_wr_data           (fw_func_wr_data),
      .func_rd_reg            (fw_func_rd_reg),
      .func_rdata             (fw_func_rdata),
      .regs_func_cc_en        (regs_func_cc_en),
      .bar_func_shn           (bar_func_shn),
      .ctl_func_rdy           (func_rdy),
      .ctl_func_cfs           (func_cfs),
      .ctl_func_shst          (func_shst),
      .ctl_drain_busy         (ctl_drain_busy),
      .ctl_func_rip           (func_rip),
      .ctl_func_rst_take      (ctl_func_rst_take),
      .ctl_func_clear_valid   (ctl_func_clear_valid),
      .ctl_func_clear_func    (ctl_func_clear_func),
      .ctl_func_clear_flr     (ctl_func_clear_flr),
      .ctl_func_clear_offline (ctl_func_clear_offline),
      .regs_func_rst_valid    (regs_func_rst_valid),
      .regs_func_rst_func     (regs_func_rst_func),
      .qctx_vec_bound         (qctx_vec_bound),
      .tags_func_barrier      (tags_func_barrier),
      .regs_qc_qid            (regs_qc_qid),
      .regs_qc_owner          (regs_qc_owner),
      .regs_qc_local_qid      (regs_qc_local_qid),
      .regs_func_qbase        (regs_func_qbase),
      .regs_func_qcount       (regs_func_qcount),
      .regs_func_vbase        (regs_func_vbase),
      .regs_func_vcount       (regs_func_vcount),
      .regs_func_tag_quota    (regs_func_tag_quota),
      .regs_func_ns_attach    (regs_func_ns_attach),
      .regs_func_online       (regs_func_online),
      .regs_func_barrier_valid(regs_func_barrier_valid),
      .regs_func_barrier_func (regs_func_barrier_func),
      .func_rej               (func_rej),
      .func_bar_irq           (func_bar_irq),
      .func_rst_irq           (func_rst_irq),
      .func_vec_owner         (func_vec_owner),
      .func_vec_move          (func_vec_move),
      .regs_vec_clear         (regs_vec_clear)
  );

endmodule
