// Records from nd_tags run through four stages behind a one-record skid
// buffer. C0 registers the record, C1 holds the CQ context read from nd_qctx,
// C2 decides full against the live head and takes slot tail or parks the
// tag, and C3 issues the CQE write address, with the slack of the Reads
// behind it, and queues its one beat for W. The B response frees the tag and
// passes the vector to nd_irq, and parked tags come back as replays when
// nd_cq_hold drains their CQ. Records of a CQ whose owner function is stopped
// are freed without a CQE, as under a discard, and the parked tags of its CQs
// are replayed to be freed the same way.
module nd_cq (
    clk,
    rst_n,
    ctl_clear,
    ctl_discard,
    tags_rec_valid,
    tags_rec_ready,
    tags_rec_replay,
    tags_rec_due,
    tags_rec_late,
    tags_rec_tag,
    tags_rec_sqid,
    tags_rec_cqid,
    tags_rec_cid,
    tags_rec_status,
    tags_rec_dw0,
    tags_rec_dw1,
    tags_rec_local_sqid,
    cq_rpl_valid,
    cq_rpl_ready,
    cq_rpl_tag,
    cq_free_valid,
    cq_free_tag,
    cq_ctx_rd_valid,
    cq_ctx_rd_cqid,
    cq_ctx_rd_sqid,
    qctx_cq_base,
    qctx_cq_size,
    qctx_cq_head,
    qctx_cq_tail,
    qctx_cq_phase,
    qctx_cq_vec,
    qctx_cq_ien,
    qctx_cq_sq_chead,
    qctx_cq_owner,
    cq_tail_wr_valid,
    cq_tail_wr_cqid,
    cq_tail_wr_tail,
    cq_tail_wr_phase,
    regs_db_cq_wr,
    regs_db_wr_qid,
    regs_db_wr_value,
    cq_awvalid,
    cq_awready,
    cq_awaddr,
    cq_awlen,
    cq_awuser,
    cq_aw_due,
    cq_aw_late,
    cq_wvalid,
    cq_wready,
    cq_wdata,
    cq_wstrb,
    cq_wlast,
    cq_bvalid,
    cq_bresp,
    cq_irq_valid,
    cq_irq_vec,
    cq_cfs_set,
    cq_cfs_func,
    cq_ev_valid,
    cq_ev_data,
    cq_busy,
    cq_idle,
    ctl_func_stop,
    qctx_cq_owner_vec,
    cq_func_busy
);
  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;
  `include "nd_defs.vh"
  `include "nd_params.vh"

  // outstanding CQE writes
  localparam OUT_DEPTH = 64;
  localparam OUT_CNT_W = $clog2(OUT_DEPTH + 1);
  localparam INFL_W = $clog2(OUT_DEPTH + 2);
  // CQE beats whose AW has gone ahead of W
  localparam WQ_DEPTH = 8;
  localparam WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam Q_IDX_W = (NUM_Q > 1) ? $clog2(NUM_Q) : 1;

  // record fields
  localparam REC_TAG_LSB = 0;
  localparam REC_SQID_LSB = REC_TAG_LSB + TAG_W;
  localparam REC_CQID_LSB = REC_SQID_LSB + QID_W;
  localparam REC_CID_LSB = REC_CQID_LSB + QID_W;
  localparam REC_STATUS_LSB = REC_CID_LSB + 16;
  localparam REC_DW0_LSB = REC_STATUS_LSB + STATUS_W;
  localparam REC_DW1_LSB = REC_DW0_LSB + 32;
  localparam REC_LSQID_LSB = REC_DW1_LSB + 32;
  localparam REC_W = REC_LSQID_LSB + QID_W;

  // outstanding write entry fields
  localparam OUT_TAG_LSB = 0;
  localparam OUT_CQID_LSB = OUT_TAG_LSB + TAG_W;
  localparam OUT_VEC_LSB = OUT_CQID_LSB + QID_W;
  localparam OUT_IEN_BIT = OUT_VEC_LSB + VEC_W;
  localparam OUT_FUNC_LSB = OUT_IEN_BIT + 1;
  localparam OUT_W = OUT_FUNC_LSB + FUNC_W;

  localparam EV_TAG_LSB = 16;
  localparam SLOT_LO_W = PAGE_SHIFT - CQE_SHIFT;
  localparam SLOT_HI_W = QPTR_W - SLOT_LO_W;
  localparam BASE_HI_LSB = PAGE_SHIFT + SLOT_HI_W;
  localparam BASE_HI_W = ADDR_W - BASE_HI_LSB;
  localparam BASE_GRP_W = 11;
  localparam BASE_GROUPS = (BASE_HI_W + BASE_GRP_W - 1) / BASE_GRP_W;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire ctl_discard;
  input wire tags_rec_valid;
  output wire tags_rec_ready;
  input wire tags_rec_replay;
  input wire tags_rec_due;
  input wire tags_rec_late;
  input wire [TAG_W-1:0] tags_rec_tag;
  input wire [QID_W-1:0] tags_rec_sqid;
  input wire [QID_W-1:0] tags_rec_cqid;
  input wire [15:0] tags_rec_cid;
  input wire [STATUS_W-1:0] tags_rec_status;
  input wire [31:0] tags_rec_dw0;
  input wire [31:0] tags_rec_dw1;
  input wire [QID_W-1:0] tags_rec_local_sqid;
  output wire cq_rpl_valid;
  input wire cq_rpl_ready;
  output wire [TAG_W-1:0] cq_rpl_tag;
  output reg cq_free_valid;
  output reg [TAG_W-1:0] cq_free_tag;
  output wire cq_ctx_rd_valid;
  output wire [QID_W-1:0] cq_ctx_rd_cqid;
  output wire [QID_W-1:0] cq_ctx_rd_sqid;
  input wire [ADDR_W-1:0] qctx_cq_base;
  input wire [QPTR_W-1:0] qctx_cq_size;
  input wire [QPTR_W-1:0] qctx_cq_head;
  input wire [QPTR_W-1:0] qctx_cq_tail;
  input wire qctx_cq_phase;
  input wire [VEC_W-1:0] qctx_cq_vec;
  input wire qctx_cq_ien;
  input wire [QPTR_W-1:0] qctx_cq_sq_chead;
  input wire [FUNC_W-1:0] qctx_cq_owner;
  output reg cq_tail_wr_valid;
  output reg [QID_W-1:0] cq_tail_wr_cqid;
  output reg [QPTR_W-1:0] cq_tail_wr_tail;
  output reg cq_tail_wr_phase;
  input wire regs_db_cq_wr;
  input wire [QID_W-1:0] regs_db_wr_qid;
  input wire [QPTR_W-1:0] regs_db_wr_value;
  output wire cq_awvalid;
  input wire cq_awready;
  output wire [ADDR_W-1:0] cq_awaddr;
  output wire [AXI_LEN_W-1:0] cq_awlen;
  output wire [AXI_USER_W-1:0] cq_awuser;
  output wire cq_aw_due;
  output wire cq_aw_late;
  output wire cq_wvalid;
  input wire cq_wready;
  output wire [DATA_W-1:0] cq_wdata;
  output wire [STRB_W-1:0] cq_wstrb;
  output wire cq_wlast;
  input wire cq_bvalid;
  input wire [1:0] cq_bresp;
  output reg cq_irq_valid;
  output reg [VEC_W-1:0] cq_irq_vec;
  output reg cq_cfs_set;
  output reg [FUNC_W-1:0] cq_cfs_func;
  output reg cq_ev_valid;
  output reg [EV_W-1:0] cq_ev_data;
  output wire [NUM_Q-1:0] cq_busy;
  output wire cq_idle;
  input wire [NUM_FUNC-1:0] ctl_func_stop;
  input wire [FUNC_W*NUM_Q-1:0] qctx_cq_owner_vec;
  output reg [NUM_FUNC-1:0] cq_func_busy;

  // skid buffer ahead of C0
  reg cq_skid_valid;
  reg cq_skid_replay;
  reg [REC_W-1:0] cq_skid_rec;

  // C0
  reg cq_valid_c0;
  reg cq_replay_c0;
  reg [REC_W-1:0] cq_rec_c0;

  // C1
  reg cq_valid_c1;
  reg cq_replay_c1;
  reg cq_first_c1;
  reg [REC_W-1:0] cq_rec_c1;
  reg [ADDR_W-1:0] cq_base_c1;
  reg [QPTR_W-1:0] cq_size_c1;
  reg [QPTR_W-1:0] cq_head_c1;
  reg [QPTR_W-1:0] cq_tail_c1;
  reg cq_phase_c1;
  reg [VEC_W-1:0] cq_vec_c1;
  reg cq_ien_c1;
  reg [QPTR_W-1:0] cq_sqhd_c1;
  reg [FUNC_W-1:0] cq_owner_c1;

  // C2
  reg cq_valid_c2;
  reg cq_full_head_c2;
  reg cq_replay_c2;
  reg [REC_W-1:0] cq_rec_c2;
  reg [ADDR_W-1:0] cq_base_c2;
  reg [BASE_GROUPS-1:0] cq_base_ones_c2;
  reg [QPTR_W-1:0] cq_head_c2;
  reg [QPTR_W-1:0] cq_tail_c2;
  reg [QPTR_W-1:0] cq_tail_next_c2;
  reg cq_phase_c2;
  reg cq_phase_next_c2;
  reg [VEC_W-1:0] cq_vec_c2;
  reg cq_ien_c2;
  reg [QPTR_W-1:0] cq_sqhd_c2;
  reg [FUNC_W-1:0] cq_owner_c2;

  // C3
  reg cq_valid_c3;
  reg [ADDR_W-1:0] cq_addr_c3;
  reg [CQE_W-1:0] cq_cqe_c3;
  reg [OUT_W-1:0] cq_out_c3;
  reg [FUNC_W-1:0] cq_owner_c3;

  // stop bits of the owners of the records in C2 and C3, and whether the C3
  // address is already on the port
  reg cq_stop_c2;
  reg cq_stop_c3;
  reg cq_shown_c3;

  // per-CQ CQE writes from the slot decision to the B response
  reg [INFL_W-1:0] cq_infl[0:NUM_Q-1];
  reg [NUM_Q-1:0] cq_infl_busy;
  reg [NUM_Q-1:0] cq_stage_busy;

  wire [NUM_Q-1:0] cq_hold_busy;
  wire cq_hold_idle;
  wire cq_out_in_ready;
  // The checker asserts that every B response finds its entry.
  /* verilator lint_off UNUSEDSIGNAL */
  wire cq_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_W-1:0] cq_out_data;
  wire [OUT_CNT_W-1:0] cq_out_count;
  wire cq_wq_in_ready;
  wire cq_wq_valid;
  wire cq_wq_upper;
  wire [CQE_W-1:0] cq_wq_cqe;
  wire [WQ_CNT_W-1:0] cq_wq_count;

  integer q;
  integer f;

  // stop bits of every function number, the ones above NUM_VF at 0
  reg [(1<<FUNC_W)-1:0] cq_stop_all;

  always @(*) begin
    cq_stop_all = {(1 << FUNC_W) {1'b0}};
    cq_stop_all[NUM_FUNC-1:0] = ctl_func_stop;
  end

  function [NUM_Q-1:0] q_onehot;
    input [Q_IDX_W-1:0] qid;
    begin
      q_onehot = {{(NUM_Q - 1) {1'b0}}, 1'b1} << qid;
    end
  endfunction

  // record fields by stage
  wire [Q_IDX_W-1:0] cq_qidx_skid = cq_skid_rec[REC_CQID_LSB+:Q_IDX_W];
  wire [QID_W-1:0] cq_cqid_c0 = cq_rec_c0[REC_CQID_LSB+:QID_W];
  wire [QID_W-1:0] cq_sqid_c0 = cq_rec_c0[REC_SQID_LSB+:QID_W];
  wire [QID_W-1:0] cq_cqid_c1 = cq_rec_c1[REC_CQID_LSB+:QID_W];
  wire [TAG_W-1:0] cq_tag_c2 = cq_rec_c2[REC_TAG_LSB+:TAG_W];
  wire [QID_W-1:0] cq_lsqid_c2 = cq_rec_c2[REC_LSQID_LSB+:QID_W];
  wire [QID_W-1:0] cq_cqid_c2 = cq_rec_c2[REC_CQID_LSB+:QID_W];
  wire [15:0] cq_cid_c2 = cq_rec_c2[REC_CID_LSB+:16];
  wire [STATUS_W-1:0] cq_status_c2 = cq_rec_c2[REC_STATUS_LSB+:STATUS_W];
  wire [31:0] cq_dw0_c2 = cq_rec_c2[REC_DW0_LSB+:32];
  wire [31:0] cq_dw1_c2 = cq_rec_c2[REC_DW1_LSB+:32];
  wire [Q_IDX_W-1:0] cq_qidx_c2 = cq_cqid_c2[Q_IDX_W-1:0];

  // C3 retires on AW, and its beat waits in the W queue for its turn. A
  // record whose owner was stopped before its address showed is freed
  // instead, and its slot stays unwritten, since the clear step deletes the
  // CQ. The free channel serves B responses first.
  wire cq_done_c3 = cq_awvalid && cq_awready;
  wire cq_free_c3 = !cq_valid_c3 || cq_done_c3;
  wire cq_kill_c3 = cq_valid_c3 && cq_stop_c3 && !cq_shown_c3;
  wire cq_drop_c3 = cq_kill_c3 && !cq_bvalid;

  // B response
  wire cq_b_err = cq_bresp[1];
  wire [TAG_W-1:0] cq_b_tag = cq_out_data[OUT_TAG_LSB+:TAG_W];
  wire [QID_W-1:0] cq_b_cqid = cq_out_data[OUT_CQID_LSB+:QID_W];
  wire [VEC_W-1:0] cq_b_vec = cq_out_data[OUT_VEC_LSB+:VEC_W];
  wire cq_b_ien = cq_out_data[OUT_IEN_BIT];
  wire [FUNC_W-1:0] cq_b_func = cq_out_data[OUT_FUNC_LSB+:FUNC_W];
  wire [TAG_W-1:0] cq_tag_c3 = cq_out_c3[OUT_TAG_LSB+:TAG_W];
  wire [Q_IDX_W-1:0] cq_qidx_c3 = cq_out_c3[OUT_CQID_LSB+:Q_IDX_W];

  // C2 decision against the live head. The compare with the registered head
  // is kept in a flop, and the one with the doorbell value runs beside the
  // queue ID compare, so a doorbell passes two compares and a 2:1 mux.
  wire cq_db_hit_c2 = regs_db_cq_wr && (regs_db_wr_qid == cq_cqid_c2);
  wire [QPTR_W-1:0] cq_live_head_c2 = cq_db_hit_c2 ? regs_db_wr_value : cq_head_c2;
  wire cq_full_db_c2 = (cq_tail_next_c2 == regs_db_wr_value);
  wire cq_full_c2 = cq_db_hit_c2 ? cq_full_db_c2 : cq_full_head_c2;
  wire cq_held_c2 = |(cq_hold_busy & q_onehot(cq_qidx_c2));
  wire cq_kill_c2 = ctl_discard || cq_stop_c2;
  wire cq_park_c2 = cq_valid_c2 && !cq_kill_c2 && (cq_full_c2 || (!cq_replay_c2 && cq_held_c2));
  wire cq_post_c2 = cq_valid_c2 && !cq_kill_c2 && !cq_park_c2 && cq_free_c3;
  // the free channel belongs to B responses first, then to C3
  wire cq_drop_c2 = cq_valid_c2 && cq_kill_c2 && !cq_bvalid && !cq_kill_c3;
  wire cq_leave_c2 = cq_park_c2 || cq_post_c2 || cq_drop_c2;

  // CQE address: base is page aligned, so only the bits above the page add.
  // The slot page adds into the 8 bits above the page. Its carry goes into
  // the upper base in groups of 11 bits, each group entered only if the
  // groups below are all ones, which C1 registers, so no carry ripples
  // through all 44 upper bits.
  wire [SLOT_HI_W:0] cq_addr_lo_c2 = {1'b0, cq_base_c2[BASE_HI_LSB-1:PAGE_SHIFT]} +
      {1'b0, cq_tail_c2[QPTR_W-1:SLOT_LO_W]};
  wire [BASE_GROUPS*BASE_GRP_W-1:0] cq_base_hi_c2 = {
    {(BASE_GROUPS * BASE_GRP_W - BASE_HI_W) {1'b0}}, cq_base_c2[ADDR_W-1:BASE_HI_LSB]
  };
  reg [BASE_GROUPS*BASE_GRP_W-1:0] cq_addr_hi_c2;
  reg cq_addr_carry_c2;
  integer group;

  always @(*) begin
    cq_addr_carry_c2 = cq_addr_lo_c2[SLOT_HI_W];
    for (group = 0; group < BASE_GROUPS; group = group + 1) begin
      cq_addr_hi_c2[group*BASE_GRP_W+:BASE_GRP_W] = cq_base_hi_c2[group*BASE_GRP_W+:BASE_GRP_W] +
          {{(BASE_GRP_W - 1) {1'b0}}, cq_addr_carry_c2};
      cq_addr_carry_c2 = cq_addr_carry_c2 && cq_base_ones_c2[group];
    end
  end

  wire [ADDR_W-1:0] cq_addr_c2 = {
    cq_addr_hi_c2[BASE_HI_W-1:0],
    cq_addr_lo_c2[SLOT_HI_W-1:0],
    cq_tail_c2[SLOT_LO_W-1:0],
    {CQE_SHIFT{1'b0}}
  };

  reg [CQE_W-1:0] cq_cqe_c2;
  always @(*) begin
    cq_cqe_c2 = {CQE_W{1'b0}};
    cq_cqe_c2[CQE_DW0_LSB+:32] = cq_dw0_c2;
    cq_cqe_c2[CQE_DW1_LSB+:32] = cq_dw1_c2;
    cq_cqe_c2[CQE_SQHD_LSB+:QPTR_W] = cq_sqhd_c2;
    cq_cqe_c2[CQE_SQID_LSB+:QID_W] = cq_lsqid_c2;
    cq_cqe_c2[CQE_CID_LSB+:16] = cq_cid_c2;
    cq_cqe_c2[CQE_PHASE_BIT] = cq_phase_c2;
    cq_cqe_c2[CQE_STATUS_LSB+:STATUS_W] = cq_status_c2;
  end

  // C1 context: the read port answers on the first cycle, and we follow head
  // doorbells and our own tail writes after that. The tail write leaves a
  // cycle after its post, so the answer misses the write leaving in the first
  // cycle and we apply it here.
  wire cq_db_hit_c1 = regs_db_cq_wr && (regs_db_wr_qid == cq_cqid_c1);
  wire cq_tail_hit_c1 = cq_post_c2 && (cq_cqid_c2 == cq_cqid_c1);
  wire cq_tail_wr_hit_c1 = cq_tail_wr_valid && (cq_tail_wr_cqid == cq_cqid_c1);
  wire [QPTR_W-1:0] cq_tail_ctx_c1 = cq_tail_wr_hit_c1 ? cq_tail_wr_tail : qctx_cq_tail;
  wire cq_phase_ctx_c1 = cq_tail_wr_hit_c1 ? cq_tail_wr_phase : qctx_cq_phase;
  wire [ADDR_W-1:0] cq_base_eff_c1 = cq_first_c1 ? qctx_cq_base : cq_base_c1;
  wire [BASE_GROUPS*BASE_GRP_W-1:0] cq_base_hi_c1 = {
    {(BASE_GROUPS * BASE_GRP_W - BASE_HI_W) {1'b0}}, cq_base_eff_c1[ADDR_W-1:BASE_HI_LSB]
  };
  wire [QPTR_W-1:0] cq_size_eff_c1 = cq_first_c1 ? qctx_cq_size : cq_size_c1;
  wire [QPTR_W-1:0] cq_head_read_c1 = cq_first_c1 ? qctx_cq_head : cq_head_c1;
  wire [QPTR_W-1:0] cq_tail_read_c1 = cq_first_c1 ? cq_tail_ctx_c1 : cq_tail_c1;
  wire cq_phase_read_c1 = cq_first_c1 ? cq_phase_ctx_c1 : cq_phase_c1;
  wire [VEC_W-1:0] cq_vec_eff_c1 = cq_first_c1 ? qctx_cq_vec : cq_vec_c1;
  wire cq_ien_eff_c1 = cq_first_c1 ? qctx_cq_ien : cq_ien_c1;
  wire [QPTR_W-1:0] cq_sqhd_eff_c1 = cq_first_c1 ? qctx_cq_sq_chead : cq_sqhd_c1;
  wire [FUNC_W-1:0] cq_owner_eff_c1 = cq_first_c1 ? qctx_cq_owner : cq_owner_c1;
  wire [QPTR_W-1:0] cq_head_eff_c1 = cq_db_hit_c1 ? regs_db_wr_value : cq_head_read_c1;

  // Both successors of the tail are formed before the late tail select, to
  // keep the C2 decision off the increment path.
  wire cq_wrap_read_c1 = (cq_tail_read_c1 == cq_size_eff_c1);
  wire cq_wrap_byp_c1 = (cq_tail_next_c2 == cq_size_eff_c1);
  wire [QPTR_W-1:0] cq_succ_read_c1 = cq_wrap_read_c1 ? {QPTR_W{1'b0}} : cq_tail_read_c1 + 1'b1;
  wire [QPTR_W-1:0] cq_succ_byp_c1 = cq_wrap_byp_c1 ? {QPTR_W{1'b0}} : cq_tail_next_c2 + 1'b1;
  wire [QPTR_W-1:0] cq_tail_eff_c1 = cq_tail_hit_c1 ? cq_tail_next_c2 : cq_tail_read_c1;
  wire cq_phase_eff_c1 = cq_tail_hit_c1 ? cq_phase_next_c2 : cq_phase_read_c1;
  wire [QPTR_W-1:0] cq_tail_next_c1 = cq_tail_hit_c1 ? cq_succ_byp_c1 : cq_succ_read_c1;
  wire cq_phase_next_c1 = cq_tail_hit_c1 ? (cq_phase_next_c2 ^ cq_wrap_byp_c1) :
      (cq_phase_read_c1 ^ cq_wrap_read_c1);
  wire cq_full_read_c1 = (cq_succ_read_c1 == cq_head_eff_c1);
  wire cq_full_byp_c1 = (cq_succ_byp_c1 == cq_head_eff_c1);

  wire cq_leave_c1 = cq_valid_c1 && (!cq_valid_c2 || cq_leave_c2);
  wire cq_leave_c0 = cq_valid_c0 && (!cq_valid_c1 || cq_leave_c1);

  // Ready comes from the skid flop alone, so no path runs from the C2
  // decision to nd_tags. A record goes straight into a free C0 and waits in
  // the skid only while C0 stalls.
  assign tags_rec_ready = !cq_skid_valid;
  wire cq_accept = tags_rec_valid && !cq_skid_valid;
  wire cq_load_c0 = !cq_valid_c0 || cq_leave_c0;
  wire cq_offer_c0 = cq_skid_valid || tags_rec_valid;

  // The context read goes out every cycle that C0 holds a record. Only the
  // answer to the cycle in which the record moves into C1 is used.
  assign cq_ctx_rd_valid = cq_valid_c0;
  assign cq_ctx_rd_cqid  = cq_cqid_c0;
  assign cq_ctx_rd_sqid  = cq_sqid_c0;

  // tail write to nd_qctx, a cycle after the post
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_tail_wr_valid <= 1'b0;
      cq_tail_wr_cqid  <= {QID_W{1'b0}};
      cq_tail_wr_tail  <= {QPTR_W{1'b0}};
      cq_tail_wr_phase <= 1'b0;
    end else begin
      cq_tail_wr_valid <= cq_post_c2 && !ctl_clear;
      if (cq_post_c2) begin
        cq_tail_wr_cqid  <= cq_cqid_c2;
        cq_tail_wr_tail  <= cq_tail_next_c2;
        cq_tail_wr_phase <= cq_phase_next_c2;
      end
    end
  end

  // pipeline registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_skid_valid <= 1'b0;
      cq_valid_c0   <= 1'b0;
      cq_valid_c1   <= 1'b0;
      cq_valid_c2   <= 1'b0;
      cq_valid_c3   <= 1'b0;
      cq_first_c1   <= 1'b0;
    end else if (ctl_clear) begin
      cq_skid_valid <= 1'b0;
      cq_valid_c0   <= 1'b0;
      cq_valid_c1   <= 1'b0;
      cq_valid_c2   <= 1'b0;
      cq_valid_c3   <= 1'b0;
    end else begin
      if (cq_skid_valid) begin
        cq_skid_valid <= !cq_load_c0;
      end else begin
        cq_skid_valid <= cq_accept && !cq_load_c0;
      end

      if (cq_load_c0) begin
        cq_valid_c0 <= cq_offer_c0;
      end

      if (cq_leave_c0) begin
        cq_valid_c1 <= 1'b1;
        cq_first_c1 <= 1'b1;
      end else begin
        cq_first_c1 <= 1'b0;
        if (cq_leave_c1) begin
          cq_valid_c1 <= 1'b0;
        end
      end

      if (cq_leave_c1) begin
        cq_valid_c2 <= 1'b1;
      end else if (cq_leave_c2) begin
        cq_valid_c2 <= 1'b0;
      end

      if (cq_post_c2) begin
        cq_valid_c3 <= 1'b1;
      end else if (cq_done_c3 || cq_drop_c3) begin
        cq_valid_c3 <= 1'b0;
      end
    end
  end

  // Slack of the Reads. A record that nd_tags marks due came straight from the
  // last data write response of a Read, or from the release of its list wait,
  // and its CQE address may lose one cycle against its bound. It is late once
  // it has lost that cycle: at the read port of nd_tags (tags_rec_late),
  // held at its port, passed through the skid, or held in a stage. A stage
  // tells a held record from the flop of its first cycle, so the late bits
  // load with the stage registers and the AW ready reaches no other pin. A
  // due record in the skid is late already, so the skid keeps no late flag.
  reg  cq_rec_held_q;
  reg  cq_skid_due;
  reg  cq_due_c0;
  reg  cq_late_c0;
  reg  cq_new_c0;
  reg  cq_due_c1;
  reg  cq_late_c1;
  reg  cq_due_c2;
  reg  cq_late_c2;
  reg  cq_new_c2;
  reg  cq_due_c3;
  reg  cq_late_c3;
  reg  cq_new_c3;

  wire cq_lost_c0 = cq_late_c0 || !cq_new_c0;
  wire cq_lost_c1 = cq_late_c1 || !cq_first_c1;
  wire cq_lost_c2 = cq_late_c2 || !cq_new_c2;
  wire cq_lost_c3 = cq_late_c3 || !cq_new_c3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_rec_held_q <= 1'b0;
      cq_skid_due   <= 1'b0;
      cq_due_c0     <= 1'b0;
      cq_late_c0    <= 1'b0;
      cq_new_c0     <= 1'b0;
      cq_due_c1     <= 1'b0;
      cq_late_c1    <= 1'b0;
      cq_due_c2     <= 1'b0;
      cq_late_c2    <= 1'b0;
      cq_new_c2     <= 1'b0;
      cq_due_c3     <= 1'b0;
      cq_late_c3    <= 1'b0;
      cq_new_c3     <= 1'b0;
    end else begin
      cq_rec_held_q <= tags_rec_valid && cq_skid_valid;
      cq_new_c0 <= cq_load_c0;
      cq_new_c2 <= cq_leave_c1;
      cq_new_c3 <= cq_post_c2;

      if (cq_accept) begin
        cq_skid_due <= tags_rec_due;
      end

      if (cq_load_c0) begin
        cq_due_c0  <= cq_skid_valid ? cq_skid_due : tags_rec_due;
        cq_late_c0 <= cq_skid_valid || cq_rec_held_q || tags_rec_late;
      end else begin
        cq_late_c0 <= cq_lost_c0;
      end

      if (cq_leave_c0) begin
        cq_due_c1  <= cq_due_c0;
        cq_late_c1 <= cq_lost_c0;
      end else begin
        cq_late_c1 <= cq_lost_c1;
      end

      if (cq_leave_c1) begin
        cq_due_c2  <= cq_due_c1;
        cq_late_c2 <= cq_lost_c1;
      end else begin
        cq_late_c2 <= cq_lost_c2;
      end

      if (cq_post_c2) begin
        cq_due_c3  <= cq_due_c2;
        cq_late_c3 <= cq_lost_c2;
      end else begin
        cq_late_c3 <= cq_lost_c3;
      end
    end
  end

  // A CQE address that waits holds back every record right behind it, up to
  // the first empty stage, so the hints cover that whole run. They come from
  // flops through a few gates and never from an input.
  wire cq_run_c2 = cq_valid_c3 && cq_valid_c2;
  wire cq_run_c1 = cq_run_c2 && cq_valid_c1;
  wire cq_run_c0 = cq_run_c1 && cq_valid_c0;
  wire cq_run_skid = cq_run_c0 && cq_skid_valid;

  assign cq_aw_due = (cq_valid_c3 && cq_due_c3) || (cq_run_c2 && cq_due_c2) ||
      (cq_run_c1 && cq_due_c1) || (cq_run_c0 && cq_due_c0) || (cq_run_skid && cq_skid_due);
  assign cq_aw_late = (cq_valid_c3 && cq_due_c3 && cq_lost_c3) ||
      (cq_run_c2 && cq_due_c2 && cq_lost_c2) || (cq_run_c1 && cq_due_c1 && cq_lost_c1) ||
      (cq_run_c0 && cq_due_c0 && cq_lost_c0) || (cq_run_skid && cq_skid_due);

  // Stop bits are selected by the owner of the record that each stage holds
  // in the next cycle, both candidates ahead of the late stage handshakes.
  wire cq_stop_sel_c1 = cq_stop_all[cq_owner_eff_c1];
  wire cq_stop_sel_c2 = cq_stop_all[cq_owner_c2];
  wire cq_stop_sel_c3 = cq_stop_all[cq_owner_c3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_stop_c2  <= 1'b0;
      cq_stop_c3  <= 1'b0;
      cq_shown_c3 <= 1'b0;
    end else begin
      cq_stop_c2  <= cq_leave_c1 ? cq_stop_sel_c1 : cq_stop_sel_c2;
      cq_stop_c3  <= cq_post_c2 ? cq_stop_sel_c2 : cq_stop_sel_c3;
      cq_shown_c3 <= cq_awvalid && !cq_awready;
    end
  end

  // pipeline data, not reset
  wire [REC_W-1:0] cq_rec_in = {
    tags_rec_local_sqid,
    tags_rec_dw1,
    tags_rec_dw0,
    tags_rec_status,
    tags_rec_cid,
    tags_rec_cqid,
    tags_rec_sqid,
    tags_rec_tag
  };

  always @(posedge clk) begin
    if (cq_accept) begin
      cq_skid_replay <= tags_rec_replay;
      cq_skid_rec <= cq_rec_in;
    end

    if (cq_load_c0 && cq_offer_c0) begin
      cq_replay_c0 <= cq_skid_valid ? cq_skid_replay : tags_rec_replay;
      cq_rec_c0 <= cq_skid_valid ? cq_skid_rec : cq_rec_in;
    end

    if (cq_leave_c0) begin
      cq_replay_c1 <= cq_replay_c0;
      cq_rec_c1 <= cq_rec_c0;
    end

    // The held context loads every cycle. A record that enters C1 takes the
    // read port's answer in its first cycle, so nothing reads these flops
    // then, and the stall chain does not have to reach them.
    cq_base_c1  <= cq_base_eff_c1;
    cq_size_c1  <= cq_size_eff_c1;
    cq_head_c1  <= cq_head_eff_c1;
    cq_tail_c1  <= cq_tail_eff_c1;
    cq_phase_c1 <= cq_phase_eff_c1;
    cq_vec_c1   <= cq_vec_eff_c1;
    cq_ien_c1   <= cq_ien_eff_c1;
    cq_sqhd_c1  <= cq_sqhd_eff_c1;
    cq_owner_c1 <= cq_owner_eff_c1;

    if (cq_leave_c1) begin
      cq_replay_c2 <= cq_replay_c1;
      cq_rec_c2 <= cq_rec_c1;
      cq_base_c2 <= cq_base_eff_c1;
      for (group = 0; group < BASE_GROUPS; group = group + 1) begin
        cq_base_ones_c2[group] <= &cq_base_hi_c1[group*BASE_GRP_W+:BASE_GRP_W];
      end
      cq_head_c2 <= cq_head_eff_c1;
      cq_tail_c2 <= cq_tail_eff_c1;
      cq_tail_next_c2 <= cq_tail_next_c1;
      cq_full_head_c2 <= cq_tail_hit_c1 ? cq_full_byp_c1 : cq_full_read_c1;
      cq_phase_c2 <= cq_phase_eff_c1;
      cq_phase_next_c2 <= cq_phase_next_c1;
      cq_vec_c2 <= cq_vec_eff_c1;
      cq_ien_c2 <= cq_ien_eff_c1;
      cq_sqhd_c2 <= cq_sqhd_eff_c1;
      cq_owner_c2 <= cq_owner_eff_c1;
    end else if (cq_valid_c2) begin
      // a stalled decision is taken again with the newest head
      cq_head_c2 <= cq_live_head_c2;
      cq_full_head_c2 <= cq_full_c2;
    end

    if (cq_post_c2) begin
      cq_addr_c3  <= cq_addr_c2;
      cq_cqe_c3   <= cq_cqe_c2;
      cq_out_c3   <= {cq_owner_c2, cq_ien_c2, cq_vec_c2, cq_cqid_c2, cq_tag_c2};
      cq_owner_c3 <= cq_owner_c2;
    end
  end

  // Each CQE beat waits in the W queue apart from its address, so the next
  // CQE AW never waits for data bursts that the W channel still owes.
  nd_fifo #(
      .WIDTH(1 + CQE_W),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cq_done_c3),
      .in_ready (cq_wq_in_ready),
      .in_data  ({cq_addr_c3[CQE_SHIFT], cq_cqe_c3}),
      .out_valid(cq_wq_valid),
      .out_ready(cq_wready),
      .out_data ({cq_wq_upper, cq_wq_cqe}),
      .count    (cq_wq_count)
  );

  // CQE write: 16 bytes in one half of a 32-byte beat
  localparam HALF_W = DATA_W / 2;
  localparam HALF_STRB = STRB_W / 2;
  assign cq_awvalid = cq_valid_c3 && !(cq_stop_c3 && !cq_shown_c3) && cq_out_in_ready &&
      cq_wq_in_ready;
  assign cq_awaddr = cq_addr_c3;
  assign cq_awlen = {AXI_LEN_W{1'b0}};
  assign cq_awuser = cq_owner_c3;
  assign cq_wvalid = cq_wq_valid;
  assign cq_wdata = cq_wq_upper ? {cq_wq_cqe, {HALF_W{1'b0}}} : {{HALF_W{1'b0}}, cq_wq_cqe};
  assign cq_wstrb = cq_wq_upper ? {{HALF_STRB{1'b1}}, {HALF_STRB{1'b0}}} :
      {{HALF_STRB{1'b0}}, {HALF_STRB{1'b1}}};
  assign cq_wlast = 1'b1;

  nd_fifo #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cq_done_c3),
      .in_ready (cq_out_in_ready),
      .in_data  (cq_out_c3),
      .out_valid(cq_out_valid),
      .out_ready(cq_bvalid),
      .out_data (cq_out_data),
      .count    (cq_out_count)
  );

  // free, interrupt and error on the B response
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_free_valid <= 1'b0;
      cq_free_tag <= {TAG_W{1'b0}};
      cq_irq_valid <= 1'b0;
      cq_irq_vec <= {VEC_W{1'b0}};
      cq_cfs_set <= 1'b0;
      cq_cfs_func <= {FUNC_W{1'b0}};
      cq_ev_valid <= 1'b0;
      cq_ev_data <= {EV_W{1'b0}};
    end else begin
      cq_free_valid <= cq_bvalid || cq_drop_c3 || cq_drop_c2;
      cq_free_tag <= cq_bvalid ? cq_b_tag : (cq_drop_c3 ? cq_tag_c3 : cq_tag_c2);
      cq_irq_valid <= cq_bvalid && cq_b_ien && !cq_b_err;
      cq_irq_vec <= cq_b_vec;
      cq_cfs_set <= cq_bvalid && cq_b_err;
      cq_cfs_func <= cq_b_func;
      cq_ev_valid <= cq_bvalid && cq_b_err;
      cq_ev_data <= {EV_W{1'b0}};
      cq_ev_data[EV_CODE_LSB+:EV_CODE_W] <= EV_CQE_WR_ERR;
      cq_ev_data[QID_W-1:0] <= cq_b_cqid;
      cq_ev_data[EV_TAG_LSB+:TAG_W] <= cq_b_tag;
      cq_ev_data[EV_FUNC_LSB+:FUNC_W] <= cq_b_func;
    end
  end

  // Stop bit of every CQ's owner, so the drain replays the parked tags of a
  // stopped function to be freed.
  reg [NUM_Q-1:0] cq_owner_stop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_owner_stop <= {NUM_Q{1'b0}};
    end else begin
      for (q = 0; q < NUM_Q; q = q + 1) begin
        cq_owner_stop[q] <= cq_stop_all[qctx_cq_owner_vec[q*FUNC_W+:FUNC_W]];
      end
    end
  end

  // holding lists and drain
  nd_cq_hold #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD)
  ) u_hold (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_clear     (ctl_clear),
      .ctl_discard   (ctl_discard),
      .stop_vec      (cq_owner_stop),
      .park_valid    (cq_park_c2),
      .park_cqid     (cq_qidx_c2),
      .park_tag      (cq_tag_c2),
      .park_replay   (cq_replay_c2),
      .park_room     (!cq_full_c2),
      .rpl_end_valid (cq_replay_c2 && cq_leave_c2),
      .rpl_end_cqid  (cq_qidx_c2),
      .rpl_end_posted(cq_post_c2),
      .db_valid      (regs_db_cq_wr),
      .db_qid        (regs_db_wr_qid[Q_IDX_W-1:0]),
      .cq_rpl_valid  (cq_rpl_valid),
      .cq_rpl_ready  (cq_rpl_ready),
      .cq_rpl_tag    (cq_rpl_tag),
      .hold_busy     (cq_hold_busy),
      .hold_idle     (cq_hold_idle)
  );

  // per-CQ CQE writes in flight, for queue deletion
  wire [  NUM_Q-1:0] cq_post_dec = cq_post_c2 ? q_onehot(cq_cqid_c2[Q_IDX_W-1:0]) : {NUM_Q{1'b0}};
  // A C3 drop never meets a B response, so both leave by the same decrement.
  wire [Q_IDX_W-1:0] cq_leave_qidx = cq_bvalid ? cq_b_cqid[Q_IDX_W-1:0] : cq_qidx_c3;
  wire [  NUM_Q-1:0] cq_b_dec = (cq_bvalid || cq_drop_c3) ? q_onehot(cq_leave_qidx) : {NUM_Q{1'b0}};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (q = 0; q < NUM_Q; q = q + 1) begin
        cq_infl[q] <= {INFL_W{1'b0}};
      end
    end else if (ctl_clear) begin
      for (q = 0; q < NUM_Q; q = q + 1) begin
        cq_infl[q] <= {INFL_W{1'b0}};
      end
    end else begin
      for (q = 0; q < NUM_Q; q = q + 1) begin
        // Both counts, with the post and without, are formed ahead, so the
        // post, which follows the AW ready of C3, only picks one.
        cq_infl[q] <= cq_post_dec[q] ?
            cq_infl[q] + {{(INFL_W - 1) {1'b0}}, !cq_b_dec[q]} :
            cq_infl[q] - {{(INFL_W - 1) {1'b0}}, cq_b_dec[q]};
      end
    end
  end

  always @(*) begin
    for (q = 0; q < NUM_Q; q = q + 1) begin
      cq_infl_busy[q] = (cq_infl[q] != {INFL_W{1'b0}});
    end
  end

  always @(*) begin
    cq_stage_busy = {NUM_Q{1'b0}};
    if (cq_skid_valid) begin
      cq_stage_busy = cq_stage_busy | q_onehot(cq_qidx_skid);
    end
    if (cq_valid_c0) begin
      cq_stage_busy = cq_stage_busy | q_onehot(cq_cqid_c0[Q_IDX_W-1:0]);
    end
    if (cq_valid_c1) begin
      cq_stage_busy = cq_stage_busy | q_onehot(cq_cqid_c1[Q_IDX_W-1:0]);
    end
    if (cq_valid_c2) begin
      cq_stage_busy = cq_stage_busy | q_onehot(cq_cqid_c2[Q_IDX_W-1:0]);
    end
  end

  assign cq_busy = cq_hold_busy | cq_infl_busy | cq_stage_busy;

  // Busy of every function, from the CQs it owns. The flop ahead of the
  // output keeps a function busy through the second cycle after its last B
  // response, until the tag count and the message of nd_irq have taken over.
  reg [NUM_FUNC-1:0] cq_func_now;
  reg [NUM_FUNC-1:0] cq_func_now_q;

  always @(*) begin
    for (f = 0; f < NUM_FUNC; f = f + 1) begin
      cq_func_now[f] = 1'b0;
      for (q = 0; q < NUM_Q; q = q + 1) begin
        cq_func_now[f] = cq_func_now[f] ||
            (cq_busy[q] && (qctx_cq_owner_vec[q*FUNC_W+:FUNC_W] == f[FUNC_W-1:0]));
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cq_func_now_q <= {NUM_FUNC{1'b0}};
      cq_func_busy  <= {NUM_FUNC{1'b0}};
    end else begin
      cq_func_now_q <= cq_func_now;
      cq_func_busy  <= cq_func_now | cq_func_now_q;
    end
  end

  assign cq_idle = !cq_skid_valid && !cq_valid_c0 && !cq_valid_c1 && !cq_valid_c2 && !cq_valid_c3 &&
      (cq_out_count == {OUT_CNT_W{1'b0}}) && (cq_wq_count == {WQ_CNT_W{1'b0}}) && cq_hold_idle;

endmodule
