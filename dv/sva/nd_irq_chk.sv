// MSI-X engine invariants: handshakes, reserved message room, a message only
// for a vector that had a CQE event, never for a masked vector

module nd_irq_chk #(
    parameter  int NUM_IOQ  = 128,
    parameter  int NUM_TAGS = 1024,
    parameter  int NUM_RD   = 48,
    parameter  int PRESCALE = 48000,
    parameter  int NUM_VF   = 32,
    localparam int Q_IDX_W  = (NUM_IOQ + 1 > 1) ? $clog2(NUM_IOQ + 1) : 1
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
    input logic [2:0] irq_aw_slack,
    input logic [NUM_IOQ:0] irq_ready_q,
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
    input logic [NUM_VF:0] irq_func_busy,
    input logic irq_fire_ev,
    input logic [Q_IDX_W-1:0] irq_ev_q,
    input logic irq_ev_merge,
    input logic irq_fire_sw,
    input logic [Q_IDX_W-1:0] irq_sw_q,
    input logic irq_sw_merge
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

  // The slack of a waiting message only counts down, and none is offered
  // while a pending vector waits for the table port.
  aw_slack_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_awvalid && !irq_awready && !irq_msg_drop && irq_aw_slack != 3'd0 |=>
      irq_aw_slack < $past(
      irq_aw_slack
  ))
  else $error("%m: slack of a waiting message rose or stayed at %0d", irq_aw_slack);

  aw_slack_pending :
  assert property (@(posedge clk) disable iff (!rst_n) |irq_ready_q |-> irq_aw_slack == 3'd0)
  else $error("%m: slack %0d offered while a pending vector waits", irq_aw_slack);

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

  // Merge rule. Messages leave the head in read order, taken or dropped, so
  // the checker keeps its own list of reads. A read belongs to the owner of
  // its vector if no clear of the vector has come in or since its cycle.
  int owner_epoch[NUM_Q];
  int read_vec[$];
  int read_epoch[$];
  int ahead[NUM_Q];
  logic [NUM_Q-1:0] taken_prev;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_vec.delete();
      read_epoch.delete();
      taken_prev <= '0;
      for (int v = 0; v < NUM_Q; v++) begin
        owner_epoch[v] = 0;
        ahead[v] = 0;
      end
    end else begin
      logic [NUM_Q-1:0] taken;
      taken = '0;

      // Every fire that neither reads nor leaves its vector pending rides on
      // a message of the owner that leaves after it: one still ahead of the
      // head, or one whose address was taken in the cycle before, which is on
      // the host port by now.
      if (irq_ev_merge) begin
        merge_has_message :
        assert (ahead[irq_ev_q] > 0 || taken_prev[irq_ev_q])
        else $error("%m: CQE fire of vector %0d merged with no message queued", irq_ev_q);
      end
      if (irq_fire_sw && irq_sw_merge) begin
        timer_merge_has_message :
        assert (ahead[irq_sw_q] > 0 || taken_prev[irq_sw_q])
        else $error("%m: timer fire of vector %0d merged with no message queued", irq_sw_q);
      end

      // A fire of an unmasked vector with a message of its owner still queued
      // merges into it, so no vector has two such messages.
      if (irq_fire_ev && !regs_msix_mask[irq_ev_q] && ahead[irq_ev_q] > 0) begin
        merge_when_queued :
        assert (irq_ev_merge)
        else $error("%m: CQE fire of vector %0d not merged into its queued message", irq_ev_q);
      end
      if (irq_tbl_rd_valid && irq_tbl_rd_vec < NUM_Q) begin
        one_message_per_vector :
        assert (ahead[irq_tbl_rd_vec] == 0)
        else $error("%m: second message of vector %0d read for one owner", irq_tbl_rd_vec);
      end

      if ((irq_awvalid && irq_awready) || irq_msg_drop) begin
        if (read_vec.size() == 0) begin
          leave_after_read :
          assert (0)
          else $error("%m: message of vector %0d leaves with no table read", irq_msg_vec);
        end else begin
          int v;
          int epoch;
          v = read_vec.pop_front();
          epoch = read_epoch.pop_front();
          leave_in_read_order :
          assert (v == int'(irq_msg_vec))
          else
            $error("%m: message of vector %0d leaves, vector %0d was read first", irq_msg_vec, v);
          if (v < NUM_Q && epoch == owner_epoch[v]) begin
            ahead[v]--;
            taken[v] = irq_awvalid && irq_awready;
          end
        end
      end
      if (irq_tbl_rd_valid && irq_tbl_rd_vec < NUM_Q) begin
        read_vec.push_back(int'(irq_tbl_rd_vec));
        read_epoch.push_back(regs_vec_clear[irq_tbl_rd_vec] ? -1 : owner_epoch[irq_tbl_rd_vec]);
        if (!regs_vec_clear[irq_tbl_rd_vec]) ahead[irq_tbl_rd_vec]++;
      end
      for (int v = 0; v < NUM_Q; v++) begin
        if (regs_vec_clear[v]) begin
          owner_epoch[v]++;
          ahead[v] = 0;
          taken[v] = 1'b0;
        end
      end
      taken_prev <= taken;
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
