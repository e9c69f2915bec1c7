// Firmware AXI4-Lite slave. A write acts from the head of a two-entry
// address and data skid, and waits while a completion post is held for
// nd_tags, while nd_rdma has the buffer write port, or while a transfer start
// finds the previous transfer still being handed off. The register file, the
// mailbox, the event queue and the transfer engine sit behind it.

module nd_regs_fw (
    clk,
    rst_n,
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
    fw_func_wr_valid,
    fw_func_wr_reg,
    fw_func_wr_data,
    fw_func_rd_reg,
    fw_func_rdata,
    func_rej,
    func_bar_irq,
    func_rst_irq,
    regs_cc,
    regs_shn_ack,
    ctl_csts_rdy,
    ctl_csts_cfs,
    ctl_csts_shst,
    ctl_fw_shn_req,
    ctl_fw_rst_req,
    regs_qc_valid,
    regs_qc_cq,
    regs_qc_qid,
    regs_qc_base,
    regs_qc_size,
    regs_qc_cqid,
    regs_qc_class,
    regs_qc_vec,
    regs_qc_ien,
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
    db_ev_valid,
    db_ev_data,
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

  localparam MB_W = 2 * QID_W + FUNC_W + TAG_W + SQE_W;
  localparam MB_CNT_W = $clog2(FW_MB_DEPTH + 1);
  localparam EV_CNT_W = $clog2(FW_EV_DEPTH + 1);
  localparam EV_SRC = 5;
  localparam DW_SEL_W = $clog2(STRB_W / 4);

  input wire clk;
  input wire rst_n;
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
  output wire fw_func_wr_valid;
  output wire [FW_ADDR_W-1:0] fw_func_wr_reg;
  output wire [REG_DATA_W-1:0] fw_func_wr_data;
  output wire [FW_ADDR_W-1:0] fw_func_rd_reg;
  input wire [REG_DATA_W-1:0] fw_func_rdata;
  input wire func_rej;
  input wire func_bar_irq;
  input wire func_rst_irq;
  input wire [31:0] regs_cc;
  output wire regs_shn_ack;
  input wire ctl_csts_rdy;
  input wire ctl_csts_cfs;
  input wire [1:0] ctl_csts_shst;
  input wire ctl_fw_shn_req;
  input wire ctl_fw_rst_req;
  output wire regs_qc_valid;
  output wire regs_qc_cq;
  output wire [QID_W-1:0] regs_qc_qid;
  output wire [ADDR_W-1:0] regs_qc_base;
  output wire [QPTR_W-1:0] regs_qc_size;
  output wire [QID_W-1:0] regs_qc_cqid;
  output wire [CLS_W-1:0] regs_qc_class;
  output wire [VEC_W-1:0] regs_qc_vec;
  output wire regs_qc_ien;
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
  input wire db_ev_valid;
  input wire [EV_W-1:0] db_ev_data;
  input wire sqfetch_ev_valid;
  input wire [EV_W-1:0] sqfetch_ev_data;
  input wire tags_ev_valid;
  input wire [EV_W-1:0] tags_ev_data;
  input wire cq_ev_valid;
  input wire [EV_W-1:0] cq_ev_data;
  input wire irq_ev_valid;
  input wire [EV_W-1:0] irq_ev_data;

  // slave channel state
  reg fw_aw_held_q;
  reg [FW_ADDR_W-1:0] fw_aw_addr_q;
  reg fw_aw_skid_q;
  reg [FW_ADDR_W-1:0] fw_aw_skid_addr_q;
  reg fw_w_held_q;
  reg [REG_DATA_W-1:0] fw_w_data_q;
  reg [3:0] fw_w_strb_q;
  reg fw_w_skid_q;
  reg [REG_DATA_W-1:0] fw_w_skid_data_q;
  reg [3:0] fw_w_skid_strb_q;
  reg fw_bvalid_q;
  reg fw_b_full_q;
  reg fw_ar_held_q;
  reg [FW_ADDR_W-1:0] fw_ar_addr_q;
  reg fw_ram_wait_q;
  reg fw_rvalid_q;
  reg [REG_DATA_W-1:0] fw_rdata_q;
  reg [DW_SEL_W-1:0] fw_rd_dw_q;

  wire fw_xfer_busy;
  wire [TAG_W-1:0] fw_xfer_tag;
  wire fw_xfer_d2h;
  wire fw_xfer_sgl;
  wire [FW_XFER_LEN_W-1:0] fw_xfer_len;
  wire [FWB_ADDR_W-1:0] fw_xfer_word;
  wire [DPTR_W-1:0] fw_xfer_dptr;
  wire fw_fwb_wr_ready;
  wire fw_fwb_rd_ready;
  wire [DATA_W-1:0] fw_fwb_rd_data;
  wire fw_mb_in_ready;
  wire fw_mb_valid;
  wire [MB_W-1:0] fw_mb_data;
  wire [MB_CNT_W-1:0] fw_mb_count;
  wire [EV_CNT_W-1:0] fw_ev_count;
  wire [EV_W-1:0] fw_ev_head;
  wire fw_ev_ovf;

  // The ready outputs are gated by the synchronized reset, as on BAR0. They
  // depend only on the skid entries, so a write accepted while the head
  // waits lands in the skid and the port never sees the stall terms.
  assign fw_awready = rst_n && !fw_aw_skid_q;
  assign fw_wready  = rst_n && !fw_w_skid_q;
  assign fw_arready = rst_n && !fw_ar_held_q && !fw_ram_wait_q && !fw_rvalid_q;

  // Write decode. A write acts from the registered head entries, so nothing
  // from the write ports reaches the registers behind it in the same cycle.
  // The B channel holds up to two responses, which lets a write act while
  // the previous response is still on the port without looking at BREADY.
  wire fw_wr_ready = fw_aw_held_q && fw_w_held_q && !fw_b_full_q;
  wire [FW_ADDR_W-1:0] fw_wr_addr = fw_aw_addr_q;
  wire [REG_DATA_W-1:0] fw_wr_data = fw_w_data_q;
  wire [3:0] fw_wr_strb = fw_w_strb_q;
  wire [FW_ADDR_W-1:0] fw_wr_reg = {fw_wr_addr[FW_ADDR_W-1:2], 2'b00};
  wire fw_wr_buf = fw_wr_addr[FW_ADDR_W-1:FWB_OFF_W] == FW_BUF_BASE[FW_ADDR_W-1:FWB_OFF_W];
  wire fw_wr_stall = regs_post_valid || ((fw_wr_reg == FW_XFER_START) && fw_xfer_busy);
  wire fw_wr_reg_fire = fw_wr_ready && !fw_wr_buf && !fw_wr_stall;
  wire fw_wr_buf_fire = fw_wr_ready && fw_wr_buf && !regs_post_valid && fw_fwb_wr_ready;
  wire fw_wr_fire = fw_wr_reg_fire || fw_wr_buf_fire;

  // write actions
  wire fw_wr_w1 = fw_wr_reg_fire;
  wire fw_mb_pop = fw_wr_w1 && (fw_wr_reg == FW_MB_POP);
  wire fw_ev_pop = fw_wr_w1 && (fw_wr_reg == FW_EV_POP);
  wire fw_ev_ovf_clr = fw_wr_w1 && (fw_wr_reg == FW_EV_STATUS) && fw_wr_data[FW_EV_OVF_BIT];
  wire fw_xfer_start = fw_wr_w1 && (fw_wr_reg == FW_XFER_START);

  // skid moves
  wire fw_aw_take = fw_awvalid && fw_awready;
  wire fw_w_take = fw_wvalid && fw_wready;
  wire fw_aw_head_load = fw_aw_take && (!fw_aw_held_q || (fw_wr_fire && !fw_aw_skid_q));
  wire fw_aw_skid_load = fw_aw_take && fw_aw_held_q && !fw_wr_fire;
  wire fw_w_head_load = fw_w_take && (!fw_w_held_q || (fw_wr_fire && !fw_w_skid_q));
  wire fw_w_skid_load = fw_w_take && fw_w_held_q && !fw_wr_fire;
  wire fw_b_take = fw_bvalid_q && fw_bready;

  // slave channels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_aw_held_q <= 1'b0;
      fw_aw_skid_q <= 1'b0;
      fw_w_held_q  <= 1'b0;
      fw_w_skid_q  <= 1'b0;
      fw_bvalid_q  <= 1'b0;
      fw_b_full_q  <= 1'b0;
    end else begin
      fw_aw_held_q <= (fw_aw_held_q && !fw_wr_fire) || fw_aw_skid_q || fw_aw_take;
      fw_aw_skid_q <= (fw_aw_skid_q && !fw_wr_fire) || fw_aw_skid_load;
      fw_w_held_q  <= (fw_w_held_q && !fw_wr_fire) || fw_w_skid_q || fw_w_take;
      fw_w_skid_q  <= (fw_w_skid_q && !fw_wr_fire) || fw_w_skid_load;

      // B responses held, 0 to 2
      fw_bvalid_q  <= fw_wr_fire || fw_b_full_q || (fw_bvalid_q && !fw_b_take);
      fw_b_full_q  <= fw_b_full_q ? !fw_b_take : (fw_bvalid_q && !fw_b_take && fw_wr_fire);
    end
  end

  always @(posedge clk) begin
    if (fw_aw_held_q && fw_wr_fire && fw_aw_skid_q) begin
      fw_aw_addr_q <= fw_aw_skid_addr_q;
    end else if (fw_aw_head_load) begin
      fw_aw_addr_q <= fw_awaddr;
    end
    if (fw_aw_skid_load) begin
      fw_aw_skid_addr_q <= fw_awaddr;
    end

    if (fw_w_held_q && fw_wr_fire && fw_w_skid_q) begin
      fw_w_data_q <= fw_w_skid_data_q;
      fw_w_strb_q <= fw_w_skid_strb_q;
    end else if (fw_w_head_load) begin
      fw_w_data_q <= fw_wdata;
      fw_w_strb_q <= fw_wstrb;
    end
    if (fw_w_skid_load) begin
      fw_w_skid_data_q <= fw_wdata;
      fw_w_skid_strb_q <= fw_wstrb;
    end
  end

  // read decode
  wire [ FW_ADDR_W-1:0] fw_rd_reg = {fw_ar_addr_q[FW_ADDR_W-1:2], 2'b00};
  wire [REG_DATA_W-1:0] fw_reg_rdata;

  // control, status and configuration registers
  nd_regs_fw_file #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_file (
      .clk                (clk),
      .rst_n              (rst_n),
      .fw_wr_w1           (fw_wr_w1),
      .fw_wr_reg          (fw_wr_reg),
      .fw_wr_data         (fw_wr_data),
      .fw_rd_reg          (fw_rd_reg),
      .fw_reg_rdata       (fw_reg_rdata),
      .regs_cc            (regs_cc),
      .ctl_csts_rdy       (ctl_csts_rdy),
      .ctl_csts_cfs       (ctl_csts_cfs),
      .ctl_csts_shst      (ctl_csts_shst),
      .ctl_fw_shn_req     (ctl_fw_shn_req),
      .ctl_fw_rst_req     (ctl_fw_rst_req),
      .ctl_qdel_done_valid(ctl_qdel_done_valid),
      .ctl_qdel_done_cq   (ctl_qdel_done_cq),
      .ctl_qdel_done_qid  (ctl_qdel_done_qid),
      .fw_irq             (fw_irq),
      .regs_shn_ack       (regs_shn_ack),
      .regs_qc_valid      (regs_qc_valid),
      .regs_qc_cq         (regs_qc_cq),
      .regs_qc_qid        (regs_qc_qid),
      .regs_qc_base       (regs_qc_base),
      .regs_qc_size       (regs_qc_size),
      .regs_qc_cqid       (regs_qc_cqid),
      .regs_qc_class      (regs_qc_class),
      .regs_qc_vec        (regs_qc_vec),
      .regs_qc_ien        (regs_qc_ien),
      .regs_qdel_valid    (regs_qdel_valid),
      .regs_qdel_ready    (regs_qdel_ready),
      .regs_qdel_cq       (regs_qdel_cq),
      .regs_qdel_qid      (regs_qdel_qid),
      .regs_arb_ab        (regs_arb_ab),
      .regs_arb_hpw       (regs_arb_hpw),
      .regs_arb_mpw       (regs_arb_mpw),
      .regs_arb_lpw       (regs_arb_lpw),
      .regs_ns_active     (regs_ns_active),
      .regs_coal_wr_valid (regs_coal_wr_valid),
      .regs_coal_vec      (regs_coal_vec),
      .regs_coal_thr      (regs_coal_thr),
      .regs_coal_time     (regs_coal_time),
      .regs_coal_cd       (regs_coal_cd),
      .regs_abort_valid   (regs_abort_valid),
      .regs_abort_ready   (regs_abort_ready),
      .regs_abort_by_cid  (regs_abort_by_cid),
      .regs_abort_sqid    (regs_abort_sqid),
      .regs_abort_cid     (regs_abort_cid),
      .regs_post_valid    (regs_post_valid),
      .regs_post_ready    (regs_post_ready),
      .regs_post_tag      (regs_post_tag),
      .regs_post_dw0      (regs_post_dw0),
      .regs_post_dw1      (regs_post_dw1),
      .regs_post_status   (regs_post_status),
      .fw_xfer_tag        (fw_xfer_tag),
      .fw_xfer_d2h        (fw_xfer_d2h),
      .fw_xfer_sgl        (fw_xfer_sgl),
      .fw_xfer_len        (fw_xfer_len),
      .fw_xfer_word       (fw_xfer_word),
      .fw_xfer_dptr       (fw_xfer_dptr),
      .fw_xfer_busy       (fw_xfer_busy),
      .rdma_fin_valid     (rdma_fin_valid),
      .rdma_fin_tag       (rdma_fin_tag),
      .rdma_fin_fw        (rdma_fin_fw),
      .rdma_fin_err       (rdma_fin_err),
      .rdma_fin_sc        (rdma_fin_sc),
      .wdma_fin_valid     (wdma_fin_valid),
      .wdma_fin_tag       (wdma_fin_tag),
      .wdma_fin_fw        (wdma_fin_fw),
      .wdma_fin_err       (wdma_fin_err),
      .wdma_fin_sc        (wdma_fin_sc),
      .fw_mb_valid        (fw_mb_valid),
      .fw_mb_data         (fw_mb_data),
      .func_rej           (func_rej),
      .func_bar_irq       (func_bar_irq),
      .func_rst_irq       (func_rst_irq),
      .fw_mb_count        (fw_mb_count),
      .fw_ev_count        (fw_ev_count),
      .fw_ev_head         (fw_ev_head),
      .fw_ev_ovf          (fw_ev_ovf)
  );

  // mailbox
  nd_fifo_ram #(
      .WIDTH(MB_W),
      .DEPTH(FW_MB_DEPTH)
  ) u_mailbox (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tags_mb_valid),
      .in_ready (fw_mb_in_ready),
      .in_data  ({tags_mb_local_sqid, tags_mb_func, tags_mb_sqid, tags_mb_tag, tags_mb_sqe}),
      .out_valid(fw_mb_valid),
      .out_ready(fw_mb_pop),
      .out_data (fw_mb_data),
      .count    (fw_mb_count)
  );

  // event queue, sources in a fixed order
  nd_regs_evq #(
      .SRC  (EV_SRC),
      .WIDTH(EV_W),
      .DEPTH(FW_EV_DEPTH)
  ) u_evq (
      .clk         (clk),
      .rst_n       (rst_n),
      .evq_in_valid({irq_ev_valid, cq_ev_valid, tags_ev_valid, sqfetch_ev_valid, db_ev_valid}),
      .evq_in_data ({irq_ev_data, cq_ev_data, tags_ev_data, sqfetch_ev_data, db_ev_data}),
      .evq_pop     (fw_ev_pop),
      .evq_ovf_clr (fw_ev_ovf_clr),
      .evq_count   (fw_ev_count),
      .evq_head    (fw_ev_head),
      .evq_ovf     (fw_ev_ovf)
  );

  // transfers and data buffer
  wire fw_rd_buf = fw_ar_addr_q[FW_ADDR_W-1:FWB_OFF_W] == FW_BUF_BASE[FW_ADDR_W-1:FWB_OFF_W];
  wire fw_fwb_rd_valid = fw_ar_held_q && fw_rd_buf;

  nd_regs_xfer #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_xfer (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .xfer_start             (fw_xfer_start),
      .xfer_tag               (fw_xfer_tag),
      .xfer_d2h               (fw_xfer_d2h),
      .xfer_sgl               (fw_xfer_sgl),
      .xfer_len               (fw_xfer_len),
      .xfer_word              (fw_xfer_word),
      .xfer_dptr              (fw_xfer_dptr),
      .xfer_busy              (fw_xfer_busy),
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
      .fwb_wr_valid           (fw_wr_buf_fire),
      .fwb_wr_ready           (fw_fwb_wr_ready),
      .fwb_wr_word            (fw_wr_addr[FWB_OFF_W-1:FWB_OFF_W-FWB_ADDR_W]),
      .fwb_wr_dw              (fw_wr_addr[2+:DW_SEL_W]),
      .fwb_wr_data            (fw_wr_data),
      .fwb_wr_strb            (fw_wr_strb),
      .fwb_rd_valid           (fw_fwb_rd_valid),
      .fwb_rd_ready           (fw_fwb_rd_ready),
      .fwb_rd_word            (fw_ar_addr_q[FWB_OFF_W-1:FWB_OFF_W-FWB_ADDR_W]),
      .fwb_rd_data            (fw_fwb_rd_data)
  );

  // read sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_ar_held_q  <= 1'b0;
      fw_ram_wait_q <= 1'b0;
      fw_rvalid_q   <= 1'b0;
    end else begin
      if (fw_arvalid && fw_arready) begin
        fw_ar_held_q <= 1'b1;
      end else if (fw_ar_held_q && (!fw_rd_buf || fw_fwb_rd_ready)) begin
        fw_ar_held_q <= 1'b0;
      end
      fw_ram_wait_q <= fw_fwb_rd_valid && fw_fwb_rd_ready;
      if (fw_ram_wait_q || (fw_ar_held_q && !fw_rd_buf)) begin
        fw_rvalid_q <= 1'b1;
      end else if (fw_rready) begin
        fw_rvalid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (fw_arvalid && fw_arready) begin
      fw_ar_addr_q <= fw_araddr;
    end
    if (fw_fwb_rd_valid && fw_fwb_rd_ready) begin
      fw_rd_dw_q <= fw_ar_addr_q[2+:DW_SEL_W];
    end
    if (fw_ram_wait_q) begin
      fw_rdata_q <= fw_fwb_rd_data[fw_rd_dw_q*REG_DATA_W+:REG_DATA_W];
    end else if (fw_ar_held_q && !fw_rd_buf) begin
      fw_rdata_q <= fw_reg_rdata | fw_func_rdata;
    end
  end

  assign fw_bvalid = fw_bvalid_q;
  assign fw_bresp = AXI_RESP_OKAY;
  assign fw_rvalid = fw_rvalid_q;
  assign fw_rdata = fw_rdata_q;
  assign fw_rresp = AXI_RESP_OKAY;
  assign tags_mb_ready = rst_n && fw_mb_in_ready;
  assign fw_func_wr_valid = fw_wr_w1;
  assign fw_func_wr_reg = fw_wr_reg;
  assign fw_func_wr_data = fw_wr_data;
  assign fw_func_rd_reg = fw_rd_reg;

endmodule
