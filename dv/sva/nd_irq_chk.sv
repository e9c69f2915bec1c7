// MSI-X engine invariants: handshakes, reserved message room, a message only
// for a vector that had a CQE event, never for a masked vector

module nd_irq_chk #(
    parameter int NUM_IOQ  = 128,
    parameter int NUM_TAGS = 1024,
    parameter int NUM_RD   = 48,
    parameter int PRESCALE = 48000,
    parameter int NUM_VF   = 32
) (
    input logic clk,
    input logic rst_n,
    input logic cq_irq_valid,
    input logic [7:0] cq_irq_vec,
    input logic irq_tbl_rd_valid,
    input logic [7:0] irq_tbl_rd_vec,
    input logic [NUM_IOQ:0] regs_msix_mask,
    input logic [NUM_IOQ:0] regs_vec_clear,
    input logic [NUM_IOQ:0] irq_want,
    input logic [5:0] irq_awuser,
    input logic irq_awvalid,
    input logic irq_awready,
    input logic [63:0] irq_awaddr,
    input logic irq_aw_spare,
    input logic irq_wvalid,
    input logic irq_wready,
    input logic [255:0] irq_wdata,
    input logic [31:0] irq_wstrb,
    input logic irq_bvalid,
    input logic irq_rd_pend,
    input logic [7:0] irq_msg_vec,
    input logic irq_msg_drop,
    input logic irq_msg_in_ready,
    input logic irq_trk_valid,
    input logic irq_sweep_act,
    input logic [5:0] regs_tbl_rd_func,
    input logic irq_msg_valid,
    input logic [5:0] irq_msg_func,
    input logic [5:0] irq_trk_func,
    input logic irq_trk_push_q,
    input logic [5:0] irq_trk_push_func_q,
    input logic [NUM_VF:0] irq_func_busy
);

  localparam int NUM_Q = NUM_IOQ + 1;

  // The message address may be withdrawn, but only by a mask that drops it.
  aw_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(irq_awvalid))
  else $error("%m: message address valid is unknown");

  aw_known :
  assert property (@(posedge clk) disable iff (!rst_n) irq_awvalid |-> !$isunknown(
      {irq_awready, irq_awaddr}
  ))
  else $error("%m: message address handshake is unknown");

  aw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_awvalid && !irq_awready |=> irq_awvalid || irq_msg_drop)
  else $error("%m: message address withdrawn with no mask");

  aw_addr_held :
  assert property (@(posedge clk) disable iff (!rst_n) irq_awvalid && !irq_awready |=> $stable(
      irq_awaddr
  ) || irq_msg_drop)
  else $error("%m: message address changed before ready");

  nd_hs_chk #(
      .WIDTH(256 + 32)
  ) u_w_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(irq_wvalid),
      .ready(irq_wready),
      .data ({irq_wdata, irq_wstrb})
  );

  message_room :
  assert property (@(posedge clk) disable iff (!rst_n) irq_rd_pend |-> irq_msg_in_ready)
  else $error("%m: table answer with no room in the message queue");

  b_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) irq_bvalid |-> irq_trk_valid)
  else $error("%m: MSI-X response with no message in the tracker");

  read_unmasked :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_tbl_rd_valid |-> irq_tbl_rd_vec < NUM_Q && !regs_msix_mask[irq_tbl_rd_vec])
  else $error("%m: message for a masked vector");

  aw_unmasked :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_awvalid |-> irq_msg_vec < NUM_Q && !regs_msix_mask[irq_msg_vec])
  else $error("%m: message address for a masked vector");

  // A sweep of every vector ends well inside one prescaler period.
  sweep_in_period :
  assert property (@(posedge clk) disable iff (!rst_n) irq_sweep_act && !$past(
      irq_sweep_act
  ) |-> ##[1:NUM_Q] !irq_sweep_act)
  else $error("%m: timer sweep longer than the vector count");

  // message beats follow their addresses, in order and never ahead
  int aw_ahead;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ahead <= 0;
    end else begin
      if (irq_wvalid && irq_wready) begin
        beat_after_aw :
        assert (aw_ahead > 0)
        else $error("%m: MSI-X beat with no message address ahead of it");
      end
      aw_ahead <= aw_ahead + int'(irq_awvalid && irq_awready) - int'(irq_wvalid && irq_wready);
    end
  end

  // A spare cycle is offered only for the message of the CQE event three
  // cycles back, read at once and held back in its first cycle on AW.
  aw_spare_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) irq_aw_spare |-> $past(
      irq_awvalid && !irq_awready
  ) && !$past(
      irq_awvalid && !irq_awready, 2
  ) && $past(
      irq_tbl_rd_valid, 2
  ) && $past(
      irq_tbl_rd_vec, 2
  ) == irq_msg_vec && $past(
      cq_irq_valid, 3
  ) && $past(
      cq_irq_vec, 3
  ) == irq_msg_vec)
  else $error("%m: spare cycle offered for message of vector %0d", irq_msg_vec);

  // The function of a message holds with its address.
  awuser_stable :
  assert property (@(posedge clk) disable iff (!rst_n) irq_awvalid && !irq_awready && !$past(
      irq_msg_drop
  ) |=> !irq_awvalid || $stable(
      irq_awuser
  ))
  else $error("%m: message function changed while its address waited");

  // A vector clear leaves no pending bit behind, even for a message that the
  // new mask drops in the same cycle.
  clear_leaves_nothing_pending :
  assert property (@(posedge clk) disable iff (!rst_n) regs_vec_clear != 0 |=> (irq_want & $past(
      regs_vec_clear
  )) == 0)
  else $error("%m: vector pending after its clear");

  // MSI-X only after a CQE response: never more messages than CQE events.
  // A dropped message leaves its event pending, so its read does not count.
  int events[NUM_Q];
  int reads [NUM_Q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int v = 0; v < NUM_Q; v++) begin
        events[v] = 0;
        reads[v]  = 0;
      end
    end else begin
      if (cq_irq_valid && cq_irq_vec < NUM_Q) events[cq_irq_vec]++;
      if (irq_msg_drop && irq_msg_vec < NUM_Q) reads[irq_msg_vec]--;
      if (irq_tbl_rd_valid && irq_tbl_rd_vec < NUM_Q) begin
        reads[irq_tbl_rd_vec]++;
        msix_after_cqe :
        assert (reads[irq_tbl_rd_vec] <= events[irq_tbl_rd_vec])
        else $error("%m: vector %0d sends more messages than it had CQE events", irq_tbl_rd_vec);
      end
    end
  end

  // A message keeps its function busy from the cycle after its table answer:
  // in the message queue, on its way into the tracker and in the tracker.
  busy_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_rd_pend && int'(regs_tbl_rd_func) <= NUM_VF |=> irq_func_busy[$past(
      regs_tbl_rd_func
  )])
  else $error("%m: table answer of function %0d, function not busy", $past(regs_tbl_rd_func));

  busy_while_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_msg_valid && int'(irq_msg_func) <= NUM_VF |-> irq_func_busy[irq_msg_func])
  else $error("%m: queued message of function %0d, function not busy", irq_msg_func);

  busy_while_tracked :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_trk_valid && int'(irq_trk_func) <= NUM_VF |-> irq_func_busy[irq_trk_func])
  else $error("%m: message of function %0d waits for B, function not busy", irq_trk_func);

  busy_on_tracker_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_trk_push_q && int'(irq_trk_push_func_q) <= NUM_VF |-> irq_func_busy[irq_trk_push_func_q])
  else $error("%m: message of function %0d after AW, function not busy", irq_trk_push_func_q);

endmodule

bind nd_irq nd_irq_chk #(
    .NUM_IOQ (NUM_IOQ),
    .NUM_TAGS(NUM_TAGS),
    .NUM_RD  (NUM_RD),
    .PRESCALE(PRESCALE),
    .NUM_VF  (NUM_VF)
) u_nd_irq_chk (.*);
