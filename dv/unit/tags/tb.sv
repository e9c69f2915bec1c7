// nd_tags with models of its neighbours and a reference model of decode,
// join and status priority

module tb;

  parameter int NUM_IOQ = 8;
  parameter int NUM_TAGS = 64;
  parameter int NUM_RD = 48;
  parameter int NUM_VF = 32;
  parameter int RANDOM_COMMANDS = 0;
  parameter int MAX_CYCLES = 2000000;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  // routes
  localparam int ROUTE_MB = 0;
  localparam int ROUTE_READ = 1;
  localparam int ROUTE_WRITE = 2;
  localparam int ROUTE_FLUSH = 3;

  // events a command waits for
  localparam int NEED_BE = 1;
  localparam int NEED_MOVER = 2;
  localparam int NEED_POST = 4;
  localparam int NEED_H2D = 8;
  localparam int NEED_D2H = 16;

  // event kinds
  localparam int KIND_BE = 0;
  localparam int KIND_RDMA = 1;
  localparam int KIND_WDMA = 2;
  localparam int KIND_POST = 3;
  localparam int KIND_XFER = 4;

  // the abort scan may be stalled by frees, so allow several passes
  localparam int SCAN_WAIT = 4 * NUM_TAGS + 100;

  localparam int IO_QUEUES = (NUM_IOQ < 7) ? NUM_IOQ : 7;

  // tags per group of the pick of ready held Reads
  localparam int GROUP = (NUM_TAGS > 32) ? 32 : NUM_TAGS;
  localparam int COMMANDS = (RANDOM_COMMANDS != 0) ? RANDOM_COMMANDS :
      ((NUM_TAGS * 6 > 3000) ? NUM_TAGS * 3 : NUM_TAGS * 6);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // ports
  logic ctl_clear;
  logic [NUM_FUNC-1:0] ctl_func_stop;
  logic ctl_abort_all;
  logic ctl_sq_abort_valid;
  logic [QID_W-1:0] ctl_sq_abort_qid;
  logic ctl_sq_abort_clear;
  logic [NS_MAX-1:0] regs_ns_active;
  logic [NUM_FUNC*NS_ATTACH_W-1:0] regs_func_ns_attach;
  logic [NUM_FUNC*TAG_QUOTA_W-1:0] regs_func_tag_quota;
  logic regs_func_barrier_valid;
  logic [FUNC_W-1:0] regs_func_barrier_func;
  logic [NUM_FUNC-1:0] tags_func_barrier;
  logic [NUM_FUNC-1:0] tags_func_room_io;
  logic [NUM_FUNC-1:0] tags_func_room_admin;
  logic tags_pf_room_urgent;
  logic [NUM_FUNC-1:0] tags_func_ample_io;
  logic [NUM_FUNC-1:0] tags_func_ample_admin;
  logic tags_pf_ample_urgent;
  logic [NUM_FUNC*TAGCNT_W-1:0] tags_func_count;
  logic [NUM_FUNC-1:0] tags_func_epoch;
  logic [FUNC_W-1:0] sqfetch_sqe_func;
  logic [QID_W-1:0] sqfetch_sqe_local_qid;
  logic sqfetch_sqe_epoch;
  logic [FUNC_W-1:0] sqfetch_cnt_inc_func;
  logic [FUNC_W-1:0] sqfetch_cnt_dec_func;
  logic sqfetch_cnt_dec_epoch;
  logic [FUNC_W-1:0] be_cmd_func;
  logic [FUNC_W-1:0] tags_pwl_func;
  logic [FUNC_W-1:0] tags_rjob_func;
  logic [FUNC_W-1:0] tags_mb_func;
  logic [QID_W-1:0] tags_mb_local_sqid;
  logic regs_xfer_func_rd_valid;
  logic regs_xfer_func_rd_ready;
  logic [TAG_W-1:0] regs_xfer_func_rd_tag;
  logic tags_xfer_func_valid;
  logic [FUNC_W-1:0] tags_xfer_func;
  logic [QID_W-1:0] tags_rec_local_sqid;
  logic sqfetch_sqe_valid;
  logic sqfetch_sqe_ready;
  logic [QID_W-1:0] sqfetch_sqe_qid;
  logic [QID_W-1:0] sqfetch_sqe_cqid;
  logic [CREDIT_CLS_W-1:0] sqfetch_sqe_cls;
  logic [SQE_W-1:0] sqfetch_sqe_data;
  logic sqfetch_cnt_inc_valid;
  logic [QID_W-1:0] sqfetch_cnt_inc_qid;
  logic [BURST_W-1:0] sqfetch_cnt_inc_cnt;
  logic sqfetch_cnt_dec_valid;
  logic [QID_W-1:0] sqfetch_cnt_dec_qid;
  logic [BURST_W-1:0] sqfetch_cnt_dec_cnt;
  logic be_cmd_valid;
  logic be_cmd_ready;
  logic [BE_TAG_W-1:0] be_cmd_tag;
  logic be_cmd_read;
  logic be_cmd_write;
  logic be_cmd_flush;
  logic [NSID_W-1:0] be_cmd_nsid;
  logic [LBA_W-1:0] be_cmd_slba;
  logic [NLB_W-1:0] be_cmd_nlb;
  logic be_cmd_fua;
  logic [LEN_W-1:0] be_cmd_bytes;
  logic be_done_valid;
  logic be_done_ready;
  logic [BE_TAG_W-1:0] be_done_tag;
  logic [STATUS_W-1:0] be_done_status;
  logic tags_pwl_valid;
  logic tags_pwl_ready;
  logic [TAG_W-1:0] tags_pwl_tag;
  logic [DPTR_W-1:0] tags_pwl_dptr;
  logic tags_pwl_sgl;
  logic [LEN_W-1:0] tags_pwl_len;
  logic tags_pwl_hold;
  logic ptrwalk_first_valid;
  logic [TAG_W-1:0] ptrwalk_first_tag;
  logic tags_rjob_valid;
  logic tags_rjob_ready;
  logic [TAG_W-1:0] tags_rjob_tag;
  logic [LEN_W-1:0] tags_rjob_len;
  logic [NUM_TAGS-1:0] tags_abort_vec;
  logic tags_mb_valid;
  logic tags_mb_ready;
  logic [TAG_W-1:0] tags_mb_tag;
  logic [QID_W-1:0] tags_mb_sqid;
  logic [SQE_W-1:0] tags_mb_sqe;
  logic regs_post_valid;
  logic regs_post_ready;
  logic [TAG_W-1:0] regs_post_tag;
  logic [31:0] regs_post_dw0;
  logic [31:0] regs_post_dw1;
  logic [STATUS_W-1:0] regs_post_status;
  logic regs_xfer_start_valid;
  logic [TAG_W-1:0] regs_xfer_start_tag;
  logic regs_xfer_start_d2h;
  logic regs_abort_valid;
  logic regs_abort_ready;
  logic regs_abort_by_cid;
  logic [QID_W-1:0] regs_abort_sqid;
  logic [15:0] regs_abort_cid;
  logic rdma_fin_valid;
  logic [TAG_W-1:0] rdma_fin_tag;
  logic rdma_fin_fw;
  logic rdma_fin_err;
  logic [SC_W-1:0] rdma_fin_sc;
  logic wdma_fin_valid;
  logic [TAG_W-1:0] wdma_fin_tag;
  logic wdma_fin_fw;
  logic wdma_fin_err;
  logic [SC_W-1:0] wdma_fin_sc;
  logic tags_rec_valid;
  logic tags_rec_ready;
  logic tags_rec_replay;
  logic tags_rec_due;
  logic tags_rec_late;
  logic [TAG_W-1:0] tags_rec_tag;
  logic [QID_W-1:0] tags_rec_sqid;
  logic [QID_W-1:0] tags_rec_cqid;
  logic [15:0] tags_rec_cid;
  logic [STATUS_W-1:0] tags_rec_status;
  logic [31:0] tags_rec_dw0;
  logic [31:0] tags_rec_dw1;
  logic cq_rpl_valid;
  logic cq_rpl_ready;
  logic [TAG_W-1:0] cq_rpl_tag;
  logic cq_free_valid;
  logic [TAG_W-1:0] cq_free_tag;
  logic tags_free_valid;
  logic [CREDIT_CLS_W-1:0] tags_free_cls;
  logic tags_idle;
  logic tags_hw_idle;
  logic [NUM_Q-1:0] tags_qidle;
  logic tags_ev_valid;
  logic [EV_W-1:0] tags_ev_data;
  logic rd_list_next_valid;
  logic [TAG_W-1:0] rd_list_next_tag;

  nd_tags #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctl_clear              (ctl_clear),
      .ctl_func_stop          (ctl_func_stop),
      .ctl_abort_all          (ctl_abort_all),
      .ctl_sq_abort_valid     (ctl_sq_abort_valid),
      .ctl_sq_abort_qid       (ctl_sq_abort_qid),
      .ctl_sq_abort_clear     (ctl_sq_abort_clear),
      .regs_ns_active         (regs_ns_active),
      .regs_func_ns_attach    (regs_func_ns_attach),
      .regs_func_tag_quota    (regs_func_tag_quota),
      .regs_func_barrier_valid(regs_func_barrier_valid),
      .regs_func_barrier_func (regs_func_barrier_func),
      .tags_func_barrier      (tags_func_barrier),
      .tags_func_room_io      (tags_func_room_io),
      .tags_func_room_admin   (tags_func_room_admin),
      .tags_pf_room_urgent    (tags_pf_room_urgent),
      .tags_func_ample_io     (tags_func_ample_io),
      .tags_func_ample_admin  (tags_func_ample_admin),
      .tags_pf_ample_urgent   (tags_pf_ample_urgent),
      .tags_func_count        (tags_func_count),
      .tags_func_epoch        (tags_func_epoch),
      .sqfetch_sqe_func       (sqfetch_sqe_func),
      .sqfetch_sqe_local_qid  (sqfetch_sqe_local_qid),
      .sqfetch_sqe_epoch      (sqfetch_sqe_epoch),
      .sqfetch_cnt_inc_func   (sqfetch_cnt_inc_func),
      .sqfetch_cnt_dec_func   (sqfetch_cnt_dec_func),
      .sqfetch_cnt_dec_epoch  (sqfetch_cnt_dec_epoch),
      .be_cmd_func            (be_cmd_func),
      .tags_pwl_func          (tags_pwl_func),
      .tags_rjob_func         (tags_rjob_func),
      .tags_mb_func           (tags_mb_func),
      .tags_mb_local_sqid     (tags_mb_local_sqid),
      .regs_xfer_func_rd_valid(regs_xfer_func_rd_valid),
      .regs_xfer_func_rd_ready(regs_xfer_func_rd_ready),
      .regs_xfer_func_rd_tag  (regs_xfer_func_rd_tag),
      .tags_xfer_func_valid   (tags_xfer_func_valid),
      .tags_xfer_func         (tags_xfer_func),
      .tags_rec_local_sqid    (tags_rec_local_sqid),
      .sqfetch_sqe_valid      (sqfetch_sqe_valid),
      .sqfetch_sqe_ready      (sqfetch_sqe_ready),
      .sqfetch_sqe_qid        (sqfetch_sqe_qid),
      .sqfetch_sqe_cqid       (sqfetch_sqe_cqid),
      .sqfetch_sqe_cls        (sqfetch_sqe_cls),
      .sqfetch_sqe_data       (sqfetch_sqe_data),
      .sqfetch_cnt_inc_valid  (sqfetch_cnt_inc_valid),
      .sqfetch_cnt_inc_qid    (sqfetch_cnt_inc_qid),
      .sqfetch_cnt_inc_cnt    (sqfetch_cnt_inc_cnt),
      .sqfetch_cnt_dec_valid  (sqfetch_cnt_dec_valid),
      .sqfetch_cnt_dec_qid    (sqfetch_cnt_dec_qid),
      .sqfetch_cnt_dec_cnt    (sqfetch_cnt_dec_cnt),
      .be_cmd_valid           (be_cmd_valid),
      .be_cmd_ready           (be_cmd_ready),
      .be_cmd_tag             (be_cmd_tag),
      .be_cmd_read            (be_cmd_read),
      .be_cmd_write           (be_cmd_write),
      .be_cmd_flush           (be_cmd_flush),
      .be_cmd_nsid            (be_cmd_nsid),
      .be_cmd_slba            (be_cmd_slba),
      .be_cmd_nlb             (be_cmd_nlb),
      .be_cmd_fua             (be_cmd_fua),
      .be_cmd_bytes           (be_cmd_bytes),
      .be_done_valid          (be_done_valid),
      .be_done_ready          (be_done_ready),
      .be_done_tag            (be_done_tag),
      .be_done_status         (be_done_status),
      .tags_pwl_valid         (tags_pwl_valid),
      .tags_pwl_ready         (tags_pwl_ready),
      .tags_pwl_tag           (tags_pwl_tag),
      .tags_pwl_dptr          (tags_pwl_dptr),
      .tags_pwl_sgl           (tags_pwl_sgl),
      .tags_pwl_len           (tags_pwl_len),
      .tags_pwl_hold          (tags_pwl_hold),
      .ptrwalk_first_valid    (ptrwalk_first_valid),
      .ptrwalk_first_tag      (ptrwalk_first_tag),
      .tags_rjob_valid        (tags_rjob_valid),
      .tags_rjob_ready        (tags_rjob_ready),
      .tags_rjob_tag          (tags_rjob_tag),
      .tags_rjob_len          (tags_rjob_len),
      .tags_abort_vec         (tags_abort_vec),
      .tags_mb_valid          (tags_mb_valid),
      .tags_mb_ready          (tags_mb_ready),
      .tags_mb_tag            (tags_mb_tag),
      .tags_mb_sqid           (tags_mb_sqid),
      .tags_mb_sqe            (tags_mb_sqe),
      .regs_post_valid        (regs_post_valid),
      .regs_post_ready        (regs_post_ready),
      .regs_post_tag          (regs_post_tag),
      .regs_post_dw0          (regs_post_dw0),
      .regs_post_dw1          (regs_post_dw1),
      .regs_post_status       (regs_post_status),
      .regs_xfer_start_valid  (regs_xfer_start_valid),
      .regs_xfer_start_tag    (regs_xfer_start_tag),
      .regs_xfer_start_d2h    (regs_xfer_start_d2h),
      .regs_abort_valid       (regs_abort_valid),
      .regs_abort_ready       (regs_abort_ready),
      .regs_abort_by_cid      (regs_abort_by_cid),
      .regs_abort_sqid        (regs_abort_sqid),
      .regs_abort_cid         (regs_abort_cid),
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
      .rd_list_next_valid     (rd_list_next_valid),
      .rd_list_next_tag       (rd_list_next_tag),
      .tags_rec_valid         (tags_rec_valid),
      .tags_rec_ready         (tags_rec_ready),
      .tags_rec_replay        (tags_rec_replay),
      .tags_rec_due           (tags_rec_due),
      .tags_rec_late          (tags_rec_late),
      .tags_rec_tag           (tags_rec_tag),
      .tags_rec_sqid          (tags_rec_sqid),
      .tags_rec_cqid          (tags_rec_cqid),
      .tags_rec_cid           (tags_rec_cid),
      .tags_rec_status        (tags_rec_status),
      .tags_rec_dw0           (tags_rec_dw0),
      .tags_rec_dw1           (tags_rec_dw1),
      .cq_rpl_valid           (cq_rpl_valid),
      .cq_rpl_ready           (cq_rpl_ready),
      .cq_rpl_tag             (cq_rpl_tag),
      .cq_free_valid          (cq_free_valid),
      .cq_free_tag            (cq_free_tag),
      .tags_free_valid        (tags_free_valid),
      .tags_free_cls          (tags_free_cls),
      .tags_idle              (tags_idle),
      .tags_hw_idle           (tags_hw_idle),
      .tags_qidle             (tags_qidle),
      .tags_ev_valid          (tags_ev_valid),
      .tags_ev_data           (tags_ev_data)
  );

  // ---------------------------------------------------------------------
  // reference model state

  typedef struct {
    logic [SQE_W-1:0] sqe;
    logic [QID_W-1:0] sqid;
    logic [QID_W-1:0] cqid;
    logic [CREDIT_CLS_W-1:0] cls;
    int func;
    int local_qid;
    bit epoch;
    bit mb_fired;
    int route;
    int alloc_index;
    longint take_cycle;
    int tag;
    bit accepted;
    bit pwl_done;
    bit rjob_done;
    bit dispatched;
    int need;
    int xfers_left;
    bit err;
    logic [SC_W-1:0] err_sc;
    logic [STATUS_W-1:0] be_status;
    logic [STATUS_W-1:0] post_status;
    logic [31:0] dw0;
    logic [31:0] dw1;
    int abort_code;
    bit finished;
    bit recorded;
    bit evented;
    bit freed;
    bit hold;
    bit dropped;
    bit held;
    bit first_fast;
    bit first_at_park;
    bit first_reported;
    longint first_cycle;
    longint pwl_cycle;
    longint be_cycle;
    int prev_plain;
    longint abort_seen;
    bit abort_maybe;
    logic [STATUS_W-1:0] first_status;
  } cmd_t;

  typedef struct {
    int sqid;
    bit by_cid;
    int cid;
    longint start;
  } window_t;

  typedef struct {
    int kind;
    int id;
    longint due;
    bit fw;
    bit d2h;
    bit err;
    logic [SC_W-1:0] sc;
  } event_t;

  cmd_t cmds[$];
  int tag_cmd[NUM_TAGS];
  int send_list[$];
  int exp_mb[$];
  int exp_pwl[$];
  int exp_rjob[$];
  int exp_be[$];
  event_t be_events[$];
  event_t rdma_events[$];
  event_t wdma_events[$];
  event_t post_events[$];
  event_t xfer_events[$];
  int free_list_id[$];
  longint free_list_due[$];
  int park_list[$];
  longint park_due[$];
  logic [CREDIT_CLS_W-1:0] exp_free_cls[$];
  int touched[$];
  window_t windows[$];
  bit storm = 1'b0;
  bit storm_pending = 1'b0;
  int raced_aborts = 0;

  // directed aborts around dispatch stage 1
  bit stage1_watch = 1'b0;
  bit stage1_named[int];
  longint stage1_take = 0;
  int stage1_held_writes = 0;
  int stage1_requests = 0;
  int stage1_named_new = 0;
  int late_id = -1;
  longint late_cycle = 0;

  longint cycle = 0;
  int errors = 0;
  int alloc_count = 0;
  int credits_used = 0;
  int in_use_count = 0;
  int untagged_count = 0;
  int unrecorded = 0;
  int finished_now = 0;
  int last_finished = -1;
  int fast_wait = -1;
  int fast_expect = -1;
  int fast_checks = 0;
  int queue_count[NUM_Q];
  bit hold_sq[NUM_Q];
  bit hold_all = 1'b0;
  int replay_expect = -1;
  int records = 0;
  int replays = 0;
  int error_events = 0;
  int event_expect = -1;
  bit record_shown = 1'b0;
  int aborted_records = 0;
  int fresh_dispatch_checks = 0;
  int next_cid = 1;
  int held_loaded = 0;
  int held_dispatched = 0;
  int last_plain = -1;
  int first_tags[$];
  longint first_due[$];
  bit first_hold_all = 1'b0;
  int plain_since_ready[int];
  bit turn_check = 1'b0;
  int turn_checks = 0;
  int turn_worst = 0;
  int fake_dec_qid = -1;
  longint fake_dec_due = 0;
  int fake_dec_cnt = 0;
  bit dec_late_valid = 1'b0;
  int dec_late_qid = 0;
  int dec_late_cnt = 0;

  // directed done meeting ctl_abort_all
  int meet_id = -1;
  int pair_id = -2;
  longint pair_cycle = 0;
  longint meet_done_cycle = 0;
  longint meet_abort_cycle = 0;

  // directed finishes of a Flush and two Reads around order_cycle
  int order_flush = -1;
  int order_read = -1;
  int order_next = -1;
  longint order_cycle = 0;
  int order_checks = 0;

  // stimulus knobs
  int ready_pct = 70;
  int be_ready_pct = 70;
  int first_delay_max = 40;
  int be_ready_every = 0;
  int park_report_pct = 20;
  bit park_report;
  int reports_at_park = 0;
  int held_most = 0;
  int group_checks = 0;
  bit model_off = 1'b0;
  bit held_log_on = 1'b0;
  int held_log[$];
  int rec_ready_pct = 60;
  int send_pct = 60;
  int max_delay = 40;
  bit allow_park = 1'b1;
  bit allow_fake = 1'b1;

  // List read on the host port. The read multiplexer gives the tag a cycle
  // ahead, so the copy in nd_tags holds in cycle k what was driven in k - 1.
  // A read is taken only while its command still waits for an event.
  bit list_random = 1'b0;
  int list_take_pct = 10;
  int list_accept_pct = 10;
  bit list_shown = 1'b0;
  int list_tag = 0;
  bit list_next_q = 1'b0;
  int list_next_tag_q = 0;
  bit list_copy_q = 1'b0;
  int list_copy_tag_q = 0;
  int list_held_finishes = 0;
  int list_record_checks = 0;

  // directed list reads: the tag shown per cycle and the events per cycle,
  // with the window in which each record must first show
  bit list_dir_on = 1'b0;
  int list_plan[longint];
  int list_be_at[longint];
  int list_rdma_at[longint];
  int list_wdma_at[longint];
  longint list_show_min[int];
  bit list_show_due[int];
  bit list_show_late[int];
  longint list_show_max[int];
  bit list_stall_at[longint];

  // Tags that finished with their list read on the host port, until the copy
  // lets them go, and then the cycle of their release. Their records must
  // show due, and late once read two cycles or more after the release.
  bit list_waiting[int];
  longint list_released[int];
  int list_mark_checks = 0;
  int list_late_marks = 0;
  int list_seconds = 0;
  int list_pushes = 0;
  bit list_stall = 1'b0;
  int list_dir_checks = 0;
  int list_dir_expected = 0;

  // ---------------------------------------------------------------------
  // functions: attached namespaces, quotas, tag counts and barriers

  localparam int RESERVE = (NUM_TAGS / 128 > 1) ? NUM_TAGS / 128 : 1;
  localparam int AMPLE = 56;

  logic [NS_ATTACH_W-1:0] attach[NUM_FUNC];
  int quota[NUM_FUNC];
  int quota_seen[NUM_FUNC];
  int force_func = -1;
  int vf_pct = 40;
  int inc_cmd = -1;
  bit sqe_epoch_fixed = 1'b0;
  bit sqe_epoch_value = 1'b0;
  int fake_func = 0;
  bit fake_epoch = 1'b0;
  bit barrier_random = 1'b0;
  bit quota_random = 1'b0;
  bit xfer_random = 1'b1;
  int xfer_pending = -1;
  bit xfer_answer_due = 1'b0;
  int xfer_checks = 0;

  // count model: a rise or a drop shows a cycle after its edge, a free three
  int func_count[NUM_FUNC];
  int free_delay1 = -1;
  int free_delay2 = -1;
  int count_checks = 0;
  int room_checks = 0;
  int near_checks = 0;
  bit skip_room = 1'b1;

  // barrier model: commands and dropped bursts held per function, and the
  // ones held at the last write
  bit outstanding[NUM_FUNC][int];
  bit old_set[NUM_FUNC][int];
  bit old_backend[int];
  bit strict[NUM_FUNC];
  longint pulse_edge[NUM_FUNC];
  int quiet_edges[NUM_FUNC];
  int fake_key = 0;
  int fake_key_open = 0;
  int barrier_sets = 0;
  int barrier_writes = 0;
  int barrier_strict_checks = 0;
  int meet_free = 0;
  int meet_rise = 0;
  int meet_mb = 0;
  bit barrier_meet = 1'b0;
  int barrier_held_fw = 0;
  int attach_checks = 0;
  int below_quota_checks = 0;

  // Stop of a function: an SQE taken in a cycle after the stop bit of its
  // function was high is dropped and its tag freed without a record.
  logic [NUM_FUNC-1:0] stop_before = '0;
  bit stop_random = 1'b0;
  int stop_hold_func = -1;
  int drop_wait[$];
  longint drop_taken[$];
  int drops = 0;
  int stop_meets = 0;
  int stop_passes = 0;
  int stop_most = 0;
  int drop_tag_id = -1;

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      regs_func_ns_attach[f*NS_ATTACH_W+:NS_ATTACH_W] = attach[f];
      regs_func_tag_quota[f*TAG_QUOTA_W+:TAG_QUOTA_W] = TAG_QUOTA_W'(quota[f]);
    end
  end

  // The SQE of the tb is offered in the cycle its count rises, so its epoch
  // is the one shown in that cycle, and held from then on.
  assign sqfetch_sqe_epoch = sqe_epoch_fixed ? sqe_epoch_value : tags_func_epoch[sqfetch_sqe_func];

  // a command leaves the barrier's set when freed or handed to firmware
  task automatic func_leave(input int id);
    int f = cmds[id].func;
    outstanding[f].delete(id);
    old_set[f].delete(id);
  endtask

  task automatic func_model_reset();
    foreach (func_count[f]) begin
      func_count[f] = 0;
      outstanding[f].delete();
      old_set[f].delete();
      strict[f] = 1'b0;
      quiet_edges[f] = 0;
    end
    free_delay1 = -1;
    free_delay2 = -1;
  endtask

  task automatic func_model_edge();
    int f;
    bit expect_io;
    bit expect_admin;
    // counts and room flags against the model
    for (f = 0; f < NUM_FUNC; f++) begin
      int shown = int'(tags_func_count[f*TAGCNT_W+:TAGCNT_W]);
      count_checks++;
      if (shown != func_count[f])
        fail($sformatf("function %0d count %0d expected %0d", f, shown, func_count[f]));
      expect_admin = func_count[f] < quota_seen[f];
      expect_io = func_count[f] + ((f == 0) ? 2 * RESERVE : RESERVE) < quota_seen[f];
      if (skip_room) continue;
      room_checks++;
      if (tags_func_room_admin[f] !== expect_admin)
        fail($sformatf(
             "function %0d admin room %b with count %0d quota %0d",
             f,
             tags_func_room_admin[f],
             func_count[f],
             quota_seen[f]
             ));
      if (tags_func_room_io[f] !== expect_io)
        fail($sformatf(
             "function %0d I/O room %b with count %0d quota %0d",
             f,
             tags_func_room_io[f],
             func_count[f],
             quota_seen[f]
             ));
      if (f == 0 && tags_pf_room_urgent !== (func_count[0] + RESERVE < quota_seen[0]))
        fail($sformatf(
             "PF urgent room %b with count %0d quota %0d",
             tags_pf_room_urgent,
             func_count[0],
             quota_seen[0]
             ));
      // ample room leaves seven bursts of 8 on top of the room
      if (tags_func_ample_admin[f] !== (func_count[f] + AMPLE <= quota_seen[f]) ||
          tags_func_ample_io[f] !== (func_count[f] + ((f == 0) ? 2 * RESERVE : RESERVE) + AMPLE <=
          quota_seen[f]))
        fail($sformatf(
             "function %0d ample admin %b I/O %b with count %0d quota %0d",
             f,
             tags_func_ample_admin[f],
             tags_func_ample_io[f],
             func_count[f],
             quota_seen[f]
             ));
      if (f == 0 && tags_pf_ample_urgent !== (func_count[0] + RESERVE + AMPLE <= quota_seen[0]))
        fail($sformatf(
             "PF urgent ample %b with count %0d quota %0d",
             tags_pf_ample_urgent,
             func_count[0],
             quota_seen[0]
             ));
      if (tags_func_room_io[f] && !tags_func_ample_io[f]) near_checks++;
    end

    // barrier: never set while a back end command held at the write is out,
    // and set soon once nothing held at the write is left
    for (f = 0; f < NUM_FUNC; f++) begin
      bit backend_old = 1'b0;
      bit held_old[int] = old_set[f];
      foreach (held_old[k]) if (old_backend.exists(k)) backend_old = 1'b1;
      if (cycle >= pulse_edge[f] + 2 && tags_func_barrier[f] && backend_old)
        fail($sformatf("function %0d barrier set with a command held at the write", f));
      if (tags_func_barrier[f] && cycle == pulse_edge[f] + 2)
        fail($sformatf("function %0d barrier not cleared by its write", f));
      if (cycle < pulse_edge[f] + 3 || (strict[f] ? old_set[f].size() : outstanding[f].size()) != 0)
        quiet_edges[f] = 0;
      else quiet_edges[f]++;
      if (quiet_edges[f] > 8 && !tags_func_barrier[f]) begin
        fail($sformatf("function %0d barrier still clear with nothing held at the write", f));
        quiet_edges[f] = 0;
      end
      if (quiet_edges[f] == 9 && strict[f] && outstanding[f].size() != 0) barrier_strict_checks++;
    end

    // same-cycle meetings of a write with the events of its function
    if (dut.u_func.tags_barrier_valid_q) begin
      f = int'(dut.u_func.tags_barrier_func_q);
      if (dut.u_func.tags_free_valid_q && dut.u_func.tags_free_func_q == f) meet_free++;
      if (dut.u_func.tags_mb_valid_q && dut.u_func.tags_mb_func_q == f) meet_mb++;
      if (sqfetch_cnt_inc_valid && sqfetch_cnt_inc_func == f) meet_rise++;
    end

    // apply this edge's events
    foreach (quota[f2]) quota_seen[f2] = quota[f2];
    if (free_delay2 >= 0) func_count[free_delay2]--;
    free_delay2 = free_delay1;
    free_delay1 = cq_free_valid ? cmds[tag_cmd[cq_free_tag]].func :
        (drop_tag_id >= 0) ? cmds[drop_tag_id].func : -1;
    if (cq_free_valid) func_leave(tag_cmd[cq_free_tag]);
    if (drop_tag_id >= 0) func_leave(drop_tag_id);
    if (sqfetch_cnt_inc_valid) begin
      f = int'(sqfetch_cnt_inc_func);
      func_count[f] += int'(sqfetch_cnt_inc_cnt);
      if (inc_cmd >= 0) begin
        cmds[inc_cmd].epoch = tags_func_epoch[f];
        sqe_epoch_fixed = 1'b1;
        sqe_epoch_value = tags_func_epoch[f];
        outstanding[f][inc_cmd] = 1'b1;
        if (cmds[inc_cmd].route != ROUTE_MB) old_backend[inc_cmd] = 1'b1;
      end else begin
        fake_epoch = tags_func_epoch[f];
        fake_key--;
        fake_key_open = fake_key;
        outstanding[f][fake_key] = 1'b1;
        old_backend[fake_key] = 1'b1;
      end
    end
    if (sqfetch_cnt_dec_valid) begin
      f = int'(sqfetch_cnt_dec_func);
      func_count[f] -= int'(sqfetch_cnt_dec_cnt);
      outstanding[f].delete(fake_key_open);
      old_set[f].delete(fake_key_open);
    end
    if (regs_func_barrier_valid) begin
      f = int'(regs_func_barrier_func);
      barrier_writes++;
      strict[f] = (old_set[f].size() == 0) && tags_func_barrier[f] && cycle > pulse_edge[f] + 3;
      old_set[f] = outstanding[f];
      pulse_edge[f] = cycle;
    end
    if (tags_xfer_func_valid) begin
      if (!xfer_answer_due) fail("function answer with no query");
      else if (tags_xfer_func !== FUNC_W'(cmds[xfer_pending].func))
        fail($sformatf("transfer function %0d for tag %0d", tags_xfer_func, cmds[xfer_pending].tag
             ));
      xfer_checks++;
      xfer_answer_due = 1'b0;
      xfer_pending = -1;
    end else if (xfer_answer_due) begin
      fail("no function answer in the cycle after the query");
      xfer_answer_due = 1'b0;
      xfer_pending = -1;
    end
    if (regs_xfer_func_rd_valid && regs_xfer_func_rd_ready) xfer_answer_due = 1'b1;
    skip_room = ctl_clear;
    if (ctl_clear) func_model_reset();
    foreach (tags_func_barrier[f3])
      if (tags_func_barrier[f3] && cycle == pulse_edge[f3] + 8) barrier_sets++;
  endtask

  // a barrier write of function f, with new attached namespaces if asked
  task automatic barrier_write(input int f, input bit new_attach, input logic [31:0] value);
    @(negedge clk);
    if (new_attach) attach[f] = value;
    regs_func_barrier_valid = 1'b1;
    regs_func_barrier_func  = FUNC_W'(f);
    @(negedge clk);
    regs_func_barrier_valid = 1'b0;
  endtask

  task automatic fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(input int pct);
    return ($urandom % 100) < pct;
  endfunction

  // decode rule of the specification
  function automatic int predict_route(input logic [SQE_W-1:0] sqe,
                                       input logic [CREDIT_CLS_W-1:0] cls, input int func);
    logic [7:0] opc = sqe[7:0];
    logic [1:0] fuse = sqe[9:8];
    logic [1:0] psdt = sqe[15:14];
    logic [31:0] nsid = sqe[63:32];
    logic [15:0] nlb = sqe[399:384];
    bit ns_active = (nsid >= 1) && (nsid <= NS_MAX) && regs_ns_active[nsid-1] &&
        attach[func][nsid-1];
    bit length_ok = ((nlb + 32'd1) * 512) <= 262144;
    if (cls == CRD_ADMIN || fuse != 2'b00 || psdt == 2'b11) return ROUTE_MB;
    if (opc == 8'h02 && ns_active && length_ok) return ROUTE_READ;
    if (opc == 8'h01 && ns_active && length_ok) return ROUTE_WRITE;
    if (opc == 8'h00 && (ns_active || (nsid == 32'hFFFF_FFFF && func == 0))) return ROUTE_FLUSH;
    return ROUTE_MB;
  endfunction

  // a Read with an SGL whose first descriptor is a Segment or Last Segment
  function automatic bit predict_held(input logic [SQE_W-1:0] sqe, input int route);
    logic [3:0] sgl1_type = sqe[319:316];
    return route == ROUTE_READ && sqe[15:14] != 2'b00 && (sgl1_type == 4'h2 || sgl1_type == 4'h3);
  endfunction

  function automatic logic [STATUS_W-1:0] expected_status(input int id);
    if (cmds[id].err) return {7'd0, cmds[id].err_sc};
    if (cmds[id].abort_code != 0) return STATUS_W'(cmds[id].abort_code);
    if (cmds[id].route == ROUTE_MB) return cmds[id].post_status;
    return cmds[id].be_status;
  endfunction

  function automatic bit window_match(input window_t w, input int id);
    return (cmds[id].sqid == w.sqid) && (!w.by_cid || cmds[id].sqe[31:16] == w.cid);
  endfunction

  function automatic logic [SC_W-1:0] random_error_code();
    case ($urandom % 5)
      0: return 8'h04;
      1: return 8'h13;
      2: return 8'h11;
      3: return 8'h0E;
      default: return 8'h0F;
    endcase
  endfunction

  // one random SQE on queue qid, qid < 0 picks one
  function automatic int new_command(input int qid, input bit hold);
    cmd_t c;
    logic [SQE_W-1:0] sqe;
    int pick;
    logic [31:0] nsid;
    logic [15:0] nlb;
    for (int w = 0; w < SQE_W / 32; w++) sqe[w*32+:32] = $urandom;
    if (qid < 0) qid = chance(20) ? 0 : rand_range(1, IO_QUEUES);
    pick = $urandom % 100;
    if (pick < 30) sqe[7:0] = 8'h02;
    else if (pick < 60) sqe[7:0] = 8'h01;
    else if (pick < 72) sqe[7:0] = 8'h00;
    else begin
      case ($urandom % 6)
        0: sqe[7:0] = 8'h04;
        1: sqe[7:0] = 8'h05;
        2: sqe[7:0] = 8'h09;
        3: sqe[7:0] = 8'h0C;
        4: sqe[7:0] = 8'h7F;
        default: sqe[7:0] = 8'h81;
      endcase
    end
    sqe[9:8] = chance(95) ? 2'b00 : 2'($urandom % 3 + 1);
    sqe[13:10] = 4'd0;
    pick = $urandom % 100;
    sqe[15:14] = (pick < 70) ? 2'b00 : (pick < 83) ? 2'b01 : (pick < 95) ? 2'b10 : 2'b11;
    if (sqe[15:14] == 2'b01 || sqe[15:14] == 2'b10) begin
      pick = $urandom % 100;
      if (pick < 35) sqe[319:316] = 4'h2;
      else if (pick < 65) sqe[319:316] = 4'h3;
    end
    sqe[31:16] = 16'(next_cid);
    next_cid++;
    pick = $urandom % 100;
    if (pick < 80) nsid = rand_range(1, NS_MAX);
    else if (pick < 86) nsid = 0;
    else if (pick < 93) nsid = 32'hFFFF_FFFF;
    else nsid = rand_range(NS_MAX + 1, 300);
    sqe[63:32] = nsid;
    pick = $urandom % 100;
    if (pick < 65) nlb = 16'(rand_range(0, 15));
    else if (pick < 80) nlb = 16'(rand_range(16, 511));
    else if (pick < 92) nlb = 16'd511;
    else if (pick < 96) nlb = 16'd512;
    else nlb = 16'(rand_range(513, 65535));
    sqe[399:384] = nlb;
    c = '{default: 0};
    c.sqe = sqe;
    c.sqid = 8'(qid);
    c.cqid = 8'($urandom);
    c.cls = (qid == 0) ? CRD_ADMIN : (chance(20) ? CRD_URGENT : CRD_NORMAL);
    // functions: a VF owns no pair 0, and its admin SQ is a global I/O pair
    c.func = 0;
    if (qid != 0 && NUM_VF > 0) begin
      if (force_func >= 0) c.func = force_func;
      else if (chance(vf_pct)) c.func = rand_range(1, NUM_VF);
    end
    c.local_qid = qid;
    if (c.func != 0) begin
      c.cls = chance(15) ? CRD_ADMIN : CRD_NORMAL;
      c.local_qid = (c.cls == CRD_ADMIN) ? 0 : rand_range(1, 255);
    end
    c.route = predict_route(sqe, c.cls, c.func);
    c.held = predict_held(sqe, c.route);
    c.prev_plain = -1;
    c.tag = -1;
    c.hold = hold || hold_sq[qid];
    cmds.push_back(c);
    send_list.push_back(cmds.size() - 1);
    return cmds.size() - 1;
  endfunction

  // a command with a given opcode on a given queue, other fields valid
  function automatic int directed_command(input int qid, input logic [7:0] opc, input bit hold);
    int saved = vf_pct;
    int id;
    vf_pct = 0;
    id = new_command(qid, hold);
    vf_pct = saved;
    cmds[id].sqe[7:0] = opc;
    cmds[id].sqe[15:8] = 8'h00;
    cmds[id].sqe[63:32] = 32'hFFFF_FFFF;
    cmds[id].route = predict_route(cmds[id].sqe, cmds[id].cls, cmds[id].func);
    cmds[id].held = predict_held(cmds[id].sqe, cmds[id].route);
    return id;
  endfunction

  // a Read that the hardware runs, with a Segment or Last Segment SGL1
  // a command of the PF, whose namespaces are all attached
  function automatic int pf_command(input int qid);
    int saved = vf_pct;
    int id;
    vf_pct = 0;
    id = new_command(qid, 1'b0);
    vf_pct = saved;
    return id;
  endfunction

  function automatic int held_read(input int qid, input bit last);
    int id = pf_command(qid);
    int nsid = 1;
    while (!regs_ns_active[nsid-1]) nsid++;
    cmds[id].sqe[7:0] = 8'h02;
    cmds[id].sqe[9:8] = 2'b00;
    cmds[id].sqe[15:14] = chance(50) ? 2'b01 : 2'b10;
    cmds[id].sqe[63:32] = 32'(nsid);
    cmds[id].sqe[399:384] = 16'(rand_range(0, 63));
    cmds[id].sqe[319:316] = last ? 4'h3 : 4'h2;
    cmds[id].route = predict_route(cmds[id].sqe, cmds[id].cls, cmds[id].func);
    cmds[id].held = predict_held(cmds[id].sqe, cmds[id].route);
    if (!cmds[id].held) $fatal(1, "held_read built a command that is not held");
    return id;
  endfunction

  // a command on an I/O queue that reaches the back end without a hold
  function automatic int plain_command(input int qid);
    int id = pf_command(qid);
    int nsid = 1;
    while (!regs_ns_active[nsid-1]) nsid++;
    case ($urandom % 3)
      0: cmds[id].sqe[7:0] = 8'h01;
      1: cmds[id].sqe[7:0] = 8'h00;
      default: cmds[id].sqe[7:0] = 8'h02;
    endcase
    cmds[id].sqe[15:8] = 8'h00;
    cmds[id].sqe[63:32] = 32'(nsid);
    cmds[id].sqe[399:384] = 16'(rand_range(0, 63));
    cmds[id].route = predict_route(cmds[id].sqe, cmds[id].cls, cmds[id].func);
    cmds[id].held = predict_held(cmds[id].sqe, cmds[id].route);
    return id;
  endfunction

  function automatic event_t make_event(input int kind, input int id, input int delay);
    event_t e;
    e = '{default: 0};
    e.kind = kind;
    e.id = id;
    e.due = cycle + delay;
    return e;
  endfunction

  // first event of a list that may go now
  function automatic int ready_event(ref event_t list[$]);
    foreach (list[i]) begin
      if (list[i].due <= cycle && !cmds[list[i].id].hold && !hold_all) return i;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------
  // checks of the dispatch channels

  task automatic take_tag(input int id, input int tag);
    if (cmds[id].tag >= 0) begin
      if (cmds[id].tag != tag)
        fail($sformatf("command %0d moved from tag %0d to %0d", id, cmds[id].tag, tag));
      return;
    end
    if (tag_cmd[tag] >= 0)
      fail($sformatf(
           "tag %0d given to command %0d while command %0d holds it", tag, id, tag_cmd[tag]));
    if (cmds[id].alloc_index < NUM_TAGS) begin
      fresh_dispatch_checks++;
      if (tag != cmds[id].alloc_index)
        fail($sformatf("fresh tag %0d for allocation %0d", tag, cmds[id].alloc_index));
    end
    cmds[id].tag = tag;
    tag_cmd[tag] = id;
    untagged_count--;
  endtask

  task automatic check_pwl();
    int id;
    logic [15:0] nlb;
    if (exp_pwl.size() == 0) begin
      fail("unexpected pointer load");
      return;
    end
    id = exp_pwl.pop_front();
    take_tag(id, int'(tags_pwl_tag));
    nlb = cmds[id].sqe[399:384];
    if (tags_pwl_dptr !== cmds[id].sqe[319:192]) fail("pointer load DPTR");
    if (tags_pwl_sgl !== (cmds[id].sqe[15:14] != 2'b00)) fail("pointer load SGL flag");
    if (tags_pwl_len !== LEN_W'((nlb + 1) * 512)) fail("pointer load length");
    if (tags_pwl_func !== FUNC_W'(cmds[id].func)) fail("pointer load function");
    if (tags_pwl_hold !== cmds[id].held)
      fail($sformatf("pointer load of tag %0d with hold %b", tags_pwl_tag, tags_pwl_hold));
    cmds[id].pwl_done  = 1'b1;
    cmds[id].pwl_cycle = cycle;
    // the walker's report, once per load with hold, in the cycle of the load
    // or some cycles later
    if (cmds[id].held) begin
      held_loaded++;
      if (held_loaded > held_most) held_most = held_loaded;
      if (!cmds[id].first_at_park) begin
        first_tags.push_back(int'(tags_pwl_tag));
        first_due.push_back(cycle + (cmds[id].first_fast ? rand_range(4, 6) : rand_range(
                            1, first_delay_max)));
      end
    end
  endtask

  task automatic check_rjob();
    int id;
    if (exp_rjob.size() == 0) begin
      fail("unexpected H2D job");
      return;
    end
    id = exp_rjob.pop_front();
    if (!cmds[id].pwl_done) fail("H2D job before the pointer load");
    if (int'(tags_rjob_tag) != cmds[id].tag) fail("H2D job tag");
    if (tags_rjob_func !== FUNC_W'(cmds[id].func)) fail("H2D job function");
    if (tags_rjob_len !== LEN_W'((cmds[id].sqe[399:384] + 1) * 512)) fail("H2D job length");
    cmds[id].rjob_done = 1'b1;
    rdma_events.push_back(make_event(KIND_RDMA, id, rand_range(1, max_delay)));
  endtask

  task automatic check_be();
    int id;
    event_t e;
    // A held Read leaves once its first line is reported, the rest in order.
    id = tag_cmd[be_cmd_tag[TAG_W-1:0]];
    if (id >= 0 && cmds[id].held && !cmds[id].dispatched) begin
      if (!cmds[id].first_reported)
        fail($sformatf("held Read on tag %0d before its report", cmds[id].tag));
      held_loaded--;
      held_dispatched++;
      check_turn(id);
      // a Read that another held Read overtook is no longer counted
      plain_since_ready.delete();
    end else if (exp_be.size() == 0) begin
      fail("unexpected back end command");
      return;
    end else begin
      id = exp_be.pop_front();
      foreach (plain_since_ready[h]) plain_since_ready[h]++;
    end
    cmds[id].be_cycle = cycle;
    if ((be_cmd_tag >> TAG_W) != 0) fail("back end tag has high bits set");
    if (cmds[id].route == ROUTE_FLUSH) take_tag(id, int'(be_cmd_tag[TAG_W-1:0]));
    else if (int'(be_cmd_tag[TAG_W-1:0]) != cmds[id].tag) fail("back end tag");
    if (cmds[id].route != ROUTE_FLUSH && !cmds[id].pwl_done)
      fail("back end command before its pointer");
    if (cmds[id].route == ROUTE_WRITE && !cmds[id].rjob_done)
      fail("back end Write before its H2D job");
    if ({be_cmd_read, be_cmd_write, be_cmd_flush} !==
        {cmds[id].route == ROUTE_READ, cmds[id].route == ROUTE_WRITE, cmds[id].route == ROUTE_FLUSH})
      fail($sformatf("back end opcode for route %0d", cmds[id].route));
    if (be_cmd_nsid !== cmds[id].sqe[63:32]) fail("back end NSID");
    if (be_cmd_func !== FUNC_W'(cmds[id].func)) fail("back end function");
    if (be_cmd_slba !== cmds[id].sqe[383:320]) fail("back end SLBA");
    if (be_cmd_nlb !== cmds[id].sqe[399:384]) fail("back end NLB");
    if (be_cmd_fua !== cmds[id].sqe[414]) fail("back end FUA");
    if (cmds[id].route == ROUTE_FLUSH) begin
      if (be_cmd_bytes !== 0) fail("Flush with a length");
    end else if (be_cmd_bytes !== LEN_W'((cmds[id].sqe[399:384] + 1) * 512))
      fail("back end length");
    cmds[id].dispatched = 1'b1;
    be_events.push_back(make_event(KIND_BE, id, rand_range(1, max_delay)));
    if (cmds[id].route == ROUTE_READ) begin
      e = make_event(KIND_WDMA, id, rand_range(1, max_delay));
      wdma_events.push_back(e);
    end
  endtask

  // A parked Read that is reported waits for at most the command already at the
  // port, two commands of S1 that reach S2 while the Read passes H0, the take
  // and the RAM read, and one command of S1 that wins the turn. The count runs
  // from the report, or from two cycles after the command ahead of it left S2.
  task automatic check_turn(input int id);
    if (!turn_check || !plain_since_ready.exists(id)) return;
    turn_checks++;
    if (plain_since_ready[id] > turn_worst) turn_worst = plain_since_ready[id];
    if (plain_since_ready[id] > 4)
      fail($sformatf(
           "held Read on tag %0d waited for %0d other commands after it was ready",
           cmds[id].tag,
           plain_since_ready[id]
           ));
    plain_since_ready.delete(id);
  endtask

  // start counting once the Read is both reported and parked in the model
  task automatic held_ready_watch();
    foreach (cmds[i]) begin
      longint ready;
      if (!cmds[i].held || cmds[i].dispatched || !cmds[i].first_reported || !cmds[i].pwl_done)
        continue;
      if (plain_since_ready.exists(i)) continue;
      if (cmds[i].prev_plain >= 0 && !cmds[cmds[i].prev_plain].dispatched) continue;
      ready = cmds[i].first_cycle;
      if (cmds[i].pwl_cycle + 1 > ready) ready = cmds[i].pwl_cycle + 1;
      if (cmds[i].prev_plain >= 0 && cmds[cmds[i].prev_plain].be_cycle + 1 > ready)
        ready = cmds[cmds[i].prev_plain].be_cycle + 1;
      if (cycle >= ready) plain_since_ready[i] = 0;
    end
  endtask

  task automatic check_mb();
    int id;
    int xfers;
    event_t e;
    if (exp_mb.size() == 0) begin
      fail("unexpected mailbox entry");
      return;
    end
    id = exp_mb.pop_front();
    take_tag(id, int'(tags_mb_tag));
    if (tags_mb_sqid !== cmds[id].sqid) fail("mailbox SQID");
    if (tags_mb_func !== FUNC_W'(cmds[id].func)) fail("mailbox function");
    if (tags_mb_local_sqid !== QID_W'(cmds[id].local_qid)) fail("mailbox local SQID");
    cmds[id].mb_fired = 1'b1;
    func_leave(id);
    if (tags_mb_sqe !== cmds[id].sqe) fail("mailbox SQE changed");
    cmds[id].dispatched = 1'b1;
    // firmware transfers first, the post once they have started
    xfers = (id == pair_id) ? 9 : $urandom % 10;
    if (xfers < 2 || xfers == 9) begin
      e = make_event(KIND_XFER, id, rand_range(1, max_delay));
      xfer_events.push_back(e);
      cmds[id].xfers_left++;
    end
    if ((xfers >= 2 && xfers < 4) || xfers == 9) begin
      e = make_event(KIND_XFER, id, rand_range(1, max_delay));
      e.d2h = 1'b1;
      xfer_events.push_back(e);
      cmds[id].xfers_left++;
    end
    if (cmds[id].xfers_left == 0)
      post_events.push_back(make_event(KIND_POST, id, rand_range(1, max_delay)));
  endtask

  // ---------------------------------------------------------------------
  // checks of the completion side

  task automatic check_record();
    int id = tag_cmd[tags_rec_tag];
    logic [STATUS_W-1:0] status;
    if (id < 0) begin
      fail($sformatf("record for free tag %0d", tags_rec_tag));
      return;
    end
    if (replay_expect >= 0) begin
      if (!tags_rec_replay || int'(tags_rec_tag) != replay_expect)
        fail($sformatf("replay of tag %0d not answered first", replay_expect));
      replay_expect = -1;
    end
    if (!cmds[id].finished)
      fail($sformatf("record for tag %0d before its last event", tags_rec_tag));
    if (tags_rec_replay) begin
      if (!cmds[id].recorded) fail("replay before the first record");
      replays++;
    end else begin
      if (cmds[id].recorded) fail($sformatf("second record for tag %0d", tags_rec_tag));
      cmds[id].recorded = 1'b1;
      records++;
    end
    status = expected_status(id);
    // an abort that raced with the command's end may or may not have marked it
    if (cmds[id].abort_maybe && !cmds[id].err && cmds[id].abort_code == 0) begin
      if (tags_rec_replay) status = cmds[id].first_status;
      else if (tags_rec_status === STATUS_W'(SC_ABORT_REQ)) begin
        status = tags_rec_status;
        raced_aborts++;
      end
    end
    if (!tags_rec_replay) cmds[id].first_status = tags_rec_status;
    if (cmds[id].abort_code != 0 && !cmds[id].err) aborted_records++;
    if (tags_rec_status !== status)
      fail($sformatf(
           "tag %0d status %h expected %h (route %0d err %0d abort %0d)",
           tags_rec_tag,
           tags_rec_status,
           status,
           cmds[id].route,
           cmds[id].err,
           cmds[id].abort_code
           ));
    if (tags_rec_sqid !== cmds[id].sqid) fail("record SQID");
    if (tags_rec_local_sqid !== QID_W'(cmds[id].local_qid)) fail("record local SQID");
    if (tags_rec_cqid !== cmds[id].cqid) fail("record CQID");
    if (tags_rec_cid !== cmds[id].sqe[31:16]) fail("record CID");
    if (cmds[id].route == ROUTE_MB) begin
      if (tags_rec_dw0 !== cmds[id].dw0 || tags_rec_dw1 !== cmds[id].dw1) fail("record DW0 or DW1");
    end else if (tags_rec_dw0 !== 0 || tags_rec_dw1 !== 0) fail("back end record with DW0 or DW1");
    // park some, free the rest
    if (allow_park && chance(15)) begin
      park_list.push_back(int'(tags_rec_tag));
      park_due.push_back(cycle + rand_range(1, 30));
    end else begin
      free_list_id.push_back(int'(tags_rec_tag));
      free_list_due.push_back(cycle + rand_range(1, 20));
    end
  endtask

  // A record shows in the cycle after its table read, and no table read may
  // start for the tag that the copy of the list read register holds.
  task automatic list_check_record();
    int tag = int'(tags_rec_tag);
    if (list_copy_q && list_copy_tag_q == tag)
      fail($sformatf("record of tag %0d read while its list read waits on the host port", tag));
    if (list_copy_q) list_record_checks++;
    if (!tags_rec_replay && list_show_min.exists(tag)) begin
      if (cycle < list_show_min[tag] || cycle > list_show_max[tag])
        fail($sformatf(
             "record of tag %0d at cycle %0d, expected from %0d to %0d",
             tag,
             cycle,
             list_show_min[tag],
             list_show_max[tag]
             ));
      if (tags_rec_due !== list_show_due[tag] || tags_rec_late !== list_show_late[tag])
        fail($sformatf(
             "record of tag %0d at cycle %0d, due %0b late %0b, expected due %0b late %0b",
             tag,
             cycle,
             tags_rec_due,
             tags_rec_late,
             list_show_due[tag],
             list_show_late[tag]
             ));
      list_show_min.delete(tag);
      list_show_max.delete(tag);
      list_show_due.delete(tag);
      list_show_late.delete(tag);
      list_dir_checks++;
    end
    if (!tags_rec_replay && list_released.exists(tag)) begin
      int id = tag_cmd[tag];
      longint lost = cycle - 1 - list_released[tag];
      if (id >= 0 && !cmds[id].err && cmds[id].abort_code == 0 && !cmds[id].abort_maybe &&
          cmds[id].abort_seen == 0) begin
        list_mark_checks++;
        if (lost >= 2) list_late_marks++;
        if (tags_rec_due !== 1'b1 || tags_rec_late !== (lost >= 2))
          fail($sformatf(
               "record of tag %0d read %0d cycles after its release, due %0b late %0b",
               tag,
               lost,
               tags_rec_due,
               tags_rec_late
               ));
      end
      list_released.delete(tag);
    end
  endtask

  task automatic check_event();
    int tag = int'(tags_ev_data[TAG_W-1:0]);
    int id = tag_cmd[tag];
    error_events++;
    if (tags_ev_data[63:56] != EV_CMD_ERR) fail("event code");
    if (id < 0 || !cmds[id].err || !cmds[id].finished || cmds[id].evented) begin
      fail($sformatf("command error event for tag %0d not expected", tag));
      return;
    end
    cmds[id].evented = 1'b1;
    if (tags_ev_data[23:16] !== cmds[id].sqid) fail("event SQID");
    if (tags_ev_data[15:10] !== FUNC_W'(cmds[id].func)) fail("event function");
    if (tags_ev_data[39:24] !== cmds[id].sqe[31:16]) fail("event CID");
    if (tags_ev_data[54:40] !== expected_status(id)) fail("event status");
  endtask

  // ---------------------------------------------------------------------
  // event effects in the model

  task automatic apply_be(input int tag, input logic [STATUS_W-1:0] status);
    int id = tag_cmd[tag];
    if (id < 0 || !(cmds[id].need & NEED_BE)) begin
      fail($sformatf(
           "done for tag %0d not at the back end (command %0d route %0d func %0d cls %0d need %0d)",
           tag,
           id,
           (id >= 0) ? cmds[id].route : -1,
           (id >= 0) ? cmds[id].func : -1,
           (id >= 0) ? cmds[id].cls : -1,
           (id >= 0) ? cmds[id].need : -1
           ));
      return;
    end
    cmds[id].be_status = status;
    cmds[id].need &= ~NEED_BE;
    touched.push_back(id);
  endtask

  task automatic apply_fin(input int tag, input bit fw, input bit d2h, input bit err,
                           input logic [SC_W-1:0] sc);
    int id = tag_cmd[tag];
    int bit_needed = fw ? (d2h ? NEED_D2H : NEED_H2D) : NEED_MOVER;
    if (id < 0 || !(cmds[id].need & bit_needed)) begin
      fail($sformatf("mover finish for tag %0d not expected", tag));
      return;
    end
    cmds[id].need &= ~bit_needed;
    if (err && !cmds[id].err) begin
      cmds[id].err = 1'b1;
      cmds[id].err_sc = sc;
    end
    touched.push_back(id);
  endtask

  // ---------------------------------------------------------------------
  // cycle model: sample every channel, update the model, drive the next cycle

  int meet_event_index;

  always @(posedge clk) begin
    int id;
    event_t e;
    cycle++;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
    if (rst_n && !model_off) begin
      touched.delete();

      // the tag free of a dropped SQE, seen inside the unit since it has no port
      drop_tag_id = -1;
      if (dut.tags_drop_free_valid) begin
        if (drop_wait.size() == 0) fail("tag freed for a drop with no SQE dropped");
        else begin
          automatic int tag = int'(dut.tags_drop_free_tag);
          drop_tag_id = drop_wait.pop_front();
          void'(drop_taken.pop_front());
          if (tag_cmd[tag] >= 0)
            fail($sformatf("drop frees tag %0d of command %0d", tag, tag_cmd[tag]));
          if (cmds[drop_tag_id].alloc_index < NUM_TAGS && tag != cmds[drop_tag_id].alloc_index)
            fail($sformatf(
                 "dropped SQE on fresh tag %0d for allocation %0d",
                 tag,
                 cmds[drop_tag_id].alloc_index
                 ));
          if (cq_free_valid) fail("drop free in the cycle of a free from nd_cq");
        end
      end
      if (drop_taken.size() != 0 && cycle > drop_taken[0] + 12 + NUM_TAGS)
        fail("dropped SQE not freed");
      func_model_edge();
      if (drop_tag_id >= 0) begin
        cmds[drop_tag_id].freed = 1'b1;
        cmds[drop_tag_id].recorded = 1'b1;
        in_use_count--;
        untagged_count--;
        exp_free_cls.push_back(cmds[drop_tag_id].cls);
        queue_count[cmds[drop_tag_id].sqid]--;
        drops++;
      end

      // idle outputs against the model state of the previous cycle
      if (tags_idle && in_use_count != 0) fail("tags_idle with tags in use");
      if (tags_hw_idle) begin
        if (untagged_count != 0) fail("tags_hw_idle with an SQE in dispatch");
        foreach (tag_cmd[t]) begin
          if (tag_cmd[t] >= 0 && !(cmds[tag_cmd[t]].route == ROUTE_MB &&
              cmds[tag_cmd[t]].dispatched && (cmds[tag_cmd[t]].need & NEED_POST)))
            fail($sformatf("tags_hw_idle while tag %0d is with the hardware", t));
        end
      end

      // abort marks from a controller reset, before this cycle's joins
      if (ctl_abort_all) begin
        foreach (cmds[i]) begin
          if (cmds[i].accepted && !cmds[i].finished && !cmds[i].freed && cmds[i].abort_code == 0)
            cmds[i].abort_code = 8;
        end
      end

      // firmware aborts during traffic, and the commands a directed one names
      if (regs_abort_valid && regs_abort_ready) begin
        window_t w;
        w.sqid = int'(regs_abort_sqid);
        w.by_cid = regs_abort_by_cid;
        w.cid = int'(regs_abort_cid);
        w.start = cycle;
        if (storm_pending) begin
          windows.push_back(w);
          foreach (cmds[i]) begin
            if (cmds[i].accepted && !cmds[i].finished && cmds[i].abort_seen == 0 && window_match(
                    w, i
                ))
              cmds[i].abort_seen = cycle;
          end
        end
        if (stage1_watch) begin
          stage1_take = cycle;
          stage1_named.delete();
          foreach (cmds[i]) begin
            if (cmds[i].accepted && !cmds[i].finished && window_match(w, i)) stage1_named[i] = 1'b1;
          end
          if (dut.tags_new_valid && !dut.tags_new_grant) stage1_held_writes++;
        end
      end

      // SQE taken
      if (sqfetch_sqe_valid && sqfetch_sqe_ready) begin
        id = send_list.pop_front();
        untagged_count++;
        cmds[id].accepted = 1'b1;
        cmds[id].take_cycle = cycle;
        cmds[id].alloc_index = alloc_count++;
        if (stop_before[cmds[id].func]) begin
          cmds[id].dropped = 1'b1;
          cmds[id].route   = -1;
          drop_wait.push_back(id);
          drop_taken.push_back(cycle);
        end else if (ctl_func_stop[cmds[id].func]) begin
          stop_meets++;
        end else if (|ctl_func_stop) begin
          stop_passes++;
        end
        in_use_count++;
        case (cmds[id].route)
          ROUTE_MB: begin
            cmds[id].need = NEED_POST;
            exp_mb.push_back(id);
          end
          ROUTE_FLUSH: begin
            cmds[id].need = NEED_BE;
            exp_be.push_back(id);
          end
          ROUTE_WRITE: begin
            cmds[id].need = NEED_BE | NEED_MOVER;
            exp_pwl.push_back(id);
            exp_rjob.push_back(id);
            exp_be.push_back(id);
          end
          -1: begin
            cmds[id].need = 0;
          end
          default: begin
            cmds[id].need = NEED_BE | NEED_MOVER;
            exp_pwl.push_back(id);
            if (!cmds[id].held) exp_be.push_back(id);
          end
        endcase
        if (cmds[id].route != ROUTE_MB && !cmds[id].dropped) begin
          if (cmds[id].held) cmds[id].prev_plain = last_plain;
          else last_plain = id;
        end
      end

      // dispatch channels
      if (tags_pwl_valid && tags_pwl_ready) check_pwl();

      // first line reports of the walker, possibly in the cycle of the load
      if (ptrwalk_first_valid) begin
        id = tag_cmd[ptrwalk_first_tag];
        if (id < 0 || !cmds[id].held || !cmds[id].pwl_done || cmds[id].first_reported)
          fail($sformatf("walker report for tag %0d not expected", ptrwalk_first_tag));
        else begin
          cmds[id].first_reported = 1'b1;
          cmds[id].first_cycle = cycle;
          reports_at_park += (cycle == cmds[id].pwl_cycle);
        end
      end
      if (tags_mb_valid && tags_mb_ready) check_mb();
      if (tags_rjob_valid && tags_rjob_ready) check_rjob();
      if (be_cmd_valid && be_cmd_ready) check_be();
      if (turn_check) held_ready_watch();

      // events into the join
      if (regs_xfer_start_valid) begin
        id = tag_cmd[regs_xfer_start_tag];
        cmds[id].need |= regs_xfer_start_d2h ? NEED_D2H : NEED_H2D;
        cmds[id].xfers_left--;
        e = make_event(
          regs_xfer_start_d2h ? KIND_WDMA : KIND_RDMA,
          id,
          (id == pair_id) ? 1000000 : rand_range(
            1, max_delay)
        );
        e.fw = 1'b1;
        e.d2h = regs_xfer_start_d2h;
        if (regs_xfer_start_d2h) wdma_events.push_back(e);
        else rdma_events.push_back(e);
        if (cmds[id].xfers_left == 0)
          post_events.push_back(make_event(KIND_POST, id, rand_range(1, max_delay)));
      end
      if (be_done_valid && be_done_ready) apply_be(int'(be_done_tag), be_done_status);
      if (rdma_fin_valid)
        apply_fin(int'(rdma_fin_tag), rdma_fin_fw, 1'b0, rdma_fin_err, rdma_fin_sc);
      if (wdma_fin_valid)
        apply_fin(int'(wdma_fin_tag), wdma_fin_fw, 1'b1, wdma_fin_err, wdma_fin_sc);
      if (regs_post_valid && regs_post_ready) begin
        id = tag_cmd[regs_post_tag];
        if (id < 0 || !(cmds[id].need & NEED_POST)) fail("post not expected");
        else begin
          cmds[id].post_status = regs_post_status;
          cmds[id].dw0 = regs_post_dw0;
          cmds[id].dw1 = regs_post_dw1;
          cmds[id].need &= ~NEED_POST;
          touched.push_back(id);
        end
      end
      // The copy names the read of the next cycle's J1, so a tag whose list
      // read leaves the port now is released in the next cycle.
      foreach (list_waiting[tag]) begin
        if (!(rd_list_next_valid && int'(rd_list_next_tag) == tag)) list_released[tag] = cycle + 1;
      end
      foreach (list_released[tag]) if (list_waiting.exists(tag)) list_waiting.delete(tag);
      if (dut.u_join.u_finish.tags_list_wait_in && dut.u_join.u_finish.tags_list_wait_valid_q)
        list_seconds++;
      if (dut.u_join.u_finish.tags_list_push) list_pushes++;
      finished_now = 0;
      foreach (touched[i]) begin
        if (cmds[touched[i]].need == 0 && !cmds[touched[i]].finished) begin
          cmds[touched[i]].finished = 1'b1;
          if (cmds[touched[i]].abort_seen != 0) begin
            if (cycle > cmds[touched[i]].abort_seen + SCAN_WAIT) cmds[touched[i]].abort_code = 7;
            else cmds[touched[i]].abort_maybe = 1'b1;
          end
          finished_now++;
          unrecorded++;
          last_finished = touched[i];
          if (rd_list_next_valid && int'(rd_list_next_tag) == cmds[touched[i]].tag) begin
            list_held_finishes++;
            list_waiting[cmds[touched[i]].tag] = 1'b1;
          end
        end
      end

      // completion side
      // A data write response goes ahead of a done of the same cycle and of
      // the pending pick, so each Read shows two cycles after its response.
      if (order_flush >= 0 && (cycle == order_cycle + 2 || cycle == order_cycle + 3)) begin
        automatic int want = (cycle == order_cycle + 2) ? order_read : order_next;
        order_checks++;
        if (!tags_rec_valid || tags_rec_replay || int'(tags_rec_tag) != cmds[want].tag)
          fail($sformatf(
               "record of Read tag %0d not two cycles after its data response", cmds[want].tag));
        else if (!tags_rec_due || tags_rec_late)
          fail($sformatf("record of Read tag %0d not marked due alone", cmds[want].tag));
      end
      // the Flush leaves from the pending vector and has no bound
      if (order_flush >= 0 && tags_rec_valid && int'(tags_rec_tag) == cmds[order_flush].tag) begin
        order_checks++;
        if (tags_rec_due || tags_rec_late)
          fail($sformatf("record of Flush tag %0d marked due or late", tags_rec_tag));
      end
      if (fast_expect >= 0) begin
        fast_checks++;
        if (!tags_rec_valid || tags_rec_replay || int'(tags_rec_tag) != cmds[fast_expect].tag)
          fail($sformatf(
               "record of tag %0d not two cycles after its last event", cmds[fast_expect].tag));
        fast_expect = -1;
      end
      if (tags_ev_valid) check_event();
      // the error event follows the first showing of a fresh record by a cycle
      if (event_expect >= 0) begin
        if (!cmds[event_expect].evented)
          fail($sformatf(
               "tag %0d: transfer error without its event a cycle after the record",
               cmds[event_expect].tag
               ));
        event_expect = -1;
      end
      if (tags_rec_valid && !record_shown && !tags_rec_replay && tag_cmd[tags_rec_tag] >= 0)
        if (cmds[tag_cmd[tags_rec_tag]].err) event_expect = tag_cmd[tags_rec_tag];
      if (tags_rec_valid && !record_shown) list_check_record();
      if (tags_rec_valid && tags_rec_replay && (tags_rec_due || tags_rec_late))
        fail($sformatf("replay of tag %0d marked due or late", tags_rec_tag));
      if (tags_rec_valid && tags_rec_late && !tags_rec_due)
        fail($sformatf("record of tag %0d late but not due", tags_rec_tag));
      record_shown = tags_rec_valid && !tags_rec_ready;
      if (tags_rec_valid && tags_rec_ready) begin
        if (!tags_rec_replay) unrecorded--;
        check_record();
      end
      // With nothing ahead of it, the record follows the registered last event
      // at once, so it shows two cycles after the event at the port. Records
      // with an error or abort take a status fix and are not timed.
      if (fast_wait >= 0 && unrecorded == 1 && (!tags_rec_valid || tags_rec_ready) && !cq_rpl_valid)
        fast_expect = fast_wait;
      fast_wait = -1;
      if (finished_now == 1 && unrecorded == 1 && !list_random && !list_dir_on &&
          !cmds[last_finished].err &&
          cmds[last_finished].abort_code == 0 && !cmds[last_finished].abort_maybe &&
          cmds[last_finished].abort_seen == 0)
        fast_wait = last_finished;
      if (cq_rpl_valid && cq_rpl_ready) replay_expect = int'(cq_rpl_tag);
      if (cq_free_valid) begin
        id = tag_cmd[cq_free_tag];
        cmds[id].freed = 1'b1;
        tag_cmd[cq_free_tag] = -1;
        in_use_count--;
        exp_free_cls.push_back(cmds[id].cls);
        queue_count[cmds[id].sqid]--;
      end
      if (tags_free_valid) begin
        if (exp_free_cls.size() == 0) fail("tag credit returned with no free");
        else if (tags_free_cls !== exp_free_cls.pop_front()) fail("credit class of a freed tag");
        credits_used--;
      end
      if (sqfetch_cnt_inc_valid) queue_count[sqfetch_cnt_inc_qid] += sqfetch_cnt_inc_cnt;
      stop_before = ctl_func_stop;
      if ($countones(ctl_func_stop) > stop_most) stop_most = $countones(ctl_func_stop);
      // a lowered count shows one cycle after its event, a raised one at once
      if (dec_late_valid) queue_count[dec_late_qid] -= dec_late_cnt;
      dec_late_valid = sqfetch_cnt_dec_valid;
      dec_late_qid = int'(sqfetch_cnt_dec_qid);
      dec_late_cnt = int'(sqfetch_cnt_dec_cnt);

      list_copy_q = list_next_q;
      list_copy_tag_q = list_next_tag_q;
      list_next_q = rd_list_next_valid;
      list_next_tag_q = int'(rd_list_next_tag);

      if (be_cmd_valid && be_cmd_ready && held_log_on) begin
        id = tag_cmd[be_cmd_tag[TAG_W-1:0]];
        if (id >= 0 && cmds[id].held) held_log.push_back(int'(be_cmd_tag[TAG_W-1:0]));
      end
    end
    if (!model_off) drive_next();
  end

  // ---------------------------------------------------------------------
  // drivers for the next cycle

  bit sqe_pending = 1'b0;

  task automatic drive_next();
    int index;
    // SQE source with tag credits
    sqfetch_cnt_inc_valid <= 1'b0;
    sqfetch_cnt_dec_valid <= 1'b0;
    if (sqfetch_sqe_valid && sqfetch_sqe_ready) sqe_pending = 1'b0;
    if (!sqe_pending && rst_n && send_list.size() != 0 && credits_used < NUM_TAGS && chance(
            send_pct
        )) begin
      int id = send_list[0];
      sqe_pending = 1'b1;
      credits_used++;
      sqfetch_sqe_qid <= cmds[id].sqid;
      sqfetch_sqe_cqid <= cmds[id].cqid;
      sqfetch_sqe_cls <= cmds[id].cls;
      sqfetch_sqe_data <= cmds[id].sqe;
      sqfetch_sqe_func <= FUNC_W'(cmds[id].func);
      sqfetch_sqe_local_qid <= QID_W'(cmds[id].local_qid);
      sqe_epoch_fixed <= 1'b0;
      sqfetch_cnt_inc_valid <= 1'b1;
      sqfetch_cnt_inc_qid <= cmds[id].sqid;
      sqfetch_cnt_inc_func <= FUNC_W'(cmds[id].func);
      sqfetch_cnt_inc_cnt <= 4'd1;
      inc_cmd <= id;
    end else if (rst_n && allow_fake && fake_dec_qid < 0 && chance(1)) begin
      // a failed fetch raises and then lowers a count
      fake_dec_qid = rand_range(0, IO_QUEUES);
      fake_dec_cnt = rand_range(1, 8);
      fake_dec_due = cycle + rand_range(1, 10);
      fake_func = (NUM_VF > 0 && chance(vf_pct)) ? rand_range(1, NUM_VF) : 0;
      inc_cmd <= -1;
      sqfetch_cnt_inc_valid <= 1'b1;
      sqfetch_cnt_inc_func <= FUNC_W'(fake_func);
      sqfetch_cnt_inc_qid <= 8'(fake_dec_qid);
      sqfetch_cnt_inc_cnt <= 4'(fake_dec_cnt);
    end else if (fake_dec_qid >= 0 && cycle >= fake_dec_due) begin
      sqfetch_cnt_dec_valid <= 1'b1;
      sqfetch_cnt_dec_func  <= FUNC_W'(fake_func);
      sqfetch_cnt_dec_epoch <= fake_epoch;
      sqfetch_cnt_dec_qid   <= 8'(fake_dec_qid);
      sqfetch_cnt_dec_cnt   <= 4'(fake_dec_cnt);
      fake_dec_qid = -1;
    end
    sqfetch_sqe_valid <= sqe_pending;

    // stop bits of the VFs, rising and falling at random or one held high
    if (rst_n && NUM_VF > 0) begin
      logic [NUM_FUNC-1:0] stop_next = ctl_func_stop;
      if (stop_random && chance(4)) stop_next[rand_range(1, NUM_VF)] ^= 1'b1;
      if (!stop_random && stop_hold_func < 0) stop_next = '0;
      if (stop_hold_func > 0) begin
        stop_next = '0;
        stop_next[stop_hold_func] = 1'b1;
      end
      // a stop rising in the cycle the next SQE may be taken
      if (stop_random && sqe_pending && cmds[send_list[0]].func != 0 && chance(10))
        stop_next[cmds[send_list[0]].func] = 1'b1;
      ctl_func_stop <= stop_next;
    end

    // barrier writes, quota changes and function queries during traffic
    regs_func_barrier_valid <= 1'b0;
    if (rst_n && barrier_random && chance(1)) begin
      regs_func_barrier_valid <= 1'b1;
      regs_func_barrier_func  <= FUNC_W'(rand_range(0, NUM_VF));
    end else if (rst_n && barrier_meet && free_delay1 >= 0 && chance(30)) begin
      // meets the free of this edge at its registered fall
      regs_func_barrier_valid <= 1'b1;
      regs_func_barrier_func  <= FUNC_W'(free_delay1);
    end else if (rst_n && barrier_meet && send_list.size() != 0 && chance(10)) begin
      regs_func_barrier_valid <= 1'b1;
      regs_func_barrier_func  <= FUNC_W'(cmds[send_list[0]].func);
    end
    if (rst_n && quota_random && chance(2)) quota[rand_range(0, NUM_VF)] <= rand_range(0, NUM_TAGS);
    if (regs_xfer_func_rd_valid && regs_xfer_func_rd_ready) regs_xfer_func_rd_valid <= 1'b0;
    else if (!regs_xfer_func_rd_valid && xfer_pending < 0 && xfer_random && chance(5)) begin
      foreach (tag_cmd[t]) begin
        if (tag_cmd[t] >= 0 && !cmds[tag_cmd[t]].finished && chance(20)) begin
          xfer_pending = tag_cmd[t];
          regs_xfer_func_rd_valid <= 1'b1;
          regs_xfer_func_rd_tag   <= TAG_W'(t);
          break;
        end
      end
    end

    // ready of the dispatch channels
    tags_pwl_ready <= chance(ready_pct);
    tags_rjob_ready <= chance(ready_pct);
    tags_mb_ready <= chance(ready_pct);
    be_cmd_ready <= (be_ready_every != 0) ? ((cycle + 1) % be_ready_every == 0) : chance(
        be_ready_pct
    );
    list_stall = list_stall_at.exists(cycle + 1);
    tags_rec_ready <= (chance(
        rec_ready_pct
    ) && !(meet_id >= 0 && cycle + 1 >= meet_done_cycle && cycle + 1 <= meet_done_cycle + 4) ||
        (order_flush >= 0 && cycle + 1 >= order_cycle) || list_dir_on) && !list_stall;

    // walker reports, one per cycle. A held Read whose load waits now and is
    // taken next cycle may get its report in that cycle.
    ptrwalk_first_valid <= 1'b0;
    index = -1;
    park_report = 1'b0;
    if (tags_pwl_valid && !tags_pwl_ready && exp_pwl.size() != 0 && cmds[exp_pwl[0]].held &&
        !first_hold_all && chance(
            park_report_pct
        )) begin
      tags_pwl_ready <= 1'b1;
      ptrwalk_first_valid <= 1'b1;
      ptrwalk_first_tag <= tags_pwl_tag;
      cmds[exp_pwl[0]].first_at_park = 1'b1;
      park_report = 1'b1;
    end
    foreach (first_tags[i]) begin
      if (index < 0 && first_due[i] <= cycle &&
          (!first_hold_all || cmds[tag_cmd[first_tags[i]]].first_fast))
        index = i;
    end
    if (index >= 0 && !park_report) begin
      ptrwalk_first_valid <= 1'b1;
      ptrwalk_first_tag   <= TAG_W'(first_tags[index]);
      first_tags.delete(index);
      first_due.delete(index);
    end

    // back end done, one per cycle, in any order
    be_done_valid <= 1'b0;
    if (meet_id >= 0 && cycle + 1 == meet_done_cycle) begin
      foreach (be_events[i]) if (be_events[i].id == meet_id) meet_event_index = i;
      be_done_valid <= 1'b1;
      be_done_tag <= BE_TAG_W'(cmds[meet_id].tag);
      be_done_status <= 15'h0000;
      be_events.delete(meet_event_index);
    end else if (order_flush >= 0 && cycle + 1 == order_cycle - 3) begin
      order_be(order_read);
    end else if (order_flush >= 0 && cycle + 1 == order_cycle - 2) begin
      order_be(order_next);
    end else if (order_flush >= 0 && cycle + 1 == order_cycle) begin
      order_be(order_flush);
    end else if (list_dir_on) begin
      if (list_be_at.exists(cycle + 1)) order_be(list_be_at[cycle+1]);
    end else begin
      index = ready_event(be_events);
      if (index >= 0 && chance(80)) begin
        e_take(be_events, index, KIND_BE);
      end
    end
    ctl_abort_all  <= (meet_id >= 0 && cycle + 1 == meet_abort_cycle);

    // mover finishes
    rdma_fin_valid <= 1'b0;
    wdma_fin_valid <= 1'b0;
    if (pair_id >= 0 && cycle + 1 == pair_cycle) begin
      // both firmware transfers of one tag fail in the same cycle
      foreach (rdma_events[i]) if (rdma_events[i].id == pair_id) index = i;
      rdma_events.delete(index);
      foreach (wdma_events[i]) if (wdma_events[i].id == pair_id) index = i;
      wdma_events.delete(index);
      rdma_fin_valid <= 1'b1;
      rdma_fin_tag <= TAG_W'(cmds[pair_id].tag);
      rdma_fin_fw <= 1'b1;
      rdma_fin_err <= 1'b1;
      rdma_fin_sc <= SC_DATA_XFER_ERR;
      wdma_fin_valid <= 1'b1;
      wdma_fin_tag <= TAG_W'(cmds[pair_id].tag);
      wdma_fin_fw <= 1'b1;
      wdma_fin_err <= 1'b1;
      wdma_fin_sc <= SC_PRP_OFFSET;
    end else if (late_id >= 0 && cycle + 1 == late_cycle) begin
      // an nd_rdma error, which takes the table port from the next new entry
      drop_event(rdma_events, late_id);
      rdma_fin_valid <= 1'b1;
      rdma_fin_tag <= TAG_W'(cmds[late_id].tag);
      rdma_fin_fw <= 1'b0;
      rdma_fin_err <= 1'b1;
      rdma_fin_sc <= SC_DATA_XFER_ERR;
      late_id = -1;
    end else if (order_flush >= 0 && cycle + 1 == order_cycle) begin
      order_wdma(order_read);
    end else if (order_flush >= 0 && cycle + 1 == order_cycle + 1) begin
      order_wdma(order_next);
    end else if (list_dir_on) begin
      if (list_rdma_at.exists(cycle + 1)) order_rdma(list_rdma_at[cycle+1]);
      if (list_wdma_at.exists(cycle + 1)) order_wdma(list_wdma_at[cycle+1]);
    end else begin
      index = ready_event(rdma_events);
      if (index >= 0 && chance(80)) e_take(rdma_events, index, KIND_RDMA);
      index = ready_event(wdma_events);
      if (index >= 0 && chance(80)) e_take(wdma_events, index, KIND_WDMA);
    end
    regs_xfer_start_valid <= 1'b0;
    index = ready_event(xfer_events);
    if (index >= 0 && chance(80)) e_take(xfer_events, index, KIND_XFER);

    // firmware post, held until taken
    if (!(regs_post_valid && !regs_post_ready)) begin
      regs_post_valid <= 1'b0;
      index = ready_event(post_events);
      if (index >= 0 && chance(70)) e_take(post_events, index, KIND_POST);
    end

    // replay requests for parked tags
    if (!(cq_rpl_valid && !cq_rpl_ready)) begin
      cq_rpl_valid <= 1'b0;
      if (park_list.size() != 0 && park_due[0] <= cycle && replay_expect < 0 &&
          !(cq_rpl_valid && cq_rpl_ready)) begin
        cq_rpl_valid <= 1'b1;
        cq_rpl_tag   <= TAG_W'(park_list.pop_front());
        void'(park_due.pop_front());
      end
    end

    // firmware aborts by SQID or by a recent CID
    if (storm_pending && regs_abort_valid && regs_abort_ready) begin
      storm_pending = 1'b0;
      regs_abort_valid <= 1'b0;
    end
    if (storm && !storm_pending && chance(10)) begin
      int pick = cmds.size() - 1 - int'($urandom % 40);
      if (pick < 0) pick = 0;
      storm_pending = 1'b1;
      regs_abort_valid <= 1'b1;
      regs_abort_by_cid <= chance(50);
      regs_abort_sqid <= cmds[pick].sqid;
      regs_abort_cid <= cmds[pick].sqe[31:16];
    end

    // list read on the host port in the next cycle
    if (list_dir_on) begin
      list_shown = list_plan.exists(cycle + 1);
      if (list_shown) list_tag = list_plan[cycle+1];
    end else if (list_random) begin
      if (list_shown && chance(list_accept_pct)) list_shown = 1'b0;
      if (!list_shown && chance(list_take_pct)) begin
        automatic int start = rand_range(0, NUM_TAGS - 1);
        for (int n = 0; n < NUM_TAGS; n++) begin
          automatic int t = (start + n) % NUM_TAGS;
          if (tag_cmd[t] >= 0 && !cmds[tag_cmd[t]].finished && cmds[tag_cmd[t]].need != 0) begin
            list_shown = 1'b1;
            list_tag   = t;
            break;
          end
        end
      end
    end else begin
      list_shown = 1'b0;
    end
    rd_list_next_valid <= list_shown;
    rd_list_next_tag <= TAG_W'(list_tag);

    // tag release
    cq_free_valid <= 1'b0;
    if (free_list_id.size() != 0 && free_list_due[0] <= cycle && chance(70)) begin
      cq_free_valid <= 1'b1;
      cq_free_tag   <= TAG_W'(free_list_id.pop_front());
      void'(free_list_due.pop_front());
    end
  endtask

  function automatic void drop_event(ref event_t list[$], input int id);
    foreach (list[i])
    if (list[i].id == id) begin
      list.delete(i);
      return;
    end
  endfunction

  task automatic order_be(input int id);
    drop_event(be_events, id);
    be_done_valid  <= 1'b1;
    be_done_tag    <= BE_TAG_W'(cmds[id].tag);
    be_done_status <= 15'h0000;
  endtask

  task automatic order_rdma(input int id);
    drop_event(rdma_events, id);
    rdma_fin_valid <= 1'b1;
    rdma_fin_tag   <= TAG_W'(cmds[id].tag);
    rdma_fin_fw    <= 1'b0;
    rdma_fin_err   <= 1'b0;
    rdma_fin_sc    <= '0;
  endtask

  task automatic order_wdma(input int id);
    drop_event(wdma_events, id);
    wdma_fin_valid <= 1'b1;
    wdma_fin_tag   <= TAG_W'(cmds[id].tag);
    wdma_fin_fw    <= 1'b0;
    wdma_fin_err   <= 1'b0;
    wdma_fin_sc    <= '0;
  endtask

  task automatic e_take(ref event_t list[$], input int index, input int kind);
    event_t e = list[index];
    int tag = cmds[e.id].tag;
    list.delete(index);
    case (kind)
      KIND_BE: begin
        be_done_valid <= 1'b1;
        be_done_tag <= BE_TAG_W'(tag);
        be_done_status <= chance(85) ? 15'h0000 : 15'($urandom);
      end
      KIND_RDMA: begin
        rdma_fin_valid <= 1'b1;
        rdma_fin_tag <= TAG_W'(tag);
        rdma_fin_fw <= e.fw;
        rdma_fin_err <= chance(8);
        rdma_fin_sc <= random_error_code();
      end
      KIND_WDMA: begin
        wdma_fin_valid <= 1'b1;
        wdma_fin_tag <= TAG_W'(tag);
        wdma_fin_fw <= e.fw;
        wdma_fin_err <= chance(8);
        wdma_fin_sc <= random_error_code();
      end
      KIND_XFER: begin
        regs_xfer_start_valid <= 1'b1;
        regs_xfer_start_tag   <= TAG_W'(tag);
        regs_xfer_start_d2h   <= e.d2h;
      end
      default: begin
        regs_post_valid <= 1'b1;
        regs_post_tag <= TAG_W'(tag);
        regs_post_status <= chance(70) ? 15'h0000 : 15'($urandom);
        regs_post_dw0 <= $urandom;
        regs_post_dw1 <= $urandom;
      end
    endcase
  endtask

  // ---------------------------------------------------------------------
  // test sequence

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_quiet();
    int guard = 0;
    while (send_list.size() != 0 || in_use_count != 0 || sqe_pending || exp_free_cls.size() != 0 ||
           first_tags.size() != 0) begin
      @(posedge clk);
      guard++;
      if (guard > 200000)
        $fatal(1, "no drain: %0d tags in use, %0d to send", in_use_count, send_list.size());
    end
    wait_cycles(10);
  endtask

  task automatic wait_dispatched(input int ids[$]);
    bit done = 1'b0;
    while (!done) begin
      @(posedge clk);
      done = 1'b1;
      foreach (ids[i]) if (!cmds[ids[i]].dispatched) done = 1'b0;
    end
  endtask

  task automatic check_idle(input string where);
    @(negedge clk);
    if (!tags_idle) fail({"tags_idle low at ", where});
    if (!tags_hw_idle) fail({"tags_hw_idle low at ", where});
    for (int q = 0; q < NUM_Q; q++) begin
      if (tags_qidle[q] !== (queue_count[q] == 0))
        fail($sformatf("tags_qidle[%0d] at %s, count %0d", q, where, queue_count[q]));
    end
  endtask

  // a request raised at a falling edge and held until taken
  task automatic abort_request(input bit by_cid, input int sqid, input int cid);
    regs_abort_valid = 1'b1;
    regs_abort_by_cid = by_cid;
    regs_abort_sqid = 8'(sqid);
    regs_abort_cid = 16'(cid);
    @(posedge clk);
    while (!regs_abort_ready) @(posedge clk);
    @(negedge clk);
    regs_abort_valid = 1'b0;
  endtask

  task automatic firmware_abort(input bit by_cid, input int sqid, input int cid);
    @(negedge clk);
    abort_request(by_cid, sqid, cid);
  endtask

  task automatic release_holds();
    @(negedge clk);
    for (int q = 0; q < NUM_Q; q++) hold_sq[q] = 1'b0;
    foreach (cmds[i]) cmds[i].hold = 1'b0;
  endtask


  task automatic abort_phase(input int mode);
    int ids[$];
    int sqid = (mode == 2) ? 3 : 2;
    int target;
    wait_quiet();
    hold_sq[sqid] = 1'b1;
    for (int i = 0; i < 6; i++) ids.push_back(new_command(sqid, 1'b1));
    for (int i = 0; i < 10; i++) void'(new_command(1, 1'b0));
    wait_dispatched(ids);
    target = ids[$urandom%ids.size()];
    if (mode == 0) firmware_abort(1'b1, sqid, int'(cmds[target].sqe[31:16]));
    else if (mode == 1) firmware_abort(1'b0, sqid, 0);
    else begin
      @(negedge clk);
      ctl_sq_abort_valid = 1'b1;
      ctl_sq_abort_qid   = 8'(sqid);
      @(negedge clk);
      ctl_sq_abort_valid = 1'b0;
      // SQEs already fetched for the SQ are still dispatched, and marked,
      // during the scan and after it
      for (int i = 0; i < 3; i++) ids.push_back(new_command(sqid, 1'b1));
      wait_dispatched(ids);
      wait_cycles(SCAN_WAIT);
      for (int i = 0; i < 3; i++) ids.push_back(new_command(sqid, 1'b1));
      wait_dispatched(ids);
    end
    wait_cycles(SCAN_WAIT);
    @(negedge clk);
    foreach (ids[i]) begin
      bit marked = (mode != 0) || (ids[i] == target);
      if (tags_abort_vec[cmds[ids[i]].tag] !== marked)
        fail($sformatf(
             "abort mark of tag %0d is %0b, mode %0d",
             cmds[ids[i]].tag,
             tags_abort_vec[cmds[ids[i]].tag],
             mode
             ));
      if (marked) cmds[ids[i]].abort_code = (mode == 2) ? 8 : 7;
    end
    release_holds();
    wait_quiet();
    if (mode == 2) begin
      // a failed fetch in flight on the queue would hold its count up
      while (fake_dec_qid == sqid) @(posedge clk);
      wait_cycles(3);
      if (!tags_qidle[sqid]) fail("deleted SQ count not zero");
      @(negedge clk);
      ctl_sq_abort_clear = 1'b1;
      @(negedge clk);
      ctl_sq_abort_clear = 1'b0;
      for (int i = 0; i < 3; i++) void'(new_command(sqid, 1'b0));
      wait_quiet();
    end
  endtask

  // A firmware abort leaves alone the SQEs taken after it, and a command that
  // reuses the CID of one that completed while the scan ran.
  task automatic abort_scope_phase(input int rounds);
    int old_ids  [$];
    int new_ids  [$];
    int sqid = 2;
    wait_quiet();
    hold_sq[sqid] = 1'b1;
    for (int i = 0; i < 4; i++) old_ids.push_back(new_command(sqid, 1'b1));
    wait_dispatched(old_ids);
    firmware_abort(1'b0, sqid, 0);
    for (int i = 0; i < 4; i++) new_ids.push_back(new_command(sqid, 1'b1));
    wait_dispatched(new_ids);
    wait_cycles(SCAN_WAIT);
    @(negedge clk);
    foreach (old_ids[i]) begin
      if (tags_abort_vec[cmds[old_ids[i]].tag] !== 1'b1)
        fail($sformatf("tag %0d, in use at the abort, is not marked", cmds[old_ids[i]].tag));
      cmds[old_ids[i]].abort_code = 7;
    end
    foreach (new_ids[i]) begin
      if (tags_abort_vec[cmds[new_ids[i]].tag] !== 1'b0)
        fail($sformatf("tag %0d, taken after the abort, is marked", cmds[new_ids[i]].tag));
    end
    release_holds();
    wait_quiet();

    for (int round = 0; round < rounds; round++) begin
      int first;
      int second;
      logic [15:0] cid;
      first = plain_command(sqid);
      cmds[first].hold = 1'b1;
      wait_dispatched('{first});
      cid = cmds[first].sqe[31:16];
      firmware_abort(1'b1, sqid, int'(cid));
      // the done races with the scan, so either status is right
      cmds[first].abort_maybe = 1'b1;
      cmds[first].hold = 1'b0;
      while (!cmds[first].freed) @(posedge clk);
      second = plain_command(sqid);
      cmds[second].sqe[31:16] = cid;
      cmds[second].hold = 1'b1;
      wait_dispatched('{second});
      wait_cycles(SCAN_WAIT);
      @(negedge clk);
      if (tags_abort_vec[cmds[second].tag] !== 1'b0)
        fail($sformatf("tag %0d, reusing CID %0h after the abort, is marked", cmds[second].tag, cid
             ));
      cmds[second].hold = 1'b0;
      wait_quiet();
    end
  endtask

  // A firmware abort whose take falls near the take of an SQE of its SQ. The
  // SQE is taken offset cycles after the request, so at -1 it waits in
  // dispatch stage 1 for its table entry when the request is taken. It
  // carries the CID of a by-CID request, unless other_cid has the request
  // name a command already on the table. With write_late an nd_rdma error in
  // the cycle before the request holds the table write over the request.
  task automatic abort_stage1_phase(input bit by_cid, input int offset, input bit write_late,
                                    input bit other_cid);
    int sqid = 2;
    int ids[$];
    int late;
    int stage;
    int cid;
    int held_writes = stage1_held_writes;
    int lead_sqe = (offset > 1) ? offset - 1 : 0;
    int lead_abort = lead_sqe + 1 - offset;
    longint start;
    wait_quiet();

    // commands in flight on the target SQ and beside it
    for (int i = 0; i < 3; i++) ids.push_back(pf_command(sqid));
    for (int i = 0; i < 2; i++) ids.push_back(pf_command(1));
    if (write_late) begin
      late = plain_command(1);
      cmds[late].sqe[7:0] = 8'h01;
      cmds[late].route = predict_route(cmds[late].sqe, cmds[late].cls, cmds[late].func);
      ids.push_back(late);
    end
    foreach (ids[i]) cmds[ids[i]].hold = 1'b1;
    wait_dispatched(ids);

    // The SQE source waits for its cue. A cue at a falling edge has the SQE
    // taken two rising edges later, and a request raised there is taken at
    // the next one.
    send_pct = 0;
    stage = pf_command(sqid);
    cmds[stage].hold = 1'b1;
    ids.push_back(stage);
    cid = other_cid ? int'(cmds[ids[0]].sqe[31:16]) : int'(cmds[stage].sqe[31:16]);
    stage1_watch = 1'b1;
    @(negedge clk);
    start = cycle;
    if (write_late) begin
      late_id = late;
      late_cycle = start + lead_abort;
    end
    fork
      begin
        repeat (lead_sqe) @(negedge clk);
        send_pct = 100;
      end
      begin
        repeat (lead_abort) @(negedge clk);
        abort_request(by_cid, sqid, cid);
      end
    join
    wait_dispatched(ids);
    stage1_watch = 1'b0;
    send_pct = 60;
    if (stage1_take != start + lead_abort + 1 || cmds[stage].take_cycle != start + lead_sqe + 2)
      fail($sformatf(
           "SQE taken in cycle %0d and request in %0d, aimed at %0d and %0d",
           cmds[stage].take_cycle,
           stage1_take,
           start + lead_sqe + 2,
           start + lead_abort + 1
           ));
    if (write_late && stage1_held_writes == held_writes)
      fail("table write of the SQE in stage 1 not held over the request");
    stage1_requests++;
    if (stage1_named.exists(stage) && cmds[stage].take_cycle == stage1_take - 1) stage1_named_new++;

    wait_cycles(SCAN_WAIT);
    @(negedge clk);
    foreach (ids[i]) begin
      automatic int id = ids[i];
      automatic bit named = stage1_named.exists(id);
      if (tags_abort_vec[cmds[id].tag] !== named)
        fail($sformatf(
             "tag %0d of SQ %0d, taken %0d cycles after the request, has abort mark %0b",
             cmds[id].tag,
             cmds[id].sqid,
             cmds[id].take_cycle - stage1_take,
             tags_abort_vec[cmds[id].tag]
             ));
      if (named) cmds[id].abort_code = 7;
    end
    release_holds();
    wait_quiet();
  endtask

  // a done and ctl_abort_all in cycles offset by -1, 0 or +1
  task automatic meet_phase(input int offset);
    int id;
    int ids[$];
    wait_quiet();
    id = directed_command(1, 8'h00, 1'b1);
    ids.push_back(id);
    wait_dispatched(ids);
    wait_cycles(2);
    @(negedge clk);
    meet_done_cycle = cycle + 5;
    meet_abort_cycle = meet_done_cycle + offset;
    meet_id = id;
    wait_cycles(10);
    if ((offset <= 0) != (cmds[id].abort_code == 8))
      fail($sformatf("abort mark in the model for offset %0d", offset));
    meet_id = -1;
    cmds[id].hold = 1'b0;
    wait_quiet();
  endtask

  // A Flush done meets the data response of Read A, and Read B's response
  // comes a cycle later, while the Flush waits in the pending vector.
  task automatic order_phase();
    int ids[$];
    bit queued = 1'b0;
    wait_quiet();
    order_flush = pf_command(1);
    order_read = pf_command(1);
    order_next = pf_command(2);
    ids = '{order_flush, order_read, order_next};
    foreach (ids[i]) begin
      automatic int nsid = 1;
      while (!regs_ns_active[nsid-1]) nsid++;
      cmds[ids[i]].sqe[7:0] = (i == 0) ? 8'h00 : 8'h02;
      cmds[ids[i]].sqe[15:8] = 8'h00;
      cmds[ids[i]].sqe[63:32] = 32'(nsid);
      cmds[ids[i]].sqe[399:384] = 16'd0;
      cmds[ids[i]].cls = CRD_NORMAL;
      cmds[ids[i]].route = predict_route(cmds[ids[i]].sqe, cmds[ids[i]].cls, cmds[ids[i]].func);
      cmds[ids[i]].held = predict_held(cmds[ids[i]].sqe, cmds[ids[i]].route);
      cmds[ids[i]].hold = 1'b1;
    end
    wait_dispatched(ids);
    while (!queued) begin
      @(negedge clk);
      queued = 1'b1;
      foreach (ids[i]) begin
        automatic bit found = 1'b0;
        foreach (be_events[k]) if (be_events[k].id == ids[i]) found = 1'b1;
        if (!found) queued = 1'b0;
      end
      foreach (ids[i]) begin
        automatic bit found = (i == 0);
        foreach (wdma_events[k]) if (wdma_events[k].id == ids[i]) found = 1'b1;
        if (!found) queued = 1'b0;
      end
    end
    order_cycle = cycle + 6;
    wait_cycles(12);
    order_flush = -1;
    foreach (ids[i]) cmds[ids[i]].hold = 1'b0;
    wait_quiet();
  endtask

  // ---------------------------------------------------------------------
  // list reads on the host port at the end of a command

  // cycles in which the record of a command must show, and its hints
  function automatic void list_expect(input int id, input longint first, input longint last,
                                      input bit due, input bit late);
    list_show_min[cmds[id].tag]  = first;
    list_show_max[cmds[id].tag]  = last;
    list_show_due[cmds[id].tag]  = due;
    list_show_late[cmds[id].tag] = late;
    list_dir_expected++;
  endfunction

  // A Write or Read of one block on an attached namespace of the PF, whose
  // events wait for the directed drivers.
  function automatic int list_command(input int qid, input logic [7:0] opc);
    int id = pf_command(qid);
    int nsid = 1;
    while (!regs_ns_active[nsid-1]) nsid++;
    cmds[id].sqe[7:0] = opc;
    cmds[id].sqe[15:8] = 8'h00;
    cmds[id].sqe[63:32] = 32'(nsid);
    cmds[id].sqe[399:384] = 16'd0;
    cmds[id].cls = CRD_NORMAL;
    cmds[id].route = predict_route(cmds[id].sqe, cmds[id].cls, cmds[id].func);
    cmds[id].held = predict_held(cmds[id].sqe, cmds[id].route);
    cmds[id].hold = 1'b1;
    return id;
  endfunction

  function automatic bit list_queued(input int id);
    bit be = 1'b0;
    bit mover = 1'b0;
    foreach (be_events[k]) if (be_events[k].id == id) be = 1'b1;
    foreach (rdma_events[k]) if (rdma_events[k].id == id) mover = 1'b1;
    foreach (wdma_events[k]) if (wdma_events[k].id == id) mover = 1'b1;
    return be && mover;
  endfunction

  // Random traffic in which list reads of commands that still wait for an
  // event are taken and held on the host port for some cycles.
  task automatic list_random_phase();
    wait_quiet();
    list_random = 1'b1;
    for (int i = 0; i < COMMANDS / 2; i++) void'(new_command(-1, 1'b0));
    wait_quiet();
    list_random = 1'b0;
    wait_quiet();
  endtask

  // A Write X whose list read is on the host port from the cycle of its last
  // event (mode 0) or from five cycles before it, until the host takes it 20
  // cycles later, in cycle h. X is released in h + 1 and its record shows a
  // cycle after its table read, marked due, and late once X has lost two
  // cycles at the read port. The data responses of Reads Y (cycle h) and Z
  // (h + 1) take the read port first (modes 1 to 6). Write W's list read is
  // taken in cycle h, when W's last event comes, and held until h2 (mode 2)
  // or taken by the host in h + 1 (modes 4 and 5), so W waits in the second
  // entry and counts its own lost cycles from h + 2. In mode 5 Write V's list
  // read is taken in h + 1 with V's last event, which pushes W out to the
  // pending vector. In mode 6 nd_cq holds Y's record at the port in h + 2.
  task automatic list_timing_phase(input int mode);
    int ids[$];
    int x;
    int y;
    int z;
    int w;
    int v;
    longint t;
    longint h;
    longint h2;
    bit queued = 1'b0;
    bit with_y = (mode != 0);
    bit with_z = (mode >= 3 && mode <= 5);
    bit with_w = (mode == 2 || mode == 4 || mode == 5);
    bit with_v = (mode == 5);
    wait_quiet();
    allow_park = 1'b0;
    x = list_command(1, 8'h01);
    ids.push_back(x);
    if (with_y) begin
      y = list_command(2, 8'h02);
      ids.push_back(y);
    end
    if (with_w) begin
      w = list_command(3, 8'h01);
      ids.push_back(w);
    end
    if (with_z) begin
      z = list_command(4, 8'h02);
      ids.push_back(z);
    end
    if (with_v) begin
      v = list_command(5, 8'h01);
      ids.push_back(v);
    end
    while (!queued) begin
      @(negedge clk);
      queued = 1'b1;
      foreach (ids[i]) if (!list_queued(ids[i])) queued = 1'b0;
    end
    t = cycle + 20;
    h = t + 20;
    h2 = h + 15;
    list_be_at[t-10] = x;
    list_rdma_at[t] = x;
    for (longint c = (mode == 0) ? t : t - 5; c < h; c++) list_plan[c] = cmds[x].tag;
    if (with_y) begin
      list_be_at[t-8] = y;
      list_wdma_at[h] = y;
      list_expect(y, h + 2, h + 2, 1'b1, 1'b0);
    end
    if (with_z) begin
      list_be_at[t-7]   = z;
      list_wdma_at[h+1] = z;
      list_expect(z, h + 3, h + 3, 1'b1, 1'b0);
    end
    if (with_w) begin
      list_be_at[t-9] = w;
      list_rdma_at[h] = w;
      if (mode == 2) begin
        for (longint c = h; c < h2; c++) list_plan[c] = cmds[w].tag;
        list_expect(w, h2 + 2, h2 + 2, 1'b1, 1'b0);
      end else begin
        list_plan[h] = cmds[w].tag;
      end
    end
    if (with_v) begin
      list_be_at[t-6]   = v;
      list_rdma_at[h+1] = v;
      for (longint c = h + 1; c < h2; c++) list_plan[c] = cmds[v].tag;
      list_expect(v, h2 + 2, h2 + 2, 1'b1, 1'b0);
    end
    if (mode == 6) list_stall_at[h+2] = 1'b1;
    case (mode)
      0: list_expect(x, h + 2, h + 2, 1'b1, 1'b0);
      1, 2: list_expect(x, h + 3, h + 3, 1'b1, 1'b0);
      default: list_expect(x, h + 4, h + 4, 1'b1, 1'b1);
    endcase
    // W is read in h + 4 after two lost cycles, or from the pending vector
    if (mode == 4) list_expect(w, h + 5, h + 5, 1'b1, 1'b1);
    if (mode == 5) list_expect(w, h + 5, h + 7, 1'b1, 1'b1);
    list_dir_on = 1'b1;
    while (cycle < h2 + 10) @(negedge clk);
    list_dir_on = 1'b0;
    foreach (list_show_min[tag]) fail($sformatf("record of tag %0d never showed", tag));
    list_show_min.delete();
    list_show_max.delete();
    list_show_due.delete();
    list_show_late.delete();
    list_plan.delete();
    list_be_at.delete();
    list_rdma_at.delete();
    list_wdma_at.delete();
    list_stall_at.delete();
    foreach (ids[i]) cmds[ids[i]].hold = 1'b0;
    wait_quiet();
    allow_park = 1'b1;
  endtask

  // Every tag holds a Read whose report is withheld, none reaches the back
  // end, and all leave once the reports come. One Read fails at load and is
  // reported about five cycles after its load.
  task automatic all_held_phase();
    int ids[$];
    int extra;
    wait_quiet();
    first_hold_all = 1'b1;
    for (int i = 0; i < NUM_TAGS - 1; i++)
      ids.push_back(held_read(rand_range(1, IO_QUEUES), chance(50)));
    while (held_loaded < NUM_TAGS - 1) @(posedge clk);
    extra = held_read(1, 1'b1);
    cmds[extra].first_fast = 1'b1;
    wait_cycles(40);
    @(negedge clk);
    if (!cmds[extra].pwl_done) fail("the last tag's held Read was not loaded");
    if (!cmds[extra].dispatched) fail("the reported Read did not pass the withheld ones");
    foreach (ids[i]) if (cmds[ids[i]].dispatched) fail("a Read went out before its report");
    first_hold_all = 1'b0;
    wait_quiet();
    if (held_most < NUM_TAGS) fail($sformatf("only %0d Reads were held at once", held_most));
  endtask

  // Reads held on all tags but a few, while Flushes, Writes and PRP Reads go
  // through the free ones
  task automatic tags_free_phase();
    int ids  [$];
    int plain[$];
    wait_quiet();
    first_hold_all = 1'b1;
    for (int i = 0; i < NUM_TAGS - 4; i++)
      ids.push_back(held_read(rand_range(1, IO_QUEUES), chance(50)));
    while (held_loaded < NUM_TAGS - 4) @(posedge clk);
    for (int i = 0; i < 40; i++) plain.push_back(plain_command(rand_range(1, IO_QUEUES)));
    wait_dispatched(plain);
    @(negedge clk);
    foreach (ids[i]) if (cmds[ids[i]].dispatched) fail("a Read went out before its report");
    first_hold_all = 1'b0;
    wait_quiet();
  endtask

  // Ready Reads in several groups leave by the group round robin while S2
  // can load only every second or third cycle, so takes are blocked in
  // between. The reports all land before the back end takes anything.
  task automatic group_phase(input int every);
    int ids[$];
    int order[$];
    int last_take[int];
    wait_quiet();
    first_hold_all = 1'b1;
    for (int i = 0; i < GROUP + GROUP / 2; i++)
      ids.push_back(held_read(rand_range(1, IO_QUEUES), chance(50)));
    while (held_loaded < ids.size()) @(posedge clk);
    be_ready_pct = 0;
    held_log.delete();
    held_log_on = 1'b1;
    first_hold_all = 1'b0;
    while (first_tags.size() != 0) @(posedge clk);
    wait_cycles(8);
    be_ready_every = every;
    wait_dispatched(ids);
    held_log_on = 1'b0;
    be_ready_every = 0;
    be_ready_pct = ready_pct;
    wait_quiet();

    // The first two were taken before every report was in.
    order = held_log[2:$];
    foreach (order[i]) begin
      int group = order[i] / GROUP;
      bit other_left = 1'b0;
      for (int j = i; j < order.size(); j++) if (order[j] / GROUP != group) other_left = 1'b1;
      if (i > 0 && other_left && order[i-1] / GROUP == group)
        fail($sformatf("two takes in a row from group %0d with another group ready", group));
      if (last_take.exists(group)) begin
        int seen[int];
        for (int j = last_take[group] + 1; j < i; j++) begin
          if (seen.exists(order[j] / GROUP))
            fail($sformatf(
                 "group %0d taken twice between two takes of group %0d", order[j] / GROUP, group));
          seen[order[j]/GROUP] = 1;
        end
      end
      last_take[group] = i;
    end
    // inside a group the tags leave in rising order, wrapping once at most
    foreach (last_take[group]) begin
      int wraps = 0;
      int prev = -1;
      foreach (order[i]) begin
        if (order[i] / GROUP != group) continue;
        if (prev >= 0 && order[i] < prev) wraps++;
        prev = order[i];
      end
      if (wraps > 1) fail($sformatf("group %0d wrapped %0d times", group, wraps));
    end
    group_checks += order.size();
  endtask

  // held Reads on a queue that is deleted before their reports come
  task automatic held_delete_phase();
    int ids[$];
    int sqid = 3;
    wait_quiet();
    first_hold_all = 1'b1;
    for (int i = 0; i < 5; i++) ids.push_back(held_read(sqid, chance(50)));
    while (held_loaded < 5) @(posedge clk);
    @(negedge clk);
    ctl_sq_abort_valid = 1'b1;
    ctl_sq_abort_qid   = 8'(sqid);
    @(negedge clk);
    ctl_sq_abort_valid = 1'b0;
    wait_cycles(SCAN_WAIT);
    @(negedge clk);
    foreach (ids[i]) begin
      if (tags_abort_vec[cmds[ids[i]].tag] !== 1'b1) fail("held Read not marked by the deletion");
      if (cmds[ids[i]].dispatched) fail("held Read dispatched before its report");
      cmds[ids[i]].abort_code = 8;
    end
    first_hold_all = 1'b0;
    wait_quiet();
    while (fake_dec_qid == sqid) @(posedge clk);
    wait_cycles(3);
    if (!tags_qidle[sqid]) fail("deleted SQ count not zero");
    @(negedge clk);
    ctl_sq_abort_clear = 1'b1;
    @(negedge clk);
    ctl_sq_abort_clear = 1'b0;
  endtask

  // held Reads whose reports are withheld when rst_n falls: the hold is
  // empty and quiet after reset
  task automatic reset_phase();
    wait_quiet();
    first_hold_all = 1'b1;
    for (int i = 0; i < 6; i++) void'(held_read(rand_range(1, IO_QUEUES), chance(50)));
    while (held_loaded < 6) @(posedge clk);
    @(negedge clk);
    if (!dut.u_dispatch.u_hold.busy) fail("hold not busy with held Reads");
    model_off = 1'b1;
    rst_n = 1'b0;
    sqfetch_sqe_valid = 1'b0;
    sqfetch_cnt_inc_valid = 1'b0;
    sqfetch_cnt_dec_valid = 1'b0;
    ptrwalk_first_valid = 1'b0;
    be_done_valid = 1'b0;
    rdma_fin_valid = 1'b0;
    wdma_fin_valid = 1'b0;
    cq_free_valid = 1'b0;
    cq_rpl_valid = 1'b0;
    be_cmd_ready = 1'b1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < 30; i++) begin
      @(negedge clk);
      if (dut.u_dispatch.u_hold.tags_hold_held_q != '0) fail("held vector after reset");
      if (dut.u_dispatch.u_hold.busy) fail("hold busy after reset");
      if (be_cmd_valid) fail("back end command after reset");
      if (!tags_idle) fail("not idle after reset");
    end
  endtask

  // A back end that takes a command in about four cycles, or in exactly four,
  // while SQEs come in every cycle or two: held Reads take turns with the
  // commands behind them.
  task automatic slow_backend_phase(input bit every_fourth);
    wait_quiet();
    be_ready_pct = 25;
    be_ready_every = every_fourth ? 4 : 0;
    send_pct = 100;
    first_delay_max = 12;
    turn_check = 1'b1;
    for (int i = 0; i < 24; i++) begin
      void'(held_read(rand_range(1, IO_QUEUES), chance(50)));
      for (int j = 0; j < 10; j++) void'(plain_command(rand_range(1, IO_QUEUES)));
    end
    wait_quiet();
    turn_check = 1'b0;
    be_ready_every = 0;
    be_ready_pct = ready_pct;
    send_pct = 60;
    first_delay_max = 40;
    $display("slow back end: %0d held Reads checked, at most %0d commands ahead once ready",
             turn_checks, turn_worst);
    if (turn_checks < 12)
      fail($sformatf("only %0d held Reads were checked for their turn", turn_checks));
  endtask

  // a held Read marked by a firmware abort before its report
  task automatic held_abort_phase();
    int id;
    wait_quiet();
    first_hold_all = 1'b1;
    id = held_read(2, 1'b0);
    while (!cmds[id].pwl_done) @(posedge clk);
    firmware_abort(1'b1, 2, int'(cmds[id].sqe[31:16]));
    wait_cycles(SCAN_WAIT);
    @(negedge clk);
    if (tags_abort_vec[cmds[id].tag] !== 1'b1) fail("held Read not marked by the abort");
    if (cmds[id].dispatched) fail("held Read dispatched before its report");
    cmds[id].abort_code = 7;
    first_hold_all = 1'b0;
    wait_quiet();
  endtask

  // a firmware command whose two transfers fail in one cycle
  task automatic pair_phase();
    int id;
    bit queued = 1'b0;
    wait_quiet();
    @(negedge clk);
    id = directed_command(0, 8'hC1, 1'b0);
    pair_id = id;
    while (!queued) begin
      @(negedge clk);
      queued = 1'b0;
      foreach (wdma_events[i]) if (wdma_events[i].id == id) queued = 1'b1;
      if (queued) begin
        queued = 1'b0;
        foreach (rdma_events[i]) if (rdma_events[i].id == id) queued = 1'b1;
      end
    end
    pair_cycle = cycle + 3;
    wait_cycles(6);
    if (!cmds[id].err || cmds[id].err_sc != SC_DATA_XFER_ERR)
      fail("double transfer error not applied");
    wait_quiet();
    pair_id = -2;
  endtask

  // ---------------------------------------------------------------------
  // functions: barriers, attached namespaces and same-cycle meetings

  // Tags of a function held at a write keep its barrier clear until they
  // are freed, while tags fetched after the write and a firmware-held
  // command do not hold it. A second write before the barrier sets waits
  // for every tag held at it.
  task automatic barrier_phase(input int f, input bit second_write);
    int held_ids[$];
    int aer;
    int guard;
    int saved_quota;
    wait_quiet();
    force_func = f;
    aer = directed_command(1, 8'h0C, 1'b1);
    for (int i = 0; i < 6; i++) held_ids.push_back(new_command(rand_range(1, IO_QUEUES), 1'b1));
    held_ids.push_back(aer);
    wait_dispatched(held_ids);
    // a quota written below the count shows no room, however small
    @(negedge clk);
    saved_quota = quota[f];
    quota[f] = rand_range(0, 3);
    wait_cycles(20);
    @(negedge clk);
    if (tags_func_room_admin[f] || tags_func_room_io[f])
      fail($sformatf("function %0d shows room at quota %0d below its count", f, quota[f]));
    else below_quota_checks++;
    quota[f] = saved_quota;
    barrier_write(f, 1'b0, 32'd0);
    for (int i = 0; i < 8; i++) void'(new_command(rand_range(1, IO_QUEUES), 1'b0));
    wait_cycles(60);
    @(negedge clk);
    if (tags_func_barrier[f]) begin
      foreach (held_ids[i]) begin
        if (held_ids[i] != aer && cmds[held_ids[i]].route != ROUTE_MB)
          fail($sformatf("function %0d barrier set with held back end commands", f));
      end
    end
    if (second_write) begin
      barrier_write(f, 1'b0, 32'd0);
      for (int i = 0; i < 8; i++) void'(new_command(rand_range(1, IO_QUEUES), 1'b0));
    end
    // release everything but the firmware-held command
    @(negedge clk);
    foreach (held_ids[i]) if (held_ids[i] != aer) cmds[held_ids[i]].hold = 1'b0;
    guard = 0;
    while (!tags_func_barrier[f] && guard < 20000) begin
      @(posedge clk);
      guard++;
    end
    if (!tags_func_barrier[f]) fail($sformatf("function %0d barrier never set", f));
    if (cmds[aer].freed) fail("firmware-held command freed before the barrier set");
    else barrier_held_fw++;
    @(negedge clk);
    cmds[aer].hold = 1'b0;
    force_func = -1;
    wait_quiet();
    if (!tags_func_barrier[f]) fail($sformatf("function %0d barrier clear when idle", f));
  endtask

  // A namespace detached from a function sends that function's commands to
  // it to the mailbox, while the PF keeps it.
  task automatic attach_phase(input int f);
    logic [31:0] saved = attach[f];
    logic [31:0] value = attach[f] & ~32'h0000_000F;
    wait_quiet();
    barrier_write(f, 1'b1, value);
    force_func = f;
    for (int i = 0; i < 30; i++) begin
      int id = pf_command(rand_range(1, IO_QUEUES));
      // pf_command keeps force_func, so the command is of f
      cmds[id].sqe[63:32] = 32'(rand_range(1, 6));
      cmds[id].sqe[15:8] = 8'h00;
      cmds[id].sqe[399:384] = 16'(rand_range(0, 15));
      cmds[id].route = predict_route(cmds[id].sqe, cmds[id].cls, cmds[id].func);
      cmds[id].held = predict_held(cmds[id].sqe, cmds[id].route);
      if (cmds[id].sqe[63:32] <= 4 && cmds[id].route != ROUTE_MB)
        fail("model routes a detached NSID");
      attach_checks++;
    end
    force_func = -1;
    wait_quiet();
    barrier_write(f, 1'b1, saved);
    wait_quiet();
  endtask

  // Stop of functions under traffic of every function: first one VF stopped
  // throughout while the others run, then stop bits that rise and fall at
  // random, several at once, some in the cycle an SQE of theirs is decoded.
  task automatic stop_phase();
    int saved = vf_pct;
    int drops_at_start = drops;
    vf_pct = 70;
    stop_hold_func = rand_range(1, NUM_VF);
    for (int i = 0; i < COMMANDS / 2; i++) void'(new_command(-1, 1'b0));
    wait_quiet();
    if (drops == drops_at_start) fail("no SQE of the stopped function was dropped");
    stop_hold_func = -1;
    stop_random = 1'b1;
    for (int i = 0; i < COMMANDS; i++) void'(new_command(-1, 1'b0));
    for (int i = 0; i < 40; i++) void'(held_read(rand_range(1, IO_QUEUES), chance(50)));
    wait_quiet();
    stop_random = 1'b0;
    wait_cycles(4);
    wait_quiet();
    vf_pct = saved;
    $display(
        "stop: %0d SQEs dropped, %0d decoded in the cycle their stop rose, %0d beside a stop of another function, %0d functions stopped at once at most",
        drops, stop_meets, stop_passes, stop_most);
    if (stop_meets == 0) fail("no stop rose in the cycle of a decode of its function");
    if (stop_most < 2) fail("never two functions stopped at once");
  endtask

  // Writes aimed at the cycles of frees and fetches of their function.
  task automatic meet_traffic();
    barrier_meet = 1'b1;
    quota_random = 1'b1;
    for (int i = 0; i < COMMANDS / 2; i++) void'(new_command(-1, 1'b0));
    wait_quiet();
    barrier_meet = 1'b0;
    quota_random = 1'b0;
    wait_cycles(20);
    if (meet_free == 0) fail("no write met a free of its function");
    if (meet_rise == 0) fail("no write met a fetch of its function");
  endtask

  initial begin
    int aer;
    int ids [$];
    foreach (tag_cmd[i]) tag_cmd[i] = -1;
    foreach (queue_count[i]) queue_count[i] = 0;
    foreach (hold_sq[i]) hold_sq[i] = 1'b0;
    regs_ns_active = $urandom | 32'h0000_0001;
    ctl_clear = 1'b0;
    ctl_func_stop = '0;
    ctl_abort_all = 1'b0;
    ctl_sq_abort_valid = 1'b0;
    ctl_sq_abort_qid = '0;
    ctl_sq_abort_clear = 1'b0;
    sqfetch_sqe_valid = 1'b0;
    sqfetch_sqe_qid = '0;
    sqfetch_sqe_cqid = '0;
    sqfetch_sqe_cls = '0;
    sqfetch_sqe_data = '0;
    sqfetch_sqe_func = '0;
    sqfetch_sqe_local_qid = '0;
    sqfetch_cnt_inc_func = '0;
    sqfetch_cnt_dec_func = '0;
    sqfetch_cnt_dec_epoch = 1'b0;
    regs_func_barrier_valid = 1'b0;
    regs_func_barrier_func = '0;
    regs_xfer_func_rd_valid = 1'b0;
    regs_xfer_func_rd_tag = '0;
    // The PF attaches every namespace, each VF a random set, and quotas are
    // random, some below the reserves.
    for (int f = 0; f < NUM_FUNC; f++) begin
      attach[f] = (f == 0) ? '1 : NS_ATTACH_W'($urandom);
      quota[f] = (f == 0) ?
          NUM_TAGS : (chance(20) ? rand_range(0, 2 * RESERVE) : rand_range(0, NUM_TAGS));
      quota_seen[f] = quota[f];
      pulse_edge[f] = -100;
    end
    func_model_reset();
    sqfetch_cnt_inc_valid = 1'b0;
    sqfetch_cnt_inc_qid = '0;
    sqfetch_cnt_inc_cnt = '0;
    sqfetch_cnt_dec_valid = 1'b0;
    sqfetch_cnt_dec_qid = '0;
    sqfetch_cnt_dec_cnt = '0;
    be_cmd_ready = 1'b0;
    be_done_valid = 1'b0;
    be_done_tag = '0;
    be_done_status = '0;
    tags_pwl_ready = 1'b0;
    ptrwalk_first_valid = 1'b0;
    ptrwalk_first_tag = '0;
    tags_rjob_ready = 1'b0;
    tags_mb_ready = 1'b0;
    regs_post_valid = 1'b0;
    regs_post_tag = '0;
    regs_post_dw0 = '0;
    regs_post_dw1 = '0;
    regs_post_status = '0;
    regs_xfer_start_valid = 1'b0;
    regs_xfer_start_tag = '0;
    regs_xfer_start_d2h = 1'b0;
    regs_abort_valid = 1'b0;
    regs_abort_by_cid = 1'b0;
    regs_abort_sqid = '0;
    regs_abort_cid = '0;
    rdma_fin_valid = 1'b0;
    rdma_fin_tag = '0;
    rdma_fin_fw = 1'b0;
    rdma_fin_err = 1'b0;
    rdma_fin_sc = '0;
    wdma_fin_valid = 1'b0;
    wdma_fin_tag = '0;
    wdma_fin_fw = 1'b0;
    wdma_fin_err = 1'b0;
    wdma_fin_sc = '0;
    tags_rec_ready = 1'b0;
    cq_rpl_valid = 1'b0;
    cq_rpl_tag = '0;
    cq_free_valid = 1'b0;
    cq_free_tag = '0;
    rd_list_next_valid = 1'b0;
    rd_list_next_tag = '0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // random traffic
    for (int i = 0; i < COMMANDS; i++) void'(new_command(-1, 1'b0));
    wait_quiet();
    check_idle("end of random traffic");
    $display("random traffic: %0d commands, %0d records, %0d replays, %0d error events", COMMANDS,
             records, replays, error_events);

    // firmware aborts racing with traffic
    storm = 1'b1;
    for (int i = 0; i < COMMANDS; i++) void'(new_command(-1, 1'b0));
    wait_quiet();
    storm = 1'b0;
    while (storm_pending) @(posedge clk);
    wait_quiet();
    $display("abort storm: %0d aborts, %0d commands aborted in a race", windows.size(),
             raced_aborts);

    // every tag in flight, then all events released at once
    hold_all = 1'b1;
    for (int i = 0; i < NUM_TAGS + 16; i++) void'(new_command(-1, 1'b0));
    while (credits_used < NUM_TAGS) @(posedge clk);
    wait_cycles(2 * max_delay + 50);
    @(negedge clk);
    hold_all = 1'b0;
    wait_quiet();
    check_idle("end of the full table");

    // aborts: firmware by CID and by SQID, then SQ deletion
    abort_phase(0);
    abort_phase(1);
    abort_phase(2);
    abort_scope_phase(12);
    for (int offset = -2; offset <= 1; offset++) begin
      abort_stage1_phase(1'b0, offset, 1'b0, 1'b0);
      abort_stage1_phase(1'b1, offset, 1'b0, 1'b0);
    end
    abort_stage1_phase(1'b0, -1, 1'b1, 1'b0);
    abort_stage1_phase(1'b1, -1, 1'b1, 1'b0);
    abort_stage1_phase(1'b1, -1, 1'b0, 1'b1);
    $display("aborts near stage 1: %0d requests, %0d naming the SQE in stage 1, %0d writes held",
             stage1_requests, stage1_named_new, stage1_held_writes);
    check_idle("end of aborts");

    // a done meeting ctl_abort_all
    meet_phase(-1);
    meet_phase(0);
    meet_phase(1);

    order_phase();
    if (order_checks < 3) fail("finish order of the Reads and the Flush not checked");

    pair_phase();

    // held SGL Reads
    all_held_phase();
    tags_free_phase();
    group_phase(2);
    group_phase(3);
    slow_backend_phase(1'b0);
    slow_backend_phase(1'b1);
    held_abort_phase();
    held_delete_phase();
    check_idle("after the held Reads");

    // shutdown with a firmware-held tag: hw idle, but not idle
    aer = directed_command(0, 8'h0C, 1'b1);
    for (int i = 0; i < 40; i++) void'(new_command(-1, 1'b0));
    ids.push_back(aer);
    wait_dispatched(ids);
    while (send_list.size() != 0 || in_use_count != 1 || exp_free_cls.size() != 0) @(posedge clk);
    wait_cycles(5);
    @(negedge clk);
    if (!tags_hw_idle) fail("tags_hw_idle low with only a firmware-held tag");
    if (tags_idle) fail("tags_idle high with a firmware-held tag");
    release_holds();
    wait_quiet();
    check_idle("after the held command");

    // controller clear: fresh tags from 0 again, with no fetch in flight
    allow_fake = 1'b0;
    while (fake_dec_qid >= 0) @(posedge clk);
    wait_cycles(2);
    @(negedge clk);
    ctl_clear = 1'b1;
    @(negedge clk);
    ctl_clear   = 1'b0;
    allow_fake  = 1'b1;
    alloc_count = 0;
    for (int i = 0; i < NUM_TAGS + 8; i++) void'(new_command(-1, 1'b0));
    for (int i = 0; i < 40; i++) begin
      void'(held_read(rand_range(1, IO_QUEUES), chance(50)));
      void'(plain_command(rand_range(1, IO_QUEUES)));
    end
    wait_quiet();
    check_idle("end");

    // functions
    barrier_phase(NUM_VF > 0 ? rand_range(1, NUM_VF) : 0, 1'b0);
    barrier_phase(NUM_VF > 0 ? rand_range(1, NUM_VF) : 0, 1'b1);
    barrier_phase(0, 1'b0);
    attach_phase(NUM_VF > 0 ? rand_range(1, NUM_VF) : 0);
    meet_traffic();
    if (NUM_VF > 0) stop_phase();
    check_idle("after the function phases");
    $display(
        "functions: %0d count and %0d room checks, %0d function queries, %0d writes, %0d barrier sets, %0d set past a firmware-held tag, %0d writes meeting a free, %0d a fetch, %0d a mailbox dispatch, %0d detached decodes",
        count_checks, room_checks, xfer_checks, barrier_writes, barrier_sets, barrier_held_fw,
        meet_free, meet_rise, meet_mb, attach_checks);
    if (xfer_checks == 0) fail("no function query was answered");
    if (below_quota_checks == 0) fail("no quota below a count was checked");
    $display("%0d room checks with room but not ample room", near_checks);
    if (NUM_FUNC > 1 && near_checks == 0) fail("no count came near its quota");

    $display(
        "%0d records, %0d replays, %0d error events, %0d aborted, %0d fresh tag checks, %0d latency checks, %0d held Reads",
        records, replays, error_events, aborted_records, fresh_dispatch_checks, fast_checks,
        held_dispatched);
    if (fast_checks == 0) fail("no record latency was checked");
    if (exp_mb.size() || exp_pwl.size() || exp_rjob.size() || exp_be.size())
      fail("dispatches expected but not seen");
    if (held_dispatched == 0) fail("no held Read was dispatched");
    foreach (cmds[i]) begin
      if (!cmds[i].recorded || !cmds[i].freed) fail($sformatf("command %0d never completed", i));
    end
    if (aborted_records == 0) fail("no aborted record was seen");
    if (reports_at_park == 0) fail("no report fell in the cycle of its load");
    if (group_checks == 0) fail("no take order was checked");
    $display(
        "held Reads: %0d at once at most, %0d reported in the cycle of the load, %0d takes checked for order",
        held_most, reports_at_park, group_checks);

    // list reads on the host port
    list_random_phase();
    for (int mode = 0; mode < 7; mode++) list_timing_phase(mode);
    $display(
        "list reads: %0d commands finished with theirs on the host port, %0d records read while one was shown, %0d records timed",
        list_held_finishes, list_record_checks, list_dir_checks);
    if (list_held_finishes == 0) fail("no command finished with its list read on the host port");
    if (list_dir_checks != list_dir_expected || list_dir_expected != 20)
      fail("records after list reads not all timed");
    $display(
        "list reads: %0d released records checked for their marks, %0d of them late, %0d tags behind a waiting one, %0d pushed out",
        list_mark_checks, list_late_marks, list_seconds, list_pushes);
    if (list_mark_checks == 0 || list_late_marks == 0 || list_waiting.size() != 0 ||
        list_released.size() != 0)
      fail("released records not all checked for their marks, or none late");
    if (list_seconds == 0 || list_pushes == 0) fail("no second list wait, or no push");
    reset_phase();
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule
