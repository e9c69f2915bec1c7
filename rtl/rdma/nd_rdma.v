// Host-to-device mover. Jobs are walked in order, and every segment is cut
// into reads that stay inside one 512-byte host block, each with a reorder
// slot of its own that also serves as its ARID. Slots are taken and released
// in issue order, so the slot ring keeps the job order, and the reorder ring
// hands each slot's beats to nd_rdma_pack as soon as all of them have returned.
// The reads of a Write start as soon as its job is taken, but its H2D packet
// waits for the back end to take the Write command.

module nd_rdma (
    clk,
    rst_n,
    ctl_clear,
    tags_rjob_valid,
    tags_rjob_ready,
    tags_rjob_tag,
    tags_rjob_len,
    tags_rjob_func,
    regs_rjob_valid,
    regs_rjob_ready,
    regs_rjob_tag,
    regs_rjob_len,
    regs_rjob_off,
    regs_rjob_func,
    tags_abort_vec,
    ctl_func_stop,
    rdma_seg_req_valid,
    rdma_seg_req_ready,
    rdma_seg_req_tag,
    rdma_seg_req_max,
    rdma_seg_rsp_valid,
    rdma_seg_rsp_ready,
    rdma_seg_rsp_addr,
    rdma_seg_rsp_len,
    rdma_seg_rsp_last,
    rdma_seg_rsp_bucket,
    rdma_seg_rsp_err,
    rdma_seg_rsp_sc,
    rdma_arvalid,
    rdma_arready,
    rdma_arid,
    rdma_araddr,
    rdma_arlen,
    rdma_aruser,
    rdma_rvalid,
    rd_rid,
    rd_rdata,
    rd_rresp,
    rd_rlast,
    be_cmd_valid,
    be_cmd_ready,
    be_cmd_write,
    h2d_tvalid,
    h2d_tready,
    h2d_tdata,
    h2d_tkeep,
    h2d_tlast,
    h2d_tid,
    h2d_tuser,
    rdma_fwb_wr_valid,
    rdma_fwb_wr_addr,
    rdma_fwb_wr_data,
    rdma_fwb_wr_strb,
    rdma_fin_valid,
    rdma_fin_tag,
    rdma_fin_fw,
    rdma_fin_err,
    rdma_fin_sc,
    rdma_idle
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  localparam SLOT_BEATS_W = 4;
  localparam SLOT_W = (RD_W > 0) ? RD_W : 1;
  localparam FW_JOBS = 4;
  localparam SEG_DEPTH = 4;
  // Job numbers must tell apart every job from the request stage to the
  // oldest slot, one per slot and segment entry at worst, with a bit spare.
  localparam SEQ_W = $clog2(NUM_RD + SEG_DEPTH + 2) + 1;
  localparam PF_DEPTH = 4;
  localparam PF_CNT_W = $clog2(PF_DEPTH + 1);
  localparam META_W = 5 + 6 + 1 + 1 + 1 + 1 + 1 + SC_W + TAG_W + 1 + FWB_ADDR_W;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire tags_rjob_valid;
  output wire tags_rjob_ready;
  input wire [TAG_W-1:0] tags_rjob_tag;
  input wire [LEN_W-1:0] tags_rjob_len;
  input wire [FUNC_W-1:0] tags_rjob_func;
  input wire regs_rjob_valid;
  output wire regs_rjob_ready;
  input wire [TAG_W-1:0] regs_rjob_tag;
  input wire [LEN_W-1:0] regs_rjob_len;
  input wire [FWB_OFF_W-1:0] regs_rjob_off;
  input wire [FUNC_W-1:0] regs_rjob_func;
  input wire [NUM_TAGS-1:0] tags_abort_vec;
  input wire [NUM_FUNC-1:0] ctl_func_stop;
  output wire rdma_seg_req_valid;
  input wire rdma_seg_req_ready;
  output wire [TAG_W-1:0] rdma_seg_req_tag;
  output wire [SEG_W-1:0] rdma_seg_req_max;
  input wire rdma_seg_rsp_valid;
  output wire rdma_seg_rsp_ready;
  input wire [ADDR_W-1:0] rdma_seg_rsp_addr;
  input wire [SEG_W-1:0] rdma_seg_rsp_len;
  input wire rdma_seg_rsp_last;
  input wire rdma_seg_rsp_bucket;
  input wire rdma_seg_rsp_err;
  input wire [SC_W-1:0] rdma_seg_rsp_sc;
  output wire rdma_arvalid;
  input wire rdma_arready;
  output wire [AXI_ID_W-1:0] rdma_arid;
  output wire [ADDR_W-1:0] rdma_araddr;
  output wire [AXI_LEN_W-1:0] rdma_arlen;
  output wire [AXI_USER_W-1:0] rdma_aruser;
  input wire rdma_rvalid;
  input wire [AXI_ID_W-1:0] rd_rid;
  input wire [DATA_W-1:0] rd_rdata;
  input wire [1:0] rd_rresp;
  input wire rd_rlast;
  input wire be_cmd_valid;
  input wire be_cmd_ready;
  input wire be_cmd_write;
  output wire h2d_tvalid;
  input wire h2d_tready;
  output wire [DATA_W-1:0] h2d_tdata;
  output wire [STRB_W-1:0] h2d_tkeep;
  output wire h2d_tlast;
  output wire [BE_TAG_W-1:0] h2d_tid;
  output wire h2d_tuser;
  output wire rdma_fwb_wr_valid;
  output wire [FWB_ADDR_W-1:0] rdma_fwb_wr_addr;
  output wire [DATA_W-1:0] rdma_fwb_wr_data;
  output wire [STRB_W-1:0] rdma_fwb_wr_strb;
  output wire rdma_fin_valid;
  output wire [TAG_W-1:0] rdma_fin_tag;
  output wire rdma_fin_fw;
  output wire rdma_fin_err;
  output wire [SC_W-1:0] rdma_fin_sc;
  output wire rdma_idle;

  // job queue and segment requests
  wire seg_valid;
  wire seg_pop;
  wire [ADDR_W-1:0] seg_addr;
  wire [SEG_W-1:0] seg_len;
  wire seg_bucket;
  wire seg_err;
  wire [SC_W-1:0] seg_sc;
  wire seg_final;
  wire [TAG_W-1:0] seg_tag;
  wire seg_fw;
  wire [FWB_ADDR_W-1:0] seg_off;
  wire [SEQ_W-1:0] seg_seq;
  wire [FUNC_W-1:0] seg_func;
  wire rq_valid;
  wire [SEQ_W-1:0] rq_seq;
  wire ar_stop;
  wire [SEQ_W-1:0] ar_stop_seq;
  wire req_idle;

  nd_rdma_req #(
      .NUM_TAGS (NUM_TAGS),
      .NUM_VF   (NUM_VF),
      .FW_JOBS  (FW_JOBS),
      .SEG_DEPTH(SEG_DEPTH),
      .SEQ_W    (SEQ_W)
  ) u_req (
      .clk                (clk),
      .rst_n              (rst_n),
      .tags_rjob_valid    (tags_rjob_valid),
      .tags_rjob_ready    (tags_rjob_ready),
      .tags_rjob_tag      (tags_rjob_tag),
      .tags_rjob_len      (tags_rjob_len),
      .tags_rjob_func     (tags_rjob_func),
      .regs_rjob_valid    (regs_rjob_valid),
      .regs_rjob_ready    (regs_rjob_ready),
      .regs_rjob_tag      (regs_rjob_tag),
      .regs_rjob_len      (regs_rjob_len),
      .regs_rjob_off      (regs_rjob_off),
      .regs_rjob_func     (regs_rjob_func),
      .tags_abort_vec     (tags_abort_vec),
      .ctl_func_stop      (ctl_func_stop),
      .rdma_seg_req_valid (rdma_seg_req_valid),
      .rdma_seg_req_ready (rdma_seg_req_ready),
      .rdma_seg_req_tag   (rdma_seg_req_tag),
      .rdma_seg_req_max   (rdma_seg_req_max),
      .rdma_seg_rsp_valid (rdma_seg_rsp_valid),
      .rdma_seg_rsp_ready (rdma_seg_rsp_ready),
      .rdma_seg_rsp_addr  (rdma_seg_rsp_addr),
      .rdma_seg_rsp_len   (rdma_seg_rsp_len),
      .rdma_seg_rsp_last  (rdma_seg_rsp_last),
      .rdma_seg_rsp_bucket(rdma_seg_rsp_bucket),
      .rdma_seg_rsp_err   (rdma_seg_rsp_err),
      .rdma_seg_rsp_sc    (rdma_seg_rsp_sc),
      .ar_stop            (ar_stop),
      .ar_stop_seq        (ar_stop_seq),
      .seg_valid          (seg_valid),
      .seg_pop            (seg_pop),
      .seg_addr           (seg_addr),
      .seg_len            (seg_len),
      .seg_bucket         (seg_bucket),
      .seg_err            (seg_err),
      .seg_sc             (seg_sc),
      .seg_final          (seg_final),
      .seg_tag            (seg_tag),
      .seg_fw             (seg_fw),
      .seg_off            (seg_off),
      .seg_seq            (seg_seq),
      .seg_func           (seg_func),
      .rq_valid           (rq_valid),
      .rq_seq             (rq_seq),
      .req_idle           (req_idle)
  );

  // read issue
  wire slot_free;
  wire [SLOT_W-1:0] alloc_ptr;
  wire slot_alloc;
  wire fire_read;
  wire fire_stop;
  wire [4:0] alloc_lo;
  wire [4:0] alloc_end_lane;
  wire [SLOT_BEATS_W-1:0] alloc_beats_m1;
  wire alloc_last;
  wire alloc_err;
  wire [SC_W-1:0] alloc_sc;
  wire [TAG_W-1:0] alloc_tag;
  wire alloc_fw;
  wire [FWB_ADDR_W-1:0] alloc_off;
  wire [SEQ_W-1:0] alloc_seq;
  wire r_err_evt;
  wire [SEQ_W-1:0] r_err_seq;
  wire issue_idle;

  nd_rdma_issue #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF),
      .SEQ_W   (SEQ_W)
  ) u_issue (
      .clk           (clk),
      .rst_n         (rst_n),
      .tags_abort_vec(tags_abort_vec),
      .ctl_func_stop (ctl_func_stop),
      .seg_valid     (seg_valid),
      .seg_pop       (seg_pop),
      .seg_addr      (seg_addr),
      .seg_len       (seg_len),
      .seg_bucket    (seg_bucket),
      .seg_err       (seg_err),
      .seg_sc        (seg_sc),
      .seg_final     (seg_final),
      .seg_tag       (seg_tag),
      .seg_fw        (seg_fw),
      .seg_off       (seg_off),
      .seg_seq       (seg_seq),
      .seg_func      (seg_func),
      .slot_free     (slot_free),
      .alloc_ptr     (alloc_ptr),
      .slot_alloc    (slot_alloc),
      .fire_read     (fire_read),
      .fire_stop     (fire_stop),
      .alloc_lo      (alloc_lo),
      .alloc_end_lane(alloc_end_lane),
      .alloc_beats_m1(alloc_beats_m1),
      .alloc_last    (alloc_last),
      .alloc_err     (alloc_err),
      .alloc_sc      (alloc_sc),
      .alloc_tag     (alloc_tag),
      .alloc_fw      (alloc_fw),
      .alloc_off     (alloc_off),
      .alloc_seq     (alloc_seq),
      .r_err_evt     (r_err_evt),
      .r_err_seq     (r_err_seq),
      .ar_stop       (ar_stop),
      .ar_stop_seq   (ar_stop_seq),
      .rdma_arvalid  (rdma_arvalid),
      .rdma_arready  (rdma_arready),
      .rdma_arid     (rdma_arid),
      .rdma_araddr   (rdma_araddr),
      .rdma_arlen    (rdma_arlen),
      .rdma_aruser   (rdma_aruser),
      .issue_idle    (issue_idle)
  );

  // reorder ring and drain
  wire [PF_CNT_W-1:0] pf_count;
  wire beat_valid;
  wire [DATA_W-1:0] beat_data;
  wire [META_W-1:0] beat_meta;
  wire reorder_idle;

  nd_rdma_reorder #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .PF_DEPTH(PF_DEPTH),
      .SEQ_W   (SEQ_W)
  ) u_reorder (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot_alloc    (slot_alloc),
      .fire_read     (fire_read),
      .fire_stop     (fire_stop),
      .alloc_lo      (alloc_lo),
      .alloc_end_lane(alloc_end_lane),
      .alloc_beats_m1(alloc_beats_m1),
      .alloc_last    (alloc_last),
      .alloc_err     (alloc_err),
      .alloc_sc      (alloc_sc),
      .alloc_tag     (alloc_tag),
      .alloc_fw      (alloc_fw),
      .alloc_off     (alloc_off),
      .alloc_seq     (alloc_seq),
      .slot_free     (slot_free),
      .alloc_ptr     (alloc_ptr),
      .rdma_rvalid   (rdma_rvalid),
      .rd_rid        (rd_rid),
      .rd_rdata      (rd_rdata),
      .rd_rresp      (rd_rresp),
      .rd_rlast      (rd_rlast),
      .r_err_evt     (r_err_evt),
      .r_err_seq     (r_err_seq),
      .rq_valid      (rq_valid),
      .rq_seq        (rq_seq),
      .pf_count      (pf_count),
      .beat_valid    (beat_valid),
      .beat_data     (beat_data),
      .beat_meta     (beat_meta),
      .reorder_idle  (reorder_idle)
  );

  // realigner
  wire pack_idle;

  nd_rdma_pack #(
      .NUM_TAGS(NUM_TAGS),
      .PF_DEPTH(PF_DEPTH)
  ) u_pack (
      .clk              (clk),
      .rst_n            (rst_n),
      .beat_valid       (beat_valid),
      .beat_data        (beat_data),
      .beat_meta        (beat_meta),
      .pf_count         (pf_count),
      .write_cmd_taken  (be_cmd_valid && be_cmd_ready && be_cmd_write),
      .h2d_tvalid       (h2d_tvalid),
      .h2d_tready       (h2d_tready),
      .h2d_tdata        (h2d_tdata),
      .h2d_tkeep        (h2d_tkeep),
      .h2d_tlast        (h2d_tlast),
      .h2d_tid          (h2d_tid),
      .h2d_tuser        (h2d_tuser),
      .rdma_fwb_wr_valid(rdma_fwb_wr_valid),
      .rdma_fwb_wr_addr (rdma_fwb_wr_addr),
      .rdma_fwb_wr_data (rdma_fwb_wr_data),
      .rdma_fwb_wr_strb (rdma_fwb_wr_strb),
      .rdma_fin_valid   (rdma_fin_valid),
      .rdma_fin_tag     (rdma_fin_tag),
      .rdma_fin_fw      (rdma_fin_fw),
      .rdma_fin_err     (rdma_fin_err),
      .rdma_fin_sc      (rdma_fin_sc),
      .pack_idle        (pack_idle)
  );

  assign rdma_idle = req_idle && issue_idle && reorder_idle && pack_idle;

endmodule
