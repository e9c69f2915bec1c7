// Completion join proof: nd_tags with eight tags between free models of
// sqfetch, the walker, the back end, the movers, firmware and nd_cq

module nd_tags_fv (
    input logic clk,
    input logic any_sqe,
    input logic [1:0] any_kind,
    input logic [1:0] any_sgl,
    input logic any_pwl_ready,
    input logic any_first,
    input logic [2:0] any_first_tag,
    input logic any_rjob_ready,
    input logic any_be_ready,
    input logic any_mb_ready,
    input logic any_be_done,
    input logic [2:0] any_be_tag,
    input logic any_rdma_fin,
    input logic [2:0] any_rdma_tag,
    input logic any_wdma_fin,
    input logic [2:0] any_wdma_tag,
    input logic any_post,
    input logic [2:0] any_post_tag,
    input logic any_err,
    input logic any_rec_ready,
    input logic any_rpl,
    input logic [2:0] any_rpl_tag,
    input logic any_free,
    input logic [2:0] any_free_tag
);

  localparam int NUM_IOQ = 1;
  localparam int NUM_TAGS = 8;
  localparam int NUM_RD = 4;
  localparam int TAG_W = 3;

  // command kinds
  localparam logic [1:0] K_READ = 2'd0;
  localparam logic [1:0] K_WRITE = 2'd1;
  localparam logic [1:0] K_FLUSH = 2'd2;
  localparam logic [1:0] K_FW = 2'd3;

  // data pointers: PRP, or SGL1 as a data block, Segment or Last Segment
  localparam logic [1:0] P_PRP = 2'd0;
  localparam logic [1:0] P_BLOCK = 2'd1;
  localparam logic [1:0] P_SEG = 2'd2;

  // dispatch routes of nd_tags_dispatch
  localparam logic [1:0] R_MB = 2'd0;
  localparam logic [1:0] R_READ = 2'd1;
  localparam logic [1:0] R_WRITE = 2'd2;
  localparam logic [1:0] R_FLUSH = 2'd3;

  logic boot = 1'b0;
  always_ff @(posedge clk) boot <= 1'b1;
  wire rst_n = boot;

  // A command is named by one byte: pointer, sequence number and kind. The
  // CID and the SLBA carry it, so the back end command and the mailbox entry
  // name their SQE.
  function automatic logic [3:0] seq_of(input logic [7:0] cmd);
    return cmd[5:2];
  endfunction

  function automatic logic [1:0] kind_of(input logic [7:0] cmd);
    return cmd[1:0];
  endfunction

  // an SGL Read whose SGL1 points to a list is held for its first list line
  function automatic logic held(input logic [7:0] cmd);
    return cmd[1:0] == K_READ && cmd[7];
  endfunction

  function automatic logic [1:0] route_of(input logic [1:0] kind);
    case (kind)
      K_READ:  return R_READ;
      K_WRITE: return R_WRITE;
      K_FLUSH: return R_FLUSH;
      default: return R_MB;
    endcase
  endfunction

  function automatic logic mover(input logic [1:0] route);
    return route == R_READ || route == R_WRITE;
  endfunction

  // I/O SQ 1, namespace 1, one block
  function automatic logic [511:0] sqe_image(input logic [7:0] cmd);
    sqe_image = '0;
    case (cmd[1:0])
      K_READ:  sqe_image[7:0] = 8'h02;
      K_WRITE: sqe_image[7:0] = 8'h01;
      K_FLUSH: sqe_image[7:0] = 8'h00;
      default: sqe_image[7:0] = 8'h05;
    endcase
    if (cmd[7:6] != P_PRP) begin
      sqe_image[15:14]   = 2'b01;
      sqe_image[319:316] = cmd[7:6] == P_BLOCK ? 4'h0 : cmd[7:6] == P_SEG ? 4'h2 : 4'h3;
    end
    sqe_image[31:16]   = {8'd0, cmd};
    sqe_image[63:32]   = 32'd1;
    sqe_image[383:320] = {56'd0, cmd};
  endfunction

  // sqfetch model, one SQE at a time
  logic sqe_valid;
  logic [3:0] sqe_seq;
  logic [1:0] sqe_kind;
  logic [1:0] sqe_sgl;
  wire [7:0] sqe_cmd = {sqe_sgl, sqe_seq, sqe_kind};
  wire [511:0] sqe_data = sqe_image(sqe_cmd);

  logic sqfetch_sqe_ready;
  logic be_cmd_valid;
  logic [9:0] be_cmd_tag;
  logic be_cmd_read;
  logic be_cmd_write;
  logic be_cmd_flush;
  logic [63:0] be_cmd_slba;
  logic be_done_ready;
  logic tags_pwl_valid;
  logic [TAG_W-1:0] tags_pwl_tag;
  logic tags_pwl_hold;
  logic tags_rjob_valid;
  logic [TAG_W-1:0] tags_rjob_tag;
  logic tags_mb_valid;
  logic [TAG_W-1:0] tags_mb_tag;
  logic [511:0] tags_mb_sqe;
  logic regs_post_ready;
  logic tags_rec_valid;
  logic tags_rec_replay;
  logic [TAG_W-1:0] tags_rec_tag;
  logic [15:0] tags_rec_cid;
  logic cq_rpl_ready;
  logic [5:0] be_cmd_func;
  logic [5:0] tags_pwl_func;
  logic [5:0] tags_rjob_func;
  logic [5:0] tags_mb_func;
  logic [7:0] tags_mb_local_sqid;
  logic [7:0] tags_rec_local_sqid;

  // environment registers
  logic post_valid;
  logic [TAG_W-1:0] post_tag;
  logic rpl_valid;
  logic [TAG_W-1:0] rpl_tag;
  logic rpl_wait;
  logic [TAG_W-1:0] rpl_wait_tag;

  // per-tag reference state
  logic [NUM_TAGS-1:0] known;
  logic [NUM_TAGS-1:0][7:0] cmd;
  logic [NUM_TAGS-1:0] be_sent;
  logic [NUM_TAGS-1:0] pwl_sent;
  logic [NUM_TAGS-1:0] pwl_hold;
  logic [NUM_TAGS-1:0] reported;
  logic [NUM_TAGS-1:0] rjob_sent;
  logic [NUM_TAGS-1:0] mb_sent;
  logic [NUM_TAGS-1:0] got_be;
  logic [NUM_TAGS-1:0] got_mover;
  logic [NUM_TAGS-1:0] got_post;
  logic [NUM_TAGS-1:0] recorded;
  logic [NUM_TAGS-1:0] failed;
  logic [15:0] open;
  logic [NUM_TAGS-1:0][1:0] kind;
  logic [NUM_TAGS-1:0][3:0] seq;
  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      kind[t] = kind_of(cmd[t]);
      seq[t]  = seq_of(cmd[t]);
    end
  end

  // Events, each only where the contract of its source allows it. The walker
  // reports the first list line of a tag once per load that asked for it, in
  // the cycle of the load or later.
  wire first_at_load = tags_pwl_valid && any_pwl_ready && tags_pwl_hold &&
      tags_pwl_tag == any_first_tag;
  wire first_valid = rst_n && any_first && (pwl_hold[any_first_tag] || first_at_load) &&
      !reported[any_first_tag];
  wire be_done_valid = rst_n && any_be_done && be_sent[any_be_tag] && !got_be[any_be_tag];
  wire rdma_fin_valid = rst_n && any_rdma_fin && rjob_sent[any_rdma_tag] && !got_mover[any_rdma_tag];
  wire wdma_fin_valid = rst_n && any_wdma_fin && be_sent[any_wdma_tag] &&
      kind[any_wdma_tag] == K_READ && !got_mover[any_wdma_tag];
  wire post_start = rst_n && !post_valid && any_post && mb_sent[any_post_tag] && !got_post[any_post_tag];
  wire post_fire = post_valid && regs_post_ready;
  wire free_valid = rst_n && any_free && recorded[any_free_tag] &&
      !(rpl_valid && rpl_tag == any_free_tag) && !(rpl_wait && rpl_wait_tag == any_free_tag);
  wire rpl_start = rst_n && !rpl_valid && !rpl_wait && any_rpl && recorded[any_rpl_tag] &&
      !(free_valid && any_free_tag == any_rpl_tag);

  wire sqe_fire = sqe_valid && sqfetch_sqe_ready;
  wire pwl_fire = tags_pwl_valid && any_pwl_ready;
  wire be_fire = be_cmd_valid && any_be_ready;
  wire rjob_fire = tags_rjob_valid && any_rjob_ready;
  wire mb_fire = tags_mb_valid && any_mb_ready;
  wire rec_fire = tags_rec_valid && any_rec_ready;
  wire rpl_fire = rpl_valid && cq_rpl_ready;

  wire [TAG_W-1:0] be_tag = be_cmd_tag[TAG_W-1:0];
  wire [7:0] be_cmd = be_cmd_slba[7:0];
  wire [1:0] be_kind = be_cmd[1:0];
  wire [3:0] be_seq = be_cmd[5:2];
  wire be_held = held(be_cmd);
  wire [7:0] mb_cmd = tags_mb_sqe[23:16];
  wire [1:0] mb_kind = mb_cmd[1:0];
  wire [3:0] mb_seq = mb_cmd[5:2];

  nd_tags #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (0)
  ) u_tags (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_clear            (1'b0),
      .ctl_func_stop        (1'b0),
      .ctl_abort_all        (1'b0),
      .ctl_sq_abort_valid   (1'b0),
      .ctl_sq_abort_qid     (8'd0),
      .ctl_sq_abort_clear   (1'b0),
      .regs_ns_active       (32'h0000_0001),
      .regs_func_ns_attach  (32'hFFFF_FFFF),
      .regs_func_tag_quota  (11'(NUM_TAGS)),
      .regs_func_barrier_valid(1'b0),
      .regs_func_barrier_func(6'd0),
      .tags_func_barrier    (),
      .tags_func_room_io    (),
      .tags_func_room_admin (),
      .tags_pf_room_urgent  (),
      .tags_func_count      (),
      .tags_func_epoch      (),
      .sqfetch_sqe_func     (6'd0),
      .sqfetch_sqe_local_qid(8'd1),
      .sqfetch_sqe_epoch    (1'b0),
      .sqfetch_cnt_inc_func (6'd0),
      .sqfetch_cnt_dec_func (6'd0),
      .sqfetch_cnt_dec_epoch(1'b0),
      .be_cmd_func          (be_cmd_func),
      .tags_pwl_func        (tags_pwl_func),
      .tags_rjob_func       (tags_rjob_func),
      .tags_mb_func         (tags_mb_func),
      .tags_mb_local_sqid   (tags_mb_local_sqid),
      .regs_xfer_func_rd_valid(1'b0),
      .regs_xfer_func_rd_ready(),
      .regs_xfer_func_rd_tag($clog2(NUM_TAGS)'(0)),
      .tags_xfer_func_valid (),
      .tags_xfer_func       (),
      .tags_rec_local_sqid  (tags_rec_local_sqid),
      .sqfetch_sqe_valid    (sqe_valid),
      .sqfetch_sqe_ready    (sqfetch_sqe_ready),
      .sqfetch_sqe_qid      (8'd1),
      .sqfetch_sqe_cqid     (8'd1),
      .sqfetch_sqe_cls      (2'd2),
      .sqfetch_sqe_data     (sqe_data),
      .sqfetch_cnt_inc_valid(1'b0),
      .sqfetch_cnt_inc_qid  (8'd0),
      .sqfetch_cnt_inc_cnt  (4'd0),
      .sqfetch_cnt_dec_valid(1'b0),
      .sqfetch_cnt_dec_qid  (8'd0),
      .sqfetch_cnt_dec_cnt  (4'd0),
      .be_cmd_valid         (be_cmd_valid),
      .be_cmd_ready         (any_be_ready),
      .be_cmd_tag           (be_cmd_tag),
      .be_cmd_read          (be_cmd_read),
      .be_cmd_write         (be_cmd_write),
      .be_cmd_flush         (be_cmd_flush),
      .be_cmd_nsid          (),
      .be_cmd_slba          (be_cmd_slba),
      .be_cmd_nlb           (),
      .be_cmd_fua           (),
      .be_cmd_bytes         (),
      .be_done_valid        (be_done_valid),
      .be_done_ready        (be_done_ready),
      .be_done_tag          ({7'd0, any_be_tag}),
      .be_done_status       (15'd0),
      .tags_pwl_valid       (tags_pwl_valid),
      .tags_pwl_ready       (any_pwl_ready),
      .tags_pwl_tag         (tags_pwl_tag),
      .tags_pwl_dptr        (),
      .tags_pwl_sgl         (),
      .tags_pwl_len         (),
      .tags_pwl_hold        (tags_pwl_hold),
      .ptrwalk_first_valid  (first_valid),
      .ptrwalk_first_tag    (any_first_tag),
      .tags_rjob_valid      (tags_rjob_valid),
      .tags_rjob_ready      (any_rjob_ready),
      .tags_rjob_tag        (tags_rjob_tag),
      .tags_rjob_len        (),
      .tags_abort_vec       (),
      .tags_mb_valid        (tags_mb_valid),
      .tags_mb_ready        (any_mb_ready),
      .tags_mb_tag          (tags_mb_tag),
      .tags_mb_sqid         (),
      .tags_mb_sqe          (tags_mb_sqe),
      .regs_post_valid      (post_valid),
      .regs_post_ready      (regs_post_ready),
      .regs_post_tag        (post_tag),
      .regs_post_dw0        (32'd0),
      .regs_post_dw1        (32'd0),
      .regs_post_status     (15'd0),
      .regs_xfer_start_valid(1'b0),
      .regs_xfer_start_tag  (3'd0),
      .regs_xfer_start_d2h  (1'b0),
      .regs_abort_valid     (1'b0),
      .regs_abort_ready     (),
      .regs_abort_by_cid    (1'b0),
      .regs_abort_sqid      (8'd0),
      .regs_abort_cid       (16'd0),
      .rdma_fin_valid       (rdma_fin_valid),
      .rdma_fin_tag         (any_rdma_tag),
      .rdma_fin_fw          (1'b0),
      .rdma_fin_err         (any_err),
      .rdma_fin_sc          (8'h04),
      .wdma_fin_valid       (wdma_fin_valid),
      .wdma_fin_tag         (any_wdma_tag),
      .wdma_fin_fw          (1'b0),
      .wdma_fin_err         (any_err),
      .wdma_fin_sc          (8'h04),
      .rd_list_next_valid   (1'b0),
      .rd_list_next_tag     (3'd0),
      .tags_rec_valid       (tags_rec_valid),
      .tags_rec_ready       (any_rec_ready),
      .tags_rec_replay      (tags_rec_replay),
      .tags_rec_due         (),
      .tags_rec_late        (),
      .tags_rec_tag         (tags_rec_tag),
      .tags_rec_sqid        (),
      .tags_rec_cqid        (),
      .tags_rec_cid         (tags_rec_cid),
      .tags_rec_status      (),
      .tags_rec_dw0         (),
      .tags_rec_dw1         (),
      .cq_rpl_valid         (rpl_valid),
      .cq_rpl_ready         (cq_rpl_ready),
      .cq_rpl_tag           (rpl_tag),
      .cq_free_valid        (free_valid),
      .cq_free_tag          (any_free_tag),
      .tags_free_valid      (),
      .tags_free_cls        (),
      .tags_idle            (),
      .tags_hw_idle         (),
      .tags_qidle           (),
      .tags_ev_valid        (),
      .tags_ev_data         ()
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sqe_valid <= 1'b0;
      sqe_seq <= '0;
      post_valid <= 1'b0;
      rpl_valid <= 1'b0;
      rpl_wait <= 1'b0;
      known <= '0;
      be_sent <= '0;
      pwl_sent <= '0;
      pwl_hold <= '0;
      reported <= '0;
      rjob_sent <= '0;
      mb_sent <= '0;
      got_be <= '0;
      got_mover <= '0;
      got_post <= '0;
      recorded <= '0;
      failed <= '0;
      open <= '0;
    end else begin
      // sqfetch: one SQE at a time, held until taken
      if (sqe_fire) begin
        sqe_valid <= 1'b0;
        sqe_seq <= sqe_seq + 4'd1;
        open[sqe_seq] <= 1'b1;
      end
      if ((!sqe_valid || sqe_fire) && any_sqe && !open[sqe_seq+(sqe_fire?4'd1 : 4'd0)]) begin
        sqe_valid <= 1'b1;
        sqe_kind  <= any_kind;
        sqe_sgl   <= any_sgl;
      end

      // walker
      if (pwl_fire) begin
        pwl_sent[tags_pwl_tag] <= 1'b1;
        pwl_hold[tags_pwl_tag] <= tags_pwl_hold;
      end
      if (first_valid) reported[any_first_tag] <= 1'b1;

      // dispatch names the SQE of each tag
      if (be_fire) begin
        known[be_tag] <= 1'b1;
        cmd[be_tag] <= be_cmd;
        be_sent[be_tag] <= 1'b1;
      end
      if (rjob_fire) rjob_sent[tags_rjob_tag] <= 1'b1;
      if (mb_fire) begin
        known[tags_mb_tag] <= 1'b1;
        cmd[tags_mb_tag] <= mb_cmd;
        mb_sent[tags_mb_tag] <= 1'b1;
      end

      // awaited events
      if (be_done_valid) got_be[any_be_tag] <= 1'b1;
      if (rdma_fin_valid) got_mover[any_rdma_tag] <= 1'b1;
      if (wdma_fin_valid) got_mover[any_wdma_tag] <= 1'b1;
      if (rdma_fin_valid && any_err) failed[any_rdma_tag] <= 1'b1;
      if (wdma_fin_valid && any_err) failed[any_wdma_tag] <= 1'b1;
      if (post_start) begin
        post_valid <= 1'b1;
        post_tag   <= any_post_tag;
      end
      if (post_fire) begin
        post_valid <= 1'b0;
        got_post[post_tag] <= 1'b1;
      end

      // nd_cq: takes records, asks for replays, frees tags
      if (rec_fire && !tags_rec_replay) begin
        recorded[tags_rec_tag]  <= 1'b1;
        open[seq[tags_rec_tag]] <= 1'b0;
      end
      if (rec_fire && tags_rec_replay) rpl_wait <= 1'b0;
      if (rpl_start) begin
        rpl_valid <= 1'b1;
        rpl_tag   <= any_rpl_tag;
      end
      if (rpl_fire) begin
        rpl_valid <= 1'b0;
        rpl_wait <= 1'b1;
        rpl_wait_tag <= rpl_tag;
      end
      if (free_valid) begin
        known[any_free_tag] <= 1'b0;
        be_sent[any_free_tag] <= 1'b0;
        pwl_sent[any_free_tag] <= 1'b0;
        pwl_hold[any_free_tag] <= 1'b0;
        reported[any_free_tag] <= 1'b0;
        rjob_sent[any_free_tag] <= 1'b0;
        mb_sent[any_free_tag] <= 1'b0;
        got_be[any_free_tag] <= 1'b0;
        got_mover[any_free_tag] <= 1'b0;
        got_post[any_free_tag] <= 1'b0;
        recorded[any_free_tag] <= 1'b0;
        failed[any_free_tag] <= 1'b0;
      end
    end
  end

  // ---- RTL state: strengthening invariants for the unbounded proofs ----
  // These name registers inside nd_tags: the free-tag allocator and its FIFO,
  // the dispatch stages and the held Reads, the event registers, the join
  // vectors, the record register, the fix pass and the record table. They
  // must follow any change to those units.
  wire [3:0] alloc_fresh = u_tags.u_alloc.tags_alloc_fresh_q;
  wire alloc_pop = u_tags.u_alloc.tags_alloc_pop_q;
  wire alloc_quiet = u_tags.u_alloc.tags_alloc_drop_q == '0;
  wire [1:0] free_stage_count = u_tags.u_alloc.u_free_fifo.stage_count_q;
  wire [TAG_W-1:0] free_stage_head = u_tags.u_alloc.u_free_fifo.stage_head_q;
  wire [TAG_W-1:0] free_stage_tail = u_tags.u_alloc.u_free_fifo.stage_tail_q;
  wire free_read_pending = u_tags.u_alloc.u_free_fifo.read_pending_q;
  wire [TAG_W-1:0] free_read_data = u_tags.u_alloc.u_free_fifo.u_ram.g_flops.rd_data_q;
  wire [3:0] free_ram_count = u_tags.u_alloc.u_free_fifo.ram_count_q;
  wire [TAG_W-1:0] free_ram_rd_ptr = u_tags.u_alloc.u_free_fifo.rd_ptr_q;
  logic [NUM_TAGS-1:0][TAG_W-1:0] free_ram;
  for (genvar i = 0; i < NUM_TAGS; i++) begin : g_free_ram
    assign free_ram[i] = u_tags.u_alloc.u_free_fifo.u_ram.g_flops.mem[i];
  end

  wire dispatch_run = u_tags.u_dispatch.tags_run_q;
  wire [31:0] attach_ns = u_tags.u_dispatch.tags_attach_q;
  wire [5:0] attach_func = u_tags.u_dispatch.tags_attach_func_q;

  wire s1_valid = u_tags.u_dispatch.tags_s1_valid_q;
  wire s1_pf = u_tags.u_dispatch.tags_s1_func_q == 6'd0 &&
      u_tags.u_dispatch.tags_s1_local_qid_q == 8'd1 && !u_tags.u_dispatch.tags_s1_epoch_q;
  wire s2_pf = u_tags.u_dispatch.tags_s2_func_q == 6'd0;
  wire s1_written = u_tags.u_dispatch.tags_s1_written_q;
  wire s1_pwl_done = u_tags.u_dispatch.tags_s1_pwl_done_q;
  wire s1_hold = u_tags.u_dispatch.tags_s1_hold_q;
  wire [TAG_W-1:0] s1_tag = u_tags.u_dispatch.tags_s1_tag_q;
  wire [1:0] s1_route = u_tags.u_dispatch.tags_s1_route_q;
  wire s1_copies_ok = u_tags.u_dispatch.tags_s1_mb_q == (s1_route == R_MB) &&
      u_tags.u_dispatch.tags_s1_mover_q == (s1_route == R_READ || s1_route == R_WRITE);
  wire [511:0] s1_sqe = u_tags.u_dispatch.tags_s1_sqe_q;
  wire s2_valid = u_tags.u_dispatch.tags_s2_valid_q;
  wire [TAG_W-1:0] s2_tag = u_tags.u_dispatch.tags_s2_tag_q;
  wire [1:0] s2_route = u_tags.u_dispatch.tags_s2_route_q;
  wire [7:0] s2_cmd = u_tags.u_dispatch.tags_s2_slba_q[7:0];

  // A word of the held command RAM is NSID, SLBA, NLB and FUA, so the SLBA
  // starts above the nine NLB bits of MDTS and the FUA bit.
  localparam int HOLD_SLBA_LSB = 10;
  localparam int HOLD_FUNC_LSB = 80;
  wire [NUM_TAGS-1:0] hold_held = u_tags.u_dispatch.u_hold.tags_hold_held_q;
  wire [NUM_TAGS-1:0] hold_reported = u_tags.u_dispatch.u_hold.tags_hold_reported_q;
  wire hold_first_valid = u_tags.u_dispatch.u_hold.tags_hold_first_valid_q;
  wire [TAG_W-1:0] hold_first_tag = u_tags.u_dispatch.u_hold.tags_hold_first_tag_q;
  wire hold_take = u_tags.u_dispatch.u_hold.tags_hold_take_q;
  wire [TAG_W-1:0] hold_take_tag = u_tags.u_dispatch.u_hold.tags_hold_take_tag_q;
  wire pick_take = u_tags.u_dispatch.u_hold.u_pick.g_flat_rr.group_pick_take_q;
  wire [TAG_W-1:0] pick_take_tag = u_tags.u_dispatch.u_hold.u_pick.g_flat_rr.group_pick_take_bit_q;
  wire back_valid = u_tags.u_dispatch.u_hold.tags_hold_back_valid_q;
  wire [TAG_W-1:0] back_tag = u_tags.u_dispatch.u_hold.tags_hold_back_tag_q;
  wire [7:0] back_cmd = u_tags.u_dispatch.u_hold.u_ram.g_flops.rd_data_q[HOLD_SLBA_LSB+:8];
  wire [5:0] back_func = u_tags.u_dispatch.u_hold.u_ram.g_flops.rd_data_q[HOLD_FUNC_LSB+:6];
  logic [NUM_TAGS-1:0][7:0] hold_cmd;
  logic [NUM_TAGS-1:0][5:0] hold_func;
  for (genvar i = 0; i < NUM_TAGS; i++) begin : g_hold
    assign hold_cmd[i]  = u_tags.u_dispatch.u_hold.u_ram.g_flops.mem[i][HOLD_SLBA_LSB+:8];
    assign hold_func[i] = u_tags.u_dispatch.u_hold.u_ram.g_flops.mem[i][HOLD_FUNC_LSB+:6];
  end

  wire ev_be_valid = u_tags.u_join.u_event.tags_ev_be_valid_q;
  wire [TAG_W-1:0] ev_be_tag = u_tags.u_join.u_event.tags_ev_be_tag_q;
  wire ev_post_valid = u_tags.u_join.u_event.tags_ev_post_valid_q;
  wire [TAG_W-1:0] ev_post_tag = u_tags.u_join.u_event.tags_ev_post_tag_q;
  wire ev_rdma_valid = u_tags.u_join.u_event.tags_ev_rdma_valid_q;
  wire [TAG_W-1:0] ev_rdma_tag = u_tags.u_join.u_event.tags_ev_rdma_tag_q;
  wire ev_wdma_valid = u_tags.u_join.u_event.tags_ev_wdma_valid_q;
  wire [TAG_W-1:0] ev_wdma_tag = u_tags.u_join.u_event.tags_ev_wdma_tag_q;
  wire ev_hot_ok = u_tags.u_join.u_event.tags_ev_be_hot_q == NUM_TAGS'(1) << ev_be_tag &&
      u_tags.u_join.u_event.tags_ev_post_hot_q == NUM_TAGS'(1) << ev_post_tag &&
      u_tags.u_join.u_event.tags_ev_rdma_hot_q == NUM_TAGS'(1) << ev_rdma_tag &&
      u_tags.u_join.u_event.tags_ev_wdma_hot_q == NUM_TAGS'(1) << ev_wdma_tag;
  wire ev_quiet = !u_tags.u_join.u_event.tags_ev_xfer_valid_q &&
      !u_tags.u_join.u_event.tags_ev_abort_all_q && !u_tags.u_join.u_event.tags_ev_rdma_fw_q &&
      !u_tags.u_join.u_event.tags_ev_wdma_fw_q &&
      u_tags.u_join.u_event.tags_grant_q == !(ev_rdma_valid && u_tags.u_join.u_event.tags_ev_rdma_err_q);

  wire [NUM_TAGS-1:0] join_live = u_tags.u_join.u_finish.tags_join_live_q;
  wire [NUM_TAGS-1:0] join_wait_be = u_tags.u_join.u_finish.tags_join_wait_be_q;
  wire [NUM_TAGS-1:0] join_wait_mover = u_tags.u_join.u_finish.tags_join_wait_mover_q;
  wire [NUM_TAGS-1:0] join_wait_post = u_tags.u_join.u_finish.tags_join_wait_post_q;
  wire [NUM_TAGS-1:0] join_waiting = join_wait_be | join_wait_mover | join_wait_post;
  wire join_no_xfer = u_tags.u_join.u_finish.tags_join_xfer_h2d_q == '0 &&
      u_tags.u_join.u_finish.tags_join_xfer_d2h_q == '0;
  wire [NUM_TAGS-1:0] join_pend = u_tags.u_join.u_finish.tags_join_pend_q;

  wire rec_reg_valid = u_tags.u_join.u_record.tags_rec_valid_q;
  wire rec_reg_replay = u_tags.u_join.u_record.tags_rec_replay_q;
  wire [TAG_W-1:0] rec_reg_tag = u_tags.u_join.u_record.tags_rec_tag_q;
  wire fix_busy = u_tags.u_join.u_record.tags_fix_state_q != 2'd0;
  wire [TAG_W-1:0] fix_tag = u_tags.u_join.u_record.tags_fix_tag_q;
  wire requeue_valid = u_tags.u_join.u_record.tags_requeue_valid_q;
  wire [TAG_W-1:0] requeue_tag = u_tags.u_join.u_record.tags_requeue_tag_q;
  wire [15:0] table_rd_cid = u_tags.u_join.u_record.u_table_a.u_ram.g_flops.rd_data_q[31:16];
  wire [13:0] table_rd_func = u_tags.u_join.u_record.u_table_a.u_ram.g_flops.rd_data_q[45:32];
  logic [NUM_TAGS-1:0][15:0] table_cid;
  logic [NUM_TAGS-1:0][13:0] table_func;
  for (genvar i = 0; i < NUM_TAGS; i++) begin : g_table
    assign table_cid[i]  = u_tags.u_join.u_record.u_table_a.u_ram.g_flops.mem[i][31:16];
    assign table_func[i] = u_tags.u_join.u_record.u_table_a.u_ram.g_flops.mem[i][45:32];
  end
  // ---- end of RTL state ----

  wire [7:0] s1_cmd = s1_sqe[23:16];
  wire s1_image_ok = s1_sqe == sqe_image(s1_cmd);
  wire s1_held = held(s1_cmd);
  wire s1_mover = mover(s1_route);
  wire s2_held = held(s2_cmd);
  wire s1_route_ok = s1_route == route_of(s1_cmd[1:0]);
  wire s2_route_ok = s2_route == route_of(s2_cmd[1:0]);

  // Free tags, oldest first: the stage of the free FIFO, a RAM read on its
  // way to the stage, then the RAM. The head that the allocator has just
  // handed out is still in the stage for one cycle, while it pops.
  logic [NUM_TAGS+2:0] free_valid_at;
  logic [NUM_TAGS+2:0][TAG_W-1:0] free_tag_at;
  always_comb begin
    free_valid_at = '0;
    free_tag_at = '0;
    free_valid_at[0] = free_stage_count != '0 && !alloc_pop;
    free_tag_at[0] = free_stage_head;
    free_valid_at[1] = free_stage_count == 2'd2;
    free_tag_at[1] = free_stage_tail;
    free_valid_at[2] = free_read_pending;
    free_tag_at[2] = free_read_data;
    for (int i = 0; i < NUM_TAGS; i++) begin
      free_valid_at[3+i] = i < free_ram_count;
      free_tag_at[3+i]   = free_ram[TAG_W'(free_ram_rd_ptr+i)];
    end
  end

  // where each tag is ahead of the back end or the mailbox, and its command
  logic [NUM_TAGS-1:0] in_s1;
  logic [NUM_TAGS-1:0] in_s2;
  logic [NUM_TAGS-1:0] in_back;
  logic [NUM_TAGS-1:0] in_hold;
  logic [NUM_TAGS-1:0][7:0] cmd_at;
  logic [NUM_TAGS-1:0][3:0] seq_at;
  logic [NUM_TAGS-1:0][1:0] route_at;
  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      in_s1[t]   = s1_valid && s1_tag == t;
      in_s2[t]   = s2_valid && s2_tag == t;
      in_back[t] = back_valid && back_tag == t;
      in_hold[t] = hold_held[t] || in_back[t];
      cmd_at[t]  = in_s1[t] ? s1_cmd : in_s2[t] ? s2_cmd : in_back[t] ? back_cmd :
          hold_held[t] ? hold_cmd[t] : cmd[t];
      seq_at[t]  = seq_of(cmd_at[t]);
      route_at[t] = in_s1[t] ? s1_route : in_s2[t] ? s2_route : route_of(kind_of(cmd_at[t]));
    end
  end

  // Every tag is exactly one of: not yet counted out, in the free FIFO, or in
  // use (taken into stage 1, or live in the join).
  logic inv_alloc_ok;
  always_comb begin
    inv_alloc_ok = alloc_quiet && alloc_fresh <= 4'd8 &&
        (!alloc_pop || (free_stage_count != '0 && s1_valid && s1_tag == free_stage_head));
    for (int t = 0; t < NUM_TAGS; t++) begin
      logic fresh;
      logic used;
      logic [3:0] free_count;
      fresh = t >= alloc_fresh;
      used = join_live[t] || in_s1[t];
      free_count = '0;
      for (int i = 0; i < NUM_TAGS + 3; i++) begin
        if (free_valid_at[i] && free_tag_at[i] == t) free_count = free_count + 4'd1;
      end
      if ({3'd0, fresh} + {3'd0, used} + free_count != 4'd1) inv_alloc_ok = 1'b0;
    end
  end
  always_comb begin
    if (rst_n) begin
      inv_alloc : assert (inv_alloc_ok);
    end
  end

  // The NS_ATTACH word of the PF is loaded in the cycle that starts the
  // dispatch, and no SQE of another function ever stalls it.
  wire inv_attach_ok = attach_func == 6'd0 && (!dispatch_run || attach_ns == 32'hFFFF_FFFF);
  always_comb begin
    if (rst_n) begin
      inv_attach : assert (inv_attach_ok);
    end
  end

  // The PF is never stopped, so no stop bit is registered and stage 1 holds
  // no dropped SQE.
  wire inv_stop_ok = !u_tags.u_dispatch.tags_stop_q && !u_tags.u_dispatch.tags_s1_drop_q;
  always_comb begin
    if (rst_n) begin
      inv_stop : assert (inv_stop_ok);
    end
  end

  // No list read waits on AR in this proof, so neither the copy of the read
  // multiplexer's register nor the list wait of the join is ever set.
  wire inv_list_ok = !u_tags.u_join.u_event.tags_ev_list_valid_q &&
      !u_tags.u_join.u_finish.tags_list_wait_valid_q && !u_tags.u_join.u_finish.tags_list_push_q;
  always_comb begin
    if (rst_n) begin
      inv_list : assert (inv_list_ok);
    end
  end

  // Every command is the PF's: function 0 and local SQID 1 in stage 1, the
  // function in stage 2, the held command RAM and the record table (local
  // SQID above the function), and on every output that carries them.
  localparam logic [13:0] TABLE_PF = {8'd1, 6'd0};
  logic inv_func_ok;
  always_comb begin
    inv_func_ok = (!s1_valid || s1_pf) && (!s2_valid || s2_pf) &&
        (!back_valid || back_func == 6'd0) && (!rec_reg_valid || table_rd_func == TABLE_PF) &&
        (!be_cmd_valid || be_cmd_func == 6'd0) && (!tags_pwl_valid || tags_pwl_func == 6'd0) &&
        (!tags_rjob_valid || tags_rjob_func == 6'd0) &&
        (!tags_mb_valid || (tags_mb_func == 6'd0 && tags_mb_local_sqid == 8'd1)) &&
        (!tags_rec_valid || tags_rec_local_sqid == 8'd1);
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (hold_held[t] && hold_func[t] != 6'd0) inv_func_ok = 1'b0;
      if (join_live[t] && table_func[t] != TABLE_PF) inv_func_ok = 1'b0;
    end
  end
  always_comb begin
    if (rst_n) begin
      inv_func : assert (inv_func_ok);
    end
  end

  // Dispatch: stage 1 holds the image of its SQE and a tag that has no table
  // entry yet or has just been written, stage 2 and the held Reads live
  // tags, and none of them has gone to the back end or the mailbox. Every
  // command not yet recorded has an open SQE of its own.
  logic inv_dispatch_ok;
  always_comb begin
    inv_dispatch_ok = !(sqe_valid && open[sqe_seq]);
    if (s1_valid && !(s1_copies_ok && s1_image_ok && !known[s1_tag] &&
        join_live[s1_tag] == s1_written && !in_s2[s1_tag]))
      inv_dispatch_ok = 1'b0;
    if (s2_valid && !(!known[s2_tag] && join_live[s2_tag] && s2_route != R_MB &&
        join_wait_be[s2_tag]))
      inv_dispatch_ok = 1'b0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      logic busy_t;
      busy_t = in_s1[t] || (join_live[t] && !recorded[t]);
      if (known[t] && !(join_live[t] && !in_s1[t] && !in_s2[t] && !in_hold[t]))
        inv_dispatch_ok = 1'b0;
      if (busy_t && !open[seq_at[t]]) inv_dispatch_ok = 1'b0;
      for (int u = t + 1; u < NUM_TAGS; u++) begin
        if (busy_t && (in_s1[u] || (join_live[u] && !recorded[u])) && seq_at[t] == seq_at[u])
          inv_dispatch_ok = 1'b0;
      end
      if ((be_sent[t] || mb_sent[t] || recorded[t]) && !known[t]) inv_dispatch_ok = 1'b0;
    end
  end
  always_comb begin
    if (rst_n) begin
      inv_dispatch : assert (inv_dispatch_ok);
    end
  end

  // Held Reads: a held Read leaves stage 1 in the cycle of its pointer load
  // and is then held, taken, in the read-back register, in stage 2 or sent,
  // one at a time, with its command in the RAM word of its tag or in the RAM
  // output while it is read back. Its reported bit, or the report register
  // ahead of it, is set exactly when the walker has reported it and it is
  // still held, and a taken Read keeps both bits for the cycle of its RAM
  // read.
  logic inv_hold_ok;
  always_comb begin
    inv_hold_ok = !(back_valid && hold_take) && pick_take == hold_take &&
        (!hold_take || (pick_take_tag == hold_take_tag && hold_held[hold_take_tag] &&
                        hold_reported[hold_take_tag]));
    if (s1_valid && s1_hold != s1_held) inv_hold_ok = 1'b0;
    if (s1_valid && s1_pwl_done && !(s1_written && s1_mover && !s1_hold)) inv_hold_ok = 1'b0;
    if (s2_valid && s2_held && !reported[s2_tag]) inv_hold_ok = 1'b0;
    if (hold_first_valid && !(hold_held[hold_first_tag] && !hold_reported[hold_first_tag] &&
        reported[hold_first_tag]))
      inv_hold_ok = 1'b0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (in_hold[t] && !(join_live[t] && !in_s1[t] && !in_s2[t] && held(cmd_at[t]) &&
          pwl_hold[t]))
        inv_hold_ok = 1'b0;
      if (hold_held[t] && in_back[t]) inv_hold_ok = 1'b0;
      if ((in_back[t] || known[t]) && pwl_hold[t] && !reported[t]) inv_hold_ok = 1'b0;
      if (hold_reported[t] && !(hold_held[t] && reported[t])) inv_hold_ok = 1'b0;
      if (hold_held[t] && reported[t] && !hold_reported[t] &&
          !(hold_first_valid && hold_first_tag == t))
        inv_hold_ok = 1'b0;
    end
  end
  always_comb begin
    if (rst_n) begin
      inv_hold : assert (inv_hold_ok);
    end
  end

  // the nd_cq and firmware models only name recorded or posted tags
  wire inv_model_ok = (!rpl_valid || recorded[rpl_tag]) && (!rpl_wait || recorded[rpl_wait_tag]) &&
      !(rpl_valid && rpl_wait) && (!post_valid || (mb_sent[post_tag] && !got_post[post_tag])) &&
      (!(rec_reg_valid && rec_reg_replay) || (rpl_wait && rpl_wait_tag == rec_reg_tag));
  always_comb begin
    if (rst_n) begin
      inv_model : assert (inv_model_ok);
    end
  end

  // Each live tag waits for exactly the events of its route that have not
  // reached the join, counting one still in the event registers as not
  // reached, and the models send each event only once. The pointer load
  // goes out from stage 1, before a Read or Write leaves it, and asks for a
  // report exactly for a held Read.
  logic inv_events_ok;
  always_comb begin
    inv_events_ok = ev_quiet && (!s1_valid || s1_route_ok) && (!s2_valid || s2_route_ok);
    if (ev_be_valid && !(join_live[ev_be_tag] && got_be[ev_be_tag])) inv_events_ok = 1'b0;
    if (ev_post_valid && !(join_live[ev_post_tag] && got_post[ev_post_tag])) inv_events_ok = 1'b0;
    if (ev_rdma_valid && !(join_live[ev_rdma_tag] && rjob_sent[ev_rdma_tag] &&
        got_mover[ev_rdma_tag]))
      inv_events_ok = 1'b0;
    if (ev_wdma_valid && !(join_live[ev_wdma_tag] && be_sent[ev_wdma_tag] &&
        kind[ev_wdma_tag] == K_READ && got_mover[ev_wdma_tag]))
      inv_events_ok = 1'b0;
    if (ev_rdma_valid && ev_wdma_valid && ev_rdma_tag == ev_wdma_tag) inv_events_ok = 1'b0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      logic [1:0] route;
      logic be_now;
      logic post_now;
      logic mover_now;
      route = route_at[t];
      be_now = ev_be_valid && ev_be_tag == t;
      post_now = ev_post_valid && ev_post_tag == t;
      mover_now = (ev_rdma_valid && ev_rdma_tag == t) || (ev_wdma_valid && ev_wdma_tag == t);
      if (join_live[t]) begin
        if (!(in_s1[t] || in_s2[t] || in_hold[t] || known[t])) inv_events_ok = 1'b0;
        if (join_wait_be[t] != (route != R_MB && (!got_be[t] || be_now))) inv_events_ok = 1'b0;
        if (join_wait_post[t] != (route == R_MB && (!got_post[t] || post_now)))
          inv_events_ok = 1'b0;
        if (join_wait_mover[t] != (mover(route) && (!got_mover[t] || mover_now)))
          inv_events_ok = 1'b0;
        if (got_mover[t] && !(route == R_WRITE ? rjob_sent[t] : route == R_READ && be_sent[t]))
          inv_events_ok = 1'b0;
        if (rjob_sent[t] && !(route == R_WRITE && !in_s1[t])) inv_events_ok = 1'b0;
        if (pwl_sent[t] && !mover(route)) inv_events_ok = 1'b0;
        if (!in_s1[t] && mover(route) && !pwl_sent[t]) inv_events_ok = 1'b0;
        if (in_s1[t] && pwl_sent[t] != s1_pwl_done) inv_events_ok = 1'b0;
        if (known[t] && (be_sent[t] == mb_sent[t] || mb_sent[t] != (route == R_MB)))
          inv_events_ok = 1'b0;
      end else if (known[t] || be_sent[t] || pwl_sent[t] || rjob_sent[t] || mb_sent[t] ||
                   got_be[t] || got_mover[t] || got_post[t]) begin
        inv_events_ok = 1'b0;
      end
      if ((got_be[t] && !be_sent[t]) || (got_post[t] && !mb_sent[t])) inv_events_ok = 1'b0;
      if (pwl_hold[t] != (pwl_sent[t] && held(cmd_at[t]))) inv_events_ok = 1'b0;
      if (reported[t] && !pwl_hold[t]) inv_events_ok = 1'b0;
    end
  end
  always_comb begin
    if (rst_n) begin
      inv_events : assert (inv_events_ok);
    end
  end

  // Join: a live tag that has not been dispatched still waits for its back
  // end done or its mailbox post, and events name dispatched tags. A live tag
  // that waits for nothing is in exactly one place on its way to nd_cq: the
  // pending vector, the fix pass of its status, the requeue register, the
  // record register, or recorded.
  logic inv_join_ok;
  always_comb begin
    inv_join_ok = join_no_xfer && ev_hot_ok && (!ev_be_valid || be_sent[ev_be_tag]) &&
        (!ev_post_valid || mb_sent[ev_post_tag]);
    for (int t = 0; t < NUM_TAGS; t++) begin
      logic [2:0] places;
      places = {2'd0, join_pend[t]} + {2'd0, fix_busy && fix_tag == t} +
          {2'd0, requeue_valid && requeue_tag == t} +
          {2'd0, rec_reg_valid && !rec_reg_replay && rec_reg_tag == t} + {2'd0, recorded[t]};
      if (join_live[t] && !known[t] && !join_wait_be[t] && !join_wait_post[t]) inv_join_ok = 1'b0;
      if (!join_live[t] && join_waiting[t]) inv_join_ok = 1'b0;
      if (places != ((join_live[t] && !join_waiting[t]) ? 3'd1 : 3'd0)) inv_join_ok = 1'b0;
      if (rec_reg_valid && rec_reg_replay && rec_reg_tag == t && !recorded[t]) inv_join_ok = 1'b0;
    end
  end
  always_comb begin
    if (rst_n) begin
      inv_join : assert (inv_join_ok);
    end
  end

  // The record table holds the CID of every live tag, and the record
  // register shows the entry of its own tag.
  logic inv_table_ok;
  always_comb begin
    inv_table_ok = !rec_reg_valid || table_rd_cid == {8'd0, cmd_at[rec_reg_tag]};
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (join_live[t] && table_cid[t] != {8'd0, cmd_at[t]}) inv_table_ok = 1'b0;
    end
  end
  always_comb begin
    if (rst_n) begin
      inv_table : assert (inv_table_ok);
    end
  end

  // what the record of each tag must wait for, by its opcode
  logic [NUM_TAGS-1:0] complete;
  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      case (kind[t])
        K_READ, K_WRITE: complete[t] = known[t] && got_be[t] && got_mover[t];
        K_FLUSH: complete[t] = known[t] && got_be[t];
        default: complete[t] = known[t] && got_post[t];
      endcase
    end
  end

  wire fresh = tags_rec_valid && !tags_rec_replay;
  wire [3:0] rec_seq = seq[tags_rec_tag];

  // no completion ahead of its data or of any other awaited event
  record_after_events :
  assert property (@(posedge clk) !(rst_n && fresh) || complete[tags_rec_tag]);

  // once per allocation, for its own SQE
  record_once :
  assert property (@(posedge clk) !(rst_n && fresh) || !recorded[tags_rec_tag]);
  record_of_open_sqe :
  assert property (@(posedge clk) !(rst_n && fresh && known[tags_rec_tag]) ||
      (tags_rec_cid == {8'd0, cmd[tags_rec_tag]} && open[rec_seq]));

  // a replay answers the request in flight
  replay_answers_request :
  assert property (@(posedge clk) !(rst_n && tags_rec_valid && tags_rec_replay) ||
      (rpl_wait && tags_rec_tag == rpl_wait_tag));

  // each SQE dispatched once, on the route of its opcode, and a held Read
  // only after its first list line was reported
  dispatch_of_open_sqe :
  assert property (@(posedge clk) !(rst_n && be_fire) || (open[be_seq] && !known[be_tag]));
  dispatch_after_report :
  assert property (@(posedge clk) !(rst_n && be_fire && be_held) || reported[be_tag]);
  dispatch_route :
  assert property (@(posedge clk) !(rst_n && be_fire) ||
      (be_cmd_read == (be_kind == K_READ) && be_cmd_write == (be_kind == K_WRITE) &&
       be_cmd_flush == (be_kind == K_FLUSH)));
  mailbox_of_open_sqe :
  assert property (@(posedge clk) !(rst_n && mb_fire) ||
      (open[mb_seq] && !known[tags_mb_tag] && mb_kind == K_FW));


  // reach of the harness, for a run in cover mode
  cover_held_dispatch :
  cover property (@(posedge clk) rst_n && be_fire && be_held);
  cover_report_at_load :
  cover property (@(posedge clk) rst_n && first_valid && first_at_load);
  cover_fixed_record :
  cover property (@(posedge clk) rst_n && rec_fire && !tags_rec_replay && failed[tags_rec_tag]);
  cover_requeue :
  cover property (@(posedge clk) rst_n && requeue_valid);
  cover_replay :
  cover property (@(posedge clk) rst_n && rec_fire && tags_rec_replay);

endmodule
