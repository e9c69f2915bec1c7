// Properties of the formal proofs, as concurrent assertions for simulation

// Completion ring, on the ports of nd_cq
module nd_fv_cq_chk #(
    parameter int NUM_IOQ  = 128,
    parameter int NUM_TAGS = 1024,
    parameter int NUM_VF   = 32,
    parameter int WAIT_MAX = 256
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_clear,
    input logic ctl_discard,
    input logic tags_rec_valid,
    input logic tags_rec_ready,
    input logic tags_rec_replay,
    input logic [$clog2(NUM_TAGS)-1:0] tags_rec_tag,
    input logic [7:0] tags_rec_sqid,
    input logic [7:0] tags_rec_local_sqid,
    input logic [7:0] tags_rec_cqid,
    input logic [15:0] tags_rec_cid,
    input logic [14:0] tags_rec_status,
    input logic [31:0] tags_rec_dw0,
    input logic [31:0] tags_rec_dw1,
    input logic cq_rpl_valid,
    input logic cq_rpl_ready,
    input logic [$clog2(NUM_TAGS)-1:0] cq_rpl_tag,
    input logic cq_free_valid,
    input logic [$clog2(NUM_TAGS)-1:0] cq_free_tag,
    input logic cq_ctx_rd_valid,
    input logic [7:0] cq_ctx_rd_cqid,
    input logic [63:0] qctx_cq_base,
    input logic [15:0] qctx_cq_size,
    input logic [15:0] qctx_cq_head,
    input logic [15:0] qctx_cq_tail,
    input logic qctx_cq_phase,
    input logic regs_db_cq_wr,
    input logic [7:0] regs_db_wr_qid,
    input logic [15:0] regs_db_wr_value,
    input logic regs_qc_valid,
    input logic regs_qc_cq,
    input logic [7:0] regs_qc_qid,
    input logic [63:0] regs_qc_base,
    input logic [15:0] regs_qc_size,
    input logic ctl_qdis_valid,
    input logic ctl_qdis_cq,
    input logic [7:0] ctl_qdis_qid,
    input logic ctl_func_clear_valid,
    input logic [5:0] ctl_func_clear_func,
    input logic cq_awvalid,
    input logic cq_awready,
    input logic [63:0] cq_awaddr,
    input logic cq_wvalid,
    input logic cq_wready,
    input logic [255:0] cq_wdata,
    input logic [31:0] cq_wstrb,
    input logic cq_bvalid,
    input logic [NUM_VF:0] ctl_func_stop,
    input logic [6*(NUM_IOQ+1)-1:0] qctx_cq_owner_vec
);

  localparam int NUM_Q = NUM_IOQ + 1;

  // A CQ whose owner was stopped two cycles ago may free its records
  // without a CQE and leaves the progress bound.
  logic [NUM_Q-1:0] stop_cq;
  logic [NUM_Q-1:0] stop_cq_d1;
  logic [NUM_Q-1:0] stop_cq_d2;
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
    end else begin
      stop_cq_d1 <= stop_cq;
      stop_cq_d2 <= stop_cq_d1;
    end
  end

  typedef enum logic [1:0] {
    T_FREE,
    T_QUEUED,
    T_WRITTEN,
    T_ACKED
  } tag_state_t;

  typedef struct packed {
    logic [7:0]  sqid;
    logic [15:0] cid;
    logic [14:0] status;
    logic [31:0] dw0;
    logic [31:0] dw1;
  } record_t;

  typedef struct {
    int q;
    logic [15:0] slot;
    logic phase;
  } write_t;

  // ring knowledge from the creation, or else from the first context answer
  logic known[NUM_Q];
  logic [51:0] page[NUM_Q];
  logic [15:0] size[NUM_Q];
  logic [15:0] tail[NUM_Q];
  logic phase[NUM_Q];
  logic [15:0] head[NUM_Q];

  tag_state_t state[NUM_TAGS];
  record_t rec[NUM_TAGS];
  int rec_cq[NUM_TAGS];
  int arrival[NUM_Q][$];
  int acked[$];
  write_t aw_q[$];
  logic [127:0] w_q[$];
  logic rd_pend;
  logic [7:0] rd_cqid;
  int wait_post[NUM_Q];

  wire rec_fire = tags_rec_valid && tags_rec_ready;
  wire rpl_fire = cq_rpl_valid && cq_rpl_ready;
  wire aw_fire = cq_awvalid && cq_awready;
  wire w_fire = cq_wvalid && cq_wready;

  // which ring the AW falls in
  int aw_ring;
  logic [15:0] aw_slot;
  always_comb begin
    aw_ring = -1;
    aw_slot = '0;
    for (int q = 0; q < NUM_Q; q++) begin
      if (known[q] && cq_awaddr[63:12] - page[q] <= 52'(size[q] >> 8) &&
          cq_awaddr[3:0] == 4'd0) begin
        aw_slot = 16'((cq_awaddr - {page[q], 12'h000}) >> 4);
        if (aw_slot <= size[q]) aw_ring = q;
      end
    end
  end
  wire aw_checked = aw_fire && aw_ring >= 0;
  wire [15:0] aw_tail = aw_ring >= 0 ? tail[aw_ring] : '0;
  wire [15:0] aw_tail_next = aw_ring >= 0 && aw_tail == size[aw_ring] ? '0 : aw_tail + 1'b1;
  wire aw_room = aw_ring >= 0 && aw_tail_next != head[aw_ring];
  logic aw_any_known;
  always_comb begin
    aw_any_known = 1'b0;
    for (int q = 0; q < NUM_Q; q++) aw_any_known |= known[q];
  end

  // a CQE is complete once both its AW and its W are in
  wire pair_ready = aw_q.size() > 0 && w_q.size() > 0;
  write_t pair_aw;
  logic [127:0] pair_cqe;
  int pair_tag;
  logic pair_known;
  logic pair_match;
  logic pair_in_order;
  always_comb begin
    pair_aw = pair_ready ? aw_q[0] : '{-1, '0, 1'b0};
    pair_cqe = pair_ready ? w_q[0] : '0;
    pair_tag = -1;
    pair_known = 1'b0;
    pair_match = 1'b0;
    pair_in_order = 1'b0;
    if (pair_ready && pair_aw.q >= 0 && arrival[pair_aw.q].size() > 0) begin
      pair_tag = arrival[pair_aw.q][0];
      pair_known = 1'b1;
      pair_in_order = pair_cqe[111:96] == rec[pair_tag].cid && pair_cqe[87:80] == rec[pair_tag].sqid;
      pair_match = pair_cqe[31:0] == rec[pair_tag].dw0 && pair_cqe[63:32] == rec[pair_tag].dw1 &&
          pair_cqe[127:113] == rec[pair_tag].status;
    end
  end

  // A CQ with room by the host head and a record not yet written must see a
  // CQE write. Cycles with the AW offered and not taken are not counted.
  logic overdue;
  always_comb begin
    overdue = 1'b0;
    for (int q = 0; q < NUM_Q; q++) overdue |= wait_post[q] >= WAIT_MAX;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctl_clear) begin
      for (int q = 0; q < NUM_Q; q++) begin
        known[q] <= 1'b0;
        arrival[q].delete();
        wait_post[q] <= 0;
      end
      for (int t = 0; t < NUM_TAGS; t++) state[t] <= T_FREE;
      acked.delete();
      aw_q.delete();
      w_q.delete();
      rd_pend <= 1'b0;
    end else begin
      // The wait of each CQ is counted here, ahead of the queue changes
      // below, because the record queues change at once and must be seen as
      // they stood before this edge.
      for (int q = 0; q < NUM_Q; q++) begin
        if (ctl_discard || !known[q] || arrival[q].size() == 0 || (aw_checked && aw_ring == q) ||
            stop_cq[q] || (tail[q] == size[q] ? 16'd0 : tail[q] + 1'b1) == head[q])
          wait_post[q] <= 0;
        else if (!(cq_awvalid && !cq_awready)) wait_post[q] <= wait_post[q] + 1;
      end

      // context answers
      rd_pend <= cq_ctx_rd_valid;
      rd_cqid <= cq_ctx_rd_cqid;
      if (rd_pend && rd_cqid < NUM_Q && !known[rd_cqid]) begin
        known[rd_cqid] <= 1'b1;
        page[rd_cqid]  <= qctx_cq_base[63:12];
        size[rd_cqid]  <= qctx_cq_size;
        tail[rd_cqid]  <= qctx_cq_tail;
        phase[rd_cqid] <= qctx_cq_phase;
        head[rd_cqid]  <= qctx_cq_head;
      end
      if (regs_db_cq_wr && regs_db_wr_qid < NUM_Q) head[regs_db_wr_qid] <= regs_db_wr_value;

      // deletion and creation
      if (ctl_qdis_valid && ctl_qdis_cq && ctl_qdis_qid < NUM_Q) known[ctl_qdis_qid] <= 1'b0;
      if (ctl_func_clear_valid) begin
        for (int q = 1; q < NUM_Q; q++) begin
          if (qctx_cq_owner_vec[6*q+:6] == ctl_func_clear_func) begin
            known[q] <= 1'b0;
            arrival[q].delete();
          end
        end
      end
      if (regs_qc_valid && regs_qc_cq && regs_qc_qid < NUM_Q) begin
        known[regs_qc_qid] <= 1'b1;
        page[regs_qc_qid]  <= regs_qc_base[63:12];
        size[regs_qc_qid]  <= regs_qc_size;
        tail[regs_qc_qid]  <= '0;
        phase[regs_qc_qid] <= 1'b1;
        head[regs_qc_qid]  <= '0;
      end

      // records
      if (rec_fire && !tags_rec_replay) begin
        state[tags_rec_tag] <= T_QUEUED;
        rec[tags_rec_tag] <= '{
            tags_rec_local_sqid,
            tags_rec_cid,
            tags_rec_status,
            tags_rec_dw0,
            tags_rec_dw1
        };
        rec_cq[tags_rec_tag] <= int'(tags_rec_cqid);
        arrival[tags_rec_cqid].push_back(int'(tags_rec_tag));
      end

      // ring tail and CQE pairing
      if (aw_checked) begin
        aw_q.push_back('{aw_ring, aw_slot, phase[aw_ring]});
        tail[aw_ring] <= aw_tail_next;
        if (aw_tail_next == 16'd0) phase[aw_ring] <= !phase[aw_ring];
      end else if (aw_fire) begin
        aw_q.push_back('{-1, '0, 1'b0});
      end
      if (w_fire) w_q.push_back(cq_wstrb[16] ? cq_wdata[255:128] : cq_wdata[127:0]);
      if (pair_ready) begin
        void'(aw_q.pop_front());
        void'(w_q.pop_front());
        if (pair_known) begin
          void'(arrival[pair_aw.q].pop_front());
          state[pair_tag] <= T_WRITTEN;
          acked.push_back(pair_tag);
        end
      end
      if (cq_bvalid && acked.size() > 0) begin
        int acked_tag;
        acked_tag = acked.pop_front();
        state[acked_tag] <= T_ACKED;
      end

      // frees, and discarded records leave their queue
      if (cq_free_valid) begin
        state[cq_free_tag] <= T_FREE;
        if (state[cq_free_tag] == T_QUEUED) begin
          for (int i = 0; i < arrival[rec_cq[cq_free_tag]].size(); i++) begin
            if (arrival[rec_cq[cq_free_tag]][i] == int'(cq_free_tag)) begin
              arrival[rec_cq[cq_free_tag]].delete(i);
              break;
            end
          end
        end
      end
    end
  end

  // AW and W pair in order, and the strobes pick the CQE half of the beat.
  cqe_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear)
      aw_fire && aw_any_known |-> aw_ring >= 0)
  else $error("%m: CQE write to %h falls in no CQ", cq_awaddr);

  cqe_at_tail :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear)
      aw_checked |-> aw_slot == aw_tail)
  else $error("%m: CQE to CQ %0d slot %0d, tail is %0d", aw_ring, aw_slot, aw_tail);

  cqe_not_over_unreleased :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear) aw_checked |-> aw_room)
  else $error("%m: CQE to CQ %0d slot %0d with head %0d", aw_ring, aw_slot, head[aw_ring]);

  cqe_phase :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear)
      pair_ready && pair_aw.q >= 0 |-> pair_cqe[112] == pair_aw.phase)
  else $error("%m: CQE in CQ %0d slot %0d has phase %0b", pair_aw.q, pair_aw.slot, pair_cqe[112]);

  cqe_of_queued_record :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear || ctl_discard)
      pair_ready && pair_aw.q >= 0 |-> pair_known)
  else $error("%m: CQE in CQ %0d with no record waiting", pair_aw.q);

  cqe_in_arrival_order :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear || ctl_discard)
      pair_ready && pair_known |-> pair_in_order)
  else
    $error(
        "%m: CQE in CQ %0d carries CID %h, oldest record is tag %0d",
        pair_aw.q,
        pair_cqe[111:96],
        pair_tag
    );

  cqe_fields :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear || ctl_discard)
      pair_ready && pair_known && pair_in_order |-> pair_match)
  else $error("%m: CQE of tag %0d differs from its record", pair_tag);

  free_after_response :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear)
      cq_free_valid && !ctl_discard && !$past(
      ctl_discard
  ) && !(state[cq_free_tag] == T_QUEUED && stop_cq_d2[rec_cq[cq_free_tag]]) |->
      state[cq_free_tag] == T_ACKED)
  else $error("%m: tag %0d freed before its CQE response", cq_free_tag);

  replay_of_parked :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear)
      rpl_fire |-> state[cq_rpl_tag] == T_QUEUED)
  else $error("%m: replay of tag %0d, which is not parked", cq_rpl_tag);

  // WAIT_MAX of 0 leaves the bound out
  if (WAIT_MAX > 0) begin : g_posted
    posted_within_bound :
    assert property (@(posedge clk) disable iff (!rst_n || ctl_clear || ctl_discard) !overdue)
    else $error("%m: a CQ with room holds records unwritten for %0d cycles", WAIT_MAX);
  end

