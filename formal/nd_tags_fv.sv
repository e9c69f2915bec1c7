// Completion join proof: nd_tags with eight tags between free models of
// sqfetch, the back end, the movers, firmware and nd_cq

module nd_tags_fv (
    input logic clk,
    input logic any_sqe,
    input logic [1:0] any_kind,
    input logic any_pwl_ready,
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

  // command kinds, carried in the CID next to a sequence number
  localparam logic [1:0] K_READ = 2'd0;
  localparam logic [1:0] K_WRITE = 2'd1;
  localparam logic [1:0] K_FLUSH = 2'd2;
  localparam logic [1:0] K_FW = 2'd3;

  logic boot = 1'b0;
  always_ff @(posedge clk) boot <= 1'b1;
  wire rst_n = boot;

  // SQE of the sqfetch model: I/O SQ 1, namespace 1, one block, PRP. The
  // SLBA repeats the CID so that the back end command names its SQE.
  logic sqe_valid;
  logic [3:0] sqe_seq;
  logic [1:0] sqe_kind;
  wire [15:0] sqe_cid = {10'd0, sqe_seq, sqe_kind};
  logic [511:0] sqe_data;
  always_comb begin
    sqe_data = '0;
    case (sqe_kind)
      K_READ:  sqe_data[7:0] = 8'h02;
      K_WRITE: sqe_data[7:0] = 8'h01;
      K_FLUSH: sqe_data[7:0] = 8'h00;
      default: sqe_data[7:0] = 8'h05;
    endcase
    sqe_data[31:16]   = sqe_cid;
    sqe_data[63:32]   = 32'd1;
    sqe_data[383:320] = {48'd0, sqe_cid};
  end

  logic sqfetch_sqe_ready;
  logic be_cmd_valid;
  logic [9:0] be_cmd_tag;
  logic be_cmd_read;
  logic be_cmd_write;
  logic be_cmd_flush;
  logic [63:0] be_cmd_slba;
  logic be_done_ready;
  logic tags_pwl_valid;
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

  // environment registers
  logic post_valid;
  logic [TAG_W-1:0] post_tag;
  logic rpl_valid;
  logic [TAG_W-1:0] rpl_tag;
  logic rpl_wait;
  logic [TAG_W-1:0] rpl_wait_tag;

  // per-tag reference state
  logic [NUM_TAGS-1:0] known;
  logic [NUM_TAGS-1:0][1:0] kind;
  logic [NUM_TAGS-1:0][3:0] seq;
  logic [NUM_TAGS-1:0] be_sent;
  logic [NUM_TAGS-1:0] rjob_sent;
  logic [NUM_TAGS-1:0] mb_sent;
  logic [NUM_TAGS-1:0] got_be;
  logic [NUM_TAGS-1:0] got_mover;
  logic [NUM_TAGS-1:0] got_post;
  logic [NUM_TAGS-1:0] recorded;
  logic [15:0] open;

  // events, each only where the contract of its source allows it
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
  wire be_fire = be_cmd_valid && any_be_ready;
  wire rjob_fire = tags_rjob_valid && any_rjob_ready;
  wire mb_fire = tags_mb_valid && any_mb_ready;
  wire rec_fire = tags_rec_valid && any_rec_ready;
  wire rpl_fire = rpl_valid && cq_rpl_ready;

  wire [TAG_W-1:0] be_tag = be_cmd_tag[TAG_W-1:0];
  wire [1:0] be_kind = be_cmd_slba[1:0];
  wire [3:0] be_seq = be_cmd_slba[5:2];
  wire [1:0] mb_kind = tags_mb_sqe[17:16];
  wire [3:0] mb_seq = tags_mb_sqe[21:18];

  nd_tags #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD)
  ) u_tags (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_clear            (1'b0),
      .ctl_abort_all        (1'b0),
      .ctl_sq_abort_valid   (1'b0),
      .ctl_sq_abort_qid     (8'd0),
      .ctl_sq_abort_clear   (1'b0),
      .regs_ns_active       (32'h0000_0001),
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
      .tags_pwl_tag         (),
      .tags_pwl_dptr        (),
      .tags_pwl_sgl         (),
      .tags_pwl_len         (),
      .tags_pwl_hold        (),
      .ptrwalk_first_valid  (1'b0),
      .ptrwalk_first_tag    (3'd0),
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
      .tags_rec_valid       (tags_rec_valid),
      .tags_rec_ready       (any_rec_ready),
      .tags_rec_replay      (tags_rec_replay),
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
      rjob_sent <= '0;
      mb_sent <= '0;
      got_be <= '0;
      got_mover <= '0;
      got_post <= '0;
      recorded <= '0;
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
      end

      // dispatch names the SQE of each tag
      if (be_fire) begin
        known[be_tag] <= 1'b1;
        kind[be_tag] <= be_kind;
        seq[be_tag] <= be_seq;
        be_sent[be_tag] <= 1'b1;
      end
      if (rjob_fire) rjob_sent[tags_rjob_tag] <= 1'b1;
      if (mb_fire) begin
        known[tags_mb_tag] <= 1'b1;
        kind[tags_mb_tag] <= mb_kind;
        seq[tags_mb_tag] <= mb_seq;
        mb_sent[tags_mb_tag] <= 1'b1;
      end

      // awaited events
      if (be_done_valid) got_be[any_be_tag] <= 1'b1;
      if (rdma_fin_valid) got_mover[any_rdma_tag] <= 1'b1;
      if (wdma_fin_valid) got_mover[any_wdma_tag] <= 1'b1;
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
        rjob_sent[any_free_tag] <= 1'b0;
        mb_sent[any_free_tag] <= 1'b0;
        got_be[any_free_tag] <= 1'b0;
        got_mover[any_free_tag] <= 1'b0;
        got_post[any_free_tag] <= 1'b0;
        recorded[any_free_tag] <= 1'b0;
      end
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
  wire [15:0] rec_cid_exp = {10'd0, rec_seq, kind[tags_rec_tag]};

  // no completion ahead of its data or of any other awaited event
  record_after_events :
  assert property (@(posedge clk) !(rst_n && fresh) || complete[tags_rec_tag]);

  // once per allocation, for its own SQE
  record_once :
  assert property (@(posedge clk) !(rst_n && fresh) || !recorded[tags_rec_tag]);
  record_of_open_sqe :
  assert property (@(posedge clk) !(rst_n && fresh && known[tags_rec_tag]) ||
      (tags_rec_cid == rec_cid_exp && open[rec_seq]));

  // a replay answers the request in flight
  replay_answers_request :
  assert property (@(posedge clk) !(rst_n && tags_rec_valid && tags_rec_replay) ||
      (rpl_wait && tags_rec_tag == rpl_wait_tag));

  // each SQE dispatched once, on the route of its opcode
  dispatch_of_open_sqe :
  assert property (@(posedge clk) !(rst_n && be_fire) || (open[be_seq] && !known[be_tag]));
  dispatch_route :
  assert property (@(posedge clk) !(rst_n && be_fire) ||
      (be_cmd_read == (be_kind == K_READ) && be_cmd_write == (be_kind == K_WRITE) &&
       be_cmd_flush == (be_kind == K_FLUSH)));
  mailbox_of_open_sqe :
  assert property (@(posedge clk) !(rst_n && mb_fire) ||
      (open[mb_seq] && !known[tags_mb_tag] && mb_kind == K_FW));

endmodule
