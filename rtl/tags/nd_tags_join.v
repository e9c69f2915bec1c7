// Command table and completion join. Flop vectors hold what each tag still
// waits for, so the join needs no table read: the cycle the last awaited
// event arrives, the table read starts with that tag and its output register
// is the completion record. The events are registered in nd_tags_event (J0),
// the vectors and the pending pick sit in nd_tags_finish (J1), and the table
// read and the record register in nd_tags_record.

module nd_tags_join (
    clk,
    rst_n,
    ctl_clear,
    ctl_abort_all,
    new_valid,
    new_grant,
    new_tag,
    new_sqid,
    new_func,
    new_local_sqid,
    new_cqid,
    new_cid,
    new_mb,
    new_be,
    new_mover,
    new_mark,
    new_mark_del,
    be_done_valid,
    be_done_ready,
    be_done_tag,
    be_done_status,
    regs_post_valid,
    regs_post_ready,
    regs_post_tag,
    regs_post_dw0,
    regs_post_dw1,
    regs_post_status,
    regs_xfer_start_valid,
    regs_xfer_start_tag,
    regs_xfer_start_d2h,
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
    rd_list_next_valid,
    rd_list_next_tag,
    mark_valid,
    mark_tag,
    mark_del,
    free_valid,
    free_tag,
    tags_rec_valid,
    tags_rec_ready,
    tags_rec_replay,
    tags_rec_due,
    tags_rec_late,
    tags_rec_tag,
    tags_rec_sqid,
    tags_rec_local_sqid,
    tags_rec_cqid,
    tags_rec_cid,
    tags_rec_status,
    tags_rec_dw0,
    tags_rec_dw1,
    cq_rpl_valid,
    cq_rpl_ready,
    cq_rpl_tag,
    tags_abort_vec,
    active_vec,
    live_any,
    hw_busy,
    tags_ev_valid,
    tags_ev_data
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire ctl_abort_all;
  input wire new_valid;
  output wire new_grant;
  input wire [TAG_W-1:0] new_tag;
  input wire [QID_W-1:0] new_sqid;
  input wire [FUNC_W-1:0] new_func;
  input wire [QID_W-1:0] new_local_sqid;
  input wire [QID_W-1:0] new_cqid;
  input wire [SQE_CID_W-1:0] new_cid;
  input wire new_mb;
  input wire new_be;
  input wire new_mover;
  input wire new_mark;
  input wire new_mark_del;
  input wire be_done_valid;
  output wire be_done_ready;
  input wire [TAG_W-1:0] be_done_tag;
  input wire [STATUS_W-1:0] be_done_status;
  input wire regs_post_valid;
  output wire regs_post_ready;
  input wire [TAG_W-1:0] regs_post_tag;
  input wire [31:0] regs_post_dw0;
  input wire [31:0] regs_post_dw1;
  input wire [STATUS_W-1:0] regs_post_status;
  input wire regs_xfer_start_valid;
  input wire [TAG_W-1:0] regs_xfer_start_tag;
  input wire regs_xfer_start_d2h;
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
  input wire rd_list_next_valid;
  input wire [TAG_W-1:0] rd_list_next_tag;
  input wire mark_valid;
  input wire [TAG_W-1:0] mark_tag;
  input wire mark_del;
  input wire free_valid;
  input wire [TAG_W-1:0] free_tag;
  output wire tags_rec_valid;
  input wire tags_rec_ready;
  output wire tags_rec_replay;
  output wire tags_rec_due;
  output wire tags_rec_late;
  output wire [TAG_W-1:0] tags_rec_tag;
  output wire [QID_W-1:0] tags_rec_sqid;
  output wire [QID_W-1:0] tags_rec_local_sqid;
  output wire [QID_W-1:0] tags_rec_cqid;
  output wire [SQE_CID_W-1:0] tags_rec_cid;
  output wire [STATUS_W-1:0] tags_rec_status;
  output wire [31:0] tags_rec_dw0;
  output wire [31:0] tags_rec_dw1;
  input wire cq_rpl_valid;
  output wire cq_rpl_ready;
  input wire [TAG_W-1:0] cq_rpl_tag;
  output wire [NUM_TAGS-1:0] tags_abort_vec;
  output wire [NUM_TAGS-1:0] active_vec;
  output wire live_any;
  output wire hw_busy;
  output wire tags_ev_valid;
  output wire [EV_W-1:0] tags_ev_data;

  // record flags, as in nd_tags_finish
  localparam CODE_W = 3;

  // J0 events
  wire tags_ev_abort_all;
  wire tags_ev_be_valid;
  wire [TAG_W-1:0] tags_ev_be_tag;
  wire [NUM_TAGS-1:0] tags_ev_be_hot;
  wire tags_ev_post_valid;
  wire [TAG_W-1:0] tags_ev_post_tag;
  wire [NUM_TAGS-1:0] tags_ev_post_hot;
  wire tags_ev_xfer_valid;
  wire [TAG_W-1:0] tags_ev_xfer_tag;
  wire tags_ev_xfer_d2h;
  wire tags_ev_rdma_valid;
  wire [TAG_W-1:0] tags_ev_rdma_tag;
  wire tags_ev_rdma_fw;
  wire tags_ev_rdma_err;
  wire [SC_W-1:0] tags_ev_rdma_sc;
  wire [NUM_TAGS-1:0] tags_ev_rdma_hot;
  wire tags_ev_wdma_valid;
  wire [TAG_W-1:0] tags_ev_wdma_tag;
  wire tags_ev_wdma_fw;
  wire tags_ev_wdma_err;
  wire [SC_W-1:0] tags_ev_wdma_sc;
  wire [NUM_TAGS-1:0] tags_ev_wdma_hot;
  wire tags_ev_list_valid;
  wire [TAG_W-1:0] tags_ev_list_tag;

  // J1 finish and read candidates
  wire tags_new_write;
  wire tags_rdma_err_write;
  wire tags_wdma_err_write;
  wire tags_fast_found;
  wire [TAG_W-1:0] tags_fast_tag;
  wire tags_fast_data;
  wire tags_fast_late;
  wire tags_pick_late;
  wire tags_pick_found;
  wire [TAG_W-1:0] tags_pick_tag;
  wire [CODE_W-1:0] tags_code_pick;
  wire [CODE_W-1:0] tags_code_fast;
  wire tags_pick_take;
  wire tags_fast_take;
  wire tags_requeue_valid;
  wire [TAG_W-1:0] tags_requeue_tag;

  nd_tags_event #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_event (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_clear            (ctl_clear),
      .ctl_abort_all        (ctl_abort_all),
      .new_grant            (new_grant),
      .be_done_valid        (be_done_valid),
      .be_done_ready        (be_done_ready),
      .be_done_tag          (be_done_tag),
      .regs_post_valid      (regs_post_valid),
      .regs_post_ready      (regs_post_ready),
      .regs_post_tag        (regs_post_tag),
      .regs_xfer_start_valid(regs_xfer_start_valid),
      .regs_xfer_start_tag  (regs_xfer_start_tag),
      .regs_xfer_start_d2h  (regs_xfer_start_d2h),
      .rdma_fin_valid       (rdma_fin_valid),
      .rdma_fin_tag         (rdma_fin_tag),
      .rdma_fin_fw          (rdma_fin_fw),
      .rdma_fin_err         (rdma_fin_err),
      .rdma_fin_sc          (rdma_fin_sc),
      .wdma_fin_valid       (wdma_fin_valid),
      .wdma_fin_tag         (wdma_fin_tag),
      .wdma_fin_fw          (wdma_fin_fw),
      .wdma_fin_err         (wdma_fin_err),
      .wdma_fin_sc          (wdma_fin_sc),
      .rd_list_next_valid   (rd_list_next_valid),
      .rd_list_next_tag     (rd_list_next_tag),
      .ev_abort_all         (tags_ev_abort_all),
      .ev_be_valid          (tags_ev_be_valid),
      .ev_be_tag            (tags_ev_be_tag),
      .ev_be_hot            (tags_ev_be_hot),
      .ev_post_valid        (tags_ev_post_valid),
      .ev_post_tag          (tags_ev_post_tag),
      .ev_post_hot          (tags_ev_post_hot),
      .ev_xfer_valid        (tags_ev_xfer_valid),
      .ev_xfer_tag          (tags_ev_xfer_tag),
      .ev_xfer_d2h          (tags_ev_xfer_d2h),
      .ev_rdma_valid        (tags_ev_rdma_valid),
      .ev_rdma_tag          (tags_ev_rdma_tag),
      .ev_rdma_fw           (tags_ev_rdma_fw),
      .ev_rdma_err          (tags_ev_rdma_err),
      .ev_rdma_sc           (tags_ev_rdma_sc),
      .ev_rdma_hot          (tags_ev_rdma_hot),
      .ev_wdma_valid        (tags_ev_wdma_valid),
      .ev_wdma_tag          (tags_ev_wdma_tag),
      .ev_wdma_fw           (tags_ev_wdma_fw),
      .ev_wdma_err          (tags_ev_wdma_err),
      .ev_wdma_sc           (tags_ev_wdma_sc),
      .ev_wdma_hot          (tags_ev_wdma_hot),
      .ev_list_valid        (tags_ev_list_valid),
      .ev_list_tag          (tags_ev_list_tag)
  );

  nd_tags_finish #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_finish (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_clear     (ctl_clear),
      .new_valid     (new_valid),
      .new_tag       (new_tag),
      .new_mb        (new_mb),
      .new_be        (new_be),
      .new_mover     (new_mover),
      .new_mark      (new_mark),
      .new_mark_del  (new_mark_del),
      .ev_abort_all  (tags_ev_abort_all),
      .ev_be_valid   (tags_ev_be_valid),
      .ev_be_tag     (tags_ev_be_tag),
      .ev_be_hot     (tags_ev_be_hot),
      .ev_post_valid (tags_ev_post_valid),
      .ev_post_tag   (tags_ev_post_tag),
      .ev_post_hot   (tags_ev_post_hot),
      .ev_xfer_valid (tags_ev_xfer_valid),
      .ev_xfer_tag   (tags_ev_xfer_tag),
      .ev_xfer_d2h   (tags_ev_xfer_d2h),
      .ev_rdma_valid (tags_ev_rdma_valid),
      .ev_rdma_tag   (tags_ev_rdma_tag),
      .ev_rdma_fw    (tags_ev_rdma_fw),
      .ev_rdma_err   (tags_ev_rdma_err),
      .ev_rdma_hot   (tags_ev_rdma_hot),
      .ev_wdma_valid (tags_ev_wdma_valid),
      .ev_wdma_tag   (tags_ev_wdma_tag),
      .ev_wdma_fw    (tags_ev_wdma_fw),
      .ev_wdma_err   (tags_ev_wdma_err),
      .ev_wdma_hot   (tags_ev_wdma_hot),
      .ev_list_valid (tags_ev_list_valid),
      .ev_list_tag   (tags_ev_list_tag),
      .mark_valid    (mark_valid),
      .mark_tag      (mark_tag),
      .mark_del      (mark_del),
      .free_valid    (free_valid),
      .free_tag      (free_tag),
      .pick_take     (tags_pick_take),
      .fast_take     (tags_fast_take),
      .requeue_valid (tags_requeue_valid),
      .requeue_tag   (tags_requeue_tag),
      .new_write     (tags_new_write),
      .rdma_err_write(tags_rdma_err_write),
      .wdma_err_write(tags_wdma_err_write),
      .fast_found    (tags_fast_found),
      .fast_tag      (tags_fast_tag),
      .fast_data     (tags_fast_data),
      .fast_late     (tags_fast_late),
      .pick_found    (tags_pick_found),
      .pick_tag      (tags_pick_tag),
      .pick_late     (tags_pick_late),
      .code_pick     (tags_code_pick),
      .code_fast     (tags_code_fast),
      .tags_abort_vec(tags_abort_vec),
      .active_vec    (active_vec),
      .live_any      (live_any),
      .hw_busy       (hw_busy)
  );

  nd_tags_record #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_record (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_clear          (ctl_clear),
      .new_write          (tags_new_write),
      .new_tag            (new_tag),
      .new_sqid           (new_sqid),
      .new_func           (new_func),
      .new_local_sqid     (new_local_sqid),
      .new_cqid           (new_cqid),
      .new_cid            (new_cid),
      .be_done_valid      (be_done_valid),
      .be_done_ready      (be_done_ready),
      .be_done_tag        (be_done_tag),
      .be_done_status     (be_done_status),
      .regs_post_valid    (regs_post_valid),
      .regs_post_ready    (regs_post_ready),
      .regs_post_tag      (regs_post_tag),
      .regs_post_dw0      (regs_post_dw0),
      .regs_post_dw1      (regs_post_dw1),
      .regs_post_status   (regs_post_status),
      .ev_rdma_tag        (tags_ev_rdma_tag),
      .ev_rdma_sc         (tags_ev_rdma_sc),
      .ev_wdma_tag        (tags_ev_wdma_tag),
      .ev_wdma_sc         (tags_ev_wdma_sc),
      .rdma_err_write     (tags_rdma_err_write),
      .wdma_err_write     (tags_wdma_err_write),
      .fast_found         (tags_fast_found),
      .fast_tag           (tags_fast_tag),
      .fast_data          (tags_fast_data),
      .fast_late          (tags_fast_late),
      .pick_found         (tags_pick_found),
      .pick_tag           (tags_pick_tag),
      .pick_late          (tags_pick_late),
      .code_pick          (tags_code_pick),
      .code_fast          (tags_code_fast),
      .pick_take          (tags_pick_take),
      .fast_take          (tags_fast_take),
      .requeue_valid      (tags_requeue_valid),
      .requeue_tag        (tags_requeue_tag),
      .tags_rec_valid     (tags_rec_valid),
      .tags_rec_ready     (tags_rec_ready),
      .tags_rec_replay    (tags_rec_replay),
      .tags_rec_due       (tags_rec_due),
      .tags_rec_late      (tags_rec_late),
      .tags_rec_tag       (tags_rec_tag),
      .tags_rec_sqid      (tags_rec_sqid),
      .tags_rec_local_sqid(tags_rec_local_sqid),
      .tags_rec_cqid      (tags_rec_cqid),
      .tags_rec_cid       (tags_rec_cid),
      .tags_rec_status    (tags_rec_status),
      .tags_rec_dw0       (tags_rec_dw0),
      .tags_rec_dw1       (tags_rec_dw1),
      .cq_rpl_valid       (cq_rpl_valid),
      .cq_rpl_ready       (cq_rpl_ready),
      .cq_rpl_tag         (cq_rpl_tag),
      .tags_ev_valid      (tags_ev_valid),
      .tags_ev_data       (tags_ev_data)
  );

endmodule
