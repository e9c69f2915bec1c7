// SQE fetch function proof: nd_sqfetch with nd_qctx, two queue pairs whose
// SQs have four entries, between free models of nd_sqarb, nd_tags, the
// doorbells and host memory

module nd_sqfetch_fv (
    input logic clk,
    input logic any_vf_admin,
    input logic any_owner,
    input logic any_gnt_valid,
    input logic any_gnt_qid,
    input logic [3:0] any_gnt_burst,
    input logic [1:0] any_gnt_cls,
    input logic [31:0] any_cc,
    input logic [7:0] any_count,
    input logic [21:0] any_quota,
    input logic [1:0] any_epoch,
    input logic any_db,
    input logic any_db_qid,
    input logic [1:0] any_db_value,
    input logic any_arready
);

  localparam int NUM_IOQ = 1;
  localparam int NUM_VF = 1;
  localparam int NUM_TAGS = 8;
  localparam int NUM_RD = 4;

  // reset, then queue setup, which nd_qctx applies within three cycles
  logic [1:0] boot = 2'd0;
  always_ff @(posedge clk) if (boot != 2'd3) boot <= boot + 2'd1;
  wire  rst_n = boot != 2'd0;
  wire  setup = boot == 2'd1;

  // Pair 1 is either an I/O pair that firmware gives to any function or the
  // admin pair of VF 1. The SQ bases differ in address bit 40 alone, which no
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
  logic sqarb_gnt_valid;
  logic sqarb_gnt_ready;
  logic sqfetch_ctx_rd_valid;
  logic [7:0] sqfetch_ctx_rd_qid;
  logic [63:0] qctx_sf_base;
  logic [15:0] qctx_sf_size;
  logic [15:0] qctx_sf_tail;
  logic [15:0] qctx_sf_fhead;
  logic [7:0] qctx_sf_cqid;
  logic qctx_sf_valid;
  logic [5:0] qctx_sf_owner;
  logic [7:0] qctx_sf_local_qid;
  logic sqfetch_fhead_wr_valid;
  logic [7:0] sqfetch_fhead_wr_qid;
  logic [15:0] sqfetch_fhead_wr_value;
  logic sqfetch_arvalid;
  logic sqfetch_arready;
  logic [63:0] sqfetch_araddr;
  logic [5:0] sqfetch_aruser;

  assign sqarb_gnt_valid = any_gnt_valid;
  assign sqfetch_arready = any_arready;

  // Read data never returns, so slots never retire and the consumed head
  // stays at 0. Neither reaches the address path.
  nd_sqfetch #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_sqfetch (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctl_clear              (1'b0),
      .regs_cc                (any_cc),
      .sqarb_gnt_valid        (sqarb_gnt_valid),
      .sqarb_gnt_ready        (sqarb_gnt_ready),
      .sqarb_gnt_qid          ({7'd0, any_gnt_qid}),
      .sqarb_gnt_burst        (any_gnt_burst),
      .sqarb_gnt_cls          (any_gnt_cls),
      .sqfetch_done_valid     (),
      .sqfetch_done_qid       (),
      .sqfetch_done_unused    (),
      .sqfetch_rfd_valid      (),
      .sqfetch_rfd_cls        (),
      .sqfetch_rfd_cnt        (),
      .sqfetch_slot_free_valid(),
      .sqfetch_slot_free_cls  (),
      .sqfetch_ctx_rd_valid   (sqfetch_ctx_rd_valid),
      .sqfetch_ctx_rd_qid     (sqfetch_ctx_rd_qid),
      .qctx_sf_base           (qctx_sf_base),
      .qctx_sf_size           (qctx_sf_size),
      .qctx_sf_tail           (qctx_sf_tail),
      .qctx_sf_fhead          (qctx_sf_fhead),
      .qctx_sf_cqid           (qctx_sf_cqid),
      .qctx_sf_valid          (qctx_sf_valid),
      .qctx_sf_owner          (qctx_sf_owner),
      .qctx_sf_local_qid      (qctx_sf_local_qid),
      .tags_func_count        (any_count),
      .tags_func_epoch        (any_epoch),
      .regs_func_tag_quota    (any_quota),
      .sqfetch_fhead_wr_valid (sqfetch_fhead_wr_valid),
      .sqfetch_fhead_wr_qid   (sqfetch_fhead_wr_qid),
      .sqfetch_fhead_wr_value (sqfetch_fhead_wr_value),
      .sqfetch_chead_wr_valid (),
      .sqfetch_chead_wr_qid   (),
      .sqfetch_chead_wr_value (),
      .sqfetch_arvalid        (sqfetch_arvalid),
      .sqfetch_arready        (sqfetch_arready),
      .sqfetch_arid           (),
      .sqfetch_araddr         (sqfetch_araddr),
      .sqfetch_arlen          (),
      .sqfetch_aruser         (sqfetch_aruser),
      .sqfetch_rvalid         (1'b0),
      .rd_rid                 (8'd0),
      .rd_rdata               (256'd0),
      .rd_rresp               (2'b00),
      .rd_rlast               (1'b0),
      .sqfetch_sqe_valid      (),
      .sqfetch_sqe_ready      (1'b0),
      .sqfetch_sqe_qid        (),
      .sqfetch_sqe_cqid       (),
      .sqfetch_sqe_cls        (),
      .sqfetch_sqe_func       (),
      .sqfetch_sqe_local_qid  (),
      .sqfetch_sqe_epoch      (),
      .sqfetch_sqe_data       (),
      .sqfetch_cnt_inc_valid  (),
      .sqfetch_cnt_inc_qid    (),
      .sqfetch_cnt_inc_cnt    (),
      .sqfetch_cnt_inc_func   (),
      .sqfetch_cnt_dec_valid  (),
      .sqfetch_cnt_dec_qid    (),
      .sqfetch_cnt_dec_cnt    (),
      .sqfetch_cnt_dec_func   (),
      .sqfetch_cnt_dec_epoch  (),
      .sqfetch_cfs_set        (),
      .sqfetch_cfs_func       (),
      .sqfetch_ev_valid       (),
      .sqfetch_ev_data        (),
      .sqfetch_idle           (),
      .ctl_func_stop          ('0)
  );

  // Every SQ and CQ has four entries (size 3). The admin pair of the PF
  // loads from AQA and ASQ in the cycle that pair 1 is created.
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
      .regs_asq              (64'h0),
      .regs_acq              (64'h2000),
      .ctl_qdis_valid        (1'b0),
      .ctl_qdis_cq           (1'b0),
      .ctl_qdis_qid          (8'd0),
      .regs_qc_valid         (setup && !vf_admin),
      .regs_qc_cq            (1'b0),
      .regs_qc_qid           (8'd1),
      .regs_qc_base          (64'h100_0000_0000),
      .regs_qc_size          (16'd3),
      .regs_qc_cqid          (8'd1),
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
      .ctl_vf_load_asq       (64'h100_0000_0000),
      .ctl_vf_load_acq       (64'h3000),
      .qctx_sq_owner         (),
      .qctx_sq_admin         (),
      .qctx_sf_owner         (qctx_sf_owner),
      .qctx_sf_local_qid     (qctx_sf_local_qid),
      .qctx_cq_owner         (),
      .qctx_vec_bound        (),
      .regs_db_lk_valid      (1'b0),
      .regs_db_lk_cq         (1'b0),
      .regs_db_lk_qid        (8'd0),
      .regs_db_lk_value      (16'd0),
      .qctx_db_exists        (),
      .qctx_db_value_ok      (),
      .regs_db_sq_wr         (rst_n && !setup && any_db),
      .regs_db_cq_wr         (1'b0),
      .regs_db_wr_qid        ({7'd0, any_db_qid}),
      .regs_db_wr_value      ({14'd0, any_db_value}),
      .sqfetch_ctx_rd_valid  (sqfetch_ctx_rd_valid),
      .sqfetch_ctx_rd_qid    (sqfetch_ctx_rd_qid),
      .qctx_sf_base          (qctx_sf_base),
      .qctx_sf_size          (qctx_sf_size),
      .qctx_sf_tail          (qctx_sf_tail),
      .qctx_sf_fhead         (qctx_sf_fhead),
      .qctx_sf_cqid          (qctx_sf_cqid),
      .qctx_sf_valid         (qctx_sf_valid),
      .sqfetch_fhead_wr_valid(sqfetch_fhead_wr_valid),
      .sqfetch_fhead_wr_qid  (sqfetch_fhead_wr_qid),
      .sqfetch_fhead_wr_value(sqfetch_fhead_wr_value),
      .sqfetch_chead_wr_valid(1'b0),
      .sqfetch_chead_wr_qid  (8'd0),
      .sqfetch_chead_wr_value(16'd0),
      .cq_ctx_rd_valid       (1'b0),
      .cq_ctx_rd_cqid        (8'd0),
      .cq_ctx_rd_sqid        (8'd0),
      .qctx_cq_base          (),
      .qctx_cq_size          (),
      .qctx_cq_head          (),
      .qctx_cq_tail          (),
      .qctx_cq_phase         (),
      .qctx_cq_vec           (),
      .qctx_cq_ien           (),
      .qctx_cq_sq_chead      (),
      .cq_tail_wr_valid      (1'b0),
      .cq_tail_wr_cqid       (8'd0),
      .cq_tail_wr_tail       (16'd0),
      .cq_tail_wr_phase      (1'b0),
      .qctx_sq_work          (),
      .qctx_sq_class         (),
      .qctx_pair_valid       ()
  );

  // A queue page and its function belong together: page 0 to the PF and
  // the page at bit 40 to the owner of pair 1.
  localparam logic [51:0] PAGE1 = 52'h1 << 28;
  function automatic logic page_ok(input logic [51:0] page, input logic [5:0] func);
    return (page == '0 && func == 6'd0) || (page == PAGE1 && func == {5'd0, owner1});
  endfunction

  // RTL state
  wire  [109:0] stage_word = u_qctx.u_create.stage_q;
  wire  [109:0] hold0_word = u_qctx.u_create.hold0_q;
  wire  [109:0] hold1_word = u_qctx.u_create.hold1_q;
  wire  [ 89:0] sf_word = u_qctx.u_sf_ram.g_flops.mem[0];
  wire  [ 89:0] sf_read_word = u_qctx.u_sf_ram.g_flops.rd_data_q;
  wire  [ 89:0] sf_ovr_word = u_qctx.sf_ovr_data_q;
  wire  [ 89:0] sf_answer = u_qctx.sf_ovr_q ? sf_ovr_word : sf_read_word;
  wire  [ 41:0] f2_hi = u_sqfetch.f2_page_hi_q;
  wire  [ 41:0] f2_hi_inc = u_sqfetch.f2_page_hi_inc_q;
  logic [  3:0] ar_ok;
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      logic [85:0] entry;
      entry = u_sqfetch.u_ar_queue.mem[2'(u_sqfetch.u_ar_queue.rd_ptr_q+2'(i))];
      ar_ok[i] = 3'(i) >= u_sqfetch.u_ar_queue.count_q ||
          entry[80+:6] == (entry[48] ? {5'd0, owner1} : 6'd0);
    end
  end
  // end of RTL state

  function automatic logic request_ok(input logic [109:0] word);
    return word[109] || page_ok(word[49+:52], word[8+:6]);
  endfunction

  wire stage_ok = request_ok(stage_word);
  wire hold0_ok = request_ok(hold0_word);
  wire hold1_ok = request_ok(hold1_word);
  wire vf_ok = page_ok(u_qctx.u_create.vf_sq_page_q, u_qctx.u_create.vf_func_q);
  wire inv_create_ok = (!u_qctx.u_create.stage_valid_q || stage_ok) &&
      (!u_qctx.u_create.hold_valid_q[0] || hold0_ok) &&
      (!u_qctx.u_create.hold_valid_q[1] || hold1_ok) && (!u_qctx.u_create.vf_sq_q || vf_ok);
  wire ram_ok = page_ok(sf_word[38+:52], sf_word[8+:6]);
  wire inv_context_ok = (!u_qctx.sq_valid_q[0] || u_qctx.adm_sq_base_q == '0) &&
      (!u_qctx.sq_valid_q[1] || ram_ok);
  wire answer_ok = page_ok(sf_answer[38+:52], sf_answer[8+:6]);
  wire inv_answer_ok = !u_sqfetch.f1_valid_q || !u_qctx.sf_valid_q || answer_ok;
  wire sz_ok = page_ok(u_sqfetch.sz_page_q, u_sqfetch.sz_func_q);
  wire f2_ok = (f2_hi == '0 || f2_hi == 42'h1 << 18) && f2_hi_inc == f2_hi + 1'b1 &&
      u_sqfetch.f2_func_q == (f2_hi[18] ? {5'd0, owner1} : 6'd0);
  wire inv_stages_ok = (!u_sqfetch.sz_valid_q || !u_sqfetch.sz_ctx_valid_q || sz_ok) &&
      (!u_sqfetch.f2_valid_q || u_sqfetch.f2_fetch_q == '0 || f2_ok);

  always_comb begin
    if (rst_n) begin
      inv_harness : assert (!vf_admin || owner1);
      inv_create : assert (inv_create_ok);
      inv_context : assert (inv_context_ok);
      inv_answer : assert (inv_answer_ok);
      inv_stages : assert (inv_stages_ok);
      inv_ar_queue : assert (&ar_ok);
    end
  end

  // properties
  wire ar_take = sqfetch_arvalid && sqfetch_arready;
  wire ar_sq = sqfetch_araddr[40];

  always_comb begin
    if (rst_n) begin
      fetch_in_ring :
      assert (!sqfetch_arvalid || {sqfetch_araddr[63:41], sqfetch_araddr[39:8]} == '0);
      fetch_func : assert (!ar_take || sqfetch_aruser == (ar_sq ? {5'd0, owner1} : 6'd0));
    end
  end

  // fetches from the admin SQ of VF 1 and from an I/O SQ of VF 1
  vf_admin_fetch :
  cover property (@(posedge clk) rst_n && ar_take && ar_sq && vf_admin);
  vf_io_fetch :
  cover property (@(posedge clk) rst_n && ar_take && ar_sq && owner1 && !vf_admin);

endmodule