endmodule

// Completion join, on the ports of nd_tags
module nd_fv_tags_chk #(
    parameter int NUM_IOQ  = 128,
    parameter int NUM_TAGS = 1024,
    parameter int NUM_VF   = 32
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_clear,
    input logic sqfetch_sqe_valid,
    input logic sqfetch_sqe_ready,
    input logic [7:0] sqfetch_sqe_qid,
    input logic [511:0] sqfetch_sqe_data,
    input logic [1:0] sqfetch_sqe_cls,
    input logic [5:0] sqfetch_sqe_func,
    input logic [31:0] regs_ns_active,
    input logic [32*(NUM_VF+1)-1:0] regs_func_ns_attach,
    input logic be_cmd_valid,
    input logic be_cmd_ready,
    input logic [9:0] be_cmd_tag,
    input logic be_cmd_read,
    input logic be_cmd_write,
    input logic be_cmd_flush,
    input logic be_done_valid,
    input logic be_done_ready,
    input logic [9:0] be_done_tag,
    input logic tags_pwl_valid,
    input logic tags_pwl_ready,
    input logic [$clog2(NUM_TAGS)-1:0] tags_pwl_tag,
    input logic tags_pwl_hold,
    input logic ptrwalk_first_valid,
    input logic [$clog2(NUM_TAGS)-1:0] ptrwalk_first_tag,
    input logic tags_rjob_valid,
    input logic tags_rjob_ready,
    input logic [$clog2(NUM_TAGS)-1:0] tags_rjob_tag,
    input logic tags_mb_valid,
    input logic tags_mb_ready,
    input logic [$clog2(NUM_TAGS)-1:0] tags_mb_tag,
    input logic [7:0] tags_mb_sqid,
    input logic [511:0] tags_mb_sqe,
    input logic regs_post_valid,
    input logic regs_post_ready,
    input logic [$clog2(NUM_TAGS)-1:0] regs_post_tag,
    input logic regs_xfer_start_valid,
    input logic [$clog2(NUM_TAGS)-1:0] regs_xfer_start_tag,
    input logic rdma_fin_valid,
    input logic [$clog2(NUM_TAGS)-1:0] rdma_fin_tag,
    input logic rdma_fin_fw,
    input logic wdma_fin_valid,
    input logic [$clog2(NUM_TAGS)-1:0] wdma_fin_tag,
    input logic wdma_fin_fw,
    input logic tags_rec_valid,
    input logic tags_rec_ready,
    input logic tags_rec_replay,
    input logic [$clog2(NUM_TAGS)-1:0] tags_rec_tag,
    input logic [7:0] tags_rec_sqid,
    input logic [15:0] tags_rec_cid,
    input logic cq_rpl_valid,
    input logic cq_rpl_ready,
    input logic [$clog2(NUM_TAGS)-1:0] cq_rpl_tag,
    input logic cq_free_valid,
    input logic [$clog2(NUM_TAGS)-1:0] cq_free_tag
);

  typedef enum logic [2:0] {
    K_NONE,
    K_FLUSH,
    K_READ,
    K_WRITE,
    K_FIRMWARE
  } kind_t;

  kind_t kind[NUM_TAGS];
  logic got_be[NUM_TAGS];
  logic got_rdma[NUM_TAGS];
  logic got_wdma[NUM_TAGS];
  logic got_post[NUM_TAGS];
  int fw_xfer[NUM_TAGS];
  logic recorded[NUM_TAGS];
  logic loaded[NUM_TAGS];
  logic held[NUM_TAGS];
  logic reported[NUM_TAGS];
  int open[logic [23:0]];
  logic [7:0] opcode[logic [23:0]];
  int taken;
  int dispatched;
  int rpl_wait[$];

  wire sqe_fire = sqfetch_sqe_valid && sqfetch_sqe_ready;
  wire be_fire = be_cmd_valid && be_cmd_ready;
  wire pwl_fire = tags_pwl_valid && tags_pwl_ready;
  wire mb_fire = tags_mb_valid && tags_mb_ready;
  wire post_fire = regs_post_valid && regs_post_ready;
  wire be_done_fire = be_done_valid && be_done_ready;
  wire rec_fire = tags_rec_valid && tags_rec_ready;
  wire rpl_fire = cq_rpl_valid && cq_rpl_ready;
  wire fresh = tags_rec_valid && !tags_rec_replay;
  wire [23:0] rec_key = {tags_rec_sqid, tags_rec_cid};
  wire [23:0] mb_key = {tags_mb_sqid, tags_mb_sqe[31:16]};

  // Read, Write and Flush that the hardware runs itself: I/O SQ, not fused,
  // PSDT not 11b, an active and attached namespace (or all for a Flush of
  // the PF) and at most MDTS. Decode sees the attached set of the cycle
  // before it takes the SQE.
  logic [32*(NUM_VF+1)-1:0] attach_q;
  always @(posedge clk) attach_q <= regs_func_ns_attach;

  function automatic logic hw_command(input logic admin, input logic [5:0] func,
                                      input logic [511:0] sqe);
    logic [31:0] nsid = sqe[63:32];
    logic [31:0] attached = (func <= NUM_VF) ? attach_q[32*func+:32] : 32'd0;
    logic ns_ok = nsid != 0 && nsid <= 32 && regs_ns_active[nsid[4:0]-5'd1] &&
        attached[nsid[4:0]-5'd1];
    logic common = !admin && sqe[9:8] == 2'b00 && sqe[15:14] != 2'b11;
    case (sqe[7:0])
      8'h01, 8'h02: return common && ns_ok && sqe[399:393] == 7'd0;
      8'h00: return common && (ns_ok || (nsid == 32'hffff_ffff && func == 6'd0));
      default: return 1'b0;
    endcase
  endfunction
  logic hw_at_take[logic [23:0]];
  wire mb_open = open.exists(mb_key);
  logic mb_hw_command;
  always_comb mb_hw_command = hw_at_take.exists(mb_key) ? hw_at_take[mb_key] : 1'b0;

  // the opcode behind each back end route
  logic rec_route_ok;
  always_comb begin
    case (kind[tags_rec_tag])
      K_READ:  rec_route_ok = opcode.exists(rec_key) && opcode[rec_key] == 8'h02;
      K_WRITE: rec_route_ok = opcode.exists(rec_key) && opcode[rec_key] == 8'h01;
      K_FLUSH: rec_route_ok = opcode.exists(rec_key) && opcode[rec_key] == 8'h00;
      default: rec_route_ok = 1'b1;
    endcase
  end

  logic rec_complete;
  always_comb begin
    case (kind[tags_rec_tag])
      K_FLUSH: rec_complete = got_be[tags_rec_tag];
      K_READ: rec_complete = got_be[tags_rec_tag] && got_wdma[tags_rec_tag];
      K_WRITE: rec_complete = got_be[tags_rec_tag] && got_rdma[tags_rec_tag];
      K_FIRMWARE: rec_complete = got_post[tags_rec_tag];
      default: rec_complete = 1'b0;
    endcase
    rec_complete = rec_complete && fw_xfer[tags_rec_tag] == 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctl_clear) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        kind[t] <= K_NONE;
        got_be[t] <= 1'b0;
        got_rdma[t] <= 1'b0;
        got_wdma[t] <= 1'b0;
        got_post[t] <= 1'b0;
        fw_xfer[t] <= 0;
        recorded[t] <= 1'b0;
        loaded[t] <= 1'b0;
        held[t] <= 1'b0;
        reported[t] <= 1'b0;
      end
      open.delete();
      opcode.delete();
      hw_at_take.delete();
      rpl_wait.delete();
      taken <= 0;
      dispatched <= 0;
    end else begin
      if (sqe_fire) begin
        open[{sqfetch_sqe_qid, sqfetch_sqe_data[31:16]}]++;
        opcode[{sqfetch_sqe_qid, sqfetch_sqe_data[31:16]}] = sqfetch_sqe_data[7:0];
        hw_at_take[{sqfetch_sqe_qid, sqfetch_sqe_data[31:16]}] =
            hw_command(sqfetch_sqe_cls == 2'd0, sqfetch_sqe_func, sqfetch_sqe_data);
      end
      taken <= taken + int'(sqe_fire);
      dispatched <= dispatched + int'(be_fire) + int'(mb_fire);

      // route of each tag, and the events it waits for
      if (be_fire) begin
        kind[be_cmd_tag] <= be_cmd_read ? K_READ : be_cmd_write ? K_WRITE : K_FLUSH;
      end
      if (mb_fire) kind[tags_mb_tag] <= K_FIRMWARE;

      // pointer loads and the walker's first-line reports that follow them
      if (pwl_fire) begin
        loaded[tags_pwl_tag] <= 1'b1;
        held[tags_pwl_tag]   <= tags_pwl_hold;
      end
      if (ptrwalk_first_valid && (loaded[ptrwalk_first_tag] ||
          (pwl_fire && tags_pwl_tag == ptrwalk_first_tag)))
        reported[ptrwalk_first_tag] <= 1'b1;
      if (be_done_fire) got_be[be_done_tag] <= 1'b1;
      if (rdma_fin_valid && !rdma_fin_fw) got_rdma[rdma_fin_tag] <= 1'b1;
      if (wdma_fin_valid && !wdma_fin_fw) got_wdma[wdma_fin_tag] <= 1'b1;
      if (post_fire) got_post[regs_post_tag] <= 1'b1;
      // Two finishes of one tag can meet in a cycle, so the count adds them up.
      for (int t = 0; t < NUM_TAGS; t++) begin
        fw_xfer[t] <= fw_xfer[t] + int'(regs_xfer_start_valid && regs_xfer_start_tag == t) -
            int'(rdma_fin_valid && rdma_fin_fw && rdma_fin_tag == t) -
            int'(wdma_fin_valid && wdma_fin_fw && wdma_fin_tag == t);
      end

      // records, replays and frees
      if (rec_fire && !tags_rec_replay) begin
        recorded[tags_rec_tag] <= 1'b1;
        if (open.exists(rec_key)) begin
          open[rec_key]--;
          if (open[rec_key] == 0) begin
            open.delete(rec_key);
            opcode.delete(rec_key);
          end
        end
      end
      if (rpl_fire) rpl_wait.push_back(int'(cq_rpl_tag));
      if (rec_fire && tags_rec_replay && rpl_wait.size() > 0) void'(rpl_wait.pop_front());
      if (cq_free_valid) begin
        kind[cq_free_tag] <= K_NONE;
        got_be[cq_free_tag] <= 1'b0;
        got_rdma[cq_free_tag] <= 1'b0;
        got_wdma[cq_free_tag] <= 1'b0;
        got_post[cq_free_tag] <= 1'b0;
        fw_xfer[cq_free_tag] <= 0;
        recorded[cq_free_tag] <= 1'b0;
        loaded[cq_free_tag] <= 1'b0;
        held[cq_free_tag] <= 1'b0;
        reported[cq_free_tag] <= 1'b0;
      end
    end
  end

  record_after_events :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear) fresh |-> rec_complete)
  else $error("%m: record of tag %0d before its awaited events", tags_rec_tag);

  record_once :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear)
      rec_fire && !tags_rec_replay |-> !recorded[tags_rec_tag])
  else $error("%m: tag %0d recorded twice in one allocation", tags_rec_tag);

  record_of_open_sqe :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear)
      rec_fire && !tags_rec_replay |-> open.exists(
      rec_key
  ))
  else
    $error(
        "%m: record for SQ %0d CID %h, which no fetched SQE left open", tags_rec_sqid, tags_rec_cid
    );

  dispatch_of_open_sqe :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear)
      be_fire |-> kind[be_cmd_tag] == K_NONE && dispatched < taken)
  else $error("%m: back end command on tag %0d with no SQE left to dispatch", be_cmd_tag);

  dispatch_after_report :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear)
      be_fire && held[be_cmd_tag] |-> reported[be_cmd_tag])
  else $error("%m: held Read on tag %0d reached the back end before its report", be_cmd_tag);

  dispatch_route :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear) fresh |-> rec_route_ok)
  else $error("%m: tag %0d went to the back end on a route its opcode does not take", tags_rec_tag);

  mailbox_of_open_sqe :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear)
      mb_fire |-> kind[tags_mb_tag] == K_NONE && mb_open && dispatched < taken && !mb_hw_command)
  else
    $error(
        "%m: mailbox entry on tag %0d that the hardware runs or that no SQE left open", tags_mb_tag
    );

  replay_answers_request :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear)
      tags_rec_valid && tags_rec_replay |-> rpl_wait.size() > 0 &&
      rpl_wait[0] == int'(tags_rec_tag))
  else $error("%m: replay record of tag %0d without its request", tags_rec_tag);

endmodule

// Segment bounds, on the ports of nd_ptrwalk
module nd_fv_ptrwalk_chk (
    input logic clk,
    input logic rst_n,
    input logic ctl_clear,
    input logic rdma_seg_req_valid,
    input logic rdma_seg_req_ready,
    input logic [12:0] rdma_seg_req_max,
    input logic rdma_seg_rsp_valid,
    input logic rdma_seg_rsp_ready,
    input logic [63:0] rdma_seg_rsp_addr,
    input logic [12:0] rdma_seg_rsp_len,
    input logic rdma_seg_rsp_bucket,
    input logic rdma_seg_rsp_err,
    input logic wdma_seg_req_valid,
    input logic wdma_seg_req_ready,
    input logic [12:0] wdma_seg_req_max,
    input logic wdma_seg_rsp_valid,
    input logic wdma_seg_rsp_ready,
    input logic [63:0] wdma_seg_rsp_addr,
    input logic [12:0] wdma_seg_rsp_len,
    input logic wdma_seg_rsp_bucket,
    input logic wdma_seg_rsp_err
);

  // req_max of the requests in flight, per mover (0 = rdma, 1 = wdma)
  int max_q[2][$];

  wire [1:0] req_fire = {
    wdma_seg_req_valid && wdma_seg_req_ready, rdma_seg_req_valid && rdma_seg_req_ready
  };
  wire [1:0] rsp_fire = {
    wdma_seg_rsp_valid && wdma_seg_rsp_ready, rdma_seg_rsp_valid && rdma_seg_rsp_ready
  };
  wire [1:0][12:0] req_max = {wdma_seg_req_max, rdma_seg_req_max};
  wire [1:0][12:0] rsp_len = {wdma_seg_rsp_len, rdma_seg_rsp_len};
  wire [1:0][11:0] rsp_offset = {wdma_seg_rsp_addr[11:0], rdma_seg_rsp_addr[11:0]};
  wire [1:0] rsp_host = {
    !wdma_seg_rsp_bucket && !wdma_seg_rsp_err, !rdma_seg_rsp_bucket && !rdma_seg_rsp_err
  };

  logic [1:0] within_max;
  always_comb begin
    for (int m = 0; m < 2; m++) begin
      within_max[m] = max_q[m].size() > 0 && int'(rsp_len[m]) <= max_q[m][0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctl_clear) begin
      for (int m = 0; m < 2; m++) max_q[m].delete();
    end else begin
      for (int m = 0; m < 2; m++) begin
        if (rsp_fire[m] && max_q[m].size() > 0) void'(max_q[m].pop_front());
        if (req_fire[m]) max_q[m].push_back(int'(req_max[m]));
      end
    end
  end

  for (genvar m = 0; m < 2; m++) begin : g_mover
    segment_within_req_max :
    assert property (@(posedge clk) disable iff (!rst_n || ctl_clear) rsp_fire[m] |-> within_max[m])
    else $error("%m: segment of %0d bytes over its request's req_max", rsp_len[m]);

    segment_within_page :
    assert property (@(posedge clk) disable iff (!rst_n || ctl_clear)
        rsp_fire[m] && rsp_host[m] |-> 13'(rsp_offset[m]) + rsp_len[m] <= 13'd4096)
    else $error("%m: segment at offset %h of %0d bytes crosses a page", rsp_offset[m], rsp_len[m]);
  end

endmodule

// Data before finish, on the ports of nd_wdma. Each write address is matched
// to the open segment that holds it, so we know its tag without looking
// inside the mover. Firmware may run several transfers on one tag, so each
// tag counts its ended walks and every finish takes one.
module nd_fv_wdma_chk #(
    parameter int NUM_TAGS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_clear,
    input logic [NUM_TAGS-1:0] tags_abort_vec,
    input logic wdma_seg_req_valid,
    input logic wdma_seg_req_ready,
    input logic [$clog2(NUM_TAGS)-1:0] wdma_seg_req_tag,
    input logic wdma_seg_rsp_valid,
    input logic wdma_seg_rsp_ready,
    input logic [63:0] wdma_seg_rsp_addr,
    input logic [12:0] wdma_seg_rsp_len,
    input logic wdma_seg_rsp_last,
    input logic wdma_seg_rsp_bucket,
    input logic wdma_seg_rsp_err,
    input logic wdma_awvalid,
    input logic wdma_awready,
    input logic [63:0] wdma_awaddr,
    input logic wdma_bvalid,
    input logic wdma_fin_valid,
    input logic [$clog2(NUM_TAGS)-1:0] wdma_fin_tag
);

  typedef struct {
    int tag;
    longint first;
    longint last;
  } span_t;

  int req_q[$];
  span_t spans[$];
  int b_q[$];
  int outstanding[NUM_TAGS];
  int ended[NUM_TAGS];
  logic aborted[NUM_TAGS];

  wire req_fire = wdma_seg_req_valid && wdma_seg_req_ready;
  wire rsp_fire = wdma_seg_rsp_valid && wdma_seg_rsp_ready;
  wire aw_fire = wdma_awvalid && wdma_awready;

  // tag of the write address, -1 when no open segment holds it
  int aw_tag;
  always_comb begin
    aw_tag = -1;
    for (int i = spans.size() - 1; i >= 0; i--) begin
      if (longint'(wdma_awaddr) >= spans[i].first && longint'(wdma_awaddr) <= spans[i].last)
        aw_tag = spans[i].tag;
    end
  end

  // The finish can come in the cycle of its last B response.
  logic fin_b_now;
  always_comb fin_b_now = wdma_bvalid && b_q.size() > 0 && b_q[0] == int'(wdma_fin_tag);

  wire fin_checked = wdma_fin_valid && !aborted[wdma_fin_tag];
  wire fin_ok = ended[wdma_fin_tag] > 0 && outstanding[wdma_fin_tag] == int'(fin_b_now);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || ctl_clear) begin
      req_q.delete();
      spans.delete();
      b_q.delete();
      for (int t = 0; t < NUM_TAGS; t++) begin
        outstanding[t] = 0;
        ended[t] = 0;
        aborted[t] = 1'b0;
      end
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) if (tags_abort_vec[t]) aborted[t] = 1'b1;
      if (wdma_bvalid && b_q.size() > 0) begin
        if (b_q[0] >= 0) outstanding[b_q[0]]--;
        void'(b_q.pop_front());
      end
      if (aw_fire) begin
        b_q.push_back(aw_tag);
        if (aw_tag >= 0) outstanding[aw_tag]++;
      end
      if (rsp_fire && req_q.size() > 0) begin
        if (!wdma_seg_rsp_bucket && !wdma_seg_rsp_err && wdma_seg_rsp_len != 0)
          spans.push_back('{tag: req_q[0], first: longint'(wdma_seg_rsp_addr) & ~longint'(31),
                          last: longint'(wdma_seg_rsp_addr) + longint'(wdma_seg_rsp_len) - 1});
        if (wdma_seg_rsp_last || wdma_seg_rsp_err) ended[req_q[0]]++;
        void'(req_q.pop_front());
      end
      if (req_fire) req_q.push_back(int'(wdma_seg_req_tag));
      if (wdma_fin_valid) begin
        if (ended[wdma_fin_tag] > 0) ended[wdma_fin_tag]--;
        aborted[wdma_fin_tag] = 1'b0;
        if (ended[wdma_fin_tag] == 0)
          for (int i = spans.size() - 1; i >= 0; i--)
          if (spans[i].tag == int'(wdma_fin_tag)) spans.delete(i);
      end
    end
  end

  finish_after_data :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear) fin_checked |-> fin_ok)
  else
    $error(
        "%m: finish of tag %0d with %0d writes unanswered, %0d walks ended",
        wdma_fin_tag,
        outstanding[wdma_fin_tag],
        ended[wdma_fin_tag]
    );

  write_of_open_command :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear) aw_fire |-> aw_tag >= 0)
  else $error("%m: write at %h outside every open segment", wdma_awaddr);

