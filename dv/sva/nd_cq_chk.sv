// Completion engine invariants: handshakes, one free per record, posting
// order, slot ownership against the newest head and tail, and interrupts only
// after a good CQE response

module nd_cq_chk #(
    parameter int NUM_IOQ  = 128,
    parameter int NUM_TAGS = 1024,
    parameter int NUM_RD   = 48,
    parameter int NUM_VF   = 32
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_clear,
    input logic ctl_discard,
    input logic tags_rec_valid,
    input logic tags_rec_ready,
    input logic tags_rec_replay,
    input logic tags_rec_due,
    input logic tags_rec_late,
    input logic [$clog2(NUM_TAGS)-1:0] tags_rec_tag,
    input logic [7:0] tags_rec_cqid,
    input logic cq_rpl_valid,
    input logic cq_rpl_ready,
    input logic [$clog2(NUM_TAGS)-1:0] cq_rpl_tag,
    input logic cq_free_valid,
    input logic [$clog2(NUM_TAGS)-1:0] cq_free_tag,
    input logic cq_tail_wr_valid,
    input logic [7:0] cq_tail_wr_cqid,
    input logic [15:0] cq_tail_wr_tail,
    input logic cq_tail_wr_phase,
    input logic regs_db_cq_wr,
    input logic [7:0] regs_db_wr_qid,
    input logic [15:0] regs_db_wr_value,
    input logic regs_qc_valid,
    input logic regs_qc_cq,
    input logic [7:0] regs_qc_qid,
    input logic ctl_qdis_valid,
    input logic ctl_qdis_cq,
    input logic [7:0] ctl_qdis_qid,
    input logic ctl_func_clear_valid,
    input logic [5:0] ctl_func_clear_func,
    input logic cq_awvalid,
    input logic cq_awready,
    input logic [63:0] cq_awaddr,
    input logic [5:0] cq_awuser,
    input logic [5:0] qctx_cq_owner,
    input logic cq_first_c1,
    input logic [7:0] cq_cqid_c1,
    input logic cq_cfs_set,
    input logic [5:0] cq_cfs_func,
    input logic cq_wvalid,
    input logic cq_wready,
    input logic [255:0] cq_wdata,
    input logic [31:0] cq_wstrb,
    input logic cq_bvalid,
    input logic [1:0] cq_bresp,
    input logic cq_irq_valid,
    input logic cq_idle,
    input logic cq_post_c2,
    input logic cq_park_c2,
    input logic cq_leave_c2,
    input logic cq_replay_c2,
    input logic [$clog2(NUM_TAGS)-1:0] cq_tag_c2,
    input logic [7:0] cq_cqid_c2,
    input logic [15:0] cq_tail_c2,
    input logic cq_phase_c2,
    input logic [15:0] cq_tail_next_c2,
    input logic cq_phase_next_c2,
    input logic [15:0] cq_live_head_c2,
    input logic cq_full_c2,
    input logic [6:0] cq_out_count,
    input logic [NUM_VF:0] ctl_func_stop,
    input logic [6*(NUM_IOQ+1)-1:0] qctx_cq_owner_vec,
    input logic [NUM_VF:0] cq_func_busy,
    input logic [NUM_IOQ:0] cq_busy,
    input logic cq_drop_c3
);

  localparam int NUM_Q = NUM_IOQ + 1;
  localparam int TAG_W = $clog2(NUM_TAGS);

  // handshakes
  nd_hs_chk #(
      .WIDTH(3 + TAG_W + 8)
  ) u_rec_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(tags_rec_valid),
      .ready(tags_rec_ready),
      .data ({tags_rec_late, tags_rec_due, tags_rec_replay, tags_rec_tag, tags_rec_cqid})
  );

  // a record marked late by nd_tags is due as well
  rec_late_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    tags_rec_valid && tags_rec_late |-> tags_rec_due)
  else $error("%m: record of tag %0d late but not due", tags_rec_tag);

  nd_hs_chk #(
      .WIDTH(TAG_W)
  ) u_rpl_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cq_rpl_valid),
      .ready(cq_rpl_ready),
      .data (cq_rpl_tag)
  );

  nd_hs_chk #(
      .WIDTH(64 + 6)
  ) u_aw_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cq_awvalid),
      .ready(cq_awready),
      .data ({cq_awuser, cq_awaddr})
  );

  nd_hs_chk #(
      .WIDTH(256 + 32)
  ) u_w_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cq_wvalid),
      .ready(cq_wready),
      .data ({cq_wdata, cq_wstrb})
  );

  b_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) cq_bvalid |-> cq_out_count != 0)
  else $error("%m: CQE response without an outstanding write");

  irq_after_response :
  assert property (@(posedge clk) disable iff (!rst_n) cq_irq_valid |-> $past(
      cq_bvalid && !cq_bresp[1]
  ))
  else $error("%m: interrupt without a good CQE response");

  post_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) cq_post_c2 |-> !cq_full_c2)
  else $error("%m: CQE posted on a full CQ");

  // the tail write leaves exactly one cycle after its post
  tail_write_after_post :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear) cq_tail_wr_valid == $past(
      cq_post_c2 && !ctl_clear
  ))
  else $error("%m: CQ tail write without a post in the cycle before");

  tail_write_of_post :
  assert property (@(posedge clk) disable iff (!rst_n) cq_post_c2 && !ctl_clear |=>
      cq_tail_wr_cqid == $past(
      cq_cqid_c2
  ) && cq_tail_wr_tail == $past(
      cq_tail_next_c2
  ) && cq_tail_wr_phase == $past(
      cq_phase_next_c2
  ))
  else $error("%m: CQ tail write differs from its post");

  // CQE beats follow their addresses, in order and never ahead
  int aw_ahead;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ahead <= 0;
    end else begin
      if (cq_wvalid && cq_wready) begin
        beat_after_aw :
        assert (aw_ahead > 0)
        else $error("%m: CQE beat with no CQE address ahead of it");
      end
      aw_ahead <= aw_ahead + int'(cq_awvalid && cq_awready) - int'(cq_wvalid && cq_wready);
    end
  end

  // The owner that C1 reads with the CQ context goes on the CQE address, and
  // its error response sets CFS of that owner.
  logic [5:0] owner_read[NUM_Q];
  logic [5:0] owner_aw[$];
  logic [5:0] owner_b[$];
  logic [5:0] owner_err;
  logic err_due;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctl_clear) begin
      owner_aw.delete();
      if (!rst_n) owner_b.delete();
      err_due <= 1'b0;
    end else begin
      if (cq_first_c1 && cq_cqid_c1 < NUM_Q) owner_read[cq_cqid_c1] = qctx_cq_owner;
      if (cq_awvalid && cq_awready) begin
        awuser_is_owner :
        assert (owner_aw.size() > 0 && cq_awuser == owner_aw[0])
        else $error("%m: CQE address carries function %0d, not the CQ's owner", cq_awuser);
        if (owner_aw.size() > 0) owner_b.push_back(owner_aw.pop_front());
      end
      if (cq_drop_c3 && owner_aw.size() > 0) void'(owner_aw.pop_front());
      if (cq_post_c2 && cq_cqid_c2 < NUM_Q) owner_aw.push_back(owner_read[cq_cqid_c2]);
      err_due <= cq_bvalid && cq_bresp[1];
      if (cq_bvalid && owner_b.size() > 0) owner_err <= owner_b.pop_front();
      if (err_due) begin
        cfs_of_owner :
        assert (cq_cfs_set && cq_cfs_func == owner_err)
        else
          $error(
              "%m: CQE write error sets CFS of function %0d, the owner is %0d",
              cq_cfs_func,
              owner_err
          );
      end
    end
  end

  // Function stop. The stop bit of a CQ's owner is taken from the owner flops
  // of nd_qctx. A CQE address that shows up newly on the port is never of a
  // function whose stop bit was high two cycles before, and a CQ with work
  // (a record, a parked tag or a CQE write without its response) keeps its
  // owner busy from the next cycle.
  logic [NUM_Q-1:0] stop_cq;
  logic [NUM_Q-1:0] stop_cq_d1;
  logic [NUM_Q-1:0] stop_cq_d2;
  logic [ NUM_VF:0] stop_d1;
  logic [ NUM_VF:0] stop_d2;
  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      stop_cq[q] = int'(qctx_cq_owner_vec[6*q+:6]) <= NUM_VF &&
          ctl_func_stop[qctx_cq_owner_vec[6*q+:6]];
    end
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_cq_d1 <= '0;
      stop_cq_d2 <= '0;
      stop_d1 <= '0;
      stop_d2 <= '0;
    end else begin
      stop_cq_d1 <= stop_cq;
      stop_cq_d2 <= stop_cq_d1;
      stop_d1 <= ctl_func_stop;
      stop_d2 <= stop_d1;
    end
  end

  no_cqe_aw_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n) cq_awvalid && !$past(
      cq_awvalid && !cq_awready
  ) && int'(cq_awuser) <= NUM_VF |-> !stop_d2[cq_awuser])
  else $error("%m: CQE address of function %0d two cycles into its stop", cq_awuser);

  for (genvar q = 0; q < NUM_Q; q++) begin : g_func_busy
    busy_with_work :
    assert property (@(posedge clk) disable iff (!rst_n)
        cq_busy[q] && int'(qctx_cq_owner_vec[6*q+:6]) <= NUM_VF |=>
        cq_func_busy[$past(
        qctx_cq_owner_vec[6*q+:6]
    )])
    else $error("%m: CQ %0d has work and its owner is not busy", q);
  end

  idle_means_empty :
  assert property (@(posedge clk) disable iff (!rst_n) cq_idle |-> cq_out_count == 0)
  else $error("%m: idle with CQE writes outstanding");

  // shadow state of records, heads and tails
  logic in_engine[NUM_TAGS];
  int tag_cq[NUM_TAGS];
  int arrival[NUM_Q][$];
  int rpl_out[NUM_Q];
  logic head_known[NUM_Q];
  logic [15:0] head[NUM_Q];
  logic tail_known[NUM_Q];
  logic [15:0] tail[NUM_Q];
  logic phase[NUM_Q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TAGS; t++) in_engine[t] = 1'b0;
      for (int q = 0; q < NUM_Q; q++) begin
        arrival[q].delete();
        rpl_out[q] = 0;
        head_known[q] = 1'b0;
        tail_known[q] = 1'b0;
      end
    end else if (ctl_clear) begin
      for (int q = 0; q < NUM_Q; q++) begin
        arrival[q].delete();
        rpl_out[q] = 0;
        head_known[q] = 1'b0;
        tail_known[q] = 1'b0;
      end
    end else begin
      // A post must use the tail last written, counting the write that leaves
      // in this cycle, and the newest head, and the phase of its slot's wrap.
      if (cq_tail_wr_valid) begin
        tail_known[cq_tail_wr_cqid] = 1'b1;
        tail[cq_tail_wr_cqid] = cq_tail_wr_tail;
        phase[cq_tail_wr_cqid] = cq_tail_wr_phase;
      end
      if (cq_post_c2) begin
        if (tail_known[cq_cqid_c2]) begin
          post_tail_current :
          assert (cq_tail_c2 == tail[cq_cqid_c2] && cq_phase_c2 == phase[cq_cqid_c2])
          else
            $error(
                "%m: CQ %0d posts at %0d/%0b, last tail written %0d/%0b",
                cq_cqid_c2,
                cq_tail_c2,
                cq_phase_c2,
                tail[cq_cqid_c2],
                phase[cq_cqid_c2]
            );
        end
        if (head_known[cq_cqid_c2]) begin
          post_head_current :
          assert (cq_live_head_c2 == head[cq_cqid_c2] ||
                  (regs_db_cq_wr && regs_db_wr_qid == cq_cqid_c2 &&
                   cq_live_head_c2 == regs_db_wr_value))
          else
            $error(
                "%m: CQ %0d decides with head %0d, newest is %0d",
                cq_cqid_c2,
                cq_live_head_c2,
                head[cq_cqid_c2]
            );
        end
        post_in_order :
        assert (!ctl_discard && arrival[cq_cqid_c2].size() > 0 &&
                arrival[cq_cqid_c2][0] == int'(cq_tag_c2))
        else $error("%m: CQ %0d posts tag %0d out of arrival order", cq_cqid_c2, cq_tag_c2);
        if (arrival[cq_cqid_c2].size() > 0 && arrival[cq_cqid_c2][0] == int'(cq_tag_c2))
          void'(arrival[cq_cqid_c2].pop_front());
      end
      if (regs_db_cq_wr) begin
        head_known[regs_db_wr_qid] = 1'b1;
        head[regs_db_wr_qid] = regs_db_wr_value;
      end

      // A deleted CQ is forgotten, and a created one starts at tail 0,
      // head 0 and phase 1, so a CQ created again under its old ID is
      // checked against its new ring.
      if (ctl_qdis_valid && ctl_qdis_cq && ctl_qdis_qid < NUM_Q) begin
        head_known[ctl_qdis_qid] = 1'b0;
        tail_known[ctl_qdis_qid] = 1'b0;
      end

      // The clear step of a function reset deletes every CQ the function
      // owns. Its records were freed before, some without a CQE in the first
      // cycles of the stop, so what is left of their order goes too.
      if (ctl_func_clear_valid) begin
        for (int q = 1; q < NUM_Q; q++) begin
          if (qctx_cq_owner_vec[6*q+:6] == ctl_func_clear_func) begin
            head_known[q] = 1'b0;
            tail_known[q] = 1'b0;
            arrival[q].delete();
            rpl_out[q] = 0;
          end
        end
      end
      if (regs_qc_valid && regs_qc_cq && regs_qc_qid < NUM_Q) begin
        head_known[regs_qc_qid] = 1'b1;
        head[regs_qc_qid] = '0;
        tail_known[regs_qc_qid] = 1'b1;
        tail[regs_qc_qid] = '0;
        phase[regs_qc_qid] = 1'b1;
      end

      // replays: at most one in flight per CQ, only of parked tags
      if (cq_leave_c2 && cq_replay_c2) rpl_out[cq_cqid_c2]--;
      if (cq_rpl_valid && cq_rpl_ready) begin
        replay_of_engine_tag :
        assert (in_engine[cq_rpl_tag])
        else $error("%m: replay request for tag %0d, not in the engine", cq_rpl_tag);
        rpl_out[tag_cq[cq_rpl_tag]]++;
        one_replay_per_cq :
        assert (rpl_out[tag_cq[cq_rpl_tag]] == 1)
        else $error("%m: two replays in flight on CQ %0d", tag_cq[cq_rpl_tag]);
      end

      // exactly one free per record
      if (tags_rec_valid && tags_rec_ready) begin
        if (tags_rec_replay) begin
          replay_known :
          assert (in_engine[tags_rec_tag])
          else $error("%m: replay record for tag %0d, not in the engine", tags_rec_tag);
        end else begin
          fresh_once :
          assert (!in_engine[tags_rec_tag])
          else $error("%m: tag %0d enters the engine twice", tags_rec_tag);
          in_engine[tags_rec_tag] = 1'b1;
          tag_cq[tags_rec_tag] = int'(tags_rec_cqid);
          arrival[tags_rec_cqid].push_back(int'(tags_rec_tag));
        end
      end
      if (cq_free_valid) begin
        free_once :
        assert (in_engine[cq_free_tag])
        else $error("%m: free of tag %0d, which holds no record", cq_free_tag);
        in_engine[cq_free_tag] = 1'b0;
        if (ctl_discard || stop_cq_d2[tag_cq[cq_free_tag]]) begin
          for (int i = 0; i < arrival[tag_cq[cq_free_tag]].size(); i++) begin
            if (arrival[tag_cq[cq_free_tag]][i] == int'(cq_free_tag)) begin
              arrival[tag_cq[cq_free_tag]].delete(i);
              break;
            end
          end
        end
      end
    end
  end

endmodule

// At the top level the checkers also follow queue creation and deletion
// on their way into nd_qctx. A unit testbench of nd_cq has neither.
`ifdef ND_CHK_QUEUE_EVENTS
bind nd_cq nd_cq_chk #(
    .NUM_IOQ (NUM_IOQ),
    .NUM_TAGS(NUM_TAGS),
    .NUM_RD  (NUM_RD),
    .NUM_VF  (NUM_VF)
) u_nd_cq_chk (
    .*,
    .regs_qc_valid       (nd_top.regs_qc_valid),
    .regs_qc_cq          (nd_top.regs_qc_cq),
    .regs_qc_qid         (nd_top.regs_qc_qid),
    .ctl_qdis_valid      (nd_top.ctl_qdis_valid),
    .ctl_qdis_cq         (nd_top.ctl_qdis_cq),
    .ctl_qdis_qid        (nd_top.ctl_qdis_qid),
    .ctl_func_clear_valid(nd_top.ctl_func_clear_valid),
    .ctl_func_clear_func (nd_top.ctl_func_clear_func)
);
`else
bind nd_cq nd_cq_chk #(
    .NUM_IOQ (NUM_IOQ),
    .NUM_TAGS(NUM_TAGS),
    .NUM_RD  (NUM_RD),
    .NUM_VF  (NUM_VF)
) u_nd_cq_chk (
    .*,
    .regs_qc_valid       (1'b0),
    .regs_qc_cq          (1'b0),
    .regs_qc_qid         (8'd0),
    .ctl_qdis_valid      (1'b0),
    .ctl_qdis_cq         (1'b0),
    .ctl_qdis_qid        (8'd0),
    .ctl_func_clear_valid(1'b0),
    .ctl_func_clear_func (6'd0)
);
`endif
