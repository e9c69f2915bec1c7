// Bound checks of nd_sqarb

module nd_sqarb_chk #(
    parameter int NUM_IOQ  = 128,
    parameter int NUM_TAGS = 1024,
    parameter int NUM_RD   = 48,
    parameter int NUM_VF   = 32
) (
    input logic clk,
    input logic rst_n,
    input logic sqarb_gnt_valid,
    input logic sqarb_gnt_ready,
    input logic [7:0] sqarb_gnt_qid,
    input logic [3:0] sqarb_gnt_burst,
    input logic [1:0] sqarb_gnt_cls,
    input logic sqfetch_done_valid,
    input logic [7:0] sqfetch_done_qid,
    input logic grant,
    input logic [NUM_IOQ:0] grant_dec,
    input logic [NUM_IOQ:0] mask_q,
    input logic [NUM_IOQ:0] sqarb_sq_busy,
    input logic [1:0] sqarb_gnt_busy,
    input logic [NUM_IOQ:0] admin_member,
    input logic [NUM_IOQ:0] vf_member,
    input logic [NUM_IOQ:0] served_q,
    input logic [NUM_IOQ:0] debt_q,
    input logic [$clog2(NUM_TAGS):0] tag_total_q,
    input logic [$clog2(NUM_TAGS):0] tag_used_admin,
    input logic [$clog2(NUM_TAGS):0] tag_used_urgent,
    input logic [$clog2(NUM_TAGS):0] tag_used_normal,
    input logic [4:0] slot_total_q,
    input logic [4:0] slot_used_admin,
    input logic [4:0] slot_used_urgent,
    input logic [4:0] slot_used_normal,
    input logic ctl_clear,
    input logic ctl_stop_all,
    input logic ctl_stop_io,
    input logic wrr_mode,
    input logic [2:0] wrr_cand,
    input logic wrr_start,
    input logic wrr_grant,
    input logic [1:0] wrr_pick,
    input logic take,
    input logic credit_io,
    input logic [3:0] grant_burst,
    input logic [10:0] credit_high,
    input logic [10:0] credit_medium,
    input logic [10:0] credit_low,
    input logic [8:0] full_high,
    input logic [8:0] full_medium,
    input logic [8:0] full_low,
    input logic [2:0] wrr_has_credit_q,
    input logic [2:0] wrr_work_q,
    input logic pf_normal_block_q,
    input logic vf_live,
    input logic vf_ok,
    input logic [NUM_IOQ:0] ahead_q,
    input logic [NUM_IOQ:0] skip_q,
    input logic [NUM_IOQ:0] vf_eligible,
    input logic [5*(NUM_IOQ+1)-1:0] rr_member,
    input logic [5*(NUM_IOQ+1)-1:0] rr_start,
    input logic [6*(NUM_IOQ+1)-1:0] qctx_sq_owner,
    input logic [NUM_VF:0] ctl_func_stop,
    input logic [NUM_VF:0] sqarb_func_busy
);

  localparam int SLOTS = 16;

  nd_hs_chk #(
      .WIDTH(14)
  ) u_gnt (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sqarb_gnt_valid),
      .ready(sqarb_gnt_ready),
      .data ({sqarb_gnt_qid, sqarb_gnt_burst, sqarb_gnt_cls})
  );

  grant_fields :
  assert property (@(posedge clk) disable iff (!rst_n) sqarb_gnt_valid |->
      sqarb_gnt_qid <= NUM_IOQ && sqarb_gnt_burst >= 1 && sqarb_gnt_burst <= 8 && sqarb_gnt_cls <= 2)
  else
    $error(
        "%m: grant of SQ %0d burst %0d class %0d", sqarb_gnt_qid, sqarb_gnt_burst, sqarb_gnt_cls
    );

  no_second_grant :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> (grant_dec & mask_q) == '0)
  else $error("%m: SQ granted again before its done");

  // nd_ctl ends its drains on these, so every grant in flight must show
  grant_shown_busy :
  assert property (@(posedge clk) disable iff (!rst_n) sqarb_gnt_valid |->
      sqarb_sq_busy[sqarb_gnt_qid] && sqarb_gnt_busy[!admin_member[sqarb_gnt_qid]])
  else $error("%m: grant of SQ %0d in flight but not shown busy", sqarb_gnt_qid);

  in_flight_shown_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (mask_q & ~sqarb_sq_busy) == '0 &&
      sqarb_gnt_busy == {|(mask_q & ~admin_member), |(mask_q & admin_member)})
  else $error("%m: a grant in flight is missing from the busy outputs");

  // The admin SQs of every function decode as admin commands, and a VF SQ
  // is never urgent.
  class_of_function_sqs :
  assert property (@(posedge clk) disable iff (!rst_n) sqarb_gnt_valid |->
      (admin_member[sqarb_gnt_qid] ? sqarb_gnt_cls == 2'd0 :
       !vf_member[sqarb_gnt_qid] || sqarb_gnt_cls == 2'd2))
  else $error("%m: grant of SQ %0d with class %0d", sqarb_gnt_qid, sqarb_gnt_cls);

  // a function goes into debt only once it has been served in the round
  debt_after_served :
  assert property (@(posedge clk) disable iff (!rst_n) (debt_q & ~served_q) == '0)
  else $error("%m: debt without served marks");

  marks_on_vf_sqs :
  assert property (@(posedge clk) disable iff (!rst_n) ((served_q | debt_q) & ~vf_member) == '0)
  else $error("%m: served or debt mark on an SQ outside the VF group");

  done_of_masked :
  assert property (@(posedge clk) disable iff (!rst_n) sqfetch_done_valid |->
      sqfetch_done_qid <= NUM_IOQ && mask_q[sqfetch_done_qid])
  else $error("%m: done for SQ %0d, which has no grant", sqfetch_done_qid);

  tags_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) tag_total_q <= NUM_TAGS &&
      tag_total_q == tag_used_admin + tag_used_urgent + tag_used_normal)
  else
    $error(
        "%m: %0d tags in use (%0d, %0d, %0d)",
        tag_total_q,
        tag_used_admin,
        tag_used_urgent,
        tag_used_normal
    );

  slots_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) slot_total_q <= SLOTS &&
      slot_total_q == slot_used_admin + slot_used_urgent + slot_used_normal)
  else
    $error(
        "%m: %0d slots in use (%0d, %0d, %0d)",
        slot_total_q,
        slot_used_admin,
        slot_used_urgent,
        slot_used_normal
    );

  // Function stop. The owners are registered as the arbiter registers
  // them, and the stop bits are kept for two cycles.
  logic [5:0] owner_q[NUM_IOQ+1];
  logic [63:0] stop_d1;
  logic [63:0] stop_d2;
  logic gnt_held;

  always_ff @(posedge clk) begin
    for (int q = 0; q <= NUM_IOQ; q++) owner_q[q] <= qctx_sq_owner[q*6+:6];
    stop_d1  <= 64'(ctl_func_stop);
    stop_d2  <= stop_d1;
    gnt_held <= sqarb_gnt_valid && !sqarb_gnt_ready;
  end

  // A grant decided in the cycle the stop rises may still be registered,
  // so a new grant may not be of a function stopped two cycles before.
  no_grant_of_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) sqarb_gnt_valid && !gnt_held |->
      !stop_d2[owner_q[sqarb_gnt_qid]])
  else $error("%m: grant of SQ %0d of stopped function %0d", sqarb_gnt_qid, owner_q[sqarb_gnt_qid]);

  // nd_ctl ends the wait of a function reset on the busy bit, so no grant
  // of the function may be in flight while it is low
  logic [NUM_VF:0] func_in_flight;

  always_comb begin
    func_in_flight = '0;
    for (int q = 0; q <= NUM_IOQ; q++) begin
      if (mask_q[q] && owner_q[q] <= NUM_VF) func_in_flight[owner_q[q]] = 1'b1;
    end
  end

  func_busy_covers_grants :
  assert property (@(posedge clk) disable iff (!rst_n) (func_in_flight & ~sqarb_func_busy) == '0)
  else $error("%m: grants in flight of functions %h, busy %h", func_in_flight, sqarb_func_busy);

  // weighted round robin credits, in commands
  wire [10:0] credit_picked = wrr_pick == 2'd0 ? credit_high :
      wrr_pick == 2'd1 ? credit_medium : credit_low;
  wire [8:0] full_picked = wrr_pick == 2'd0 ? full_high : wrr_pick == 2'd1 ? full_medium : full_low;
  wire [10:0] credit_usable = wrr_start ? {2'b0, full_picked} : credit_picked;

  weighted_grant_in_credit :
  assert property (@(posedge clk) disable iff (!rst_n) take && wrr_grant |->
      credit_usable != 0 && grant_burst <= credit_usable)
  else
    $error(
        "%m: class %0d granted %0d SQEs on a credit of %0d",
        $sampled(
            wrr_pick
        ),
        $sampled(
            grant_burst
        ),
        $sampled(
            credit_usable
        )
    );

  // A credit that went below zero would wrap far above its cap. The cap is
  // the one of the last cycle, because a new weight cuts a credit a cycle
  // after it arrives.
  logic [9:0] cap_high_q;
  logic [9:0] cap_medium_q;
  logic [9:0] cap_low_q;

  always_ff @(posedge clk) begin
    cap_high_q   <= {full_high, 1'b0};
    cap_medium_q <= {full_medium, 1'b0};
    cap_low_q    <= {full_low, 1'b0};
  end

  credit_high_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit_high <= cap_high_q)
  else $error("%m: high credit %0d, cap %0d", $sampled(credit_high), $sampled(cap_high_q));

  credit_medium_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit_medium <= cap_medium_q)
  else $error("%m: medium credit %0d, cap %0d", $sampled(credit_medium), $sampled(cap_medium_q));

  credit_low_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) credit_low <= cap_low_q)
  else $error("%m: low credit %0d, cap %0d", $sampled(credit_low), $sampled(cap_low_q));

  credit_flags :
  assert property (@(posedge clk) disable iff (!rst_n) wrr_has_credit_q ==
      {credit_low != 0, credit_medium != 0, credit_high != 0})
  else $error("%m: credit flags %b", $sampled(wrr_has_credit_q));

  // A weighted class with a candidate is granted when nothing holds the
  // arbiter back, if it has credit or if no class with work has credit,
  // because a round start gives every class credit in the same cycle. A VF
  // candidate held back by a grant of its function keeps the I/O turn
  // for that cycle.
  wire weighted_open = (|(wrr_cand & wrr_has_credit_q)) ||
      ((|wrr_cand) && !(|(wrr_work_q & wrr_has_credit_q)));

  no_idle_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) wrr_mode && weighted_open &&
      !pf_normal_block_q && !(vf_live && !vf_ok) && credit_io && (!sqarb_gnt_valid || sqarb_gnt_ready) && !ctl_stop_all &&
      !ctl_stop_io && !ctl_clear |=> sqarb_gnt_valid)
  else $error("%m: no grant while a weighted class could be granted");

  // A class without credit is granted only at a round start
  no_grant_past_credit :
  assert property (@(posedge clk) disable iff (!rst_n) take && wrr_grant && !wrr_start |->
      wrr_has_credit_q[wrr_pick])
  else $error("%m: class %0d granted without credit", $sampled(wrr_pick));

  // the pointers of the VFs sit on VF SQs only
  ahead_on_vf_sqs :
  assert property (@(posedge clk) disable iff (!rst_n) (ahead_q & ~vf_member) == '0)
  else $error("%m: ahead bits %h outside the VF group", ahead_q);

  // SQs cyclically between a pointer, kept as the mask of the SQs after the
  // last grant, and the grant of this cycle
  function automatic logic [NUM_IOQ:0] passed_over(logic [NUM_IOQ:0] start,
                                                   logic [NUM_IOQ:0] onehot);
    logic [NUM_IOQ:0] below = onehot - 1'b1;
    return ((onehot & start) != 0) ? (start & below) : ((start | below) & ~onehot);
  endfunction

  // A grant never goes past an SQ of its own group, or of its own VF, whose
  // fetch is still in flight.
  logic [NUM_IOQ:0] passed_in_flight;

  always_comb begin
    passed_in_flight = '0;
    for (int r = 0; r < 5; r++) begin
      logic [NUM_IOQ:0] member;
      member = rr_member[r*(NUM_IOQ+1)+:NUM_IOQ+1];
      if ((grant_dec & member) != 0)
        passed_in_flight |= member & mask_q & passed_over(
            rr_start[r*(NUM_IOQ+1)+:NUM_IOQ+1], grant_dec
        );
    end
    for (int q = 0; q <= NUM_IOQ; q++) begin
      if (grant_dec[q] && vf_member[q]) begin
        logic [NUM_IOQ:0] same;
        for (int k = 0; k <= NUM_IOQ; k++) same[k] = vf_member[k] && owner_q[k] == owner_q[q];
        passed_in_flight |= same & mask_q & passed_over(ahead_q & same, grant_dec);
      end
    end
  end

  no_pass_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear) passed_in_flight == '0)
  else $error("%m: grant passes SQs %h, whose fetches are in flight", $sampled(passed_in_flight));

  // A VF or fallback candidate was found in the cycle before its grant, so
  // the grant never passes an SQ of its VF that the searches could take in
  // that cycle, whatever the pointer did meanwhile.
  logic [NUM_IOQ:0] vf_eligible_q;
  logic [NUM_IOQ:0] passed_eligible;

  always_ff @(posedge clk) vf_eligible_q <= vf_eligible;

  always_comb begin
    passed_eligible = '0;
    for (int q = 0; q <= NUM_IOQ; q++) begin
      if (grant_dec[q] && vf_member[q]) begin
        logic [NUM_IOQ:0] same;
        for (int k = 0; k <= NUM_IOQ; k++) same[k] = vf_member[k] && owner_q[k] == owner_q[q];
        passed_eligible |= same & vf_eligible_q & passed_over(ahead_q & same, grant_dec);
      end
    end
  end

  no_pass_eligible :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear) passed_eligible == '0)
  else $error("%m: VF grant passes SQs %h, which were eligible", $sampled(passed_eligible));

endmodule

bind nd_sqarb nd_sqarb_chk #(
    .NUM_IOQ (NUM_IOQ),
    .NUM_TAGS(NUM_TAGS),
    .NUM_RD  (NUM_RD),
    .NUM_VF  (NUM_VF)
) u_sqarb_chk (
    .tag_used_admin  (tag_used_q[0]),
    .tag_used_urgent (tag_used_q[1]),
    .tag_used_normal (tag_used_q[2]),
    .slot_used_admin (slot_used_q[0]),
    .slot_used_urgent(slot_used_q[1]),
    .slot_used_normal(slot_used_q[2]),
    .credit_high     (wrr_credit_q[0]),
    .credit_medium   (wrr_credit_q[1]),
    .credit_low      (wrr_credit_q[2]),
    .full_high       (wrr_full_q[0]),
    .full_medium     (wrr_full_q[1]),
    .full_low        (wrr_full_q[2]),
    .admin_member    (member[4]),
    .vf_member       (member[5]),
    .*
);
