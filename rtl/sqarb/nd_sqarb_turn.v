// Turn order of the SQs inside each group of nd_sqarb. The PF groups and the
// admin group keep their round-robin pointer in nd_sqarb, and every VF keeps
// its own here as an ahead bit per SQ, set while the SQ lies after the last
// granted SQ of its VF. A grant marks the SQs it passes over while its group
// or VF has a fetch in flight, and the group or VF then waits as long as a
// marked SQ holds SQEs and a fetch of it is in flight, so no grant ever goes
// past an SQ whose own fetch is still in flight.

module nd_sqarb_turn (
    clk,
    rst_n,
    ctl_clear,
    qctx_sq_work,
    mask_kept,
    func_flight_d,
    owner_q,
    group_member,
    group_start,
    group_onehot,
    group_above,
    group_take,
    vf_member,
    vf_keep,
    vf_onehot,
    vf_above,
    vf_same,
    vf_owner,
    vf_take,
    fallback_onehot,
    fallback_above,
    fallback_same,
    fallback_owner,
    fallback_take,
    turn_ahead_q,
    turn_skip_q,
    turn_vf_hold,
    turn_group_wait_q
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  // urgent, high, medium, low and admin
  localparam NUM_RR = 5;
  localparam ROOM_W = 1 << FUNC_W;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire [NUM_Q-1:0] qctx_sq_work;
  input wire [NUM_Q-1:0] mask_kept;
  input wire [ROOM_W-1:0] func_flight_d;
  input wire [FUNC_W*NUM_Q-1:0] owner_q;
  input wire [NUM_RR*NUM_Q-1:0] group_member;
  input wire [NUM_RR*NUM_Q-1:0] group_start;
  input wire [NUM_RR*NUM_Q-1:0] group_onehot;
  input wire [NUM_RR*NUM_Q-1:0] group_above;
  input wire [NUM_RR-1:0] group_take;
  input wire [NUM_Q-1:0] vf_member;
  input wire [NUM_Q-1:0] vf_keep;
  input wire [NUM_Q-1:0] vf_onehot;
  input wire [NUM_Q-1:0] vf_above;
  input wire [NUM_Q-1:0] vf_same;
  input wire [FUNC_W-1:0] vf_owner;
  input wire vf_take;
  input wire [NUM_Q-1:0] fallback_onehot;
  input wire [NUM_Q-1:0] fallback_above;
  input wire [NUM_Q-1:0] fallback_same;
  input wire [FUNC_W-1:0] fallback_owner;
  input wire fallback_take;
  output reg [NUM_Q-1:0] turn_ahead_q;
  output reg [NUM_Q-1:0] turn_skip_q;
  output reg [NUM_Q-1:0] turn_vf_hold;
  output reg [NUM_RR-1:0] turn_group_wait_q;

  integer k;
  integer f;
  integer r;

  // The raw work stands for SQEs held, since room, holds and stops are the
  // same for every SQ of a PF group or of a VF. An SQ with a fetch in flight
  // still shows work until its new head is written. The fetches in flight of
  // every group and function are registered from the grant mask after the
  // done and the grant of the cycle, so they match the mask that the
  // searches see, which has to keep its load low.
  reg [NUM_Q-1:0] work_q;
  reg [NUM_Q-1:0] mark_q;
  reg [NUM_RR-1:0] group_flight_q;
  reg [ROOM_W-1:0] func_flight_q;
  reg [NUM_Q-1:0] mark_d;
  reg [FUNC_W-1:0] owner[0:NUM_Q-1];

  always @(*) begin
    for (k = 0; k < NUM_Q; k = k + 1) begin
      owner[k] = owner_q[k*FUNC_W+:FUNC_W];
    end
  end

  // SQs cyclically between the last grant and the one made now, from a
  // pointer kept as the mask of the SQs after the last grant
  function [NUM_Q-1:0] passed_over;
    input [NUM_Q-1:0] start;
    input [NUM_Q-1:0] onehot;
    input [NUM_Q-1:0] above;
    begin
      if (|(onehot & start)) begin
        passed_over = start & ~above & ~onehot;
      end else begin
        passed_over = (start | ~above) & ~onehot;
      end
    end
  endfunction

  // PF and admin groups
  reg [NUM_Q-1:0] group_in[0:NUM_RR-1];
  reg [NUM_Q-1:0] group_passed[0:NUM_RR-1];
  reg [NUM_Q-1:0] group_cand[0:NUM_RR-1];
  reg [NUM_RR-1:0] group_held;
  reg [NUM_RR-1:0] group_held_after;
  reg [NUM_RR-1:0] group_wait_d;
  reg [NUM_RR-1:0] group_flight_d;

  always @(*) begin
    for (r = 0; r < NUM_RR; r = r + 1) begin
      group_in[r] = group_member[r*NUM_Q+:NUM_Q];
      group_cand[r] = group_onehot[r*NUM_Q+:NUM_Q];
      group_passed[r] = group_in[r] &
          passed_over(group_start[r*NUM_Q+:NUM_Q], group_cand[r], group_above[r*NUM_Q+:NUM_Q]);
      group_held[r] = |(mark_q & work_q & group_in[r]);
      group_held_after[r] = |((mark_q | group_passed[r]) & work_q & group_in[r] & ~group_cand[r]);
      group_wait_d[r] = group_flight_q[r] && (group_take[r] ? group_held_after[r] : group_held[r]);
      group_flight_d[r] = group_take[r] || |(mask_kept & group_in[r]);
    end
  end

  // VFs. Each has its SQs with SQEs ahead of its pointer and its marked SQs
  // with SQEs. A VF waits on any fetch of its own in flight, that of its
  // admin SQ included, which costs a few cycles at most.
  reg [ROOM_W-1:0] func_ahead_work;
  reg [ROOM_W-1:0] func_held;

  always @(*) begin
    for (f = 0; f < ROOM_W; f = f + 1) begin
      func_ahead_work[f] = 1'b0;
      func_held[f] = 1'b0;
      for (k = 0; k < NUM_Q; k = k + 1) begin
        if (f < NUM_FUNC && vf_member[k] && owner[k] == f[FUNC_W-1:0]) begin
          func_ahead_work[f] = func_ahead_work[f] | (turn_ahead_q[k] & work_q[k]);
          func_held[f] = func_held[f] | (mark_q[k] & work_q[k]);
        end
      end
    end
  end

  // the same for the VF of each candidate, as if it were granted now
  wire [NUM_Q-1:0] vf_passed = vf_same & passed_over(turn_ahead_q, vf_onehot, vf_above);
  wire [NUM_Q-1:0] fallback_passed = fallback_same & passed_over(
      turn_ahead_q, fallback_onehot, fallback_above
  );
  wire vf_busy = func_flight_q[vf_owner];
  wire fallback_busy = func_flight_q[fallback_owner];
  wire vf_ahead_work = |(vf_above & work_q & vf_same);
  wire fallback_ahead_work = |(fallback_above & work_q & fallback_same);
  wire vf_held = |((mark_q | vf_passed) & work_q & vf_same & ~vf_onehot);
  wire fallback_held = |((mark_q | fallback_passed) & work_q & fallback_same & ~fallback_onehot);

  // a candidate at or below its VF's pointer wraps round the VF
  wire vf_wrap = !(|(vf_onehot & turn_ahead_q));
  wire fallback_wrap = !(|(fallback_onehot & turn_ahead_q));

  reg [NUM_Q-1:0] ahead_d;
  reg [NUM_Q-1:0] skip_d;
  reg [NUM_Q-1:0] ahead_work;
  reg [NUM_Q-1:0] vf_wait;
  reg [NUM_Q-1:0] vf_stale;

  always @(*) begin
    mark_d = mark_q;
    for (r = 0; r < NUM_RR; r = r + 1) begin
      if (group_take[r]) begin
        mark_d = (mark_d & ~group_in[r]) |
            ((mark_q | group_passed[r]) & group_in[r] & ~group_cand[r] &
            {NUM_Q{group_flight_q[r]}});
      end
    end

    // A VF granted now takes its new pointer and its terms from the
    // candidate, every other VF keeps its own.
    for (k = 0; k < NUM_Q; k = k + 1) begin
      vf_stale[k] = 1'b0;
      if (vf_take && vf_same[k]) begin
        ahead_d[k] = vf_above[k];
        ahead_work[k] = vf_ahead_work;
        vf_wait[k] = vf_busy && vf_held;
        vf_stale[k] = !vf_above[k] || (vf_wrap && turn_ahead_q[k]);
        mark_d[k] = (mark_q[k] | vf_passed[k]) && !vf_onehot[k] && vf_busy;
      end else if (fallback_take && fallback_same[k]) begin
        ahead_d[k] = fallback_above[k];
        ahead_work[k] = fallback_ahead_work;
        vf_wait[k] = fallback_busy && fallback_held;
        vf_stale[k] = !fallback_above[k] || (fallback_wrap && turn_ahead_q[k]);
        mark_d[k] = (mark_q[k] | fallback_passed[k]) && !fallback_onehot[k] && fallback_busy;
      end else begin
        ahead_d[k] = turn_ahead_q[k];
        ahead_work[k] = func_ahead_work[owner[k]];
        vf_wait[k] = func_held[owner[k]] && func_flight_q[owner[k]];
        vf_stale[k] = vf_same[k] && !vf_onehot[k];
      end

      // An SQ that joins a VF starts behind its pointer, since its place in
      // the turns is not known.
      ahead_d[k] = ahead_d[k] && vf_keep[k];
      skip_d[k] = vf_member[k] && ((!ahead_d[k] && ahead_work[k]) || vf_wait[k]);

      // The candidates found in the cycle of a grant still see the pointer
      // before it. Stage 2 therefore also holds back, for one cycle, every
      // SQ of the granted VF at or below the grant, because such a candidate
      // may have been picked ahead of one that comes first in the new turns.
      // A grant that wrapped round its VF holds back the SQs above the old
      // pointer as well, since one of them may have become eligible in the
      // grant cycle and been picked ahead of an SQ between the grant and the
      // old pointer. The fallback search leaves out the VF candidate, so while
      // that one is not granted the other SQs of its VF are held back in the
      // same way.
      turn_vf_hold[k] = vf_member[k] && (vf_wait[k] || vf_stale[k]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      work_q <= {NUM_Q{1'b0}};
      mark_q <= {NUM_Q{1'b0}};
      group_flight_q <= {NUM_RR{1'b0}};
      func_flight_q <= {ROOM_W{1'b0}};
      turn_ahead_q <= {NUM_Q{1'b0}};
      turn_skip_q <= {NUM_Q{1'b0}};
      turn_group_wait_q <= {NUM_RR{1'b0}};
    end else if (ctl_clear) begin
      work_q <= {NUM_Q{1'b0}};
      mark_q <= {NUM_Q{1'b0}};
      group_flight_q <= {NUM_RR{1'b0}};
      func_flight_q <= {ROOM_W{1'b0}};
      turn_ahead_q <= {NUM_Q{1'b0}};
      turn_skip_q <= {NUM_Q{1'b0}};
      turn_group_wait_q <= {NUM_RR{1'b0}};
    end else begin
      work_q <= qctx_sq_work;
      mark_q <= mark_d;
      group_flight_q <= group_flight_d;
      func_flight_q <= func_flight_d;
      turn_ahead_q <= ahead_d;
      turn_skip_q <= skip_d;
      turn_group_wait_q <= group_wait_d;
    end
  end

endmodule