endmodule

`ifndef ND_FV_CQ_WAIT_MAX
`define ND_FV_CQ_WAIT_MAX 256
`endif

// queue creation and deletion as in nd_cq_chk.sv
`ifdef ND_CHK_QUEUE_EVENTS
bind nd_cq nd_fv_cq_chk #(
    .NUM_IOQ (NUM_IOQ),
    .NUM_TAGS(NUM_TAGS),
    .NUM_VF  (NUM_VF),
    .WAIT_MAX(`ND_FV_CQ_WAIT_MAX)
) u_nd_fv_cq_chk (
    .*,
    .regs_qc_valid       (nd_top.regs_qc_valid),
    .regs_qc_cq          (nd_top.regs_qc_cq),
    .regs_qc_qid         (nd_top.regs_qc_qid),
    .regs_qc_base        (nd_top.regs_qc_base),
    .regs_qc_size        (nd_top.regs_qc_size),
    .ctl_qdis_valid      (nd_top.ctl_qdis_valid),
    .ctl_qdis_cq         (nd_top.ctl_qdis_cq),
    .ctl_qdis_qid        (nd_top.ctl_qdis_qid),
    .ctl_func_clear_valid(nd_top.ctl_func_clear_valid),
    .ctl_func_clear_func (nd_top.ctl_func_clear_func)
);
`else
bind nd_cq nd_fv_cq_chk #(
    .NUM_IOQ (NUM_IOQ),
    .NUM_TAGS(NUM_TAGS),
    .NUM_VF  (NUM_VF),
    .WAIT_MAX(`ND_FV_CQ_WAIT_MAX)
) u_nd_fv_cq_chk (
    .*,
    .regs_qc_valid       (1'b0),
    .regs_qc_cq          (1'b0),
    .regs_qc_qid         (8'd0),
    .regs_qc_base        (64'd0),
    .regs_qc_size        (16'd0),
    .ctl_qdis_valid      (1'b0),
    .ctl_qdis_cq         (1'b0),
    .ctl_qdis_qid        (8'd0),
    .ctl_func_clear_valid(1'b0),
    .ctl_func_clear_func (6'd0)
);
`endif

bind nd_tags nd_fv_tags_chk #(
    .NUM_IOQ (NUM_IOQ),
    .NUM_TAGS(NUM_TAGS),
    .NUM_VF  (NUM_VF)
) u_nd_fv_tags_chk (.*);

bind nd_ptrwalk nd_fv_ptrwalk_chk u_nd_fv_ptrwalk_chk (.*);

bind nd_wdma nd_fv_wdma_chk #(.NUM_TAGS(NUM_TAGS)) u_nd_fv_wdma_chk (.*);
