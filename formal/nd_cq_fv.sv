// Completion ring proof: nd_cq with nd_qctx, two queues of four entries and
// eight tags, between free models of nd_tags, the host and its memory

module nd_cq_fv #(
    parameter int FAIR = 0,
    parameter int WAIT_MAX = 0,
    parameter int HOST_WAIT = 4,
    parameter int BOUND = 12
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
  localparam int WAIT_W = $clog2(BOUND + 1);

  // tag states of the nd_tags model
  localparam logic [1:0] T_FREE = 2'd0;
  localparam logic [1:0] T_QUEUED = 2'd1;
  localparam logic [1:0] T_WRITTEN = 2'd2;
  localparam logic [1:0] T_ACKED = 2'd3;

  // reset, then queue setup, which nd_qctx applies a cycle later
  logic [1:0] boot = 2'd0;
  always_ff @(posedge clk) if (boot != 2'd3) boot <= boot + 2'd1;
  wire rst_n = boot != 2'd0;
  wire setup = boot == 2'd1;
  wire running = boot == 2'd3;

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
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_clear          (1'b0),
      .ctl_discard        (1'b0),
      .tags_rec_valid     (tags_rec_valid),
      .tags_rec_ready     (tags_rec_ready),
      .tags_rec_replay    (tags_rec_replay),
      .tags_rec_due       (1'b0),
      .tags_rec_late      (1'b0),
      .tags_rec_tag       (tags_rec_tag),
      .tags_rec_sqid      ({7'd0, rec_sqid[tags_rec_tag]}),
      .tags_rec_cqid      ({7'd0, rec_cqid[tags_rec_tag]}),
      .tags_rec_cid       ({13'd0, tags_rec_tag}),
      .tags_rec_status    (rec_status(tags_rec_tag)),
      .tags_rec_dw0       (rec_dw0(tags_rec_tag)),
      .tags_rec_dw1       (~rec_dw0(tags_rec_tag)),
      .tags_rec_local_sqid({7'd0, !rec_sqid[tags_rec_tag]}),
      .cq_rpl_valid       (cq_rpl_valid),
      .cq_rpl_ready       (cq_rpl_ready),
      .cq_rpl_tag         (cq_rpl_tag),
      .cq_free_valid      (cq_free_valid),
      .cq_free_tag        (cq_free_tag),
      .cq_ctx_rd_valid    (cq_ctx_rd_valid),
      .cq_ctx_rd_cqid     (cq_ctx_rd_cqid),
      .cq_ctx_rd_sqid     (cq_ctx_rd_sqid),
      .qctx_cq_base       (qctx_cq_base),
      .qctx_cq_size       (qctx_cq_size),
      .qctx_cq_head       (qctx_cq_head),
      .qctx_cq_tail       (qctx_cq_tail),
      .qctx_cq_phase      (qctx_cq_phase),
      .qctx_cq_vec        (qctx_cq_vec),
      .qctx_cq_ien        (qctx_cq_ien),
      .qctx_cq_sq_chead   (qctx_cq_sq_chead),
      .qctx_cq_owner      (6'd0),
      .cq_tail_wr_valid   (cq_tail_wr_valid),
      .cq_tail_wr_cqid    (cq_tail_wr_cqid),
      .cq_tail_wr_tail    (cq_tail_wr_tail),
      .cq_tail_wr_phase   (cq_tail_wr_phase),
      .regs_db_cq_wr      (regs_db_cq_wr),
      .regs_db_wr_qid     (regs_db_wr_qid),
      .regs_db_wr_value   (regs_db_wr_value),
      .cq_awvalid         (cq_awvalid),
      .cq_awready         (cq_awready),
      .cq_awaddr          (cq_awaddr),
      .cq_awlen           (cq_awlen),
      .cq_awuser          (),
      .cq_aw_due          (),
      .cq_aw_late         (),
      .cq_wvalid          (cq_wvalid),
      .cq_wready          (cq_wready),
      .cq_wdata           (cq_wdata),
      .cq_wstrb           (cq_wstrb),
      .cq_wlast           (cq_wlast),
      .cq_bvalid          (cq_bvalid),
      .cq_bresp           (2'b00),
      .cq_irq_valid       (),
      .cq_irq_vec         (),
      .cq_cfs_set         (),
      .cq_cfs_func        (),
      .cq_ev_valid        (),
      .cq_ev_data         (),
      .cq_busy            (),
      .cq_idle            (),
      .ctl_func_stop      ('0),
      .qctx_cq_owner_vec  ('0),
      .cq_func_busy       ()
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
      .regs_qc_owner         (6'd0),
      .regs_qc_local_qid     (8'd1),
      .regs_db_lk_func       (6'd0),
      .ctl_vf_load_valid     (1'b0),
      .ctl_vf_load_func      (6'd0),
      .ctl_vf_load_qid       (8'd0),
      .ctl_vf_load_vec       (8'd0),
      .ctl_vf_load_aqa       (32'd0),
      .ctl_vf_load_asq       (64'd0),
      .ctl_vf_load_acq       (64'd0),
      .qctx_sq_owner         (),
      .qctx_sq_admin         (),
      .qctx_sf_owner         (),
      .qctx_sf_local_qid     (),
      .qctx_cq_owner         (),
      .qctx_vec_bound        (),
      .regs_db_lk_valid      (1'b0),
      .regs_db_lk_cq         (1'b0),
      .regs_db_lk_qid        (8'd0),
      .regs_db_lk_value      (16'd0),
      .qctx_db_exists        (),
      .qctx_db_value_ok      (),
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
      .qctx_sq_class         (),
      .ctl_func_clear_valid  (1'b0),
      .ctl_func_clear_func   (6'd0),
      .ctl_func_clear_flr    (1'b0),
      .ctl_func_clear_regs   (1'b0),
      .ctl_func_clear_offline(1'b0),
      .qctx_cq_owner_vec     ()
  );

  // reference state of tags, rings and the write port
  logic [NUM_TAGS-1:0][1:0] state;
  logic [3:0] order[NUM_TAGS];
  logic [NUM_TAGS-1:0] busy;
  logic [1:0][3:0] pending;
  logic [1:0][WAIT_W-1:0] waited;
  logic [3:0] arrived[2];
  logic [3:0] posted[2];
  logic [1:0] tail[2];
  logic phase[2];
  logic [1:0] written[2];
  logic [1:0] head[2];
  logic [1:0][1:0] wraps;
  logic ring_room[2];
  always_comb begin
    for (int q = 0; q < 2; q++) ring_room[q] = tail[q] + 2'd1 != head[q];
  end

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
  wire start_fresh = running && !rec_valid && !start_replay && any_alloc && !busy[any_tag];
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
  // The CQE is read from the half that the strobes write. The ring rules
  // tie that half to the slot.
  wire [127:0] cqe = cq_wstrb[16] ? cq_wdata[255:128] : cq_wdata[127:0];
  wire [TAG_W-1:0] w_tag = cqe[96+:TAG_W];
  wire w_known = cqe[111:96+TAG_W] == '0 && state[w_tag] == T_QUEUED;
  wire w_match = rec_cqid[w_tag] == w_q && cqe[87:80] == {7'd0, !rec_sqid[w_tag]} &&
      cqe[31:0] == rec_dw0(
      w_tag
  ) && cqe[63:32] == ~rec_dw0(
      w_tag
  ) && cqe[127:113] == rec_status(
      w_tag
  );
  // Arrival order is counted per CQ of the record, which cqe_fields ties to
  // the ring that the CQE lands in.
  wire w_cq = rec_cqid[w_tag];
  wire w_in_order = order[w_tag] == posted[w_cq];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        state[t] <= T_FREE;
        busy[t]  <= 1'b0;
      end
      for (int q = 0; q < 2; q++) begin
        arrived[q]   <= '0;
        posted[q]    <= '0;
        tail[q]      <= '0;
        phase[q]     <= 1'b1;
        written[q]   <= '0;
        head[q]      <= '0;
        wait_host[q] <= '0;
        wraps[q]     <= '0;
        pending[q]   <= '0;
        waited[q]    <= '0;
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
        busy[any_tag] <= 1'b1;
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
        posted[w_cq] <= posted[w_cq] + 4'd1;
        b_fifo[b_count-(cq_bvalid?4'd1 : 4'd0)] <= w_tag;
      end
      b_count <= b_count + (w_fire ? 4'd1 : 4'd0) - (cq_bvalid ? 4'd1 : 4'd0);
      if (cq_free_valid) begin
        state[cq_free_tag] <= T_FREE;
        busy[cq_free_tag]  <= 1'b0;
      end

      // Records of each CQ offered and not yet given a CQE address, and the
      // cycles that the CQ has held one with a free slot since its last CQE
      // address. A full CQ starts the count again.
      for (int q = 0; q < 2; q++) begin
        pending[q] <= pending[q] + ((start_fresh && any_cqid == q) ? 4'd1 : 4'd0) -
            ((aw_fire && aw_q == q) ? 4'd1 : 4'd0);
        if (!ring_room[q] || (aw_fire && aw_q == q)) waited[q] <= '0;
        else if (pending[q] != '0 && waited[q] != WAIT_W'(BOUND)) waited[q] <= waited[q] + 1'b1;
      end

      // completed wraps of each ring, for the depth cover
      for (int q = 0; q < 2; q++) begin
        if (aw_fire && aw_q == q && aw_tail == 2'd3 && wraps[q] != 2'd3)
          wraps[q] <= wraps[q] + 2'd1;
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

  // reference invariants
  logic [2:0] pend_count[2];
  always_comb begin
    for (int q = 0; q < 2; q++) begin
      pend_count[q] = '0;
      for (int i = 0; i < 4; i++) begin
        if (i < aw_count && aw_pend_q[i] == q) pend_count[q] = pend_count[q] + 3'd1;
      end
    end
  end

  wire inv_pages_ok = !running || page[0][0] == 1'b0 && page[1][0] == 1'b1;
  inv_pages :
  assert property (@(posedge clk) inv_pages_ok);
  wire inv_aw_count_ok = !rst_n || aw_count <= 3'd4;
  always_comb begin
    inv_aw_count : assert (inv_aw_count_ok);
  end
  // The function stop is tied low here, so the stop flops of nd_cq stay low.
  wire inv_stop_idle_ok = !u_cq.cq_stop_c2 && !u_cq.cq_stop_c3 && u_cq.cq_owner_stop == '0;
  always_comb begin
    inv_stop_idle : assert (inv_stop_idle_ok);
  end
  generate
    for (genvar q = 0; q < 2; q++) begin : g_ref
      wire inv_ring_tail_ok = !running || tail[q] == written[q] + pend_count[q][1:0];
      inv_ring_tail :
      assert property (@(posedge clk) inv_ring_tail_ok);
      wire inv_ring_room_ok = !running || {1'b0, unreleased[q]} + pend_count[q] <= 3'd3;
      inv_ring_room :
      assert property (@(posedge clk) inv_ring_room_ok);
    end
  endgenerate

  // ---- RTL state: strengthening invariants for the unbounded ring proofs ----
  // These name registers inside nd_cq and nd_qctx (the skid buffer, stages
  // C0 to C3, the registered tail write, the W queue, the pointer flops and
  // the static context). They must follow any change to those units.
  wire skid_valid = u_cq.cq_skid_valid;
  wire [7:0] skid_cqid = u_cq.cq_skid_rec[TAG_W+8+:8];
  wire c0_valid = u_cq.cq_valid_c0;
  wire c1_valid = u_cq.cq_valid_c1;
  wire c1_first = u_cq.cq_first_c1;
  wire c2_valid = u_cq.cq_valid_c2;
  wire c3_valid = u_cq.cq_valid_c3;
  wire [7:0] c0_cqid = u_cq.cq_cqid_c0;
  wire [7:0] c1_cqid = u_cq.cq_cqid_c1;
  wire [7:0] c2_cqid = u_cq.cq_cqid_c2;
  wire [7:0] c3_cqid = u_cq.cq_out_c3[TAG_W+:8];
  wire c1_q = c1_cqid[0];
  wire c2_q = c2_cqid[0];
  wire c3_q = c3_cqid[0];
  wire [15:0] ptr_head[2];
  wire [16:0] ptr_tail[2];
  assign ptr_head[0] = u_qctx.u_cq_head.entry_q[0];
  assign ptr_head[1] = u_qctx.u_cq_head.entry_q[1];
  assign ptr_tail[0] = u_qctx.u_cq_tail.entry_q[0];
  assign ptr_tail[1] = u_qctx.u_cq_tail.entry_q[1];
  wire [82:0] cq_ram_entry = u_qctx.u_cq_ram.g_flops.mem[0];
  wire [7:0] wq_count = u_cq.u_wq.count_q;
  wire [2:0] wq_rd_ptr = u_cq.u_wq.rd_ptr_q;
  wire [2:0] wq_wr_ptr = u_cq.u_wq.wr_ptr_q;
  wire wq_full = u_cq.u_wq.full_q;
  wire wq_empty = u_cq.u_wq.empty_q;
  logic [7:0][128:0] wq_mem;
  for (genvar i = 0; i < 8; i++) begin : g_wq_mem
    assign wq_mem[i] = u_cq.u_wq.mem[i];
  end
  logic [3:0][128:0] wq_entry;
  always_comb begin
    for (int i = 0; i < 4; i++) wq_entry[i] = wq_mem[3'(wq_rd_ptr+i)];
  end
  wire [63:0] c1_base = u_cq.cq_base_c1;
  wire [15:0] c1_size = u_cq.cq_size_c1;
  wire [15:0] c1_head = u_cq.cq_head_c1;
  wire [15:0] c1_tail = u_cq.cq_tail_c1;
  wire c1_phase = u_cq.cq_phase_c1;
  wire [63:0] c2_base = u_cq.cq_base_c2;
  wire [15:0] c2_head = u_cq.cq_head_c2;
  wire [15:0] c2_tail = u_cq.cq_tail_c2;
  wire [15:0] c2_tail_next = u_cq.cq_tail_next_c2;
  wire c2_full_head = u_cq.cq_full_head_c2;
  wire c2_phase = u_cq.cq_phase_c2;
  wire c2_phase_next = u_cq.cq_phase_next_c2;
  wire tail_wr_valid = u_cq.cq_tail_wr_valid;
  wire [7:0] tail_wr_cqid = u_cq.cq_tail_wr_cqid;
  wire [16:0] tail_wr_value = {u_cq.cq_tail_wr_phase, u_cq.cq_tail_wr_tail};
  wire [63:0] c3_addr = u_cq.cq_addr_c3;
  wire c3_phase = u_cq.cq_cqe_c3[112];
  wire [51:0] adm_base = u_qctx.adm_cq_base_q;
  wire [15:0] adm_size = u_qctx.adm_cq_size_q;
  // records by stage, from the skid buffer to C3
  wire [121:0] skid_rec = u_cq.cq_skid_rec;
  wire skid_replay = u_cq.cq_skid_replay;
  wire [121:0] c0_rec = u_cq.cq_rec_c0;
  wire c0_replay = u_cq.cq_replay_c0;
  wire [121:0] c1_rec = u_cq.cq_rec_c1;
  wire c1_replay = u_cq.cq_replay_c1;
  wire [121:0] c2_rec = u_cq.cq_rec_c2;
  wire c2_replay = u_cq.cq_replay_c2;
  wire [25:0] c3_out = u_cq.cq_out_c3;
  wire [127:0] c3_cqe = u_cq.cq_cqe_c3;
  // CQE writes waiting for their B response
  wire [6:0] out_count = u_cq.u_out.count_q;
  wire [5:0] out_rd_ptr = u_cq.u_out.rd_ptr_q;
  logic [63:0][19:0] out_mem;
  for (genvar i = 0; i < 64; i++) begin : g_out_mem
    assign out_mem[i] = u_cq.u_out.mem[i];
  end
  // holding lists and the drain registers of nd_cq_hold
  wire [3:0] hold_cnt[2];
  wire [TAG_W-1:0] hold_head[2];
  wire [TAG_W-1:0] hold_tail[2];
  assign hold_cnt[0]  = u_cq.u_hold.hold_cnt[0];
  assign hold_cnt[1]  = u_cq.u_hold.hold_cnt[1];
  assign hold_head[0] = u_cq.u_hold.hold_head[0];
  assign hold_head[1] = u_cq.u_hold.hold_head[1];
  assign hold_tail[0] = u_cq.u_hold.hold_tail[0];
  assign hold_tail[1] = u_cq.u_hold.hold_tail[1];
  wire [1:0] hold_nonempty = u_cq.u_hold.hold_nonempty;
  wire [1:0] hold_rpl_busy = u_cq.u_hold.hold_rpl_busy;
  wire hold_rq_valid = u_cq.u_hold.hold_rq_valid;
  wire [TAG_W-1:0] hold_rq_tag = u_cq.u_hold.hold_rq_tag;
  wire [1:0] hold_rq_excl = u_cq.u_hold.hold_rq_excl;
  wire hold_pk_valid = u_cq.u_hold.hold_pk_valid;
  wire [1:0] hold_pk_sel = u_cq.u_hold.hold_pk_sel;
  wire hold_pop_pend = u_cq.u_hold.hold_pop_pend;
  wire [1:0] hold_pop_sel = u_cq.u_hold.hold_pop_sel;
  wire hold_quiet = !u_cq.u_hold.hold_discard_q && !u_cq.u_hold.hold_clear_q;
  wire [TAG_W-1:0] link_rd_data = u_cq.u_hold.u_link.g_flops.rd_data_q;
  wire park_valid = u_cq.u_hold.park_valid;
  wire park_q = u_cq.u_hold.park_cqid;
  wire [TAG_W-1:0] park_tag = u_cq.u_hold.park_tag;
  wire park_replay = u_cq.u_hold.park_replay;
  wire hold_pop = u_cq.u_hold.hold_pop;
  wire [1:0] hold_mark = u_cq.u_hold.hold_mark;
  logic [NUM_TAGS-1:0][TAG_W-1:0] link;
  for (genvar i = 0; i < NUM_TAGS; i++) begin : g_link
    assign link[i] = u_cq.u_hold.u_link.g_flops.mem[i];
  end
  // ---- end of RTL state ----

  function automatic logic [16:0] ring_ptr(input logic ph, input logic [1:0] slot);
    return {ph, 14'd0, slot};
  endfunction
  function automatic logic [16:0] ring_succ(input logic ph, input logic [1:0] slot);
    return {ph ^ (slot == 2'd3), 14'd0, slot + 2'd1};
  endfunction

  wire c3_busy0 = c3_valid && c3_q == 1'b0;
  wire c3_busy1 = c3_valid && c3_q == 1'b1;
  wire [16:0] ring_next[2];
  assign ring_next[0] = c3_busy0 ? ring_succ(phase[0], tail[0]) : ring_ptr(phase[0], tail[0]);
  assign ring_next[1] = c3_busy1 ? ring_succ(phase[1], tail[1]) : ring_ptr(phase[1], tail[1]);

  // tail as nd_qctx will hold it once the registered tail write lands
  wire tail_wr_q = tail_wr_cqid[0];
  wire [16:0] tail_cur[2];
  assign tail_cur[0] = tail_wr_valid && !tail_wr_q ? tail_wr_value : ptr_tail[0];
  assign tail_cur[1] = tail_wr_valid && tail_wr_q ? tail_wr_value : ptr_tail[1];

  wire inv_static_ok = !running || (adm_base == page[0] && adm_size == 16'd3 &&
      cq_ram_entry[82:31] == page[1] && cq_ram_entry[30:15] == 16'd3);
  inv_static :
  assert property (@(posedge clk) inv_static_ok);
  wire inv_ptrs_ok = !running || (ptr_head[0] == {14'd0, head[0]} &&
      ptr_head[1] == {14'd0, head[1]} && tail_cur[0] == ring_next[0] &&
      tail_cur[1] == ring_next[1]);
  inv_ptrs :
  assert property (@(posedge clk) inv_ptrs_ok);
  // the creation stage, its hold and the VF admin load are quiet once the
  // two CQs exist, so no creation lands on them while the proof runs
  wire inv_create_ok = !running || (!u_qctx.u_create.stage_valid_q &&
      u_qctx.u_create.hold_valid_q == 2'b00 && !u_qctx.u_create.vf_sq_q &&
      !u_qctx.u_create.vf_cq_q);
  inv_create :
  assert property (@(posedge clk) inv_create_ok);
  wire inv_tail_wr_ok = !(running && tail_wr_valid) || (tail_wr_cqid[7:1] == '0 && c3_valid &&
      c3_q == tail_wr_q && ptr_tail[tail_wr_q] == ring_ptr(
      phase[tail_wr_q], tail[tail_wr_q]
  ));
  inv_tail_wr :
  assert property (@(posedge clk) inv_tail_wr_ok);
  wire inv_cqid_ok = !running || ((!skid_valid || skid_cqid[7:1] == '0) && (!c0_valid || c0_cqid[7:1] == '0) &&
      (!c1_valid || c1_cqid[7:1] == '0) && (!c2_valid || c2_cqid[7:1] == '0) &&
      (!c3_valid || c3_cqid[7:1] == '0) && (!c1_first || c1_valid));
  inv_cqid :
  assert property (@(posedge clk) inv_cqid_ok);
  wire inv_c1_first_ok = !(running && c1_first) || (qctx_cq_base == {page[c1_q], 12'h000}
      && qctx_cq_size == 16'd3 && qctx_cq_head == ptr_head[c1_q] &&
      {qctx_cq_phase, qctx_cq_tail} == ptr_tail[c1_q]);
  inv_c1_first :
  assert property (@(posedge clk) inv_c1_first_ok);
  wire inv_c1_ok = !(running && c1_valid && !c1_first) ||
      (c1_base == {page[c1_q], 12'h000} && c1_size == 16'd3 && c1_head == ptr_head[c1_q] &&
      {c1_phase, c1_tail} == tail_cur[c1_q]);
  inv_c1 :
  assert property (@(posedge clk) inv_c1_ok);
  wire inv_c2_ok = !(running && c2_valid) || (c2_base == {page[c2_q], 12'h000} &&
      c2_head == ptr_head[c2_q] && {c2_phase, c2_tail} == tail_cur[c2_q] &&
      c2_full_head == (c2_tail_next == c2_head) &&
      {c2_phase_next, c2_tail_next} == ring_succ(
      c2_phase, c2_tail[1:0]
  ));
  inv_c2 :
  assert property (@(posedge clk) inv_c2_ok);
  wire inv_c3_ok = !(running && c3_valid) ||
      (c3_addr == {page[c3_q], 6'd0, tail[c3_q], 4'd0} && c3_phase == phase[c3_q] &&
      tail[c3_q] + 2'd1 != head[c3_q]);
  inv_c3 :
  assert property (@(posedge clk) inv_c3_ok);
  wire inv_wq_ok = !rst_n || (wq_count == {5'd0, aw_count} &&
      wq_wr_ptr == 3'(wq_rd_ptr + aw_count) && !wq_full && wq_empty == (aw_count == 3'd0));
  always_comb begin
    inv_wq : assert (inv_wq_ok);
  end
  generate
    for (genvar i = 0; i < 4; i++) begin : g_wq
      wire inv_wq_entry_ok = !(running && i < aw_count) ||
          (wq_entry[i][128] == aw_pend_slot[i][0] && wq_entry[i][112] == aw_pend_phase[i]);
      inv_wq_entry :
      assert property (@(posedge clk) inv_wq_entry_ok);
    end
  endgenerate

  // ---- ownership of tags ----

  // Each holding list, head first, kept beside the RTL from its park and pop
  // events. The invariants below tie it to the head, tail and link flops, so
  // no step has to follow a chain of links.
  logic [1:0][7:0][TAG_W-1:0] list_at;
  always_ff @(posedge clk) begin
    for (int q = 0; q < 2; q++) begin
      logic [7:0][TAG_W-1:0] next;
      next = list_at[q];
      if (park_valid && park_q == q && park_replay) begin
        next = {list_at[q][6:0], park_tag};
      end else begin
        if (hold_pop && hold_rq_excl[q]) next = {list_at[q][7], list_at[q][7:1]};
        if (park_valid && park_q == q)
          next[3'(hold_cnt[q]-((hold_pop&&hold_rq_excl[q])?4'd1 : 4'd0))] = park_tag;
      end
      list_at[q] <= next;
    end
  end

  // record fields of a stage: CID and CQID as the nd_tags model gives them
  function automatic logic rec_ok(input logic [121:0] rec);
    return rec[34:19] == {13'd0, rec[TAG_W-1:0]} && rec[18:11] == {7'd0, rec_cqid[rec[TAG_W-1:0]]};
  endfunction

  wire [TAG_W-1:0] skid_tag = skid_rec[TAG_W-1:0];
  wire [TAG_W-1:0] c0_tag = c0_rec[TAG_W-1:0];
  wire [TAG_W-1:0] c1_tag = c1_rec[TAG_W-1:0];
  wire [TAG_W-1:0] c2_tag = c2_rec[TAG_W-1:0];
  wire [TAG_W-1:0] c3_tag = c3_out[TAG_W-1:0];
  logic [3:0][TAG_W-1:0] wq_tag;
  logic [11:0][TAG_W-1:0] out_tag;
  always_comb begin
    for (int i = 0; i < 4; i++) wq_tag[i] = wq_entry[i][96+:TAG_W];
    for (int i = 0; i < 12; i++) out_tag[i] = out_mem[6'(out_rd_ptr+i)][TAG_W-1:0];
  end

  // Places that hold a queued record, one tag each: the record channel, the
  // replay requests of the model, the skid buffer, C0 to C3, the W queue and
  // the holding lists. A queued tag is in exactly one of them, a written one
  // waits for its B response, and an acknowledged one is being freed.
  localparam int PLACES = 1 + 2 + 5 + 4 + 16;
  logic [PLACES-1:0] place_valid;
  logic [PLACES-1:0][TAG_W-1:0] place_tag;
  logic [PLACES-1:0] place_replay;
  logic [PLACES-1:0] place_cq;
  always_comb begin
    place_valid = '0;
    place_tag = '0;
    place_replay = '0;
    place_cq = '0;
    place_valid[0] = rec_valid;
    place_tag[0] = rec_tag;
    place_replay[0] = rec_replay;
    place_cq[0] = rec_cqid[rec_tag];
    for (int i = 0; i < 2; i++) begin
      place_valid[1+i] = i < rpl_count;
      place_tag[1+i] = rpl_fifo[i];
      place_replay[1+i] = 1'b1;
      place_cq[1+i] = rec_cqid[rpl_fifo[i]];
    end
    place_valid[3] = skid_valid;
    place_tag[3] = skid_tag;
    place_replay[3] = skid_replay;
    place_cq[3] = skid_cqid[0];
    place_valid[4] = c0_valid;
    place_tag[4] = c0_tag;
    place_replay[4] = c0_replay;
    place_cq[4] = c0_cqid[0];
    place_valid[5] = c1_valid;
    place_tag[5] = c1_tag;
    place_replay[5] = c1_replay;
    place_cq[5] = c1_cqid[0];
    place_valid[6] = c2_valid;
    place_tag[6] = c2_tag;
    place_replay[6] = c2_replay;
    place_cq[6] = c2_cqid[0];
    place_valid[7] = c3_valid;
    place_tag[7] = c3_tag;
    for (int i = 0; i < 4; i++) begin
      place_valid[8+i] = i < aw_count;
      place_tag[8+i]   = wq_tag[i];
    end
    for (int q = 0; q < 2; q++) begin
      for (int k = 0; k < 8; k++) begin
        place_valid[12+8*q+k] = k < hold_cnt[q];
        place_tag[12+8*q+k]   = list_at[q][k];
      end
    end
  end

  logic own_places_ok;
  always_comb begin
    own_places_ok = 1'b1;
    for (int t = 0; t < NUM_TAGS; t++) begin
      logic placed;
      logic waiting;
      placed  = 1'b0;
      waiting = 1'b0;
      for (int i = 0; i < PLACES; i++) placed |= place_valid[i] && place_tag[i] == t;
      for (int i = 0; i < 8; i++) waiting |= i < b_count && b_fifo[i] == t;
      if (placed != (state[t] == T_QUEUED) || waiting != (state[t] == T_WRITTEN) ||
          (state[t] == T_ACKED) != (cq_free_valid && cq_free_tag == t) ||
          busy[t] != (state[t] != T_FREE))
        own_places_ok = 1'b0;
    end
    for (int i = 0; i < PLACES; i++) begin
      for (int j = i + 1; j < PLACES; j++) begin
        if (place_valid[i] && place_valid[j] && place_tag[i] == place_tag[j]) own_places_ok = 1'b0;
      end
    end
    for (int i = 0; i < 8; i++) begin
      for (int j = i + 1; j < 8; j++) begin
        if (j < b_count && b_fifo[i] == b_fifo[j]) own_places_ok = 1'b0;
      end
    end
  end
  always_comb begin
    if (rst_n) begin
      own_places : assert (own_places_ok);
    end
  end

  logic own_records_ok;
  always_comb begin
    own_records_ok = (!skid_valid || rec_ok(skid_rec)) && (!c0_valid || rec_ok(c0_rec)) &&
        (!c1_valid || rec_ok(c1_rec)) && (!c2_valid || rec_ok(c2_rec)) &&
        (!c3_valid || (c3_cqe[111:96] == {13'd0, c3_tag} && c3_cqid == {7'd0, rec_cqid[c3_tag]})) &&
        out_count == {4'd0, aw_count} + {3'd0, b_count} && b_count <= 4'd8 && rpl_count != 2'd3;
    for (int i = 0; i < 4; i++) begin
      if (i < aw_count && (wq_entry[i][111:96+TAG_W] != '0 || out_tag[b_count+i] != wq_tag[i]))
        own_records_ok = 1'b0;
    end
    for (int i = 0; i < 8; i++) begin
      if (i < b_count && out_tag[i] != b_fifo[i]) own_records_ok = 1'b0;
    end
  end
  always_comb begin
    if (rst_n) begin
      own_records : assert (own_records_ok);
    end
  end

  // Every stage and every waiting W beat carries the fields that the nd_tags
  // model gives its tag, and each waiting AW went to the ring of its record.
  function automatic logic rec_fields_ok(input logic [121:0] rec);
    logic [TAG_W-1:0] tag;
    logic [31:0] dw0;
    logic [14:0] status;
    tag = rec[TAG_W-1:0];
    dw0 = rec_dw0(tag);
    status = rec_status(tag);
    return rec[10:3] == {7'd0, rec_sqid[tag]} && rec[49:35] == status && rec[81:50] == dw0 &&
        rec[113:82] == ~dw0 && rec[121:114] == {7'd0, !rec_sqid[tag]};
  endfunction
  function automatic logic cqe_fields_ok(input logic [127:0] entry, input logic [TAG_W-1:0] tag);
    logic [31:0] dw0;
    logic [14:0] status;
    dw0 = rec_dw0(tag);
    status = rec_status(tag);
    return entry[87:80] == {7'd0, !rec_sqid[tag]} && entry[31:0] == dw0 && entry[63:32] == ~dw0 &&
        entry[127:113] == status;
  endfunction

  logic fields_kept_ok;
  always_comb begin
    fields_kept_ok = (!skid_valid || rec_fields_ok(skid_rec)) &&
        (!c0_valid || rec_fields_ok(c0_rec)) && (!c1_valid || rec_fields_ok(c1_rec)) &&
        (!c2_valid || rec_fields_ok(c2_rec)) && (!c3_valid || cqe_fields_ok(c3_cqe, c3_tag));
    for (int i = 0; i < 4; i++) begin
      logic entry_ok;
      entry_ok = cqe_fields_ok(wq_entry[i][127:0], wq_tag[i]) &&
          aw_pend_q[i] == rec_cqid[wq_tag[i]];
      if (i < aw_count && !entry_ok) fields_kept_ok = 1'b0;
    end
  end
  always_comb begin
    if (rst_n) begin
      fields_kept : assert (fields_kept_ok);
    end
  end

  // Lists hold the tags of their own CQ, the request register holds the
  // head of a list, and each CQ has at most one replay in flight, exactly
  // while its busy flag is set.
  logic own_lists_ok;
  always_comb begin
    own_lists_ok = hold_quiet && !(hold_rq_valid && hold_pk_valid && hold_rq_excl == hold_pk_sel);
    for (int q = 0; q < 2; q++) begin
      logic replaying;
      replaying = 1'b0;
      for (int i = 0; i < 7; i++) begin
        replaying |= place_valid[i] && place_replay[i] && place_cq[i] == q;
        for (int j = i + 1; j < 7; j++) begin
          if (place_valid[i] && place_replay[i] && place_cq[i] == q && place_valid[j] &&
              place_replay[j] && place_cq[j] == q)
            own_lists_ok = 1'b0;
        end
      end
      if (hold_rpl_busy[q] != replaying) own_lists_ok = 1'b0;
      if (hold_cnt[q] > 4'd8 || hold_nonempty[q] != (hold_cnt[q] != '0)) own_lists_ok = 1'b0;
      if (hold_cnt[q] != '0 && (hold_tail[q] != list_at[q][3'(hold_cnt[q]-4'd1)] ||
          (hold_pop_pend && hold_pop_sel[q] ? link_rd_data : hold_head[q]) != list_at[q][0]))
        own_lists_ok = 1'b0;
      for (int k = 0; k < 7; k++) begin
        if (k + 1 < hold_cnt[q] && link[list_at[q][k]] != list_at[q][k+1]) own_lists_ok = 1'b0;
      end
      for (int k = 0; k < 8; k++) begin
        if (k < hold_cnt[q] && rec_cqid[list_at[q][k]] != q) own_lists_ok = 1'b0;
      end
      if (hold_rq_valid && hold_rq_excl == 2'(1 << q) && !(hold_cnt[q] != '0 &&
          !hold_rpl_busy[q] && hold_rq_tag == list_at[q][0]))
        own_lists_ok = 1'b0;
      if (hold_pk_valid && hold_pk_sel == 2'(1 << q) && !(hold_cnt[q] != '0 && !hold_rpl_busy[q]))
        own_lists_ok = 1'b0;
      if (hold_pop_pend && hold_pop_sel == 2'(1 << q) && !(hold_cnt[q] != '0 &&
          rpl_count != '0 && rec_cqid[rpl_fifo[rpl_count-2'd1]] == q))
        own_lists_ok = 1'b0;
    end
    if (hold_rq_valid && hold_rq_excl != 2'b01 && hold_rq_excl != 2'b10) own_lists_ok = 1'b0;
    if (hold_pk_valid && hold_pk_sel != 2'b01 && hold_pk_sel != 2'b10) own_lists_ok = 1'b0;
    if (hold_pop_pend && hold_pop_sel != 2'b01 && hold_pop_sel != 2'b10) own_lists_ok = 1'b0;
  end
  always_comb begin
    if (rst_n) begin
      own_lists : assert (own_lists_ok);
    end
  end

  // Nothing moves while the queues are set up, which lets the induction of
  // the ownership rules start there.
  wire own_setup_ok = running || (!rec_valid && rpl_count == '0 && !skid_valid && !c0_valid &&
      !c1_valid && !c2_valid && !c3_valid && aw_count == '0 && b_count == '0 &&
      !cq_free_valid && state == '0 && hold_cnt[0] == '0 && hold_cnt[1] == '0 &&
      hold_rpl_busy == '0 && !hold_rq_valid && !hold_pk_valid && !hold_pop_pend);
  always_comb begin
    if (rst_n) begin
      own_setup : assert (own_setup_ok);
    end
  end

  // The ownership invariants are proved in two tasks. Each one takes those
  // that the other proves as given in the cycle before, and proves its own in
  // the next cycle, which together is the 1-induction of all of them. The
  // copies are set at reset because the state before it is not constrained.
  logic [3:0] own_before;
  always_ff @(posedge clk) begin
    own_before <= !rst_n ? 4'hf : {own_places_ok && own_setup_ok, own_records_ok, own_lists_ok,
        inv_wq_ok && inv_aw_count_ok};
  end
  always_comb begin
    if (rst_n) begin
      before_places : assume (own_before[3]);
      before_records : assume (own_before[2]);
      before_lists : assume (own_before[1]);
      before_wq : assume (own_before[0]);
    end
  end

  // Arrival order. The queued records of a CQ that nd_cq has taken, in the
  // order they will be written, are: its W queue entries, C3, its replay in
  // flight, its holding list, then its fresh records from C2 back to the
  // skid buffer. Their arrival numbers run on from the count of CQEs written.
  logic order_kept_ok;
  always_comb begin
    order_kept_ok = 1'b1;
    for (int q = 0; q < 2; q++) begin
      logic [3:0] next;
      next = posted[q];
      for (int i = 0; i < 4; i++) begin
        if (place_valid[8+i] && rec_cqid[place_tag[8+i]] == q) begin
          if (order[place_tag[8+i]] != next) order_kept_ok = 1'b0;
          next = next + 4'd1;
        end
      end
      if (place_valid[7] && rec_cqid[place_tag[7]] == q) begin
        if (order[place_tag[7]] != next) order_kept_ok = 1'b0;
        next = next + 4'd1;
      end
      for (int i = 0; i < 7; i++) begin
        if (place_valid[i] && place_replay[i] && place_cq[i] == q) begin
          if (order[place_tag[i]] != next) order_kept_ok = 1'b0;
          next = next + 4'd1;
        end
      end
      for (int k = 0; k < 8; k++) begin
        if (place_valid[12+8*q+k]) begin
          if (order[place_tag[12+8*q+k]] != next) order_kept_ok = 1'b0;
          next = next + 4'd1;
        end
      end
      for (int i = 6; i >= 3; i--) begin
        if (place_valid[i] && !place_replay[i] && place_cq[i] == q) begin
          if (order[place_tag[i]] != next) order_kept_ok = 1'b0;
          next = next + 4'd1;
        end
      end
      if (next != arrived[q]) order_kept_ok = 1'b0;
    end
  end
  always_comb begin
    if (rst_n) begin
      arrival_order_kept : assert (order_kept_ok);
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
      // The fair write port takes every AW and W at once and answers B a
      // cycle later, so no stage stalls and the skid buffer stays empty. The
      // request register of the drain names no CQ while it is empty.
      wire fair_flow_ok = !running || (!skid_valid && aw_count <= 3'd1 && b_count <= 4'd1 &&
          (hold_rq_valid || hold_rq_excl == '0));
      always_comb begin
        if (rst_n) begin
          fair_flow : assert (fair_flow_ok);
        end
      end

      // Most cycles from each place on the record side to the CQE address.
      // A replay request waits for the record channel, and the second one
      // also for the first.
      logic [6:0][3:0] place_due;
      always_comb begin
        place_due[0] = 4'd4;
        place_due[1] = rec_valid ? 4'd6 : 4'd5;
        place_due[2] = rec_valid ? 4'd8 : 4'd7;
        place_due[3] = 4'd4;
        place_due[4] = 4'd3;
        place_due[5] = 4'd2;
        place_due[6] = 4'd1;
      end

      for (genvar q = 0; q < 2; q++) begin : g_cq
        logic [3:0] placed;
        logic [3:0] due;
        always_comb begin
          placed = hold_cnt[q];
          for (int i = 0; i < 7; i++) begin
            if (place_valid[i] && place_cq[i] == q) placed = placed + 4'd1;
          end
          if (c3_valid && c3_q == q) placed = placed + 4'd1;
        end

        // Most cycles until the next CQE address of the CQ, from the place
        // of its oldest record: C3, then its replay, then its holding list,
        // then its fresh records from C2 back to the record channel. A list
        // head waits for the pick and request registers, which may first
        // serve the other CQ. BOUND must exceed the largest value, 11.
        always_comb begin
          due = '0;
          if (place_valid[0] && !place_replay[0] && place_cq[0] == q) due = place_due[0];
          for (int i = 3; i < 7; i++) begin
            if (place_valid[i] && !place_replay[i] && place_cq[i] == q) due = place_due[i];
          end
          if (hold_cnt[q] != '0) begin
            if (hold_rq_valid && hold_rq_excl[q]) due = rpl_count != '0 && rec_valid ? 4'd8 : 4'd7;
            else if (hold_pk_valid && hold_pk_sel[q]) due = hold_rq_valid ? 4'd9 : 4'd8;
            else due = hold_pk_valid || hold_rq_valid ? 4'd10 : 4'd11;
          end
          for (int i = 0; i < 7; i++) begin
            if (place_valid[i] && place_replay[i] && place_cq[i] == q) due = place_due[i];
          end
          if (c3_valid && c3_q == q) due = '0;
        end

        wire fair_pending_ok = !rst_n || (pending[q] == placed && (pending[q] != '0 || waited[q] == '0));
        always_comb begin
          if (rst_n) begin
            fair_pending : assert (fair_pending_ok);
          end
        end

        // A drain in progress keeps its mark. A CQ that holds records and
        // has no mark is full, because only a doorbell frees a slot and a
        // doorbell marks every CQ that holds records.
        wire drain_q = hold_rpl_busy[q] || (hold_pk_valid && hold_pk_sel[q]) ||
            (hold_rq_valid && hold_rq_excl[q]);
        wire fair_mark_ok = !running || ((!drain_q || hold_mark[q]) &&
            (!hold_nonempty[q] || hold_mark[q] || !ring_room[q]));
        always_comb begin
          if (rst_n) begin
            fair_mark : assert (fair_mark_ok);
          end
        end

        // The cycles counted so far and those still due stay below BOUND.
        wire [4:0] due_left = ring_room[q] && pending[q] != '0 ? {1'b0, due} : 5'd0;
        wire fair_due_ok = !running || {1'b0, waited[q]} + due_left < 5'(BOUND);
        always_comb begin
          if (rst_n) begin
            fair_due : assert (fair_due_ok);
          end
        end

        posted_within_bound :
        assert property (@(posedge clk) !running || waited[q] != WAIT_W'(BOUND));
      end
    end
  endgenerate

  // each ring written round twice, which sets the bounded depths
  generate
    for (genvar q = 0; q < 2; q++) begin : g_wraps
      two_wraps :
      cover property (@(posedge clk) running && wraps[q] == 2'd2);
    end
  endgenerate

endmodule
