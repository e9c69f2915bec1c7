// SQE fetch engine. A grant reads the SQ context, sizes one burst that stays
// inside a 512-byte block and before the ring wrap, issues one read into the
// next slot of a 16-slot ring and writes the new fetch head. Read data lands
// in the fetch buffer in any order, and slots retire in ring order, one SQE
// per two cycles, so every queue's SQEs reach nd_tags in order. The consumed
// head moves with each SQE taken, never past a read that has not returned.
// The work of a stopped function reads nothing more: a grant in F2 and a
// queued AR not yet shown are dropped, and its returned reads are dropped
// at retire like failed ones, without CFS.

module nd_sqfetch (
    clk,
    rst_n,
    ctl_clear,
    ctl_func_stop,
    regs_cc,
    sqarb_gnt_valid,
    sqarb_gnt_ready,
    sqarb_gnt_qid,
    sqarb_gnt_burst,
    sqarb_gnt_cls,
    sqfetch_done_valid,
    sqfetch_done_qid,
    sqfetch_done_unused,
    sqfetch_rfd_valid,
    sqfetch_rfd_cls,
    sqfetch_rfd_cnt,
    sqfetch_slot_free_valid,
    sqfetch_slot_free_cls,
    sqfetch_ctx_rd_valid,
    sqfetch_ctx_rd_qid,
    qctx_sf_base,
    qctx_sf_size,
    qctx_sf_tail,
    qctx_sf_fhead,
    qctx_sf_cqid,
    qctx_sf_valid,
    qctx_sf_owner,
    qctx_sf_local_qid,
    tags_func_count,
    tags_func_epoch,
    regs_func_tag_quota,
    sqfetch_fhead_wr_valid,
    sqfetch_fhead_wr_qid,
    sqfetch_fhead_wr_value,
    sqfetch_chead_wr_valid,
    sqfetch_chead_wr_qid,
    sqfetch_chead_wr_value,
    sqfetch_arvalid,
    sqfetch_arready,
    sqfetch_arid,
    sqfetch_araddr,
    sqfetch_arlen,
    sqfetch_aruser,
    sqfetch_rvalid,
    rd_rid,
    rd_rdata,
    rd_rresp,
    rd_rlast,
    sqfetch_sqe_valid,
    sqfetch_sqe_ready,
    sqfetch_sqe_qid,
    sqfetch_sqe_cqid,
    sqfetch_sqe_cls,
    sqfetch_sqe_func,
    sqfetch_sqe_local_qid,
    sqfetch_sqe_epoch,
    sqfetch_sqe_data,
    sqfetch_cnt_inc_valid,
    sqfetch_cnt_inc_qid,
    sqfetch_cnt_inc_cnt,
    sqfetch_cnt_inc_func,
    sqfetch_cnt_dec_valid,
    sqfetch_cnt_dec_qid,
    sqfetch_cnt_dec_cnt,
    sqfetch_cnt_dec_func,
    sqfetch_cnt_dec_epoch,
    sqfetch_cfs_set,
    sqfetch_cfs_func,
    sqfetch_ev_valid,
    sqfetch_ev_data,
    sqfetch_idle
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_regmap.vh"

  localparam SLOT_W = $clog2(FETCH_SLOTS);
  localparam BEAT_W = 4;
  localparam SQE_IDX_W = 3;
  localparam BUF_AW = SLOT_W + BEAT_W;
  localparam BUF_DEPTH = FETCH_SLOTS * (1 << BEAT_W);
  localparam CNT17_W = QPTR_W + 1;
  localparam PAGE_BASE_W = ADDR_W - PAGE_SHIFT;
  localparam SQ_OFS_W = PAGE_SHIFT - SQE_SHIFT;
  localparam PAGE_OFS_W = QPTR_W - SQ_OFS_W;
  localparam AR_W = AXI_USER_W + AXI_ID_W + ADDR_W + AXI_LEN_W;
  localparam AR_DEPTH = 4;
  localparam AR_CNT_W = $clog2(AR_DEPTH + 1);
  localparam NUM_CLS = 3;
  localparam SLOT_PEND_W = $clog2(FETCH_SLOTS + 1);
  localparam TAG_PEND_W = SLOT_PEND_W + BURST_W;
  localparam [BURST_W-1:0] BURST_CAP = SQ_BURST_MAX;
  localparam [CNT17_W-1:0] BURST_CAP_WIDE = SQ_BURST_MAX;
  localparam [BURST_W-1:0] RFD_MAX = {BURST_W{1'b1}};
  localparam [AR_CNT_W-1:0] AR_LIMIT = AR_DEPTH;
  localparam FUNC_SEL_W = 1 << FUNC_W;
  localparam ROOM_W = ((TAG_QUOTA_W > TAGCNT_W) ? TAG_QUOTA_W : TAGCNT_W) + 2;
  localparam [ROOM_W-1:0] ROOM_RSV = TAG_RESERVE[ROOM_W-1:0];
  localparam [ROOM_W-1:0] ROOM_BURST_CAP = SQ_BURST_MAX;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire [NUM_FUNC-1:0] ctl_func_stop;
  input wire [31:0] regs_cc;
  input wire sqarb_gnt_valid;
  output wire sqarb_gnt_ready;
  input wire [QID_W-1:0] sqarb_gnt_qid;
  input wire [BURST_W-1:0] sqarb_gnt_burst;
  input wire [CREDIT_CLS_W-1:0] sqarb_gnt_cls;
  output reg sqfetch_done_valid;
  output reg [QID_W-1:0] sqfetch_done_qid;
  output reg [BURST_W-1:0] sqfetch_done_unused;
  output wire sqfetch_rfd_valid;
  output wire [CREDIT_CLS_W-1:0] sqfetch_rfd_cls;
  output wire [BURST_W-1:0] sqfetch_rfd_cnt;
  output wire sqfetch_slot_free_valid;
  output wire [CREDIT_CLS_W-1:0] sqfetch_slot_free_cls;
  output wire sqfetch_ctx_rd_valid;
  output wire [QID_W-1:0] sqfetch_ctx_rd_qid;
  input wire [ADDR_W-1:0] qctx_sf_base;
  input wire [QPTR_W-1:0] qctx_sf_size;
  input wire [QPTR_W-1:0] qctx_sf_tail;
  input wire [QPTR_W-1:0] qctx_sf_fhead;
  input wire [QID_W-1:0] qctx_sf_cqid;
  input wire qctx_sf_valid;
  input wire [FUNC_W-1:0] qctx_sf_owner;
  input wire [QID_W-1:0] qctx_sf_local_qid;
  input wire [NUM_FUNC*TAGCNT_W-1:0] tags_func_count;
  input wire [NUM_FUNC-1:0] tags_func_epoch;
  input wire [NUM_FUNC*TAG_QUOTA_W-1:0] regs_func_tag_quota;
  output wire sqfetch_fhead_wr_valid;
  output wire [QID_W-1:0] sqfetch_fhead_wr_qid;
  output wire [QPTR_W-1:0] sqfetch_fhead_wr_value;
  output reg sqfetch_chead_wr_valid;
  output reg [QID_W-1:0] sqfetch_chead_wr_qid;
  output reg [QPTR_W-1:0] sqfetch_chead_wr_value;
  output wire sqfetch_arvalid;
  input wire sqfetch_arready;
  output wire [AXI_ID_W-1:0] sqfetch_arid;
  output wire [ADDR_W-1:0] sqfetch_araddr;
  output wire [AXI_LEN_W-1:0] sqfetch_arlen;
  output wire [AXI_USER_W-1:0] sqfetch_aruser;
  input wire sqfetch_rvalid;
  input wire [AXI_ID_W-1:0] rd_rid;
  input wire [DATA_W-1:0] rd_rdata;
  input wire [1:0] rd_rresp;
  input wire rd_rlast;
  output reg sqfetch_sqe_valid;
  input wire sqfetch_sqe_ready;
  output reg [QID_W-1:0] sqfetch_sqe_qid;
  output reg [QID_W-1:0] sqfetch_sqe_cqid;
  output reg [CREDIT_CLS_W-1:0] sqfetch_sqe_cls;
  output reg [FUNC_W-1:0] sqfetch_sqe_func;
  output reg [QID_W-1:0] sqfetch_sqe_local_qid;
  output reg sqfetch_sqe_epoch;
  output wire [SQE_W-1:0] sqfetch_sqe_data;
  output wire sqfetch_cnt_inc_valid;
  output wire [QID_W-1:0] sqfetch_cnt_inc_qid;
  output wire [BURST_W-1:0] sqfetch_cnt_inc_cnt;
  output wire [FUNC_W-1:0] sqfetch_cnt_inc_func;
  output reg sqfetch_cnt_dec_valid;
  output reg [QID_W-1:0] sqfetch_cnt_dec_qid;
  output reg [BURST_W-1:0] sqfetch_cnt_dec_cnt;
  output reg [FUNC_W-1:0] sqfetch_cnt_dec_func;
  output reg sqfetch_cnt_dec_epoch;
  output reg sqfetch_cfs_set;
  output reg [FUNC_W-1:0] sqfetch_cfs_func;
  output reg sqfetch_ev_valid;
  output reg [EV_W-1:0] sqfetch_ev_data;
  output wire sqfetch_idle;

  integer k;
  genvar g;

  // F0: grant and context read
  reg f1_valid_q;
  reg sz_valid_q;
  reg f2_valid_q;
  wire [AR_CNT_W-1:0] ar_count;
  wire [AR_CNT_W-1:0] ar_claim = ar_count + {{(AR_CNT_W - 1) {1'b0}}, f1_valid_q} +
      {{(AR_CNT_W - 1) {1'b0}}, sz_valid_q} + {{(AR_CNT_W - 1) {1'b0}}, f2_valid_q};
  wire grant_take = sqarb_gnt_valid && sqarb_gnt_ready;

  // every grant in flight must find room in the AR queue
  reg run_q;
  assign sqarb_gnt_ready = run_q && (ar_claim < AR_LIMIT) && !ctl_clear;
  assign sqfetch_ctx_rd_valid = grant_take;
  assign sqfetch_ctx_rd_qid = sqarb_gnt_qid;

  reg [QID_W-1:0] f1_qid_q;
  reg [BURST_W-1:0] f1_burst_q;
  reg [CREDIT_CLS_W-1:0] f1_cls_q;

  reg wrr_mode_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      f1_valid_q <= 1'b0;
      wrr_mode_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
      f1_valid_q <= grant_take;
      wrr_mode_q <= regs_cc[CC_AMS_LSB+:CC_AMS_W] == CC_AMS_WRR;
    end
  end

  always @(posedge clk) begin
    if (grant_take) begin
      f1_qid_q   <= sqarb_gnt_qid;
      f1_burst_q <= sqarb_gnt_burst;
      f1_cls_q   <= sqarb_gnt_cls;
    end
  end

  // F1: the context answer is registered as it comes, so that the sizing
  // below starts from flops of this unit.
  reg [QID_W-1:0] sz_qid_q;
  reg [BURST_W-1:0] sz_burst_q;
  reg [CREDIT_CLS_W-1:0] sz_cls_q;
  reg [PAGE_BASE_W-1:0] sz_page_q;
  reg [QPTR_W-1:0] sz_size_q;
  reg [QPTR_W-1:0] sz_tail_q;
  reg [QPTR_W-1:0] sz_fhead_q;
  reg [QID_W-1:0] sz_cqid_q;
  reg sz_ctx_valid_q;
  reg [FUNC_W-1:0] sz_func_q;
  reg [QID_W-1:0] sz_local_qid_q;
  reg [ROOM_W-1:0] sz_limit_q;
  reg [ROOM_W-1:0] sz_count_q;

  // Quota room of the owner. The count of nd_tags does not hold the burst
  // in F2 yet, so it is added here, and the one in F2 during FS is taken
  // off there. The reserve left for the other classes is taken off the
  // quota here, where the class and the owner are known. The PF's normal
  // SQs leave 2R only under weighted round robin. In round robin they may
  // use the urgent reserve, as in a build without functions, so they leave R.
  wire [FUNC_W-1:0] f2_func;
  wire [BURST_W-1:0] f2_fetch;
  wire f2_fetching;
  reg [TAGCNT_W*FUNC_SEL_W-1:0] count_all;
  reg [TAG_QUOTA_W*FUNC_SEL_W-1:0] quota_all;
  reg [FUNC_SEL_W-1:0] epoch_all;
  reg [FUNC_SEL_W-1:0] stop_all;

  always @(*) begin
    count_all = {(TAGCNT_W * FUNC_SEL_W) {1'b0}};
    quota_all = {(TAG_QUOTA_W * FUNC_SEL_W) {1'b0}};
    epoch_all = {FUNC_SEL_W{1'b0}};
    stop_all  = {FUNC_SEL_W{1'b0}};
    for (k = 0; k < NUM_FUNC; k = k + 1) begin
      count_all[k*TAGCNT_W+:TAGCNT_W] = tags_func_count[k*TAGCNT_W+:TAGCNT_W];
      quota_all[k*TAG_QUOTA_W+:TAG_QUOTA_W] = regs_func_tag_quota[k*TAG_QUOTA_W+:TAG_QUOTA_W];
      epoch_all[k] = tags_func_epoch[k];
      stop_all[k] = ctl_func_stop[k];
    end
  end

  wire [TAGCNT_W-1:0] f1_count = count_all[qctx_sf_owner*TAGCNT_W+:TAGCNT_W];
  wire [TAG_QUOTA_W-1:0] f1_quota = quota_all[qctx_sf_owner*TAG_QUOTA_W+:TAG_QUOTA_W];
  wire f1_f2_same = f2_fetching && (f2_func == qctx_sf_owner);
  wire [ROOM_W-1:0] f1_count_sum = {{(ROOM_W - TAGCNT_W) {1'b0}}, f1_count} +
      (f1_f2_same ? {{(ROOM_W - BURST_W) {1'b0}}, f2_fetch} : {ROOM_W{1'b0}});
  wire [ROOM_W-1:0] f1_reserve = (f1_cls_q == CRD_ADMIN) ? {ROOM_W{1'b0}} :
      (f1_cls_q == CRD_NORMAL && qctx_sf_owner == FUNC_PF && wrr_mode_q) ?
      {ROOM_RSV[ROOM_W-2:0], 1'b0} :
      ROOM_RSV;
  wire [ROOM_W-1:0] f1_limit = {{(ROOM_W - TAG_QUOTA_W) {1'b0}}, f1_quota} - f1_reserve;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sz_valid_q <= 1'b0;
    end else begin
      sz_valid_q <= f1_valid_q;
    end
  end

  always @(posedge clk) begin
    if (f1_valid_q) begin
      sz_qid_q <= f1_qid_q;
      sz_burst_q <= f1_burst_q;
      sz_cls_q <= f1_cls_q;
      sz_page_q <= qctx_sf_base[ADDR_W-1:PAGE_SHIFT];
      sz_size_q <= qctx_sf_size;
      sz_tail_q <= qctx_sf_tail;
      sz_fhead_q <= qctx_sf_fhead;
      sz_cqid_q <= qctx_sf_cqid;
      sz_ctx_valid_q <= qctx_sf_valid;
      sz_func_q <= qctx_sf_owner;
      sz_local_qid_q <= qctx_sf_local_qid;
      sz_limit_q <= f1_limit;
      sz_count_q <= f1_count_sum;
    end
  end

  // FS: burst sizing from the context answer. A tail doorbell is never past
  // the queue size, so with the tail behind the head the entries present
  // always reach the wrap, and the burst is then bounded by the wrap alone.
  // The wrap and refund are left to F2, to keep this stage short.
  wire [CNT17_W-1:0] present_direct = {1'b0, sz_tail_q} - {1'b0, sz_fhead_q};
  wire tail_behind = sz_tail_q < sz_fhead_q;
  wire [CNT17_W-1:0] before_wrap = {1'b0, sz_size_q} + 1'b1 - {1'b0, sz_fhead_q};
  wire [BURST_W-1:0] to_block_end = BURST_CAP - {1'b0, sz_fhead_q[SQE_IDX_W-1:0]};
  wire [BURST_W-1:0] direct_sat = (present_direct > BURST_CAP_WIDE) ? BURST_CAP :
      present_direct[BURST_W-1:0];
  wire before_wrap_short = before_wrap <= BURST_CAP_WIDE;
  wire [BURST_W-1:0] before_wrap_sat = before_wrap_short ? before_wrap[BURST_W-1:0] : BURST_CAP;
  wire [BURST_W-1:0] min_a = (sz_burst_q < to_block_end) ? sz_burst_q : to_block_end;
  wire [BURST_W-1:0] min_b = tail_behind ? before_wrap_sat : direct_sat;
  wire [BURST_W-1:0] sz_ring = !sz_ctx_valid_q ? {BURST_W{1'b0}} : (min_a < min_b) ? min_a : min_b;

  // The room goes negative when the quota lies below the count or the
  // reserve, and then no SQE is read. The burst may come out as zero.
  wire sz_f2_same = f2_fetching && (f2_func == sz_func_q);
  wire [ROOM_W-1:0] sz_room = sz_limit_q - sz_count_q -
      (sz_f2_same ? {{(ROOM_W - BURST_W) {1'b0}}, f2_fetch} : {ROOM_W{1'b0}});
  wire [BURST_W-1:0] sz_room_sat = sz_room[ROOM_W-1] ? {BURST_W{1'b0}} :
      (sz_room > ROOM_BURST_CAP) ? BURST_CAP : sz_room[BURST_W-1:0];
  wire [BURST_W-1:0] sz_fetch = (sz_room_sat < sz_ring) ? sz_room_sat : sz_ring;

  // SQE address. The ring offset adds into the low page bits only, and the
  // upper base and its increment are registered side by side, so F2 only
  // picks one by the carry.
  localparam PAGE_HI_W = PAGE_BASE_W - PAGE_OFS_W;
  wire [PAGE_OFS_W:0] sz_page_lo = {1'b0, sz_page_q[PAGE_OFS_W-1:0]} +
      {{(PAGE_OFS_W + 1 - QPTR_W + SQ_OFS_W) {1'b0}}, sz_fhead_q[QPTR_W-1:SQ_OFS_W]};
  wire [PAGE_HI_W-1:0] sz_page_hi = sz_page_q[PAGE_BASE_W-1:PAGE_OFS_W];
  wire [PAGE_HI_W-1:0] sz_page_hi_inc = sz_page_hi + 1'b1;

  reg [QID_W-1:0] f2_qid_q;
  reg [QID_W-1:0] f2_cqid_q;
  reg [FUNC_W-1:0] f2_func_q;
  reg [QID_W-1:0] f2_local_qid_q;
  reg [CREDIT_CLS_W-1:0] f2_cls_q;
  reg [BURST_W-1:0] f2_fetch_q;
  reg [BURST_W-1:0] f2_burst_q;
  reg [BURST_W-1:0] f2_to_wrap_q;
  reg f2_wrap_near_q;
  reg [QPTR_W-1:0] f2_fhead_q;
  reg [PAGE_OFS_W:0] f2_page_lo_q;
  reg [PAGE_HI_W-1:0] f2_page_hi_q;
  reg [PAGE_HI_W-1:0] f2_page_hi_inc_q;
  reg f2_stop_q;

  // The stop bit of the owner is selected here and registered, so a grant
  // whose function stopped by its FS cycle reads nothing in F2.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f2_valid_q <= 1'b0;
      f2_stop_q  <= 1'b0;
    end else begin
      f2_valid_q <= sz_valid_q;
      if (sz_valid_q) begin
        f2_stop_q <= stop_all[sz_func_q];
      end
    end
  end

  always @(posedge clk) begin
    if (sz_valid_q) begin
      f2_qid_q    <= sz_qid_q;
      f2_cqid_q   <= sz_cqid_q;
      f2_func_q   <= sz_func_q;
      f2_local_qid_q <= sz_local_qid_q;
      f2_cls_q    <= sz_cls_q;
      f2_fetch_q  <= sz_fetch;
      f2_burst_q <= sz_burst_q;
      f2_to_wrap_q <= before_wrap_sat;
      f2_wrap_near_q <= before_wrap_short;
      f2_fhead_q  <= sz_fhead_q;
      f2_page_lo_q <= sz_page_lo;
      f2_page_hi_q <= sz_page_hi;
      f2_page_hi_inc_q <= sz_page_hi_inc;
    end
  end

  // F2: count, slot and AR. A stopped grant is retired as a zero-length
  // fetch: no count, no slot, no head write, and its whole burst refunded.
  assign f2_fetching = f2_valid_q && (f2_fetch_q != 0) && !f2_stop_q;
  assign f2_func = f2_func_q;
  assign f2_fetch = f2_fetch_q;
  wire f2_epoch = epoch_all[f2_func_q];
  wire [QPTR_W-1:0] f2_head_sum = f2_fhead_q + {{(QPTR_W - BURST_W) {1'b0}}, f2_fetch_q};
  wire f2_wrap = f2_wrap_near_q && (f2_fetch_q == f2_to_wrap_q);
  wire [QPTR_W-1:0] f2_new_head = f2_wrap ? {QPTR_W{1'b0}} : f2_head_sum;
  wire [BURST_W-1:0] f2_fetched = f2_stop_q ? {BURST_W{1'b0}} : f2_fetch_q;
  wire [BURST_W-1:0] f2_refund = f2_burst_q - f2_fetched;
  reg [SLOT_W-1:0] alloc_ptr_q;

  assign sqfetch_cnt_inc_valid = f2_fetching;
  assign sqfetch_cnt_inc_qid   = f2_qid_q;
  assign sqfetch_cnt_inc_cnt   = f2_fetch_q;
  assign sqfetch_cnt_inc_func  = f2_func_q;

  // F3: head write. It leaves from a register because in nd_qctx it feeds
  // the work compare of every SQ, and done follows in F4.
  reg f3_valid_q;
  reg f3_fetching_q;
  reg [QID_W-1:0] f3_qid_q;
  reg [QPTR_W-1:0] f3_head_q;
  reg [BURST_W-1:0] f3_unused_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f3_valid_q <= 1'b0;
      f3_fetching_q <= 1'b0;
      sqfetch_done_valid <= 1'b0;
      sqfetch_done_qid <= {QID_W{1'b0}};
      sqfetch_done_unused <= {BURST_W{1'b0}};
    end else begin
      f3_valid_q <= f2_valid_q;
      f3_fetching_q <= f2_fetching;
      sqfetch_done_valid <= f3_valid_q;
      if (f3_valid_q) begin
        sqfetch_done_qid <= f3_qid_q;
        sqfetch_done_unused <= f3_unused_q;
      end
    end
  end

  always @(posedge clk) begin
    if (f2_valid_q) begin
      f3_qid_q <= f2_qid_q;
      f3_head_q <= f2_new_head;
      f3_unused_q <= f2_refund;
    end
  end

  assign sqfetch_fhead_wr_valid = f3_fetching_q;
  assign sqfetch_fhead_wr_qid   = f3_qid_q;
  assign sqfetch_fhead_wr_value = f3_head_q;

  // AR goes out straight from F2 when nothing waits ahead of it
  wire [AXI_ID_W-1:0] f2_arid = {RID_SRC_SQFETCH, {(RID_SLOT_W - SLOT_W) {1'b0}}, alloc_ptr_q};
  wire [SQE_IDX_W-1:0] f2_fetch_m1 = f2_fetch_q[SQE_IDX_W-1:0] - 1'b1;
  wire [AXI_LEN_W-1:0] f2_arlen = {{(AXI_LEN_W - SQE_IDX_W - 1) {1'b0}}, f2_fetch_m1, 1'b1};
  wire [PAGE_HI_W-1:0] f2_page_hi = f2_page_lo_q[PAGE_OFS_W] ? f2_page_hi_inc_q : f2_page_hi_q;
  wire [ADDR_W-1:0] f2_addr = {
    f2_page_hi, f2_page_lo_q[PAGE_OFS_W-1:0], f2_fhead_q[SQ_OFS_W-1:0], {SQE_SHIFT{1'b0}}
  };
  wire [AR_W-1:0] f2_ar = {f2_func_q, f2_arid, f2_addr, f2_arlen};
  wire ar_queue_valid;
  wire [AR_W-1:0] ar_queue_data;

  // A queued AR whose function has stopped is popped without being shown,
  // and its slot completes with no beats, so retire drops it. An AR that is
  // already shown stays until it is taken. The queue head is always the
  // slot at ar_ptr_q, since ARs leave in slot order.
  reg ar_shown_q;
  reg head_stop_q;
  reg [SLOT_W-1:0] ar_ptr_q;
  wire ar_hide = head_stop_q && !ar_shown_q;
  wire ar_direct = f2_fetching && !ar_queue_valid && sqfetch_arready;
  wire ar_push = f2_fetching && !ar_direct;
  wire ar_pop = ar_queue_valid && (sqfetch_arready || ar_hide);
  wire ar_leave = ar_direct || ar_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  // The queue always has room, because grants are taken only against it.
  nd_fifo #(
      .WIDTH(AR_W),
      .DEPTH(AR_DEPTH)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_push),
      .in_ready (),
      .in_data  (f2_ar),
      .out_valid(ar_queue_valid),
      .out_ready(ar_pop),
      .out_data (ar_queue_data),
      .count    (ar_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign sqfetch_arvalid = ar_queue_valid ? !ar_hide : f2_fetching;
  assign {sqfetch_aruser, sqfetch_arid, sqfetch_araddr, sqfetch_arlen} = ar_queue_valid ?
      ar_queue_data : f2_ar;

  // slot state
  reg [FETCH_SLOTS-1:0] slot_used_q;
  reg [FETCH_SLOTS-1:0] slot_complete_q;
  reg [FETCH_SLOTS-1:0] slot_err_q;
  reg [1:0] slot_resp_q[0:FETCH_SLOTS-1];
  reg [BEAT_W-1:0] slot_beat_q[0:FETCH_SLOTS-1];
  reg [QID_W-1:0] slot_qid_q[0:FETCH_SLOTS-1];
  reg [QID_W-1:0] slot_cqid_q[0:FETCH_SLOTS-1];
  reg [FUNC_W-1:0] slot_func_q[0:FETCH_SLOTS-1];
  reg [QID_W-1:0] slot_local_qid_q[0:FETCH_SLOTS-1];
  reg [FETCH_SLOTS-1:0] slot_epoch_q;
  reg [CREDIT_CLS_W-1:0] slot_cls_q[0:FETCH_SLOTS-1];
  reg [BURST_W-1:0] slot_cnt_q[0:FETCH_SLOTS-1];
  reg [QPTR_W-1:0] slot_fhead_q[0:FETCH_SLOTS-1];
  reg [FETCH_SLOTS-1:0] slot_wrap_q;
  reg [FETCH_SLOTS-1:0] slot_stop_q;
  reg [FETCH_SLOTS-1:0] slot_stop_d;
  wire [SLOT_W-1:0] ar_ptr_inc = ar_ptr_q + 1'b1;

  // Stop of every slot, set once the stop bit of its function has been
  // seen since its F2 cycle, and kept for the life of the slot.
  always @(*) begin
    for (k = 0; k < FETCH_SLOTS; k = k + 1) begin
      if (f2_fetching && alloc_ptr_q == k[SLOT_W-1:0]) begin
        slot_stop_d[k] = stop_all[f2_func_q];
      end else begin
        slot_stop_d[k] = slot_used_q[k] && (slot_stop_q[k] || stop_all[slot_func_q[k]]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_stop_q <= {FETCH_SLOTS{1'b0}};
      head_stop_q <= 1'b0;
      ar_shown_q  <= 1'b0;
      ar_ptr_q    <= {SLOT_W{1'b0}};
    end else begin
      slot_stop_q <= slot_stop_d;
      head_stop_q <= ar_leave ? slot_stop_d[ar_ptr_inc] : slot_stop_d[ar_ptr_q];
      ar_shown_q  <= sqfetch_arvalid && !sqfetch_arready;
      if (ctl_clear) begin
        ar_ptr_q <= {SLOT_W{1'b0}};
      end else if (ar_leave) begin
        ar_ptr_q <= ar_ptr_inc;
      end
    end
  end

  wire [SLOT_W-1:0] r_slot = rd_rid[SLOT_W-1:0];
  wire r_err = rd_rresp[1];

  // retire side, declared here for the slot updates
  reg [SLOT_W-1:0] ret_ptr_q;
  reg [SQE_IDX_W-1:0] ret_idx_q;
  reg lo_rd_q;
  reg out_last_q;
  reg [SLOT_W-1:0] out_slot_q;
  reg [QPTR_W-1:0] out_chead_q;
  wire head_ready = slot_used_q[ret_ptr_q] && slot_complete_q[ret_ptr_q];
  // A failed read is dropped only once the slot before it has fully
  // retired, so its side effects keep ring order. A read of a stopped
  // function is dropped the same way, unless some of its SQEs have already
  // gone to nd_tags, which then drops the rest at decode.
  wire head_stopped = slot_stop_q[ret_ptr_q];
  wire head_to_drop = slot_err_q[ret_ptr_q] || (head_stopped && ret_idx_q == {SQE_IDX_W{1'b0}});
  wire head_err = head_ready && head_to_drop && !lo_rd_q && !sqfetch_sqe_valid;
  wire head_sqes = head_ready && !head_to_drop;
  wire sqe_take = sqfetch_sqe_valid && sqfetch_sqe_ready;
  wire lo_issue = head_sqes && !lo_rd_q && (!sqfetch_sqe_valid || sqfetch_sqe_ready);
  wire head_last = ret_idx_q == slot_cnt_q[ret_ptr_q][SQE_IDX_W-1:0] - 1'b1;
  wire head_leave = head_err || (lo_issue && head_last);
  wire last_taken = sqe_take && out_last_q;

  // Consumed head after the SQE being read. A burst never crosses the ring
  // wrap, so only the last SQE of a wrapping slot goes back to 0.
  wire [SQE_IDX_W:0] ret_idx_next = {1'b0, ret_idx_q} + 1'b1;
  wire [QPTR_W-1:0] ret_chead = (head_last && slot_wrap_q[ret_ptr_q]) ? {QPTR_W{1'b0}} :
      slot_fhead_q[ret_ptr_q] + {{(QPTR_W - SQE_IDX_W - 1) {1'b0}}, ret_idx_next};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_used_q     <= {FETCH_SLOTS{1'b0}};
      slot_complete_q <= {FETCH_SLOTS{1'b0}};
      slot_err_q      <= {FETCH_SLOTS{1'b0}};
      alloc_ptr_q     <= {SLOT_W{1'b0}};
      for (k = 0; k < FETCH_SLOTS; k = k + 1) begin
        slot_beat_q[k] <= {BEAT_W{1'b0}};
        slot_resp_q[k] <= AXI_RESP_OKAY;
      end
    end else if (ctl_clear) begin
      slot_used_q     <= {FETCH_SLOTS{1'b0}};
      slot_complete_q <= {FETCH_SLOTS{1'b0}};
      alloc_ptr_q     <= {SLOT_W{1'b0}};
    end else begin
      // read data
      if (sqfetch_rvalid) begin
        slot_beat_q[r_slot] <= slot_beat_q[r_slot] + 1'b1;
        if (r_err && !slot_err_q[r_slot]) begin
          slot_err_q[r_slot]  <= 1'b1;
          slot_resp_q[r_slot] <= rd_rresp;
        end
        if (rd_rlast) begin
          slot_complete_q[r_slot] <= 1'b1;
        end
      end

      // a hidden AR has no beats to wait for
      if (ar_queue_valid && ar_hide) begin
        slot_complete_q[ar_ptr_q] <= 1'b1;
      end

      // allocation in ring order, one slot per read
      if (f2_fetching) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
        slot_used_q[alloc_ptr_q] <= 1'b1;
        slot_complete_q[alloc_ptr_q] <= 1'b0;
        slot_err_q[alloc_ptr_q] <= 1'b0;
        slot_beat_q[alloc_ptr_q] <= {BEAT_W{1'b0}};
      end

      // release
      if (head_err) begin
        slot_used_q[ret_ptr_q] <= 1'b0;
      end
      if (last_taken) begin
        slot_used_q[out_slot_q] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (f2_fetching) begin
      slot_qid_q[alloc_ptr_q] <= f2_qid_q;
      slot_cqid_q[alloc_ptr_q] <= f2_cqid_q;
      slot_func_q[alloc_ptr_q] <= f2_func_q;
      slot_local_qid_q[alloc_ptr_q] <= f2_local_qid_q;
      slot_epoch_q[alloc_ptr_q] <= f2_epoch;
      slot_cls_q[alloc_ptr_q] <= f2_cls_q;
      slot_cnt_q[alloc_ptr_q] <= f2_fetch_q;
      slot_fhead_q[alloc_ptr_q] <= f2_fhead_q;
      slot_wrap_q[alloc_ptr_q] <= f2_wrap;
    end
  end

  // fetch buffer, slot s holds words 16s to 16s+15
  reg  [BUF_AW-1:0] hi_addr_q;
  reg  [DATA_W-1:0] lo_word_q;
  wire [DATA_W-1:0] buf_rd_data;
  wire [BUF_AW-1:0] lo_addr = {ret_ptr_q, ret_idx_q, 1'b0};

  nd_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(BUF_DEPTH)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (sqfetch_rvalid),
      .wr_addr({r_slot, slot_beat_q[r_slot]}),
      .wr_data(rd_rdata),
      .wr_mask({DATA_W{1'b1}}),
      .rd_en  (lo_issue || lo_rd_q),
      .rd_addr(lo_rd_q ? hi_addr_q : lo_addr),
      .rd_data(buf_rd_data)
  );

  // Retire: the low word is read, then the high word, and the SQE is shown
  // with the high word straight from the buffer output, which holds until
  // the next read.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_ptr_q <= {SLOT_W{1'b0}};
      ret_idx_q <= {SQE_IDX_W{1'b0}};
      lo_rd_q <= 1'b0;
      sqfetch_sqe_valid <= 1'b0;
      out_last_q <= 1'b0;
    end else if (ctl_clear) begin
      ret_ptr_q <= {SLOT_W{1'b0}};
      ret_idx_q <= {SQE_IDX_W{1'b0}};
      lo_rd_q <= 1'b0;
      sqfetch_sqe_valid <= 1'b0;
    end else begin
      lo_rd_q <= lo_issue;
      if (lo_rd_q) begin
        sqfetch_sqe_valid <= 1'b1;
      end else if (sqe_take) begin
        sqfetch_sqe_valid <= 1'b0;
      end
      if (head_leave) begin
        ret_ptr_q <= ret_ptr_q + 1'b1;
        ret_idx_q <= {SQE_IDX_W{1'b0}};
      end else if (lo_issue) begin
        ret_idx_q <= ret_idx_q + 1'b1;
      end
      if (lo_issue) begin
        out_last_q <= head_last;
      end
    end
  end

  always @(posedge clk) begin
    if (lo_issue) begin
      hi_addr_q             <= {ret_ptr_q, ret_idx_q, 1'b1};
      out_slot_q            <= ret_ptr_q;
      out_chead_q           <= ret_chead;
      sqfetch_sqe_qid       <= slot_qid_q[ret_ptr_q];
      sqfetch_sqe_cqid      <= slot_cqid_q[ret_ptr_q];
      sqfetch_sqe_cls       <= slot_cls_q[ret_ptr_q];
      sqfetch_sqe_func      <= slot_func_q[ret_ptr_q];
      sqfetch_sqe_local_qid <= slot_local_qid_q[ret_ptr_q];
      sqfetch_sqe_epoch     <= slot_epoch_q[ret_ptr_q];
    end
    if (lo_rd_q) begin
      lo_word_q <= buf_rd_data;
    end
  end

  assign sqfetch_sqe_data = {buf_rd_data, lo_word_q};

  // consumed head, dropped reads, events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sqfetch_chead_wr_valid <= 1'b0;
      sqfetch_chead_wr_qid <= {QID_W{1'b0}};
      sqfetch_chead_wr_value <= {QPTR_W{1'b0}};
      sqfetch_cnt_dec_valid <= 1'b0;
      sqfetch_cnt_dec_qid <= {QID_W{1'b0}};
      sqfetch_cnt_dec_cnt <= {BURST_W{1'b0}};
      sqfetch_cnt_dec_func <= FUNC_PF;
      sqfetch_cnt_dec_epoch <= 1'b0;
      sqfetch_cfs_set <= 1'b0;
      sqfetch_cfs_func <= FUNC_PF;
      sqfetch_ev_valid <= 1'b0;
      sqfetch_ev_data <= {EV_W{1'b0}};
    end else begin
      // Every SQE moves the consumed head as nd_tags takes it, so the CQE
      // of a command that completes at once already covers its own SQE.
      // SQEs leave at most every second cycle, which the one write port
      // keeps up with.
      sqfetch_chead_wr_valid <= sqe_take;
      if (sqe_take) begin
        sqfetch_chead_wr_qid   <= sqfetch_sqe_qid;
        sqfetch_chead_wr_value <= out_chead_q;
      end
      sqfetch_cnt_dec_valid <= head_err && !ctl_clear;
      sqfetch_cfs_set <= head_err && !head_stopped && !ctl_clear;
      sqfetch_ev_valid <= head_err && !head_stopped && !ctl_clear;
      if (head_err) begin
        sqfetch_cnt_dec_qid <= slot_qid_q[ret_ptr_q];
        sqfetch_cnt_dec_cnt <= slot_cnt_q[ret_ptr_q];
        sqfetch_cnt_dec_func <= slot_func_q[ret_ptr_q];
        sqfetch_cnt_dec_epoch <= slot_epoch_q[ret_ptr_q];
        sqfetch_cfs_func <= slot_func_q[ret_ptr_q];
        sqfetch_ev_data <= {
          EV_SQ_FETCH_ERR,
          {(EV_W - EV_CODE_W - EV_FUNC_LSB - FUNC_W) {1'b0}},
          slot_func_q[ret_ptr_q],
          slot_resp_q[ret_ptr_q],
          slot_qid_q[ret_ptr_q]
        };
      end
    end
  end

  // Credit returns wait in per-class counters, since a refund at F2, a
  // dropped read and a retiring slot can all fall in one cycle.
  reg [TAG_PEND_W-1:0] tag_pend_q[0:NUM_CLS-1];
  reg [SLOT_PEND_W-1:0] slot_pend_q[0:NUM_CLS-1];
  reg [NUM_CLS-1:0] tag_pend_nz;
  reg [NUM_CLS-1:0] slot_pend_nz;
  reg [CREDIT_CLS_W-1:0] tag_out_cls;
  reg [CREDIT_CLS_W-1:0] slot_out_cls;
  wire [NUM_CLS-1:0] f2_cls_dec;
  wire [NUM_CLS-1:0] head_cls_dec;
  wire [NUM_CLS-1:0] out_cls_dec;
  wire [NUM_CLS-1:0] tag_out_dec;
  wire [NUM_CLS-1:0] slot_out_dec;

  generate
    for (g = 0; g < NUM_CLS; g = g + 1) begin : g_cls
      localparam [CREDIT_CLS_W-1:0] CLS = g;
      assign f2_cls_dec[g]   = f2_cls_q == CLS;
      assign head_cls_dec[g] = slot_cls_q[ret_ptr_q] == CLS;
      assign out_cls_dec[g]  = sqfetch_sqe_cls == CLS;
      assign tag_out_dec[g]  = tag_out_cls == CLS;
      assign slot_out_dec[g] = slot_out_cls == CLS;
    end
  endgenerate

  always @(*) begin
    tag_out_cls  = CRD_ADMIN;
    slot_out_cls = CRD_ADMIN;
    for (k = NUM_CLS - 1; k >= 0; k = k - 1) begin
      tag_pend_nz[k]  = tag_pend_q[k] != 0;
      slot_pend_nz[k] = slot_pend_q[k] != 0;
    end
    if (tag_pend_nz[CRD_ADMIN]) begin
      tag_out_cls = CRD_ADMIN;
    end else if (tag_pend_nz[CRD_URGENT]) begin
      tag_out_cls = CRD_URGENT;
    end else begin
      tag_out_cls = CRD_NORMAL;
    end
    if (slot_pend_nz[CRD_ADMIN]) begin
      slot_out_cls = CRD_ADMIN;
    end else if (slot_pend_nz[CRD_URGENT]) begin
      slot_out_cls = CRD_URGENT;
    end else begin
      slot_out_cls = CRD_NORMAL;
    end
  end

  reg [TAG_PEND_W-1:0] tag_sel_pend;
  always @(*) begin
    tag_sel_pend = {TAG_PEND_W{1'b0}};
    for (k = 0; k < NUM_CLS; k = k + 1) begin
      if (tag_out_dec[k]) begin
        tag_sel_pend = tag_pend_q[k];
      end
    end
  end

  wire [BURST_W-1:0] rfd_out = (tag_sel_pend > {{(TAG_PEND_W - BURST_W) {1'b0}}, RFD_MAX}) ? RFD_MAX :
      tag_sel_pend[BURST_W-1:0];

  assign sqfetch_rfd_valid = |tag_pend_nz;
  assign sqfetch_rfd_cls = tag_out_cls;
  assign sqfetch_rfd_cnt = rfd_out;
  assign sqfetch_slot_free_valid = |slot_pend_nz;
  assign sqfetch_slot_free_cls = slot_out_cls;

  reg [ TAG_PEND_W-1:0] tag_in [0:NUM_CLS-1];
  reg [SLOT_PEND_W-1:0] slot_in[0:NUM_CLS-1];

  always @(*) begin
    for (k = 0; k < NUM_CLS; k = k + 1) begin
      tag_in[k] = ((f2_valid_q && f2_cls_dec[k]) ?
          {{(TAG_PEND_W - BURST_W) {1'b0}}, f2_refund} : {TAG_PEND_W{1'b0}}) +
          ((head_err && head_cls_dec[k]) ?
          {{(TAG_PEND_W - BURST_W) {1'b0}}, slot_cnt_q[ret_ptr_q]} : {TAG_PEND_W{1'b0}});
      slot_in[k] = {{(SLOT_PEND_W - 1) {1'b0}}, head_err && head_cls_dec[k]} +
          {{(SLOT_PEND_W - 1) {1'b0}}, last_taken && out_cls_dec[k]} +
          {{(SLOT_PEND_W - 1) {1'b0}}, f2_valid_q && !f2_fetching && f2_cls_dec[k]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (k = 0; k < NUM_CLS; k = k + 1) begin
        tag_pend_q[k]  <= {TAG_PEND_W{1'b0}};
        slot_pend_q[k] <= {SLOT_PEND_W{1'b0}};
      end
    end else if (ctl_clear) begin
      for (k = 0; k < NUM_CLS; k = k + 1) begin
        tag_pend_q[k]  <= {TAG_PEND_W{1'b0}};
        slot_pend_q[k] <= {SLOT_PEND_W{1'b0}};
      end
    end else begin
      for (k = 0; k < NUM_CLS; k = k + 1) begin
        tag_pend_q[k] <= tag_pend_q[k] + tag_in[k] -
            (tag_out_dec[k] ? {{(TAG_PEND_W - BURST_W) {1'b0}}, rfd_out} : {TAG_PEND_W{1'b0}});
        slot_pend_q[k] <= slot_pend_q[k] + slot_in[k] -
            {{(SLOT_PEND_W - 1) {1'b0}}, slot_out_dec[k] && slot_pend_nz[k]};
      end
    end
  end

  assign sqfetch_idle = !f1_valid_q && !sz_valid_q && !f2_valid_q && !f3_valid_q && !ar_queue_valid && !(|slot_used_q) &&
      !lo_rd_q && !sqfetch_sqe_valid && !(|tag_pend_nz) && !(|slot_pend_nz) &&
      !sqfetch_done_valid;

endmodule
