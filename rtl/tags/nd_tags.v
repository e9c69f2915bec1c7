// Command table unit. It allocates a tag for every SQE, decodes it and sends
// it to the back end or the firmware mailbox, joins the events each command
// waits for and hands the finished command to nd_cq. Per-queue counts, abort
// marks and tag release sit here too.

module nd_tags (
    clk,
    rst_n,
    ctl_clear,
    ctl_func_stop,
    ctl_abort_all,
    ctl_sq_abort_valid,
    ctl_sq_abort_qid,
    ctl_sq_abort_clear,
    regs_ns_active,
    regs_func_ns_attach,
    regs_func_tag_quota,
    regs_func_barrier_valid,
    regs_func_barrier_func,
    tags_func_barrier,
    tags_func_room_io,
    tags_func_room_admin,
    tags_pf_room_urgent,
    tags_func_ample_io,
    tags_func_ample_admin,
    tags_pf_ample_urgent,
    tags_func_count,
    tags_func_epoch,
    sqfetch_sqe_valid,
    sqfetch_sqe_ready,
    sqfetch_sqe_qid,
    sqfetch_sqe_cqid,
    sqfetch_sqe_cls,
    sqfetch_sqe_data,
    sqfetch_sqe_func,
    sqfetch_sqe_local_qid,
    sqfetch_sqe_epoch,
    sqfetch_cnt_inc_valid,
    sqfetch_cnt_inc_qid,
    sqfetch_cnt_inc_cnt,
    sqfetch_cnt_inc_func,
    sqfetch_cnt_dec_valid,
    sqfetch_cnt_dec_qid,
    sqfetch_cnt_dec_cnt,
    sqfetch_cnt_dec_func,
    sqfetch_cnt_dec_epoch,
    be_cmd_valid,
    be_cmd_ready,
    be_cmd_tag,
    be_cmd_read,
    be_cmd_write,
    be_cmd_flush,
    be_cmd_nsid,
    be_cmd_slba,
    be_cmd_nlb,
    be_cmd_fua,
    be_cmd_bytes,
    be_cmd_func,
    be_done_valid,
    be_done_ready,
    be_done_tag,
    be_done_status,
    tags_pwl_valid,
    tags_pwl_ready,
    tags_pwl_tag,
    tags_pwl_dptr,
    tags_pwl_sgl,
    tags_pwl_len,
    tags_pwl_hold,
    tags_pwl_func,
    ptrwalk_first_valid,
    ptrwalk_first_tag,
    tags_rjob_valid,
    tags_rjob_ready,
    tags_rjob_tag,
    tags_rjob_len,
    tags_rjob_func,
    tags_abort_vec,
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
    regs_abort_valid,
    regs_abort_ready,
    regs_abort_by_cid,
    regs_abort_sqid,
    regs_abort_cid,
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
    cq_free_valid,
    cq_free_tag,
    tags_free_valid,
    tags_free_cls,
    tags_idle,
    tags_hw_idle,
    tags_qidle,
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
  input wire [NUM_FUNC-1:0] ctl_func_stop;
  input wire ctl_abort_all;
  input wire ctl_sq_abort_valid;
  input wire [QID_W-1:0] ctl_sq_abort_qid;
  input wire ctl_sq_abort_clear;
  input wire [NS_MAX-1:0] regs_ns_active;
  input wire [NUM_FUNC*NS_ATTACH_W-1:0] regs_func_ns_attach;
  input wire [NUM_FUNC*TAG_QUOTA_W-1:0] regs_func_tag_quota;
  input wire regs_func_barrier_valid;
  input wire [FUNC_W-1:0] regs_func_barrier_func;
  output wire [NUM_FUNC-1:0] tags_func_barrier;
  output wire [NUM_FUNC-1:0] tags_func_room_io;
  output wire [NUM_FUNC-1:0] tags_func_room_admin;
  output wire tags_pf_room_urgent;
  output wire [NUM_FUNC-1:0] tags_func_ample_io;
  output wire [NUM_FUNC-1:0] tags_func_ample_admin;
  output wire tags_pf_ample_urgent;
  output wire [NUM_FUNC*TAGCNT_W-1:0] tags_func_count;
  output wire [NUM_FUNC-1:0] tags_func_epoch;
  input wire sqfetch_sqe_valid;
  output wire sqfetch_sqe_ready;
  input wire [QID_W-1:0] sqfetch_sqe_qid;
  input wire [QID_W-1:0] sqfetch_sqe_cqid;
  input wire [CREDIT_CLS_W-1:0] sqfetch_sqe_cls;
  input wire [SQE_W-1:0] sqfetch_sqe_data;
  input wire [FUNC_W-1:0] sqfetch_sqe_func;
  input wire [QID_W-1:0] sqfetch_sqe_local_qid;
  input wire sqfetch_sqe_epoch;
  input wire sqfetch_cnt_inc_valid;
  input wire [QID_W-1:0] sqfetch_cnt_inc_qid;
  input wire [BURST_W-1:0] sqfetch_cnt_inc_cnt;
  input wire [FUNC_W-1:0] sqfetch_cnt_inc_func;
  input wire sqfetch_cnt_dec_valid;
  input wire [QID_W-1:0] sqfetch_cnt_dec_qid;
  input wire [BURST_W-1:0] sqfetch_cnt_dec_cnt;
  input wire [FUNC_W-1:0] sqfetch_cnt_dec_func;
  input wire sqfetch_cnt_dec_epoch;
  output wire be_cmd_valid;
  input wire be_cmd_ready;
  output wire [BE_TAG_W-1:0] be_cmd_tag;
  output wire be_cmd_read;
  output wire be_cmd_write;
  output wire be_cmd_flush;
  output wire [NSID_W-1:0] be_cmd_nsid;
  output wire [LBA_W-1:0] be_cmd_slba;
  output wire [NLB_W-1:0] be_cmd_nlb;
  output wire be_cmd_fua;
  output wire [LEN_W-1:0] be_cmd_bytes;
  output wire [FUNC_W-1:0] be_cmd_func;
  input wire be_done_valid;
  output wire be_done_ready;
  input wire [BE_TAG_W-1:0] be_done_tag;
  input wire [STATUS_W-1:0] be_done_status;
  output wire tags_pwl_valid;
  input wire tags_pwl_ready;
  output wire [TAG_W-1:0] tags_pwl_tag;
  output wire [DPTR_W-1:0] tags_pwl_dptr;
  output wire tags_pwl_sgl;
  output wire [LEN_W-1:0] tags_pwl_len;
  output wire tags_pwl_hold;
  output wire [FUNC_W-1:0] tags_pwl_func;
  input wire ptrwalk_first_valid;
  input wire [TAG_W-1:0] ptrwalk_first_tag;
  output wire tags_rjob_valid;
  input wire tags_rjob_ready;
  output wire [TAG_W-1:0] tags_rjob_tag;
  output wire [LEN_W-1:0] tags_rjob_len;
  output wire [FUNC_W-1:0] tags_rjob_func;
  output wire [NUM_TAGS-1:0] tags_abort_vec;
  output wire tags_mb_valid;
  input wire tags_mb_ready;
  output wire [TAG_W-1:0] tags_mb_tag;
  output wire [QID_W-1:0] tags_mb_sqid;
  output wire [SQE_W-1:0] tags_mb_sqe;
  output wire [FUNC_W-1:0] tags_mb_func;
  output wire [QID_W-1:0] tags_mb_local_sqid;
  input wire regs_post_valid;
  output wire regs_post_ready;
  input wire [TAG_W-1:0] regs_post_tag;
  input wire [31:0] regs_post_dw0;
  input wire [31:0] regs_post_dw1;
  input wire [STATUS_W-1:0] regs_post_status;
  input wire regs_xfer_start_valid;
  input wire [TAG_W-1:0] regs_xfer_start_tag;
  input wire regs_xfer_start_d2h;
  input wire regs_xfer_func_rd_valid;
  output wire regs_xfer_func_rd_ready;
  input wire [TAG_W-1:0] regs_xfer_func_rd_tag;
  output wire tags_xfer_func_valid;
  output wire [FUNC_W-1:0] tags_xfer_func;
  input wire regs_abort_valid;
  output wire regs_abort_ready;
  input wire regs_abort_by_cid;
  input wire [QID_W-1:0] regs_abort_sqid;
  input wire [15:0] regs_abort_cid;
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
  output wire tags_rec_valid;
  input wire tags_rec_ready;
  output wire tags_rec_replay;
  output wire tags_rec_due;
  output wire tags_rec_late;
  output wire [TAG_W-1:0] tags_rec_tag;
  output wire [QID_W-1:0] tags_rec_sqid;
  output wire [QID_W-1:0] tags_rec_local_sqid;
  output wire [QID_W-1:0] tags_rec_cqid;
  output wire [15:0] tags_rec_cid;
  output wire [STATUS_W-1:0] tags_rec_status;
  output wire [31:0] tags_rec_dw0;
  output wire [31:0] tags_rec_dw1;
  input wire cq_rpl_valid;
  output wire cq_rpl_ready;
  input wire [TAG_W-1:0] cq_rpl_tag;
  input wire cq_free_valid;
  input wire [TAG_W-1:0] cq_free_tag;
  output wire tags_free_valid;
  output wire [CREDIT_CLS_W-1:0] tags_free_cls;
  output wire tags_idle;
  output wire tags_hw_idle;
  output wire [NUM_Q-1:0] tags_qidle;
  output wire tags_ev_valid;
  output wire [EV_W-1:0] tags_ev_data;

  wire tags_alloc_avail;
  wire tags_alloc_take;
  wire [TAG_W-1:0] tags_alloc_tag;
  wire tags_new_valid;
  wire tags_new_grant;
  wire [TAG_W-1:0] tags_new_tag;
  wire [QID_W-1:0] tags_new_sqid;
  wire [QID_W-1:0] tags_new_cqid;
  wire [SQE_CID_W-1:0] tags_new_cid;
  wire [CREDIT_CLS_W-1:0] tags_new_cls;
  wire [FUNC_W-1:0] tags_new_func;
  wire [QID_W-1:0] tags_new_local_sqid;
  wire tags_new_epoch;
  wire tags_new_mb;
  wire tags_new_be;
  wire tags_new_mover;
  wire tags_new_scan_mark;
  wire tags_new_scan_del;
  wire tags_s1_busy;
  wire tags_hold_busy;
  wire [NUM_TAGS-1:0] tags_active_vec;
  wire tags_live_any;
  wire tags_hw_busy;
  wire tags_mark_valid;
  wire [TAG_W-1:0] tags_mark_tag;
  wire tags_mark_del;
  wire tags_free_done_valid;
  wire [QID_W-1:0] tags_free_done_sqid;
  wire [FUNC_W-1:0] tags_free_done_func;
  wire tags_free_done_epoch;
  wire tags_free_done_mb;
  wire tags_drop_free_valid;
  wire [TAG_W-1:0] tags_drop_free_tag;

  // Back end tags above TAG_W never occur: the back end returns the tags it was given.
  wire [TAG_W-1:0] tags_be_done_tag = be_done_tag[TAG_W-1:0];

  // A controller reset marks every new table entry too.
  wire tags_new_mark = tags_new_scan_mark || ctl_abort_all;
  wire tags_new_mark_del = tags_new_scan_del || ctl_abort_all;

  // Tag frees of nd_cq and of SQEs dropped at decode, which never meet.
  wire tags_free_in_valid = cq_free_valid || tags_drop_free_valid;
  wire [TAG_W-1:0] tags_free_in_tag = cq_free_valid ? cq_free_tag : tags_drop_free_tag;

  nd_tags_alloc #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_alloc (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_clear  (ctl_clear),
      .alloc_avail(tags_alloc_avail),
      .alloc_take (tags_alloc_take),
      .alloc_tag  (tags_alloc_tag),
      .free_valid (tags_free_in_valid),
      .free_tag   (tags_free_in_tag)
  );

  nd_tags_dispatch #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_dispatch (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_clear            (ctl_clear),
      .ctl_func_stop        (ctl_func_stop),
      .regs_ns_active       (regs_ns_active),
      .regs_func_ns_attach  (regs_func_ns_attach),
      .sqfetch_sqe_valid    (sqfetch_sqe_valid),
      .sqfetch_sqe_ready    (sqfetch_sqe_ready),
      .sqfetch_sqe_qid      (sqfetch_sqe_qid),
      .sqfetch_sqe_cqid     (sqfetch_sqe_cqid),
      .sqfetch_sqe_cls      (sqfetch_sqe_cls),
      .sqfetch_sqe_data     (sqfetch_sqe_data),
      .sqfetch_sqe_func     (sqfetch_sqe_func),
      .sqfetch_sqe_local_qid(sqfetch_sqe_local_qid),
      .sqfetch_sqe_epoch    (sqfetch_sqe_epoch),
      .alloc_avail          (tags_alloc_avail),
      .alloc_take           (tags_alloc_take),
      .alloc_tag            (tags_alloc_tag),
      .new_valid            (tags_new_valid),
      .new_grant            (tags_new_grant),
      .new_tag              (tags_new_tag),
      .new_sqid             (tags_new_sqid),
      .new_cqid             (tags_new_cqid),
      .new_cid              (tags_new_cid),
      .new_cls              (tags_new_cls),
      .new_func             (tags_new_func),
      .new_local_sqid       (tags_new_local_sqid),
      .new_epoch            (tags_new_epoch),
      .new_mb               (tags_new_mb),
      .new_be               (tags_new_be),
      .new_mover            (tags_new_mover),
      .s1_busy              (tags_s1_busy),
      .cq_free_valid        (cq_free_valid),
      .drop_free_valid      (tags_drop_free_valid),
      .drop_free_tag        (tags_drop_free_tag),
      .tags_pwl_valid       (tags_pwl_valid),
      .tags_pwl_ready       (tags_pwl_ready),
      .tags_pwl_tag         (tags_pwl_tag),
      .tags_pwl_dptr        (tags_pwl_dptr),
      .tags_pwl_sgl         (tags_pwl_sgl),
      .tags_pwl_len         (tags_pwl_len),
      .tags_pwl_hold        (tags_pwl_hold),
      .tags_pwl_func        (tags_pwl_func),
      .ptrwalk_first_valid  (ptrwalk_first_valid),
      .ptrwalk_first_tag    (ptrwalk_first_tag),
      .hold_busy            (tags_hold_busy),
      .tags_rjob_valid      (tags_rjob_valid),
      .tags_rjob_ready      (tags_rjob_ready),
      .tags_rjob_tag        (tags_rjob_tag),
      .tags_rjob_len        (tags_rjob_len),
      .tags_rjob_func       (tags_rjob_func),
      .tags_mb_valid        (tags_mb_valid),
      .tags_mb_ready        (tags_mb_ready),
      .tags_mb_tag          (tags_mb_tag),
      .tags_mb_sqid         (tags_mb_sqid),
      .tags_mb_sqe          (tags_mb_sqe),
      .tags_mb_func         (tags_mb_func),
      .tags_mb_local_sqid   (tags_mb_local_sqid),
      .be_cmd_valid         (be_cmd_valid),
      .be_cmd_ready         (be_cmd_ready),
      .be_cmd_tag           (be_cmd_tag),
      .be_cmd_read          (be_cmd_read),
      .be_cmd_write         (be_cmd_write),
      .be_cmd_flush         (be_cmd_flush),
      .be_cmd_nsid          (be_cmd_nsid),
      .be_cmd_slba          (be_cmd_slba),
      .be_cmd_nlb           (be_cmd_nlb),
      .be_cmd_fua           (be_cmd_fua),
      .be_cmd_bytes         (be_cmd_bytes),
      .be_cmd_func          (be_cmd_func)
  );

  nd_tags_join #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_join (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_clear            (ctl_clear),
      .ctl_abort_all        (ctl_abort_all),
      .new_valid            (tags_new_valid),
      .new_grant            (tags_new_grant),
      .new_tag              (tags_new_tag),
      .new_sqid             (tags_new_sqid),
      .new_func             (tags_new_func),
      .new_local_sqid       (tags_new_local_sqid),
      .new_cqid             (tags_new_cqid),
      .new_cid              (tags_new_cid),
      .new_mb               (tags_new_mb),
      .new_be               (tags_new_be),
      .new_mover            (tags_new_mover),
      .new_mark             (tags_new_mark),
      .new_mark_del         (tags_new_mark_del),
      .be_done_valid        (be_done_valid),
      .be_done_ready        (be_done_ready),
      .be_done_tag          (tags_be_done_tag),
      .be_done_status       (be_done_status),
      .regs_post_valid      (regs_post_valid),
      .regs_post_ready      (regs_post_ready),
      .regs_post_tag        (regs_post_tag),
      .regs_post_dw0        (regs_post_dw0),
      .regs_post_dw1        (regs_post_dw1),
      .regs_post_status     (regs_post_status),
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
      .mark_valid           (tags_mark_valid),
      .mark_tag             (tags_mark_tag),
      .mark_del             (tags_mark_del),
      .free_valid           (tags_free_in_valid),
      .free_tag             (tags_free_in_tag),
      .tags_rec_valid       (tags_rec_valid),
      .tags_rec_ready       (tags_rec_ready),
      .tags_rec_replay      (tags_rec_replay),
      .tags_rec_due         (tags_rec_due),
      .tags_rec_late        (tags_rec_late),
      .tags_rec_tag         (tags_rec_tag),
      .tags_rec_sqid        (tags_rec_sqid),
      .tags_rec_local_sqid  (tags_rec_local_sqid),
      .tags_rec_cqid        (tags_rec_cqid),
      .tags_rec_cid         (tags_rec_cid),
      .tags_rec_status      (tags_rec_status),
      .tags_rec_dw0         (tags_rec_dw0),
      .tags_rec_dw1         (tags_rec_dw1),
      .cq_rpl_valid         (cq_rpl_valid),
      .cq_rpl_ready         (cq_rpl_ready),
      .cq_rpl_tag           (cq_rpl_tag),
      .tags_abort_vec       (tags_abort_vec),
      .active_vec           (tags_active_vec),
      .live_any             (tags_live_any),
      .hw_busy              (tags_hw_busy),
      .tags_ev_valid        (tags_ev_valid),
      .tags_ev_data         (tags_ev_data)
  );

  nd_tags_scan #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_scan (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctl_clear              (ctl_clear),
      .ctl_sq_abort_valid     (ctl_sq_abort_valid),
      .ctl_sq_abort_qid       (ctl_sq_abort_qid),
      .ctl_sq_abort_clear     (ctl_sq_abort_clear),
      .regs_abort_valid       (regs_abort_valid),
      .regs_abort_ready       (regs_abort_ready),
      .regs_abort_by_cid      (regs_abort_by_cid),
      .regs_abort_sqid        (regs_abort_sqid),
      .regs_abort_cid         (regs_abort_cid),
      .new_valid              (tags_new_valid),
      .new_write              (tags_new_valid && tags_new_grant),
      .new_tag                (tags_new_tag),
      .new_sqid               (tags_new_sqid),
      .new_cid                (tags_new_cid),
      .new_cls                (tags_new_cls),
      .new_func               (tags_new_func),
      .new_epoch              (tags_new_epoch),
      .new_mb                 (tags_new_mb),
      .new_mark               (tags_new_scan_mark),
      .new_mark_del           (tags_new_scan_del),
      .active_vec             (tags_active_vec),
      .free_valid             (tags_free_in_valid),
      .free_tag               (tags_free_in_tag),
      .free_done_valid        (tags_free_done_valid),
      .free_done_sqid         (tags_free_done_sqid),
      .free_done_cls          (tags_free_cls),
      .free_done_func         (tags_free_done_func),
      .free_done_epoch        (tags_free_done_epoch),
      .free_done_mb           (tags_free_done_mb),
      .regs_xfer_func_rd_valid(regs_xfer_func_rd_valid),
      .regs_xfer_func_rd_ready(regs_xfer_func_rd_ready),
      .regs_xfer_func_rd_tag  (regs_xfer_func_rd_tag),
      .tags_xfer_func_valid   (tags_xfer_func_valid),
      .tags_xfer_func         (tags_xfer_func),
      .mark_valid             (tags_mark_valid),
      .mark_tag               (tags_mark_tag),
      .mark_del               (tags_mark_del)
  );

  nd_tags_count #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_count (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_clear            (ctl_clear),
      .sqfetch_cnt_inc_valid(sqfetch_cnt_inc_valid),
      .sqfetch_cnt_inc_qid  (sqfetch_cnt_inc_qid),
      .sqfetch_cnt_inc_cnt  (sqfetch_cnt_inc_cnt),
      .sqfetch_cnt_dec_valid(sqfetch_cnt_dec_valid),
      .sqfetch_cnt_dec_qid  (sqfetch_cnt_dec_qid),
      .sqfetch_cnt_dec_cnt  (sqfetch_cnt_dec_cnt),
      .free_valid           (tags_free_done_valid),
      .free_sqid            (tags_free_done_sqid),
      .tags_qidle           (tags_qidle)
  );

  nd_tags_func #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_func (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctl_clear              (ctl_clear),
      .regs_func_tag_quota    (regs_func_tag_quota),
      .regs_func_barrier_valid(regs_func_barrier_valid),
      .regs_func_barrier_func (regs_func_barrier_func),
      .sqfetch_cnt_inc_valid  (sqfetch_cnt_inc_valid),
      .sqfetch_cnt_inc_func   (sqfetch_cnt_inc_func),
      .sqfetch_cnt_inc_cnt    (sqfetch_cnt_inc_cnt),
      .sqfetch_cnt_dec_valid  (sqfetch_cnt_dec_valid),
      .sqfetch_cnt_dec_func   (sqfetch_cnt_dec_func),
      .sqfetch_cnt_dec_epoch  (sqfetch_cnt_dec_epoch),
      .sqfetch_cnt_dec_cnt    (sqfetch_cnt_dec_cnt),
      .free_valid             (tags_free_done_valid),
      .free_func              (tags_free_done_func),
      .free_epoch             (tags_free_done_epoch),
      .free_mb                (tags_free_done_mb),
      .mb_valid               (tags_new_valid && tags_new_grant && tags_new_mb),
      .mb_func                (tags_new_func),
      .mb_epoch               (tags_new_epoch),
      .tags_func_room_io      (tags_func_room_io),
      .tags_func_room_admin   (tags_func_room_admin),
      .tags_pf_room_urgent    (tags_pf_room_urgent),
      .tags_func_ample_io     (tags_func_ample_io),
      .tags_func_ample_admin  (tags_func_ample_admin),
      .tags_pf_ample_urgent   (tags_pf_ample_urgent),
      .tags_func_count        (tags_func_count),
      .tags_func_epoch        (tags_func_epoch),
      .tags_func_barrier      (tags_func_barrier)
  );

  // idle outputs
  assign tags_free_valid = tags_free_done_valid;
  assign tags_idle = !tags_live_any && !tags_s1_busy && !tags_free_done_valid && !tags_hold_busy;
  assign tags_hw_idle = !tags_hw_busy && !tags_s1_busy && !tags_hold_busy;

endmodule
