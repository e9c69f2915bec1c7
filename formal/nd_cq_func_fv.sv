// CQE write function proof: nd_cq with nd_qctx, two CQs of four entries and
// eight tags, between free models of nd_tags, the host and its memory

module nd_cq_func_fv (
    input logic clk,
    input logic any_vf_admin,
    input logic any_owner,
    input logic any_alloc,
    input logic [2:0] any_tag,
    input logic any_sqid,
    input logic any_cqid,
    input logic any_rpl_ready,
    input logic any_rpl_go,
    input logic any_awready,
    input logic any_wready,
    input logic any_bvalid,
    input logic any_db,
    input logic any_db_qid,
    input logic [1:0] any_db_value
);

  localparam int NUM_IOQ = 1;
  localparam int NUM_VF = 1;
  localparam int NUM_TAGS = 8;
  localparam int NUM_RD = 4;
  localparam int TAG_W = 3;

  // owners of both CQs, for the stop of nd_cq (tied off here)
  logic [2*6-1:0] qctx_cq_owner_vec;

  // reset, then queue setup, which nd_qctx applies within three cycles
  logic [1:0] boot = 2'd0;
  always_ff @(posedge clk) if (boot != 2'd3) boot <= boot + 2'd1;
  wire  rst_n = boot != 2'd0;
  wire  setup = boot == 2'd1;
  // The nd_tags model starts once nd_qctx holds both CQs.
  wire  running = boot == 2'd3 && u_qctx.cq_valid_q == 2'b11;

  // CQ 1 is either an I/O CQ that firmware gives to any function or the
  // admin CQ of VF 1. The CQ bases differ in address bit 40 alone, which no
  // ring offset can reach.
  logic vf_admin;
  logic owner1;
  always_ff @(posedge clk) begin
    if (boot == 2'd0) begin
      vf_admin <= any_vf_admin;
      owner1   <= any_vf_admin || any_owner;
    end
  end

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
  logic [5:0] qctx_cq_owner;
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
  logic [5:0] cq_awuser;
  logic cq_wvalid;
  logic cq_wready;
  logic cq_bvalid;

  logic rec_sqid[NUM_TAGS];
  logic rec_cqid[NUM_TAGS];

  nd_cq #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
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
      .tags_rec_status    (15'd0),
      .tags_rec_dw0       (32'd0),
      .tags_rec_dw1       (32'd0),
      .tags_rec_local_sqid({7'd0, rec_sqid[tags_rec_tag]}),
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
      .qctx_cq_owner      (qctx_cq_owner),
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
      .cq_awlen           (),
      .cq_awuser          (cq_awuser),
      .cq_aw_due          (),
      .cq_aw_late         (),
      .cq_wvalid          (cq_wvalid),
      .cq_wready          (cq_wready),
      .cq_wdata           (),
      .cq_wstrb           (),
      .cq_wlast           (),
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
      .qctx_cq_owner_vec  (qctx_cq_owner_vec),
      .cq_func_busy       ()
  );

  // Both CQs get four entries (size 3). The admin pair of the PF loads from
  // AQA and ACQ in the cycle that CQ 1 is created.
  nd_qctx #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_qctx (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_clear             (1'b0),
      .ctl_load_admin        (setup),
      .regs_aqa              (32'h0003_0003),
      .regs_asq              (64'h2000),
      .regs_acq              (64'h0),
      .ctl_qdis_valid        (1'b0),
      .ctl_qdis_cq           (1'b0),
      .ctl_qdis_qid          (8'd0),
      .regs_qc_valid         (setup && !vf_admin),
      .regs_qc_cq            (1'b1),
      .regs_qc_qid           (8'd1),
      .regs_qc_base          (64'h100_0000_0000),
      .regs_qc_size          (16'd3),
      .regs_qc_cqid          (8'd0),
      .regs_qc_class         (2'd0),
      .regs_qc_vec           (8'd1),
      .regs_qc_ien           (1'b1),
      .regs_qc_owner         ({5'd0, owner1}),
      .regs_qc_local_qid     (8'd1),
      .regs_db_lk_func       (6'd0),
      .ctl_vf_load_valid     (setup && vf_admin),
      .ctl_vf_load_func      (6'd1),
      .ctl_vf_load_qid       (8'd1),
      .ctl_vf_load_vec       (8'd1),
      .ctl_vf_load_aqa       (32'h0003_0003),
      .ctl_vf_load_asq       (64'h3000),
      .ctl_vf_load_acq       (64'h100_0000_0000),
      .qctx_sq_owner         (),
      .qctx_sq_admin         (),
      .qctx_sf_owner         (),
      .qctx_sf_local_qid     (),
      .qctx_cq_owner         (qctx_cq_owner),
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
      .qctx_pair_valid       (),
      .ctl_func_clear_valid  (1'b0),
      .ctl_func_clear_func   (6'd0),
      .ctl_func_clear_flr    (1'b0),
      .ctl_func_clear_regs   (1'b0),
      .ctl_func_clear_offline(1'b0),
      .qctx_cq_owner_vec     (qctx_cq_owner_vec)
  );

  // nd_tags model: replays in the order asked for, else a fresh record of a
  // free tag with any SQID and CQID. A tag stays busy until nd_cq frees it.
  logic [NUM_TAGS-1:0] busy;
  logic rec_valid;
  logic rec_replay;
  logic [TAG_W-1:0] rec_tag;
  logic [1:0] rpl_count;
  logic [TAG_W-1:0] rpl_fifo[2];

  wire rec_fire = tags_rec_valid && tags_rec_ready;
  wire start_replay = running && !rec_valid && rpl_count != 2'd0 && any_rpl_go;
  wire start_fresh = running && !rec_valid && !start_replay && any_alloc && !busy[any_tag];
  assign tags_rec_valid = rec_valid;
  assign tags_rec_replay = rec_replay;
  assign tags_rec_tag = rec_tag;
  assign cq_rpl_ready = running && rpl_count != 2'd2 && any_rpl_ready;
  wire rpl_fire = cq_rpl_valid && cq_rpl_ready;

  // The host may write any head of either CQ at any time. Ring space
  // decides only when a CQE leaves, never where or for whom.
  assign regs_db_cq_wr = running && any_db;
  assign regs_db_wr_qid = {7'd0, any_db_qid};
  assign regs_db_wr_value = {14'd0, any_db_value};

  // host: W only behind its AW, B in order after the W beat
  logic [2:0] aw_count;
  logic [3:0] b_count;
  assign cq_awready = aw_count != 3'd4 && any_awready;
  wire aw_fire = cq_awvalid && cq_awready;
  assign cq_wready = (aw_count != 3'd0 || aw_fire) && any_wready;
  wire w_fire = cq_wvalid && cq_wready;
  assign cq_bvalid = b_count != 4'd0 && any_bvalid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy      <= '0;
      rec_valid <= 1'b0;
      rpl_count <= '0;
      aw_count  <= '0;
      b_count   <= '0;
    end else begin
      if (rec_fire) rec_valid <= 1'b0;
      if (start_replay) begin
        rec_valid   <= 1'b1;
        rec_replay  <= 1'b1;
        rec_tag     <= rpl_fifo[0];
        rpl_fifo[0] <= rpl_fifo[1];
      end
      if (start_fresh) begin
        rec_valid         <= 1'b1;
        rec_replay        <= 1'b0;
        rec_tag           <= any_tag;
        rec_sqid[any_tag] <= any_sqid;
        rec_cqid[any_tag] <= any_cqid;
      end
      rpl_count <= rpl_count + 2'(rpl_fire) - 2'(start_replay);
      if (rpl_fire) rpl_fifo[rpl_count-2'(start_replay)] <= cq_rpl_tag;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (start_fresh && any_tag == TAG_W'(t)) busy[t] <= 1'b1;
        if (cq_free_valid && cq_free_tag == TAG_W'(t)) busy[t] <= 1'b0;
      end
      aw_count <= aw_count + 3'(aw_fire) - 3'(w_fire);
      b_count  <= b_count + 4'(w_fire) - 4'(cq_bvalid);
    end
  end

  // A CQ page and its function belong together: page 0 to the PF and the
  // page at bit 40 to the owner of CQ 1.
  localparam logic [51:0] PAGE1 = 52'h1 << 28;
  function automatic logic page_ok(input logic [51:0] page, input logic [5:0] func);
    return (page == '0 && func == 6'd0) || (page == PAGE1 && func == {5'd0, owner1});
  endfunction
  function automatic logic request_ok(input logic [109:0] word);
    return !word[109] || page_ok(word[49+:52], word[8+:6]);
  endfunction
  function automatic logic base_ok(input logic [63:0] base, input logic [5:0] func);
    return base[11:0] == '0 && page_ok(base[63:12], func);
  endfunction

  // RTL state
  wire [109:0] stage_word = u_qctx.u_create.stage_q;
  wire [109:0] hold0_word = u_qctx.u_create.hold0_q;
  wire [109:0] hold1_word = u_qctx.u_create.hold1_q;
  wire [82:0] cq_word = u_qctx.u_cq_ram.g_flops.mem[0];
  wire [82:0] cq_read_word = u_qctx.u_cq_ram.g_flops.rd_data_q;
  wire [82:0] cq_answer = u_qctx.cq_ovr_q ? u_qctx.cq_ovr_data_q : cq_read_word;
  wire started = u_qctx.cq_valid_q == 2'b11;
  // end of RTL state

  wire stage_ok = request_ok(stage_word);
  wire hold0_ok = request_ok(hold0_word);
  wire hold1_ok = request_ok(hold1_word);
  wire vf_busy = u_qctx.u_create.vf_sq_q || u_qctx.u_create.vf_cq_q;
  wire vf_ok = page_ok(u_qctx.u_create.vf_cq_page_q, u_qctx.u_create.vf_func_q);
  wire inv_create_ok = (!u_qctx.u_create.stage_valid_q || stage_ok) &&
      (!u_qctx.u_create.hold_valid_q[0] || hold0_ok) &&
      (!u_qctx.u_create.hold_valid_q[1] || hold1_ok) && (!vf_busy || vf_ok);
  wire ram_ok = page_ok(cq_word[31+:52], cq_word[5:0]);
  wire inv_context_ok = (!u_qctx.cq_valid_q[0] || u_qctx.adm_cq_base_q == '0) &&
      (!u_qctx.cq_valid_q[1] || ram_ok);
  wire inv_started_ok = started || (u_cq.cq_idle && !rec_valid && rpl_count == '0);
  wire inv_cqid_ok = (!u_cq.cq_skid_valid || u_cq.cq_skid_rec[11+:8] <= 8'd1) &&
      (!u_cq.cq_valid_c0 || u_cq.cq_cqid_c0 <= 8'd1) &&
      (!u_cq.cq_valid_c1 || u_cq.cq_cqid_c1 <= 8'd1);
  wire answer_ok = page_ok(cq_answer[31+:52], cq_answer[5:0]);
  wire inv_answer_ok = !u_cq.cq_valid_c1 || !u_cq.cq_first_c1 || answer_ok;
  wire c1_ok = base_ok(u_cq.cq_base_c1, u_cq.cq_owner_c1);
  wire c2_ok = base_ok(u_cq.cq_base_c2, u_cq.cq_owner_c2) && u_cq.cq_base_ones_c2 == '0;
  wire c3_ok = u_cq.cq_owner_c3 == (u_cq.cq_addr_c3[40] ? {5'd0, owner1} : 6'd0);
  wire inv_stages_ok = (!u_cq.cq_valid_c1 || u_cq.cq_first_c1 || c1_ok) &&
      (!u_cq.cq_valid_c2 || c2_ok) && (!u_cq.cq_valid_c3 || c3_ok);

  always_comb begin
    if (rst_n) begin
      inv_harness : assert (!vf_admin || owner1);
      inv_create : assert (inv_create_ok);
      inv_context : assert (inv_context_ok);
      inv_started : assert (inv_started_ok);
      inv_cqid : assert (inv_cqid_ok);
      inv_answer : assert (inv_answer_ok);
      inv_stages : assert (inv_stages_ok);
    end
  end

  // properties
  wire aw_take = cq_awvalid && cq_awready;

  always_comb begin
    if (rst_n) begin
      cqe_addr_in_ring : assert (!cq_awvalid || {cq_awaddr[63:41], cq_awaddr[39:6]} == '0);
      cqe_func : assert (!aw_take || cq_awuser == (cq_awaddr[40] ? {5'd0, owner1} : 6'd0));
    end
  end

  // a CQE of VF 1
  vf_cqe :
  cover property (@(posedge clk) rst_n && aw_take && cq_awaddr[40] && owner1);

endmodule
