// Bound checks of nd_sqarb

module nd_sqarb_chk #(
    parameter int NUM_IOQ  = 128,
    parameter int NUM_TAGS = 1024,
    parameter int NUM_RD   = 48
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
    input logic [$clog2(NUM_TAGS):0] tag_total_q,
    input logic [$clog2(NUM_TAGS):0] tag_used_admin,
    input logic [$clog2(NUM_TAGS):0] tag_used_urgent,
    input logic [$clog2(NUM_TAGS):0] tag_used_normal,
    input logic [4:0] slot_total_q,
    input logic [4:0] slot_used_admin,
    input logic [4:0] slot_used_urgent,
    input logic [4:0] slot_used_normal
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
      sqarb_sq_busy[sqarb_gnt_qid] && sqarb_gnt_busy[sqarb_gnt_qid != 0])
  else $error("%m: grant of SQ %0d in flight but not shown busy", sqarb_gnt_qid);

  in_flight_shown_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (mask_q & ~sqarb_sq_busy) == '0 &&
      sqarb_gnt_busy == {|mask_q[NUM_IOQ:1], mask_q[0]})
  else $error("%m: a grant in flight is missing from the busy outputs");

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

endmodule

bind nd_sqarb nd_sqarb_chk #(
    .NUM_IOQ (NUM_IOQ),
    .NUM_TAGS(NUM_TAGS),
    .NUM_RD  (NUM_RD)
) u_sqarb_chk (
    .tag_used_admin  (tag_used_q[0]),
    .tag_used_urgent (tag_used_q[1]),
    .tag_used_normal (tag_used_q[2]),
    .slot_used_admin (slot_used_q[0]),
    .slot_used_urgent(slot_used_q[1]),
    .slot_used_normal(slot_used_q[2]),
    .*
);
