// SQ fetch arbiter. Stage 1 registers one candidate per group (the admin
// SQs of every function, the PF's urgent, high, medium and low classes or all
// its I/O SQs in plain round robin, the VF SQs whose function has not been
// served in this round, and a fallback over every VF SQ) from the registered
// work vector, and stage 2 picks a group, checks the tag and slot credits of
// its class and registers the grant. Stage 1 also finds the candidate that
// follows the one being granted, so a group can win every cycle. The SQs of
// a stopped function leave the work register, and a candidate of it that
// was registered as the stop rose is passed over in stage 2. The order of the
// SQs inside each group is kept by nd_sqarb_turn.

module nd_sqarb (
    clk,
    rst_n,
    ctl_clear,
    ctl_stop_all,
    ctl_stop_io,
    ctl_func_stop,
    regs_cc,
    regs_arb_ab,
    regs_arb_hpw,
    regs_arb_mpw,
    regs_arb_lpw,
    qctx_sq_work,
    qctx_sq_class,
    qctx_sq_owner,
    qctx_sq_admin,
    tags_func_room_io,
    tags_func_room_admin,
    tags_pf_room_urgent,
    tags_func_ample_io,
    tags_func_ample_admin,
    tags_pf_ample_urgent,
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
    tags_free_valid,
    tags_free_cls,
    sqarb_sq_busy,
    sqarb_gnt_busy,
    sqarb_func_busy
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_regmap.vh"

  localparam PICK_W = (NUM_Q > 1) ? $clog2(NUM_Q) : 1;
  localparam IO_GROUPS = 4;
  localparam [2:0] URGENT_GROUP = 3'd0;
  localparam [2:0] HIGH_GROUP = 3'd1;
  localparam [2:0] MEDIUM_GROUP = 3'd2;
  localparam [2:0] LOW_GROUP = 3'd3;
  localparam [2:0] ADMIN_GROUP = 3'd4;
  localparam [2:0] VF_GROUP = 3'd5;
  localparam [2:0] FALLBACK_GROUP = 3'd6;
  localparam NUM_GROUPS = 7;
  // groups with a pointer of their own, the VF SQs follow one per VF
  localparam NUM_RR = 5;
  localparam ROOM_W = 1 << FUNC_W;
  localparam NUM_CLS = 3;
  localparam WEIGHT_W = 8;
  localparam WRR_W = 2;
  localparam CREDIT_W = 11;

  // credit arithmetic carries one bit beyond the counts as a sign
  localparam TAG_SUM_W = TAGCNT_W + 1;
  localparam SLOT_CNT_W = $clog2(FETCH_SLOTS + 1);
  localparam SLOT_SUM_W = SLOT_CNT_W + 1;
  localparam [TAG_SUM_W-1:0] TAG_TOTAL = NUM_TAGS[TAG_SUM_W-1:0];
  localparam [TAG_SUM_W-1:0] TAG_RSV = TAG_RESERVE[TAG_SUM_W-1:0];
  localparam [SLOT_SUM_W-1:0] SLOT_TOTAL = FETCH_SLOTS;
  localparam [SLOT_SUM_W-1:0] SLOT_RSV = 1;
  localparam [BURST_W-1:0] BURST_CAP = SQ_BURST_MAX;
  localparam [WEIGHT_W:0] FULL_CUT = SQ_BURST_MAX;
  localparam [CREDIT_W-1:0] CREDIT_CUT = SQ_BURST_MAX;
  localparam [WEIGHT_W:0] FULL_RESET = 1;
  localparam [CREDIT_W-1:0] CREDIT_RESET = 1;
  localparam [2:0] RR_GROUP = HIGH_GROUP;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire ctl_stop_all;
  input wire ctl_stop_io;
  input wire [NUM_FUNC-1:0] ctl_func_stop;
  input wire [31:0] regs_cc;
  input wire [2:0] regs_arb_ab;
  input wire [WEIGHT_W-1:0] regs_arb_hpw;
  input wire [WEIGHT_W-1:0] regs_arb_mpw;
  input wire [WEIGHT_W-1:0] regs_arb_lpw;
  input wire [NUM_Q-1:0] qctx_sq_work;
  input wire [CLS_W*NUM_Q-1:0] qctx_sq_class;
  input wire [FUNC_W*NUM_Q-1:0] qctx_sq_owner;
  input wire [NUM_Q-1:0] qctx_sq_admin;
  input wire [NUM_FUNC-1:0] tags_func_room_io;
  input wire [NUM_FUNC-1:0] tags_func_room_admin;
  input wire tags_pf_room_urgent;
  input wire [NUM_FUNC-1:0] tags_func_ample_io;
  input wire [NUM_FUNC-1:0] tags_func_ample_admin;
  input wire tags_pf_ample_urgent;
  output reg sqarb_gnt_valid;
  input wire sqarb_gnt_ready;
  output reg [QID_W-1:0] sqarb_gnt_qid;
  output reg [BURST_W-1:0] sqarb_gnt_burst;
  output reg [CREDIT_CLS_W-1:0] sqarb_gnt_cls;
  input wire sqfetch_done_valid;
  input wire [QID_W-1:0] sqfetch_done_qid;
  input wire [BURST_W-1:0] sqfetch_done_unused;
  input wire sqfetch_rfd_valid;
  input wire [CREDIT_CLS_W-1:0] sqfetch_rfd_cls;
  input wire [BURST_W-1:0] sqfetch_rfd_cnt;
  input wire sqfetch_slot_free_valid;
  input wire [CREDIT_CLS_W-1:0] sqfetch_slot_free_cls;
  input wire tags_free_valid;
  input wire [CREDIT_CLS_W-1:0] tags_free_cls;
  output wire [NUM_Q-1:0] sqarb_sq_busy;
  output wire [1:0] sqarb_gnt_busy;
  output reg [NUM_FUNC-1:0] sqarb_func_busy;

  integer k;
  genvar g;

  // Mode, classes, owners and the admin bit change only while the
  // controller is disabled or the queue is empty, so they are registered
  // here, as the group membership of every queue, to take them off the
  // candidate search.
  wire wrr_mode_d = regs_cc[CC_AMS_LSB+:CC_AMS_W] == CC_AMS_WRR;
  reg wrr_mode;
  reg [NUM_Q-1:0] member_d[0:NUM_GROUPS-1];
  reg [NUM_Q-1:0] member[0:NUM_GROUPS-1];
  reg [FUNC_W-1:0] owner_q[0:NUM_Q-1];
  reg [NUM_Q-1:0] pf_owned_d;

  always @(*) begin
    for (k = 0; k < NUM_GROUPS; k = k + 1) begin
      member_d[k] = {NUM_Q{1'b0}};
    end
    member_d[ADMIN_GROUP][0] = 1'b1;
    for (k = 1; k < NUM_Q; k = k + 1) begin
      pf_owned_d[k] = qctx_sq_owner[k*FUNC_W+:FUNC_W] == FUNC_PF;
      if (qctx_sq_admin[k]) begin
        member_d[ADMIN_GROUP][k] = 1'b1;
      end else if (!pf_owned_d[k]) begin
        member_d[VF_GROUP][k] = 1'b1;
        member_d[FALLBACK_GROUP][k] = 1'b1;
      end else if (wrr_mode_d) begin
        member_d[{1'b0, qctx_sq_class[k*CLS_W+:CLS_W]}][k] = 1'b1;
      end else begin
        member_d[RR_GROUP][k] = 1'b1;
      end
    end
    pf_owned_d[0] = 1'b1;
  end

  // Quota room of every SQ, by its owner and class: the admin flag for the
  // admin group, the urgent flag of the PF for its urgent class and, in
  // round robin, for all its I/O SQs, the I/O flag of the owner otherwise.
  // Round robin lets the PF's I/O SQs use the urgent reserve, as a build
  // without functions does, so they get the PF's urgent limit there. The
  // flags and the owners are flops, so this is a multiplexer in front of the
  // work register only. A stopped function has no room, so its SQs leave
  // the work register in the cycle after its stop bit rises.
  reg [ROOM_W-1:0] room_io_all;
  reg [ROOM_W-1:0] room_admin_all;
  reg [ROOM_W-1:0] stop_all;
  reg [ NUM_Q-1:0] room;
  reg [ NUM_Q-1:0] stop_sq;
  reg [ NUM_Q-1:0] block_d;

  always @(*) begin
    room_io_all = {ROOM_W{1'b0}};
    room_admin_all = {ROOM_W{1'b0}};
    stop_all = {ROOM_W{1'b0}};
    for (k = 0; k < NUM_FUNC; k = k + 1) begin
      room_io_all[k] = tags_func_room_io[k] && !ctl_func_stop[k];
      room_admin_all[k] = tags_func_room_admin[k] && !ctl_func_stop[k];
      stop_all[k] = ctl_func_stop[k];
    end
    for (k = 0; k < NUM_Q; k = k + 1) begin
      stop_sq[k] = stop_all[owner_q[k]];
      if (member[ADMIN_GROUP][k]) begin
        room[k] = room_admin_all[owner_q[k]];
      end else if (member[URGENT_GROUP][k] || (member[RR_GROUP][k] && !wrr_mode)) begin
        room[k] = tags_pf_room_urgent && !stop_all[FUNC_PF];
      end else begin
        room[k] = room_io_all[owner_q[k]];
      end
    end
  end

  // The work vector is registered here too, so the candidate search starts
  // from a flop of this unit. The mask clears one cycle after the new fetch
  // head reaches nd_qctx, which is when the registered copy shows it. SQs
  // held back by a grant of their function in flight leave it as well.
  reg [NUM_Q-1:0] work_q;
  reg [NUM_Q-1:0] stop_sq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrr_mode <= 1'b0;
      work_q <= {NUM_Q{1'b0}};
      stop_sq_q <= {NUM_Q{1'b0}};
      for (k = 0; k < NUM_GROUPS; k = k + 1) begin
        member[k] <= {NUM_Q{1'b0}};
      end
      for (k = 0; k < NUM_Q; k = k + 1) begin
        owner_q[k] <= FUNC_PF;
      end
    end else begin
      wrr_mode <= wrr_mode_d;
      work_q <= qctx_sq_work & room & ~block_d;
      stop_sq_q <= stop_sq;
      for (k = 0; k < NUM_GROUPS; k = k + 1) begin
        member[k] <= member_d[k];
      end
      for (k = 0; k < NUM_Q; k = k + 1) begin
        owner_q[k] <= qctx_sq_owner[k*FUNC_W+:FUNC_W];
      end
    end
  end

  // Grant of this cycle, decided in stage 2 below. The stops of nd_ctl and
  // the ready of nd_sqfetch arrive late in the cycle, so the decision is
  // formed without them and they only select at the registers.
  wire out_free = !sqarb_gnt_valid || sqarb_gnt_ready;
  wire stop_ok;
  wire take;
  wire grant;
  wire grant_admin;
  wire [NUM_GROUPS-1:0] grant_group;
  wire round_end;
  wire [PICK_W-1:0] grant_index;

  // per-queue mask from grant to done
  reg [NUM_Q-1:0] mask_q;
  wire [NUM_Q-1:0] done_dec;
  wire [NUM_Q-1:0] grant_dec;

  generate
    for (g = 0; g < NUM_Q; g = g + 1) begin : g_mask
      localparam [QID_W-1:0] QID = g;
      localparam [PICK_W-1:0] IDX = g;
      assign done_dec[g]  = sqfetch_done_valid && (sqfetch_done_qid == QID);
      assign grant_dec[g] = take && grant && (grant_index == IDX);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= {NUM_Q{1'b0}};
    end else if (ctl_clear) begin
      mask_q <= {NUM_Q{1'b0}};
    end else begin
      mask_q <= (mask_q & ~done_dec) | grant_dec;
    end
  end

  // stage 1: candidates
  wire [NUM_Q-1:0] eligible = work_q & ~mask_q;

  // Each group keeps its candidate as an index and as the mask of the
  // queues above it, and its pointer as the mask of the queues at or above
  // it. The candidate's one-hot is the edge of its mask.
  reg [NUM_GROUPS-1:0] cand_valid_q;
  reg [PICK_W-1:0] cand_index_q[0:NUM_GROUPS-1];
  reg [NUM_Q-1:0] cand_above_q[0:NUM_GROUPS-1];
  reg [NUM_Q-1:0] cand_edge[0:NUM_GROUPS-1];
  reg [NUM_Q-1:0] cand_onehot[0:NUM_GROUPS-1];
  reg [NUM_Q-1:0] rr_start_q[0:NUM_RR-1];
  wire [NUM_GROUPS-1:0] hold_found;
  wire [NUM_GROUPS-1:0] next_found;
  wire [PICK_W-1:0] hold_index[0:NUM_GROUPS-1];
  wire [PICK_W-1:0] next_index[0:NUM_GROUPS-1];
  wire [NUM_Q-1:0] hold_above[0:NUM_GROUPS-1];
  wire [NUM_Q-1:0] next_above[0:NUM_GROUPS-1];
  wire [NUM_Q-1:0] hold_req[0:NUM_GROUPS-1];
  wire [NUM_Q-1:0] next_req[0:NUM_GROUPS-1];
  wire [NUM_Q-1:0] hold_upper[0:NUM_GROUPS-1];
  wire [NUM_Q-1:0] next_upper[0:NUM_GROUPS-1];

  // Turns between functions. A VF grant marks every SQ of its function as
  // served, or in debt if it was served already, and the PF's turn is one
  // flop. The marks reach the search a cycle after the grant.
  reg pf_served_q;
  reg [NUM_Q-1:0] served_q;
  reg [NUM_Q-1:0] debt_q;
  reg all_debt_q;
  wire fresh_round;
  wire [NUM_Q-1:0] ahead_q;
  wire [NUM_Q-1:0] skip_q;
  wire [NUM_Q-1:0] vf_eligible = eligible & member[VF_GROUP] & ~skip_q;

  generate
    for (g = 0; g < NUM_GROUPS; g = g + 1) begin : g_group
      // The VF searches take the ahead bits of every VF as their pointer.
      // The skips leave each VF either only SQs in the upper part or only
      // SQs below it, so the first SQ of a VF that a search finds is the
      // next one in its turns.
      if (g == VF_GROUP) begin : g_req_vf
        assign hold_req[g]   = vf_eligible & ~served_q;
        assign next_req[g]   = vf_eligible & ~served_q & ~cand_onehot[g];
        assign hold_upper[g] = ahead_q;
        assign next_upper[g] = ahead_q;
      end else if (g == FALLBACK_GROUP) begin : g_req_fallback
        // The fallback skips the VF candidate, which may be granted now.
        assign hold_req[g]   = vf_eligible & ~cand_onehot[VF_GROUP];
        assign next_req[g]   = vf_eligible & ~cand_onehot[g];
        assign hold_upper[g] = ahead_q;
        assign next_upper[g] = ahead_q;
      end else begin : g_req
        assign hold_req[g]   = eligible & member[g];
        assign next_req[g]   = eligible & member[g] & ~cand_onehot[g];
        assign hold_upper[g] = rr_start_q[g];
        assign next_upper[g] = cand_above_q[g];
      end

      // candidate if this group is not granted now
      nd_sqarb_pick #(
          .WIDTH(NUM_Q)
      ) u_hold (
          .req  (hold_req[g]),
          .upper(hold_upper[g]),
          .found(hold_found[g]),
          .index(hold_index[g]),
          .above(hold_above[g])
      );

      // candidate if the current one is granted now
      nd_sqarb_pick #(
          .WIDTH(NUM_Q)
      ) u_next (
          .req  (next_req[g]),
          .upper(next_upper[g]),
          .found(next_found[g]),
          .index(next_index[g]),
          .above(next_above[g])
      );
    end
  endgenerate

  // VF candidate of a new round. Its served marks are loaded from the debt
  // marks at a round end, so the search runs on those beside the others.
  // A fallback granted now is left out, because it shows in no mark yet.
  wire renew_found;
  wire [PICK_W-1:0] renew_index;
  wire [NUM_Q-1:0] renew_above;
  wire pf_cand;
  wire [NUM_Q-1:0] renew_req = vf_eligible & ~(debt_q & {NUM_Q{!fresh_round}}) &
      ~(cand_onehot[FALLBACK_GROUP] & {NUM_Q{!pf_cand}});

  nd_sqarb_pick #(
      .WIDTH(NUM_Q)
  ) u_renew (
      .req  (renew_req),
      .upper(ahead_q),
      .found(renew_found),
      .index(renew_index),
      .above(renew_above)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= {NUM_GROUPS{1'b0}};
      for (k = 0; k < NUM_GROUPS; k = k + 1) begin
        cand_index_q[k] <= {PICK_W{1'b0}};
        cand_above_q[k] <= {NUM_Q{1'b0}};
      end
      for (k = 0; k < NUM_RR; k = k + 1) begin
        rr_start_q[k] <= {NUM_Q{1'b1}};
      end
    end else if (ctl_clear) begin
      cand_valid_q <= {NUM_GROUPS{1'b0}};
      for (k = 0; k < NUM_RR; k = k + 1) begin
        rr_start_q[k] <= {NUM_Q{1'b1}};
      end
    end else begin
      for (k = 0; k < NUM_RR; k = k + 1) begin
        if (take && grant_group[k]) begin
          rr_start_q[k] <= cand_above_q[k];
        end
      end
      for (k = 0; k < NUM_GROUPS; k = k + 1) begin
        if (take && grant_group[k]) begin
          cand_valid_q[k] <= next_found[k];
          cand_index_q[k] <= next_index[k];
          cand_above_q[k] <= next_above[k];
        end else if (k == {29'd0, VF_GROUP} && take && round_end) begin
          cand_valid_q[k] <= renew_found;
          cand_index_q[k] <= renew_index;
          cand_above_q[k] <= renew_above;
        end else begin
          cand_valid_q[k] <= hold_found[k];
          cand_index_q[k] <= hold_index[k];
          cand_above_q[k] <= hold_above[k];
        end
      end
    end
  end

  // queues that may still be granted or have a grant in flight
  reg [NUM_Q-1:0] cand_any;
  always @(*) begin
    cand_any = {NUM_Q{1'b0}};
    for (k = 0; k < NUM_GROUPS; k = k + 1) begin
      cand_edge[k] = ~cand_above_q[k] & {1'b1, cand_above_q[k][NUM_Q-1:1]};
      cand_onehot[k] = cand_edge[k] & {NUM_Q{cand_valid_q[k]}};
      cand_any = cand_any | cand_onehot[k];
    end
  end

  assign sqarb_sq_busy = work_q | cand_any | mask_q;

  // A candidate registered in the cycle a stop rose may still be of the
  // stopped function, so stage 2 drops a candidate whose SQ has its stop
  // registered. Only the admin, VF and fallback groups hold SQs of a VF.
  // A candidate registered in the cycle of a grant of its function is
  // passed over the same way while that grant holds it back, and so is a VF
  // candidate while its VF waits for a fetch of its own. A held VF
  // candidate still counts as present, so it does not end the round. The
  // valid bits are ANDed after the ORs, because their fanout to every SQ
  // would otherwise start the stage 2 path.
  reg [NUM_Q-1:0] block_q;
  reg pf_normal_block_q;
  reg pf_urgent_block_q;
  wire [NUM_RR-1:0] group_wait_q;
  wire admin_live = cand_valid_q[ADMIN_GROUP] && !group_wait_q[ADMIN_GROUP] &&
      |(cand_edge[ADMIN_GROUP] & ~stop_sq_q & ~block_q);
  wire vf_live = cand_valid_q[VF_GROUP] && |(cand_edge[VF_GROUP] & ~stop_sq_q);
  wire vf_ok = cand_valid_q[VF_GROUP] && |(cand_edge[VF_GROUP] & ~stop_sq_q & ~block_q);
  wire fallback_live = cand_valid_q[FALLBACK_GROUP] &&
      |(cand_edge[FALLBACK_GROUP] & ~stop_sq_q & ~block_q);

  // Busy of every function, from the work, candidate and mask registers of
  // its SQs. The mask holds a grant until its done, and the done comes after
  // the count raise of its fetch in nd_tags, so the busy bit falls only once
  // the tag count has taken over.
  integer f;
  reg [NUM_FUNC-1:0] func_busy_d;

  always @(*) begin
    for (f = 0; f < NUM_FUNC; f = f + 1) begin
      func_busy_d[f] = 1'b0;
      for (k = 0; k < NUM_Q; k = k + 1) begin
        if (sqarb_sq_busy[k] && owner_q[k] == f[FUNC_W-1:0]) begin
          func_busy_d[f] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sqarb_func_busy <= {NUM_FUNC{1'b0}};
    end else begin
      sqarb_func_busy <= func_busy_d;
    end
  end

  // The busy outputs leave from flops, formed from the mask before the
  // grant and done of the cycle are added, because the OR over every queue
  // would otherwise sit in front of the output budget.
  reg [1:0] gnt_busy_q;
  wire [NUM_Q-1:0] mask_kept = mask_q & ~done_dec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gnt_busy_q <= 2'b00;
    end else if (ctl_clear) begin
      gnt_busy_q <= 2'b00;
    end else begin
      gnt_busy_q <= {
        (|(mask_kept & ~member_d[ADMIN_GROUP])) || (take && grant && !grant_admin),
        (|(mask_kept & member_d[ADMIN_GROUP])) || (take && grant_admin)
      };
    end
  end

  assign sqarb_gnt_busy = gnt_busy_q;

  // credits in use, per class and in total
  reg [TAGCNT_W-1:0] tag_used_q[0:NUM_CLS-1];
  reg [SLOT_CNT_W-1:0] slot_used_q[0:NUM_CLS-1];
  reg [TAGCNT_W-1:0] tag_total_q;
  reg [SLOT_CNT_W-1:0] slot_total_q;

  // unused part of each reserve
  wire [TAG_SUM_W-1:0] tag_adm_used = {1'b0, tag_used_q[CRD_ADMIN]};
  wire [TAG_SUM_W-1:0] tag_urg_used = {1'b0, tag_used_q[CRD_URGENT]};
  wire [TAG_SUM_W-1:0] tag_adm_rsv = (tag_adm_used < TAG_RSV) ? TAG_RSV - tag_adm_used : {TAG_SUM_W{1'b0}};
  wire [TAG_SUM_W-1:0] tag_urg_rsv = (tag_urg_used < TAG_RSV) ? TAG_RSV - tag_urg_used : {TAG_SUM_W{1'b0}};

  // In round-robin mode nothing is granted as urgent, so the urgent reserve
  // is held back from no one and the I/O queues can use it.
  wire [TAG_SUM_W-1:0] tag_free = TAG_TOTAL - {1'b0, tag_total_q};
  wire [TAG_SUM_W-1:0] tag_held_urg = wrr_mode ? tag_urg_rsv : {TAG_SUM_W{1'b0}};
  wire [TAG_SUM_W-1:0] tag_avail_adm = tag_free - tag_held_urg;
  wire [TAG_SUM_W-1:0] tag_avail_urg = tag_free - tag_adm_rsv;
  wire [TAG_SUM_W-1:0] tag_avail_io = tag_free - tag_adm_rsv - tag_held_urg;

  // A class may be granted with at least one tag and one slot. The flags
  // are registered from the counts of the next cycle, formed for no grant
  // and for a grant of each class, so stage 2 starts from flops and the
  // grant only selects the flags.
  function [NUM_CLS-1:0] credit_flags;
    input [TAGCNT_W-1:0] total;
    input [TAGCNT_W-1:0] used_adm;
    input [TAGCNT_W-1:0] used_urg;
    input [SLOT_CNT_W-1:0] slots;
    input [SLOT_CNT_W-1:0] slots_adm;
    input [SLOT_CNT_W-1:0] slots_urg;
    input weighted;
    reg [ TAG_SUM_W-1:0] adm_rsv;
    reg [ TAG_SUM_W-1:0] urg_rsv;
    reg [ TAG_SUM_W-1:0] free;
    reg [ TAG_SUM_W-1:0] avail_adm;
    reg [ TAG_SUM_W-1:0] avail_urg;
    reg [ TAG_SUM_W-1:0] avail_io;
    reg [SLOT_SUM_W-1:0] slot_adm;
    reg [SLOT_SUM_W-1:0] slot_urg;
    reg [SLOT_SUM_W-1:0] slot_left;
    reg [SLOT_SUM_W-1:0] slot_for_adm;
    reg [SLOT_SUM_W-1:0] slot_for_urg;
    reg [SLOT_SUM_W-1:0] slot_for_io;
    begin
      adm_rsv = ({1'b0, used_adm} < TAG_RSV) ? TAG_RSV - {1'b0, used_adm} : {TAG_SUM_W{1'b0}};
      urg_rsv = ({1'b0, used_urg} < TAG_RSV) && weighted ? TAG_RSV - {1'b0, used_urg} :
          {TAG_SUM_W{1'b0}};
      free = TAG_TOTAL - {1'b0, total};
      avail_adm = free - urg_rsv;
      avail_urg = free - adm_rsv;
      avail_io = free - adm_rsv - urg_rsv;
      slot_adm = ({1'b0, slots_adm} < SLOT_RSV) ? SLOT_RSV - {1'b0, slots_adm} : {SLOT_SUM_W{1'b0}};
      slot_urg = ({1'b0, slots_urg} < SLOT_RSV) && weighted ? SLOT_RSV - {1'b0, slots_urg} :
          {SLOT_SUM_W{1'b0}};
      slot_left = SLOT_TOTAL - {1'b0, slots};
      slot_for_adm = slot_left - slot_urg;
      slot_for_urg = slot_left - slot_adm;
      slot_for_io = slot_left - slot_adm - slot_urg;
      credit_flags[CRD_ADMIN] = !avail_adm[TAG_SUM_W-1] && (avail_adm != 0) &&
          !slot_for_adm[SLOT_SUM_W-1] && (slot_for_adm != 0);
      credit_flags[CRD_URGENT] = !avail_urg[TAG_SUM_W-1] && (avail_urg != 0) &&
          !slot_for_urg[SLOT_SUM_W-1] && (slot_for_urg != 0);
      credit_flags[CRD_NORMAL] = !avail_io[TAG_SUM_W-1] && (avail_io != 0) &&
          !slot_for_io[SLOT_SUM_W-1] && (slot_for_io != 0);
    end
  endfunction

  reg [NUM_CLS-1:0] credit_q;
  wire credit_adm = credit_q[CRD_ADMIN];
  wire credit_urg = credit_q[CRD_URGENT];
  wire credit_io = credit_q[CRD_NORMAL];

  // stage 2: group pick. The admin SQs go first, but never twice in a row
  // while an urgent SQ of the PF can be granted, so urgent waits behind one
  // admin grant at most.
  reg admin_last_q;
  wire ok_urgent = wrr_mode && cand_valid_q[URGENT_GROUP] && !group_wait_q[URGENT_GROUP] &&
      credit_urg && !pf_urgent_block_q;
  wire ok_admin = admin_live && credit_adm && !(admin_last_q && ok_urgent);

  // I/O turn of a function. The PF takes it while it has not been served in
  // this round, a VF SQ whose function has not been served otherwise. With
  // neither the round ends, and the PF, or else the fallback, is granted.
  wire wrr_any;
  assign pf_cand = !pf_normal_block_q &&
      (wrr_mode ? wrr_any : cand_valid_q[RR_GROUP] && !group_wait_q[RR_GROUP]);
  wire pf_turn = !pf_served_q && pf_cand;
  wire vf_turn = !pf_turn && vf_ok;
  wire io_front = !ok_admin && !ok_urgent && credit_io;
  assign round_end = io_front && !pf_turn && !vf_live && (pf_cand || fallback_live);
  wire grant_pf = io_front && pf_cand && (pf_turn || round_end);
  wire ok_rr = !wrr_mode && grant_pf;

  // Weighted round robin over high, medium and low, counted in commands.
  // Entry k of the arrays below is class QPRIO_HIGH + k. A grant debits the
  // burst from its class and a done refunds the SQEs that the fetch did not
  // read, so in the end a class pays for the SQEs fetched for it.
  reg [WRR_W-1:0] wrr_cur_q;
  reg [CREDIT_W-1:0] wrr_credit_q[0:NUM_CLS-1];
  reg [WEIGHT_W:0] wrr_full_q[0:NUM_CLS-1];
  reg [NUM_CLS-1:0] wrr_work_in_q;
  reg [NUM_CLS-1:0] wrr_work_q;
  reg [NUM_CLS-1:0] wrr_busy_q;
  reg [NUM_CLS-1:0] wrr_refund_q;
  reg [BURST_W-1:0] wrr_refund_cnt_q;
  reg [NUM_CLS-1:0] wrr_has_credit_q;
  reg [WRR_W-1:0] wrr_pick;
  wire [NUM_CLS-1:0] wrr_cand = {
    cand_valid_q[LOW_GROUP], cand_valid_q[MEDIUM_GROUP], cand_valid_q[HIGH_GROUP]
  } & ~{group_wait_q[LOW_GROUP], group_wait_q[MEDIUM_GROUP], group_wait_q[HIGH_GROUP]};
  wire [WRR_W-1:0] wrr_after1 = (wrr_cur_q == 2'd2) ? 2'd0 : wrr_cur_q + 1'b1;
  wire [WRR_W-1:0] wrr_after2 = (wrr_after1 == 2'd2) ? 2'd0 : wrr_after1 + 1'b1;

  // A class with commands and credit keeps its place in the round, also
  // while all its SQs have a fetch in flight. The other classes with credit
  // go ahead meanwhile, but a class without credit waits, and a round starts
  // only when no class with commands has credit left. The round add counts
  // for the grant of the same cycle, so a round start costs no cycle. The
  // credit flags are registered, because the pick selects the candidate
  // registers.
  wire [NUM_CLS-1:0] wrr_live = wrr_work_q & wrr_has_credit_q;
  wire [NUM_CLS-1:0] wrr_ready = wrr_cand & wrr_has_credit_q;
  wire wrr_start = wrr_mode && (|wrr_cand) && !(|wrr_live);

  // The turn register never holds 3, the top bit only pads the index range.
  wire [3:0] wrr_ok = {1'b0, (|wrr_live) ? wrr_ready : wrr_cand};
  assign wrr_any = |wrr_ok;

  always @(*) begin
    if (wrr_ok[wrr_cur_q]) begin
      wrr_pick = wrr_cur_q;
    end else if (wrr_ok[wrr_after1]) begin
      wrr_pick = wrr_after1;
    end else begin
      wrr_pick = wrr_after2;
    end
  end

  wire wrr_grant = wrr_mode && grant_pf;

  assign grant_admin = ok_admin;
  assign grant_group[URGENT_GROUP] = !ok_admin && ok_urgent;
  assign grant_group[HIGH_GROUP] = ok_rr || (wrr_grant && (wrr_pick == 2'd0));
  assign grant_group[MEDIUM_GROUP] = wrr_grant && (wrr_pick == 2'd1);
  assign grant_group[LOW_GROUP] = wrr_grant && (wrr_pick == 2'd2);
  assign grant_group[ADMIN_GROUP] = ok_admin;
  assign grant_group[VF_GROUP] = io_front && vf_turn;
  assign grant_group[FALLBACK_GROUP] = round_end && !pf_cand;
  assign grant = |grant_group;

  // Admin may still be fetched while I/O is stopped for shutdown, and it
  // wins the pick whenever it has a candidate and credit.
  assign stop_ok = !ctl_stop_all && (grant_admin || !ctl_stop_io);
  assign take = out_free && stop_ok;

  reg [PICK_W-1:0] group_index;
  always @(*) begin
    group_index = {PICK_W{1'b0}};
    for (k = 0; k < NUM_GROUPS; k = k + 1) begin
      if (grant_group[k]) begin
        group_index = cand_index_q[k];
      end
    end
  end
  assign grant_index = group_index;

  // Owner of the VF and fallback candidates, and the SQs that share it.
  // This is off the path to the grant register, it only feeds the marks.
  reg [FUNC_W-1:0] vf_owner;
  reg [FUNC_W-1:0] fallback_owner;
  reg [ NUM_Q-1:0] vf_same;
  reg [ NUM_Q-1:0] fallback_same;

  always @(*) begin
    vf_owner = FUNC_PF;
    fallback_owner = FUNC_PF;
    for (k = 0; k < NUM_Q; k = k + 1) begin
      vf_owner = vf_owner | (owner_q[k] & {FUNC_W{cand_onehot[VF_GROUP][k]}});
      fallback_owner = fallback_owner | (owner_q[k] & {FUNC_W{cand_onehot[FALLBACK_GROUP][k]}});
    end
    for (k = 0; k < NUM_Q; k = k + 1) begin
      vf_same[k] = member[VF_GROUP][k] && (owner_q[k] == vf_owner);
      fallback_same[k] = member[VF_GROUP][k] && (owner_q[k] == fallback_owner);
    end
  end

  // Grants near the quota. The room flags of nd_tags do not show the grants
  // of the last six cycles, so while a function lacks ample room for a
  // class, an SQ of that class waits until no grant of the function that
  // may take the same tags is in flight. Each such grant is then sized from
  // an up-to-date count and reads at least one SQE. An admin grant may take
  // every tag of the quota and holds back every class, an urgent grant holds
  // back urgent and normal SQs, and a normal grant only normal SQs, since a
  // grant never takes the count past the limit of its own class. The holds
  // are formed per function and reach the SQs through one multiplexer by
  // owner, which keeps them to one level of logic per SQ.
  reg [FUNC_W-1:0] admin_owner;
  reg [FUNC_W-1:0] grant_owner;
  reg [ROOM_W-1:0] flight_any;
  reg [ROOM_W-1:0] flight_admin;
  reg [ROOM_W-1:0] hold_io;
  reg [ROOM_W-1:0] flight_next;
  reg [ROOM_W-1:0] hold_admin;
  reg [ROOM_W-1:0] ample_io_all;
  wire flight_urgent = |(mask_kept & member[URGENT_GROUP]);
  wire grant_pf_admin = grant_group[ADMIN_GROUP] && (admin_owner == FUNC_PF);
  wire pf_normal_ample = wrr_mode ? ample_io_all[FUNC_PF] : tags_pf_ample_urgent;
  wire pf_normal_held = flight_any[FUNC_PF] || (take && grant && grant_owner == FUNC_PF);
  wire pf_urgent_held = flight_admin[FUNC_PF] || flight_urgent ||
      (take && (grant_group[URGENT_GROUP] || grant_pf_admin));

  always @(*) begin
    admin_owner = FUNC_PF;
    for (k = 0; k < NUM_Q; k = k + 1) begin
      admin_owner = admin_owner | (owner_q[k] & {FUNC_W{cand_onehot[ADMIN_GROUP][k]}});
    end
    grant_owner = grant_group[ADMIN_GROUP] ? admin_owner :
        grant_group[VF_GROUP] ? vf_owner : grant_group[FALLBACK_GROUP] ? fallback_owner : FUNC_PF;
    ample_io_all = {ROOM_W{1'b0}};
    for (f = 0; f < NUM_FUNC; f = f + 1) begin
      ample_io_all[f] = tags_func_ample_io[f];
    end
    for (f = 0; f < ROOM_W; f = f + 1) begin
      flight_any[f]   = 1'b0;
      flight_admin[f] = 1'b0;
      for (k = 0; k < NUM_Q; k = k + 1) begin
        if (f < NUM_FUNC && mask_kept[k] && owner_q[k] == f[FUNC_W-1:0]) begin
          flight_any[f] = 1'b1;
          if (member[ADMIN_GROUP][k]) begin
            flight_admin[f] = 1'b1;
          end
        end
      end
    end
  end

  always @(*) begin
    hold_io = {ROOM_W{1'b0}};
    hold_admin = {ROOM_W{1'b0}};
    flight_next = {ROOM_W{1'b0}};
    for (f = 0; f < NUM_FUNC; f = f + 1) begin
      hold_admin[f] = !tags_func_ample_admin[f] && (flight_admin[f] ||
          (take && grant_admin && admin_owner == f[FUNC_W-1:0]));
      flight_next[f] = flight_any[f] || (take && grant && grant_owner == f[FUNC_W-1:0]);
      hold_io[f] = !tags_func_ample_io[f] && flight_next[f];
    end
    hold_io[FUNC_PF] = !pf_normal_ample && pf_normal_held;
    for (k = 0; k < NUM_Q; k = k + 1) begin
      if (member[ADMIN_GROUP][k]) begin
        block_d[k] = hold_admin[owner_q[k]];
      end else if (member[URGENT_GROUP][k]) begin
        block_d[k] = !tags_pf_ample_urgent && pf_urgent_held;
      end else begin
        block_d[k] = hold_io[owner_q[k]];
      end
    end
  end

  // Turn order inside the groups. A group or VF that must wait for a fetch
  // of its own leaves stage 2 through group_wait_q or, per SQ, through
  // block_q.
  wire [NUM_RR*NUM_Q-1:0] rr_member;
  wire [NUM_RR*NUM_Q-1:0] rr_start;
  wire [NUM_RR*NUM_Q-1:0] rr_onehot;
  wire [NUM_RR*NUM_Q-1:0] rr_above;
  wire [NUM_RR-1:0] rr_take;
  wire [FUNC_W*NUM_Q-1:0] owner_all;
  wire [NUM_Q-1:0] vf_keep;
  wire [NUM_Q-1:0] vf_hold;

  generate
    for (g = 0; g < NUM_RR; g = g + 1) begin : g_rr
      assign rr_member[g*NUM_Q+:NUM_Q] = member[g];
      assign rr_start[g*NUM_Q+:NUM_Q] = rr_start_q[g];
      assign rr_onehot[g*NUM_Q+:NUM_Q] = cand_onehot[g];
      assign rr_above[g*NUM_Q+:NUM_Q] = cand_above_q[g];
      assign rr_take[g] = take && grant_group[g];
    end
    for (g = 0; g < NUM_Q; g = g + 1) begin : g_owner
      assign owner_all[g*FUNC_W+:FUNC_W] = owner_q[g];
      assign vf_keep[g] = member_d[VF_GROUP][g] && (qctx_sq_owner[g*FUNC_W+:FUNC_W] == owner_q[g]);
    end
  endgenerate

  nd_sqarb_turn #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_turn (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_clear        (ctl_clear),
      .qctx_sq_work     (qctx_sq_work),
      .mask_kept        (mask_kept),
      .func_flight_d    (flight_next),
      .owner_q          (owner_all),
      .group_member     (rr_member),
      .group_start      (rr_start),
      .group_onehot     (rr_onehot),
      .group_above      (rr_above),
      .group_take       (rr_take),
      .vf_member        (member[VF_GROUP]),
      .vf_keep          (vf_keep),
      .vf_onehot        (cand_onehot[VF_GROUP]),
      .vf_above         (cand_above_q[VF_GROUP]),
      .vf_same          (vf_same),
      .vf_owner         (vf_owner),
      .vf_take          (take && grant_group[VF_GROUP]),
      .fallback_onehot  (cand_onehot[FALLBACK_GROUP]),
      .fallback_above   (cand_above_q[FALLBACK_GROUP]),
      .fallback_same    (fallback_same),
      .fallback_owner   (fallback_owner),
      .fallback_take    (take && grant_group[FALLBACK_GROUP]),
      .turn_ahead_q     (ahead_q),
      .turn_skip_q      (skip_q),
      .turn_vf_hold     (vf_hold),
      .turn_group_wait_q(group_wait_q)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_q <= {NUM_Q{1'b0}};
      pf_normal_block_q <= 1'b0;
      pf_urgent_block_q <= 1'b0;
    end else if (ctl_clear) begin
      block_q <= {NUM_Q{1'b0}};
      pf_normal_block_q <= 1'b0;
      pf_urgent_block_q <= 1'b0;
    end else begin
      block_q <= block_d | vf_hold;
      pf_normal_block_q <= hold_io[FUNC_PF];
      pf_urgent_block_q <= !tags_pf_ample_urgent && pf_urgent_held;
    end
  end

  // A VF granted again within the round goes into debt and sits out the
  // next round. When a round ends while every function with work is in
  // debt, loading the debt as served marks would leave out exactly the
  // functions with work, so the marks start afresh with the PF first.
  wire vf_served = |(cand_onehot[VF_GROUP] & served_q);
  wire vf_debt_take = take && grant_group[VF_GROUP] && vf_served;
  assign fresh_round = all_debt_q && !pf_cand;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admin_last_q <= 1'b0;
      pf_served_q <= 1'b0;
      served_q <= {NUM_Q{1'b0}};
      debt_q <= {NUM_Q{1'b0}};
      all_debt_q <= 1'b0;
    end else if (ctl_clear) begin
      admin_last_q <= 1'b0;
      pf_served_q <= 1'b0;
      served_q <= {NUM_Q{1'b0}};
      debt_q <= {NUM_Q{1'b0}};
      all_debt_q <= 1'b0;
    end else begin
      // An admin grant made while I/O is stopped holds back no admin grant
      // after it, since the urgent SQ it would yield to cannot go.
      admin_last_q <= take && grant_admin && !ctl_stop_io;
      if (take && round_end) begin
        pf_served_q <= grant_pf;
        served_q <= (fresh_round ? {NUM_Q{1'b0}} : debt_q) |
            (grant_group[FALLBACK_GROUP] ? fallback_same : {NUM_Q{1'b0}});
        debt_q <= {NUM_Q{1'b0}};
      end else begin
        if (take && grant_pf) begin
          pf_served_q <= 1'b1;
        end
        if (take && grant_group[VF_GROUP]) begin
          if (vf_served) begin
            debt_q <= debt_q | vf_same;
          end else begin
            served_q <= served_q | vf_same;
          end
        end
      end
      all_debt_q <= !(take && round_end) &&
          !(|(vf_eligible & ~debt_q & ~(vf_same & {NUM_Q{vf_debt_take}})));
    end
  end

  // The work of each class ignores the grant mask and lines up with the
  // candidates. It is taken from the work input a cycle early and delayed,
  // because more load on the work register slows the candidate search.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrr_work_in_q <= {NUM_CLS{1'b0}};
      wrr_work_q    <= {NUM_CLS{1'b0}};
    end else begin
      wrr_work_in_q <= {
        |(qctx_sq_work & member_d[LOW_GROUP]),
        |(qctx_sq_work & member_d[MEDIUM_GROUP]),
        |(qctx_sq_work & member_d[HIGH_GROUP])
      };
      wrr_work_q <= wrr_work_in_q;
    end
  end

  // burst and class of the grant
  wire [CREDIT_CLS_W-1:0] grant_cls = grant_admin ? CRD_ADMIN :
                                      grant_group[URGENT_GROUP] ? CRD_URGENT : CRD_NORMAL;

  // AB is registered like the weights, which keeps the input off the credit
  // update
  reg [BURST_W-1:0] burst_limit;
  wire [TAG_SUM_W-1:0] limit_wide = {{(TAG_SUM_W - BURST_W) {1'b0}}, burst_limit};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_limit <= BURST_CAP;
    end else begin
      burst_limit <= (regs_arb_ab >= 3'd3) ? BURST_CAP : (4'd1 << regs_arb_ab);
    end
  end

  // The burst of each class is formed before the pick, so the counters
  // below can add it ahead of the class choice.
  wire [BURST_W-1:0] burst_adm = (tag_avail_adm < limit_wide) ? tag_avail_adm[BURST_W-1:0] :
      burst_limit;
  wire [BURST_W-1:0] burst_urg = (tag_avail_urg < limit_wide) ? tag_avail_urg[BURST_W-1:0] :
      burst_limit;
  wire [BURST_W-1:0] burst_io = (tag_avail_io < limit_wide) ? tag_avail_io[BURST_W-1:0] :
      burst_limit;

  // A weighted burst is also cut to the credit of its class, after the
  // round add in a round-start cycle, so that no credit goes below zero.
  // The cut is taken with the burst limit first, which keeps the late tag
  // compare as short as for the other classes.
  reg [BURST_W-1:0] wrr_cut[0:NUM_CLS-1];
  reg [BURST_W-1:0] wrr_limit[0:NUM_CLS-1];
  reg [BURST_W-1:0] burst_wrr[0:NUM_CLS-1];
  reg [BURST_W-1:0] burst_wrr_pick;

  always @(*) begin
    for (k = 0; k < NUM_CLS; k = k + 1) begin
      if (wrr_start) begin
        wrr_cut[k] = (wrr_full_q[k] > FULL_CUT) ? BURST_CAP : wrr_full_q[k][BURST_W-1:0];
      end else begin
        wrr_cut[k] = (wrr_credit_q[k] > CREDIT_CUT) ? BURST_CAP : wrr_credit_q[k][BURST_W-1:0];
      end
      wrr_limit[k] = (wrr_cut[k] < burst_limit) ? wrr_cut[k] : burst_limit;
      burst_wrr[k] = (tag_avail_io < {{(TAG_SUM_W - BURST_W) {1'b0}}, wrr_limit[k]}) ?
          tag_avail_io[BURST_W-1:0] : wrr_limit[k];
    end
    case (wrr_pick)
      2'd0: burst_wrr_pick = burst_wrr[0];
      2'd1: burst_wrr_pick = burst_wrr[1];
      default: burst_wrr_pick = burst_wrr[2];
    endcase
  end

  // VF SQs take the plain burst of the PF's Arbitration Burst
  wire [BURST_W-1:0] burst_nrm = wrr_grant ? burst_wrr_pick : burst_io;
  wire [BURST_W-1:0] grant_burst = grant_admin ? burst_adm :
                                   grant_group[URGENT_GROUP] ? burst_urg : burst_nrm;

  // Credit update. The round add and the refund come first and the debit
  // of a grant last, and the result is capped at 2 x (weight + 1), so a
  // class that was in flight at a round end keeps one round more at most.
  // A class with no work and no grant in flight is held at weight + 1, so
  // an idle class never banks credit and never owes any.
  reg [CREDIT_W-1:0] wrr_cap[0:NUM_CLS-1];
  reg [CREDIT_W-1:0] wrr_sum[0:NUM_CLS-1];
  reg [CREDIT_W-1:0] wrr_left[0:NUM_CLS-1];
  reg [CREDIT_W-1:0] wrr_kept[0:NUM_CLS-1];
  reg [CREDIT_W-1:0] wrr_spent[0:NUM_CLS-1];
  reg [NUM_CLS-1:0] wrr_idle;
  reg [NUM_CLS-1:0] wrr_take;
  reg [NUM_CLS-1:0] wrr_left_nz;
  reg [NUM_CLS-1:0] wrr_sum_nz;

  always @(*) begin
    for (k = 0; k < NUM_CLS; k = k + 1) begin
      wrr_cap[k] = {{(CREDIT_W - WEIGHT_W - 2) {1'b0}}, wrr_full_q[k], 1'b0};
      wrr_sum[k] = wrr_credit_q[k] +
          (wrr_start ? {{(CREDIT_W - WEIGHT_W - 1) {1'b0}}, wrr_full_q[k]} : {CREDIT_W{1'b0}}) +
          (wrr_refund_q[k] ? {{(CREDIT_W - BURST_W) {1'b0}}, wrr_refund_cnt_q} : {CREDIT_W{1'b0}});
      wrr_left[k] = wrr_sum[k] - {{(CREDIT_W - BURST_W) {1'b0}}, burst_wrr[k]};
      wrr_kept[k] = (wrr_sum[k] > wrr_cap[k]) ? wrr_cap[k] : wrr_sum[k];
      wrr_spent[k] = (wrr_left[k] > wrr_cap[k]) ? wrr_cap[k] : wrr_left[k];
      wrr_left_nz[k] = (wrr_sum[k][CREDIT_W-1:BURST_W] != {(CREDIT_W - BURST_W) {1'b0}}) ||
          (wrr_sum[k][BURST_W-1:0] != burst_wrr[k]);
      wrr_sum_nz[k] = wrr_sum[k] != {CREDIT_W{1'b0}};
      wrr_idle[k] = !wrr_mode || (!wrr_work_q[k] && !wrr_busy_q[k]);
      wrr_take[k] = take && wrr_grant && (wrr_pick == k[WRR_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrr_cur_q <= 2'd2;
      wrr_busy_q <= {NUM_CLS{1'b0}};
      wrr_refund_q <= {NUM_CLS{1'b0}};
      wrr_refund_cnt_q <= {BURST_W{1'b0}};
      wrr_has_credit_q <= {NUM_CLS{1'b1}};
      for (k = 0; k < NUM_CLS; k = k + 1) begin
        wrr_full_q[k]   <= FULL_RESET;
        wrr_credit_q[k] <= CREDIT_RESET;
      end
    end else begin
      wrr_full_q[0] <= {1'b0, regs_arb_hpw} + 1'b1;
      wrr_full_q[1] <= {1'b0, regs_arb_mpw} + 1'b1;
      wrr_full_q[2] <= {1'b0, regs_arb_lpw} + 1'b1;
      if (ctl_clear) begin
        wrr_cur_q <= 2'd2;
        wrr_busy_q <= {NUM_CLS{1'b0}};
        wrr_refund_q <= {NUM_CLS{1'b0}};
        wrr_has_credit_q <= {NUM_CLS{1'b1}};
        for (k = 0; k < NUM_CLS; k = k + 1) begin
          wrr_credit_q[k] <= {{(CREDIT_W - WEIGHT_W - 1) {1'b0}}, wrr_full_q[k]};
        end
      end else begin
        if (take && wrr_grant) begin
          wrr_cur_q <= wrr_pick;
        end

        // A done is registered before its refund is added, which is still
        // ahead of the next candidate of its SQ.
        wrr_busy_q <= {
          |(mask_q & member[LOW_GROUP]),
          |(mask_q & member[MEDIUM_GROUP]),
          |(mask_q & member[HIGH_GROUP])
        };
        wrr_refund_q <= {
          |(done_dec & member[LOW_GROUP]),
          |(done_dec & member[MEDIUM_GROUP]),
          |(done_dec & member[HIGH_GROUP])
        };
        wrr_refund_cnt_q <= sqfetch_done_unused;

        // The flag of a nonzero credit comes from the sums, not from the
        // capped result, since a cap is never below 2.
        for (k = 0; k < NUM_CLS; k = k + 1) begin
          if (wrr_idle[k]) begin
            wrr_credit_q[k] <= {{(CREDIT_W - WEIGHT_W - 1) {1'b0}}, wrr_full_q[k]};
            wrr_has_credit_q[k] <= 1'b1;
          end else if (wrr_take[k]) begin
            wrr_credit_q[k] <= wrr_spent[k];
            wrr_has_credit_q[k] <= wrr_left_nz[k];
          end else begin
            wrr_credit_q[k] <= wrr_kept[k];
            wrr_has_credit_q[k] <= wrr_sum_nz[k];
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sqarb_gnt_valid <= 1'b0;
      sqarb_gnt_qid   <= {QID_W{1'b0}};
      sqarb_gnt_burst <= {BURST_W{1'b0}};
      sqarb_gnt_cls   <= {CREDIT_CLS_W{1'b0}};
    end else if (ctl_clear) begin
      sqarb_gnt_valid <= 1'b0;
    end else if (out_free) begin
      sqarb_gnt_valid <= grant && stop_ok;
      if (grant) begin
        sqarb_gnt_qid   <= {{(QID_W - PICK_W) {1'b0}}, grant_index};
        sqarb_gnt_burst <= grant_burst;
        sqarb_gnt_cls   <= grant_cls;
      end
    end
  end

  // Credit counters: debit at grant, credit on every return. Each counter
  // has its next value with and without a grant of its class ready, and the
  // grant only picks one.
  wire [NUM_CLS-1:0] cls_dec;
  wire [NUM_CLS-1:0] rfd_dec;
  wire [NUM_CLS-1:0] tfree_dec;
  wire [NUM_CLS-1:0] sfree_dec;

  generate
    for (g = 0; g < NUM_CLS; g = g + 1) begin : g_cls
      localparam [CREDIT_CLS_W-1:0] CLS = g;
      assign cls_dec[g]   = grant_cls == CLS;
      assign rfd_dec[g]   = sqfetch_rfd_cls == CLS;
      assign tfree_dec[g] = tags_free_cls == CLS;
      assign sfree_dec[g] = sqfetch_slot_free_cls == CLS;
    end
  endgenerate

  reg [BURST_W-1:0] cls_burst[0:NUM_CLS-1];
  reg [TAGCNT_W-1:0] tag_credit[0:NUM_CLS-1];
  reg [SLOT_CNT_W-1:0] slot_debit[0:NUM_CLS-1];
  reg [SLOT_CNT_W-1:0] slot_credit[0:NUM_CLS-1];
  reg [TAGCNT_W-1:0] tag_credit_total;
  reg [TAGCNT_W-1:0] tag_total_granted[0:NUM_CLS-1];
  reg [TAGCNT_W-1:0] tag_used_granted[0:NUM_CLS-1];
  reg [TAGCNT_W-1:0] tag_used_kept[0:NUM_CLS-1];
  reg [TAGCNT_W-1:0] tag_total_next;
  reg [SLOT_CNT_W-1:0] slot_debit_total;
  reg [SLOT_CNT_W-1:0] slot_credit_total;

  always @(*) begin
    cls_burst[CRD_ADMIN] = burst_adm;
    cls_burst[CRD_URGENT] = burst_urg;
    cls_burst[CRD_NORMAL] = burst_nrm;
    tag_credit_total = {TAGCNT_W{1'b0}};
    slot_debit_total = {SLOT_CNT_W{1'b0}};
    slot_credit_total = {SLOT_CNT_W{1'b0}};
    for (k = 0; k < NUM_CLS; k = k + 1) begin
      tag_credit[k] = ((sqfetch_rfd_valid && rfd_dec[k]) ?
          {{(TAGCNT_W - BURST_W) {1'b0}}, sqfetch_rfd_cnt} : {TAGCNT_W{1'b0}}) +
          {{(TAGCNT_W - 1) {1'b0}}, tags_free_valid && tfree_dec[k]};
      slot_debit[k] = {{(SLOT_CNT_W - 1) {1'b0}}, grant && cls_dec[k]};
      slot_credit[k] = {{(SLOT_CNT_W - 1) {1'b0}}, sqfetch_slot_free_valid && sfree_dec[k]};
      tag_credit_total = tag_credit_total + tag_credit[k];
      slot_debit_total = slot_debit_total | slot_debit[k];
      slot_credit_total = slot_credit_total + slot_credit[k];
    end
    tag_total_next = tag_total_q - tag_credit_total;
    for (k = 0; k < NUM_CLS; k = k + 1) begin
      tag_total_granted[k] = tag_total_q + {{(TAGCNT_W - BURST_W) {1'b0}}, cls_burst[k]} -
          tag_credit_total;
      tag_used_granted[k] = tag_used_q[k] + {{(TAGCNT_W - BURST_W) {1'b0}}, cls_burst[k]} -
          tag_credit[k];
      tag_used_kept[k] = tag_used_q[k] - tag_credit[k];
      if (take && grant && cls_dec[k]) begin
        tag_total_next = tag_total_granted[k];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_total_q  <= {TAGCNT_W{1'b0}};
      slot_total_q <= {SLOT_CNT_W{1'b0}};
      for (k = 0; k < NUM_CLS; k = k + 1) begin
        tag_used_q[k]  <= {TAGCNT_W{1'b0}};
        slot_used_q[k] <= {SLOT_CNT_W{1'b0}};
      end
    end else if (ctl_clear) begin
      tag_total_q  <= {TAGCNT_W{1'b0}};
      slot_total_q <= {SLOT_CNT_W{1'b0}};
      for (k = 0; k < NUM_CLS; k = k + 1) begin
        tag_used_q[k]  <= {TAGCNT_W{1'b0}};
        slot_used_q[k] <= {SLOT_CNT_W{1'b0}};
      end
    end else begin
      tag_total_q <= tag_total_next;
      slot_total_q <= take ? slot_total_q + slot_debit_total - slot_credit_total :
          slot_total_q - slot_credit_total;
      for (k = 0; k < NUM_CLS; k = k + 1) begin
        tag_used_q[k] <= (take && grant && cls_dec[k]) ? tag_used_granted[k] : tag_used_kept[k];
        slot_used_q[k] <= take ? slot_used_q[k] + slot_debit[k] - slot_credit[k] :
            slot_used_q[k] - slot_credit[k];
      end
    end
  end

  // credit flags of the next cycle, without a grant and with one of each class
  reg [SLOT_CNT_W-1:0] slot_used_kept[0:NUM_CLS-1];
  reg [SLOT_CNT_W-1:0] slot_used_granted[0:NUM_CLS-1];
  reg [SLOT_CNT_W-1:0] slot_total_kept;
  reg [SLOT_CNT_W-1:0] slot_total_granted;
  reg [NUM_CLS-1:0] credit_kept;
  reg [NUM_CLS-1:0] credit_granted[0:NUM_CLS-1];
  reg [NUM_CLS-1:0] credit_next;
  integer c;

  always @(*) begin
    slot_total_kept = slot_total_q - slot_credit_total;
    slot_total_granted = slot_total_q + {{(SLOT_CNT_W - 1) {1'b0}}, 1'b1} - slot_credit_total;
    for (k = 0; k < NUM_CLS; k = k + 1) begin
      slot_used_kept[k] = slot_used_q[k] - slot_credit[k];
      slot_used_granted[k] = slot_used_q[k] + {{(SLOT_CNT_W - 1) {1'b0}}, 1'b1} - slot_credit[k];
    end
    credit_kept = credit_flags(
      tag_total_q - tag_credit_total,
      tag_used_kept[CRD_ADMIN],
      tag_used_kept[CRD_URGENT],
      slot_total_kept,
      slot_used_kept[CRD_ADMIN],
      slot_used_kept[CRD_URGENT],
      wrr_mode_d
    );
    credit_granted[CRD_ADMIN] = credit_flags(
      tag_total_granted[CRD_ADMIN],
      tag_used_granted[CRD_ADMIN],
      tag_used_kept[CRD_URGENT],
      slot_total_granted,
      slot_used_granted[CRD_ADMIN],
      slot_used_kept[CRD_URGENT],
      wrr_mode_d
    );
    credit_granted[CRD_URGENT] = credit_flags(
      tag_total_granted[CRD_URGENT],
      tag_used_kept[CRD_ADMIN],
      tag_used_granted[CRD_URGENT],
      slot_total_granted,
      slot_used_kept[CRD_ADMIN],
      slot_used_granted[CRD_URGENT],
      wrr_mode_d
    );
    credit_granted[CRD_NORMAL] = credit_flags(
      tag_total_granted[CRD_NORMAL],
      tag_used_kept[CRD_ADMIN],
      tag_used_kept[CRD_URGENT],
      slot_total_granted,
      slot_used_kept[CRD_ADMIN],
      slot_used_kept[CRD_URGENT],
      wrr_mode_d
    );
    credit_next = credit_kept;
    for (c = 0; c < NUM_CLS; c = c + 1) begin
      if (take && grant && cls_dec[c]) begin
        credit_next = credit_granted[c];
      end
    end
  end

  // Empty counters leave every class at least NUM_TAGS - 2R tags and 14
  // slots, so all three flags are set after reset and after a clear.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= {NUM_CLS{1'b1}};
    end else if (ctl_clear) begin
      credit_q <= {NUM_CLS{1'b1}};
    end else begin
      credit_q <= credit_next;
    end
  end

endmodule
