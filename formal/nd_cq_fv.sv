// Completion ring proof: nd_cq with nd_qctx, two queues of four entries and
// eight tags, between free models of nd_tags, the host and its memory

module nd_cq_fv #(
    parameter int FAIR = 0,
    parameter int WAIT_MAX = 0,
    parameter int HOST_WAIT = 4,
    parameter int BOUND = 20
) (
    input logic clk,
    input logic any_alloc,
    input logic [2:0] any_tag,
    input logic any_sqid,
    input logic any_cqid,
    input logic any_rpl_ready,
    input logic any_rpl_go,
    input logic any_db,
    input logic any_db_qid,
    input logic [1:0] any_db_step,
    input logic any_awready,
    input logic any_wready,
    input logic any_bvalid,
    input logic [50:0] any_page0,
    input logic [50:0] any_page1
);

  localparam int NUM_IOQ = 1;
  localparam int NUM_TAGS = 8;
  localparam int NUM_RD = 4;
  localparam int TAG_W = 3;
  localparam int AGE_W = $clog2(BOUND + 1);

  // tag states of the nd_tags model
  localparam logic [1:0] T_FREE = 2'd0;
  localparam logic [1:0] T_QUEUED = 2'd1;
  localparam logic [1:0] T_WRITTEN = 2'd2;
  localparam logic [1:0] T_ACKED = 2'd3;

  // reset, then one cycle of queue setup
  logic [1:0] boot = 2'd0;
  always_ff @(posedge clk) if (boot != 2'd2) boot <= boot + 2'd1;
  wire rst_n = boot != 2'd0;
  wire setup = boot == 2'd1;
  wire running = boot == 2'd2;

  // Both CQ bases are fixed at reset, with bit 12 telling them apart.
  logic [51:0] page[2];
  always_ff @(posedge clk) begin
    if (boot == 2'd0) begin
      page[0] <= {any_page0, 1'b0};
      page[1] <= {any_page1, 1'b1};
    end
  end

  // record payload, derived from the tag so that a mixed-up field shows
  function automatic logic [31:0] rec_dw0(input logic [TAG_W-1:0] tag);
    return {16'hc3a5, 13'd0, tag};
  endfunction
  function automatic logic [14:0] rec_status(input logic [TAG_W-1:0] tag);
    return {tag, 12'h6b1};
  endfunction

  // DUT wiring
  logic tags_rec_valid;
  logic tags_rec_ready;
  logic tags_rec_replay;
  logic [TAG_W-1:0] tags_rec_tag;
  logic cq_rpl_valid;
  logic cq_rpl_ready;
  logic [TAG_W-1:0] cq_rpl_tag;
  logic cq_free_valid;
  logic [TAG_W-1:0] cq_free_tag;
  logic cq_ctx_rd_valid;
  logic [7:0] cq_ctx_rd_cqid;
  logic [7:0] cq_ctx_rd_sqid;
  logic [63:0] qctx_cq_base;
  logic [15:0] qctx_cq_size;
  logic [15:0] qctx_cq_head;
  logic [15:0] qctx_cq_tail;
  logic qctx_cq_phase;
  logic [7:0] qctx_cq_vec;
  logic qctx_cq_ien;
  logic [15:0] qctx_cq_sq_chead;
  logic cq_tail_wr_valid;
  logic [7:0] cq_tail_wr_cqid;
  logic [15:0] cq_tail_wr_tail;
  logic cq_tail_wr_phase;
  logic regs_db_cq_wr;
  logic [7:0] regs_db_wr_qid;
  logic [15:0] regs_db_wr_value;
  logic cq_awvalid;
  logic cq_awready;
  logic [63:0] cq_awaddr;
  logic [7:0] cq_awlen;
  logic cq_wvalid;
  logic cq_wready;
  logic [255:0] cq_wdata;
  logic [31:0] cq_wstrb;
  logic cq_wlast;
  logic cq_bvalid;

  logic rec_sqid[NUM_TAGS];
  logic rec_cqid[NUM_TAGS];

  nd_cq #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD)
  ) u_cq (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_clear       (1'b0),
      .ctl_discard     (1'b0),
      .tags_rec_valid  (tags_rec_valid),
      .tags_rec_ready  (tags_rec_ready),
      .tags_rec_replay (tags_rec_replay),
      .tags_rec_tag    (tags_rec_tag),
      .tags_rec_sqid   ({7'd0, rec_sqid[tags_rec_tag]}),
      .tags_rec_cqid   ({7'd0, rec_cqid[tags_rec_tag]}),
      .tags_rec_cid    ({13'd0, tags_rec_tag}),
      .tags_rec_status (rec_status(tags_rec_tag)),
      .tags_rec_dw0    (rec_dw0(tags_rec_tag)),
      .tags_rec_dw1    (~rec_dw0(tags_rec_tag)),
      .cq_rpl_valid    (cq_rpl_valid),
      .cq_rpl_ready    (cq_rpl_ready),
      .cq_rpl_tag      (cq_rpl_tag),
      .cq_free_valid   (cq_free_valid),
      .cq_free_tag     (cq_free_tag),
      .cq_ctx_rd_valid (cq_ctx_rd_valid),
      .cq_ctx_rd_cqid  (cq_ctx_rd_cqid),
      .cq_ctx_rd_sqid  (cq_ctx_rd_sqid),
      .qctx_cq_base    (qctx_cq_base),
      .qctx_cq_size    (qctx_cq_size),
      .qctx_cq_head    (qctx_cq_head),
      .qctx_cq_tail    (qctx_cq_tail),
      .qctx_cq_phase   (qctx_cq_phase),
      .qctx_cq_vec     (qctx_cq_vec),
      .qctx_cq_ien     (qctx_cq_ien),
      .qctx_cq_sq_chead(qctx_cq_sq_chead),
      .cq_tail_wr_valid(cq_tail_wr_valid),
      .cq_tail_wr_cqid (cq_tail_wr_cqid),
      .cq_tail_wr_tail (cq_tail_wr_tail),
      .cq_tail_wr_phase(cq_tail_wr_phase),
      .regs_db_cq_wr   (regs_db_cq_wr),
      .regs_db_wr_qid  (regs_db_wr_qid),
      .regs_db_wr_value(regs_db_wr_value),
      .cq_awvalid      (cq_awvalid),
      .cq_awready      (cq_awready),
      .cq_awaddr       (cq_awaddr),
      .cq_awlen        (cq_awlen),
      .cq_wvalid       (cq_wvalid),
      .cq_wready       (cq_wready),
      .cq_wdata        (cq_wdata),
      .cq_wstrb        (cq_wstrb),
      .cq_wlast        (cq_wlast),
      .cq_bvalid       (cq_bvalid),
      .cq_bresp        (2'b00),
      .cq_irq_valid    (),
      .cq_irq_vec      (),
      .cq_cfs_set      (),
      .cq_ev_valid     (),
      .cq_ev_data      (),
      .cq_busy         (),
      .cq_idle         ()
  );

  // Both CQs get four entries (size 3). The admin pair loads from AQA and ACQ
  // in the same cycle that CQ 1 is created.
  nd_qctx #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD)
  ) u_qctx (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_clear             (1'b0),
      .ctl_load_admin        (setup),
      .regs_aqa              (32'h0003_0003),
      .regs_asq              (64'h0),
      .regs_acq              ({page[0], 12'h000}),
      .ctl_qdis_valid        (1'b0),
      .ctl_qdis_cq           (1'b0),
      .ctl_qdis_qid          (8'd0),
      .regs_qc_valid         (setup),
      .regs_qc_cq            (1'b1),
      .regs_qc_qid           (8'd1),
      .regs_qc_base          ({page[1], 12'h000}),
      .regs_qc_size          (16'd3),
      .regs_qc_cqid          (8'd0),
      .regs_qc_class         (2'd0),
      .regs_qc_vec           (8'd1),
      .regs_qc_ien           (1'b1),
      .regs_db_lk_valid      (1'b0),
      .regs_db_lk_cq         (1'b0),
      .regs_db_lk_qid        (8'd0),
      .qctx_db_exists        (),
      .qctx_db_size          (),
      .qctx_db_cq_head       (),
      .qctx_db_cq_tail       (),
      .regs_db_sq_wr         (1'b0),
      .regs_db_cq_wr         (regs_db_cq_wr),
      .regs_db_wr_qid        (regs_db_wr_qid),
      .regs_db_wr_value      (regs_db_wr_value),
      .sqfetch_ctx_rd_valid  (1'b0),
      .sqfetch_ctx_rd_qid    (8'd0),
      .qctx_sf_base          (),
      .qctx_sf_size          (),
      .qctx_sf_tail          (),
      .qctx_sf_fhead         (),
      .qctx_sf_cqid          (),
      .qctx_sf_valid         (),
      .sqfetch_fhead_wr_valid(1'b0),
      .sqfetch_fhead_wr_qid  (8'd0),
      .sqfetch_fhead_wr_value(16'd0),
      .sqfetch_chead_wr_valid(1'b0),
      .sqfetch_chead_wr_qid  (8'd0),
      .sqfetch_chead_wr_value(16'd0),
      .cq_ctx_rd_valid       (cq_ctx_rd_valid),
      .cq_ctx_rd_cqid        (cq_ctx_rd_cqid),
      .cq_ctx_rd_sqid        (cq_ctx_rd_sqid),
      .qctx_cq_base          (qctx_cq_base),
      .qctx_cq_size          (qctx_cq_size),
      .qctx_cq_head          (qctx_cq_head),
      .qctx_cq_tail          (qctx_cq_tail),
      .qctx_cq_phase         (qctx_cq_phase),
      .qctx_cq_vec           (qctx_cq_vec),
      .qctx_cq_ien           (qctx_cq_ien),
      .qctx_cq_sq_chead      (qctx_cq_sq_chead),
      .cq_tail_wr_valid      (cq_tail_wr_valid),
      .cq_tail_wr_cqid       (cq_tail_wr_cqid),
      .cq_tail_wr_tail       (cq_tail_wr_tail),
      .cq_tail_wr_phase      (cq_tail_wr_phase),
      .qctx_sq_work          (),
      .qctx_sq_class         ()
  );

  // reference state of tags, rings and the write port
  logic [NUM_TAGS-1:0][1:0] state;
  logic [3:0] order[NUM_TAGS];
  logic [NUM_TAGS-1:0][AGE_W-1:0] age;
  logic [3:0] arrived[2];
  logic [3:0] posted[2];
  logic [1:0] tail[2];
  logic phase[2];
  logic [1:0] written[2];
  logic [1:0] head[2];

  logic rec_valid;
  logic rec_replay;
  logic [TAG_W-1:0] rec_tag;
  logic [1:0] rpl_count;
  logic [TAG_W-1:0] rpl_fifo[2];

  // AWs still waiting for their W beat, oldest first
  logic [2:0] aw_count;
  logic [3:0] aw_pend_q;
  logic [3:0][1:0] aw_pend_slot;
  logic [3:0] aw_pend_phase;
  logic [3:0] b_count;
  logic [TAG_W-1:0] b_fifo[8];

  // With FAIR set, a choice that has stalled for WAIT_MAX cycles (HOST_WAIT
  // for head doorbells) is forced, which is the fairness the progress check
  // assumes. The forcing is built into the models rather than assumed, so no
  // trace is cut short.
  logic [3:0] wait_host[2];
  logic [3:0] wait_aw;
  logic [3:0] wait_w;
  logic [3:0] wait_b;
  logic [3:0] wait_rpl;
  logic [3:0] wait_go;

  wire force_host0 = FAIR != 0 && wait_host[0] >= HOST_WAIT;
  wire force_host1 = FAIR != 0 && wait_host[1] >= HOST_WAIT;

  // record channel
  wire rec_fire = tags_rec_valid && tags_rec_ready;
  wire rpl_go = any_rpl_go || (FAIR != 0 && wait_go >= WAIT_MAX);
  wire start_replay = running && !rec_valid && rpl_count != 2'd0 && rpl_go;
  wire start_fresh = running && !rec_valid && !start_replay && any_alloc &&
      state[any_tag] == T_FREE;
  assign tags_rec_valid = rec_valid;
  assign tags_rec_replay = rec_replay;
  assign tags_rec_tag = rec_tag;
  assign cq_rpl_ready = running && rpl_count != 2'd2 &&
      (any_rpl_ready || (FAIR != 0 && wait_rpl >= WAIT_MAX));
  wire rpl_fire = cq_rpl_valid && cq_rpl_ready;

  // Head doorbells only release entries whose CQE is already in memory.
  logic [1:0] unreleased[2];
  always_comb begin
    for (int q = 0; q < 2; q++) unreleased[q] = written[q] - head[q];
  end
  logic db_qid;
  logic [1:0] db_step;
  always_comb begin
    db_qid  = any_db_qid;
    db_step = any_db_step;
    if (force_host0 || force_host1) begin
      db_qid  = !force_host0;
      db_step = unreleased[db_qid];
    end
  end
  assign regs_db_cq_wr = running && (any_db || force_host0 || force_host1) &&
      db_step <= unreleased[db_qid];
  assign regs_db_wr_qid = {7'd0, db_qid};
  assign regs_db_wr_value = {14'd0, head[db_qid] + db_step};

  // write port: W only behind its AW, B in order
  wire aw_pend = aw_count != 3'd0;
  assign cq_awready = aw_count != 3'd4 && (any_awready || (FAIR != 0 && wait_aw >= WAIT_MAX));
  wire aw_fire = cq_awvalid && cq_awready;
  assign cq_wready = (aw_pend || aw_fire) && (any_wready || (FAIR != 0 && wait_w >= WAIT_MAX));
  wire w_fire = cq_wvalid && cq_wready;
  assign cq_bvalid = b_count != 4'd0 && (any_bvalid || (FAIR != 0 && wait_b >= WAIT_MAX));

  // CQE address decode
  wire aw_q = cq_awaddr[12];
  wire [1:0] aw_slot = cq_awaddr[5:4];
  wire aw_in_ring = cq_awaddr[63:12] == page[aw_q] && cq_awaddr[11:6] == 6'd0 &&
      cq_awaddr[3:0] == 4'd0;
  wire [1:0] aw_tail = tail[aw_q];
  wire aw_room = aw_tail + 2'd1 != head[aw_q];

  // CQE contents, paired with the pending AW or the one accepted with it
  wire w_q = aw_pend ? aw_pend_q[0] : aw_q;
  wire [1:0] w_slot = aw_pend ? aw_pend_slot[0] : aw_slot;
  wire w_phase_exp = aw_pend ? aw_pend_phase[0] : phase[aw_q];
  wire aw_push = aw_fire && !(w_fire && !aw_pend);
  wire aw_pop = w_fire && aw_pend;
  wire [2:0] aw_push_at = aw_count - (aw_pop ? 3'd1 : 3'd0);
  wire [127:0] cqe = w_slot[0] ? cq_wdata[255:128] : cq_wdata[127:0];
  wire [TAG_W-1:0] w_tag = cqe[96+:TAG_W];
  wire w_known = cqe[111:96+TAG_W] == '0 && state[w_tag] == T_QUEUED;
  wire w_match = rec_cqid[w_tag] == w_q && cqe[87:80] == {7'd0, rec_sqid[w_tag]} &&
      cqe[31:0] == rec_dw0(
      w_tag
  ) && cqe[63:32] == ~rec_dw0(
      w_tag
  ) && cqe[127:113] == rec_status(
      w_tag
  );
  wire w_in_order = order[w_tag] == posted[w_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        state[t] <= T_FREE;
        age[t]   <= '0;
      end
      for (int q = 0; q < 2; q++) begin
        arrived[q]   <= '0;
        posted[q]    <= '0;
        tail[q]      <= '0;
        phase[q]     <= 1'b1;
        written[q]   <= '0;
        head[q]      <= '0;
        wait_host[q] <= '0;
      end
      rec_valid <= 1'b0;
      rpl_count <= '0;
      aw_count  <= '0;
      b_count   <= '0;
      wait_aw   <= '0;
      wait_w    <= '0;
      wait_b    <= '0;
      wait_rpl  <= '0;
      wait_go   <= '0;
    end else begin
      // nd_tags: replays first, then fresh records of free tags
      if (rec_fire) rec_valid <= 1'b0;
      if (rec_fire && !rec_replay) begin
        order[rec_tag]             <= arrived[rec_cqid[rec_tag]];
        arrived[rec_cqid[rec_tag]] <= arrived[rec_cqid[rec_tag]] + 4'd1;
      end
      if (start_replay) begin
        rec_valid  <= 1'b1;
        rec_replay <= 1'b1;
        rec_tag    <= rpl_fifo[0];
        rpl_fifo[0] <= rpl_fifo[1];
      end
      if (start_fresh) begin
        rec_valid <= 1'b1;
        rec_replay <= 1'b0;
        rec_tag <= any_tag;
        rec_sqid[any_tag] <= any_sqid;
        rec_cqid[any_tag] <= any_cqid;
        state[any_tag] <= T_QUEUED;
        age[any_tag] <= '0;
      end
      if (rpl_fire) rpl_fifo[rpl_count-(start_replay?2'd1 : 2'd0)] <= cq_rpl_tag;
      rpl_count <= rpl_count + (rpl_fire ? 2'd1 : 2'd0) - (start_replay ? 2'd1 : 2'd0);

      // host head
      if (regs_db_cq_wr) head[db_qid] <= head[db_qid] + db_step;

      // ring tail and its phase
      if (aw_fire) begin
        tail[aw_q] <= aw_tail + 2'd1;
        if (aw_tail == 2'd3) phase[aw_q] <= !phase[aw_q];
      end
      if (aw_pop) begin
        for (int i = 0; i < 3; i++) begin
          aw_pend_q[i] <= aw_pend_q[i+1];
          aw_pend_slot[i] <= aw_pend_slot[i+1];
          aw_pend_phase[i] <= aw_pend_phase[i+1];
        end
      end
      if (aw_push) begin
        aw_pend_q[aw_push_at] <= aw_q;
        aw_pend_slot[aw_push_at] <= aw_slot;
        aw_pend_phase[aw_push_at] <= phase[aw_q];
      end
      aw_count <= aw_count + (aw_push ? 3'd1 : 3'd0) - (aw_pop ? 3'd1 : 3'd0);

      // CQE written, then acknowledged, then the tag is freed
      if (cq_bvalid) begin
        state[b_fifo[0]] <= T_ACKED;
        for (int i = 0; i < 7; i++) b_fifo[i] <= b_fifo[i+1];
      end
      if (w_fire) begin
        state[w_tag] <= T_WRITTEN;
        written[w_q] <= written[w_q] + 2'd1;
        posted[w_q] <= posted[w_q] + 4'd1;
        b_fifo[b_count-(cq_bvalid?4'd1 : 4'd0)] <= w_tag;
      end
      b_count <= b_count + (w_fire ? 4'd1 : 4'd0) - (cq_bvalid ? 4'd1 : 4'd0);
      if (cq_free_valid) state[cq_free_tag] <= T_FREE;

      // record age until its CQE is written
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (state[t] == T_QUEUED && !(start_fresh && any_tag == t) && age[t] != BOUND)
          age[t] <= age[t] + 1'b1;
      end

      // stall counters
      for (int q = 0; q < 2; q++) begin
        if (unreleased[q] == 2'd0 || (regs_db_cq_wr && db_qid == q && db_step != 2'd0))
          wait_host[q] <= '0;
        else if (wait_host[q] != 4'hf) wait_host[q] <= wait_host[q] + 4'd1;
      end
      wait_aw  <= (cq_awvalid && !cq_awready) ? wait_aw + 4'd1 : 4'd0;
      wait_w   <= (cq_wvalid && !cq_wready && aw_pend) ? wait_w + 4'd1 : 4'd0;
      wait_b   <= (b_count != 4'd0 && !cq_bvalid) ? wait_b + 4'd1 : 4'd0;
      wait_rpl <= (cq_rpl_valid && !cq_rpl_ready) ? wait_rpl + 4'd1 : 4'd0;
      wait_go  <= (!rec_valid && rpl_count != 2'd0 && !start_replay) ? wait_go + 4'd1 : 4'd0;
    end
  end

  // Slot ownership: a CQE goes to the ring's tail, and only while the ring
  // has a free slot by the host head (full is tail + 1 == head).
  cqe_in_ring :
  assert property (@(posedge clk) !(running && aw_fire) || aw_in_ring);
  cqe_at_tail :
  assert property (@(posedge clk) !(running && aw_fire) || aw_slot == aw_tail);
  cqe_not_over_unreleased :
  assert property (@(posedge clk) !(running && aw_fire) || aw_room);

  // phase of the slot's wrap
  cqe_phase :
  assert property (@(posedge clk) !(running && w_fire) || cqe[112] == w_phase_exp);

  // exactly once, with its own fields, in arrival order
  cqe_of_queued_record :
  assert property (@(posedge clk) !(running && w_fire) || w_known);
  cqe_fields :
  assert property (@(posedge clk) !(running && w_fire && w_known) || w_match);
  cqe_in_arrival_order :
  assert property (@(posedge clk) !(running && w_fire && w_known) || w_in_order);

  // a tag is freed only after its CQE response, once
  free_after_response :
  assert property (@(posedge clk) !(running && cq_free_valid) || state[cq_free_tag] == T_ACKED);

  // replays only of parked records
  replay_of_parked :
  assert property (@(posedge clk) !(running && rpl_fire) ||
      (state[cq_rpl_tag] == T_QUEUED && !(rec_valid && rec_tag == cq_rpl_tag)));

  // progress once the host and the write port keep moving
  generate
    if (FAIR != 0) begin : g_progress
      for (genvar t = 0; t < NUM_TAGS; t++) begin : g_tag
        posted_within_bound :
        assert property (@(posedge clk) !running || age[t] != BOUND);
      end
    end
  endgenerate

endmodule
