// Device-to-host mover. Packets from the back end and the firmware buffer
// are queued as whole beats, and we ask the walker for the bytes of a packet
// that have already arrived, one segment request at a time. nd_wdma_pack
// realigns every segment to its host address and assembles bursts that never
// cross 512 bytes, and nd_wdma_wr issues them. Its write tracker reports the
// finish of each command on the B responses of that command's own writes.

module nd_wdma (
    clk,
    rst_n,
    ctl_clear,
    d2h_tvalid,
    d2h_tready,
    d2h_tdata,
    d2h_tlast,
    d2h_tid,
    regs_fws_tvalid,
    regs_fws_tready,
    regs_fws_tdata,
    regs_fws_tlast,
    regs_fws_tid,
    tags_abort_vec,
    ctl_func_stop,
    wdma_seg_req_valid,
    wdma_seg_req_ready,
    wdma_seg_req_tag,
    wdma_seg_req_max,
    wdma_seg_rsp_valid,
    wdma_seg_rsp_ready,
    wdma_seg_rsp_addr,
    wdma_seg_rsp_len,
    wdma_seg_rsp_last,
    wdma_seg_rsp_bucket,
    wdma_seg_rsp_err,
    wdma_seg_rsp_sc,
    wdma_seg_rsp_func,
    wdma_awvalid,
    wdma_awready,
    wdma_awaddr,
    wdma_awlen,
    wdma_awuser,
    wdma_wvalid,
    wdma_wready,
    wdma_wdata,
    wdma_wstrb,
    wdma_wlast,
    wdma_bvalid,
    wdma_bresp,
    wdma_fin_valid,
    wdma_fin_tag,
    wdma_fin_fw,
    wdma_fin_err,
    wdma_fin_sc,
    wdma_idle
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  localparam BEAT_SHIFT = 5;
  localparam IN_DEPTH = 64;
  localparam PKT_DEPTH = 4;
  localparam SEG_DEPTH = 4;
  localparam PKT_BEATS_W = 8;
  localparam [PKT_BEATS_W-1:0] PKT_BEATS_MAX = 8'd128;
  localparam [SEG_W-1:0] REQ_THRESHOLD = 13'd1024;
  localparam IN_CNT_W = $clog2(IN_DEPTH + 1);
  localparam PKT_CNT_W = $clog2(PKT_DEPTH + 1);
  localparam SEG_CNT_W = $clog2(SEG_DEPTH + 1);
  localparam D2H_W = DATA_W + 1 + BE_TAG_W;
  localparam FWS_W = DATA_W + 1 + TAG_W;
  localparam IN_W = DATA_W + 1;
  localparam PKT_W = PKT_BEATS_W + TAG_W + 1;
  localparam SEG_FIFO_W = ADDR_W + SEG_W + 1 + 1 + 1 + SC_W + TAG_W + 1 + FUNC_W + 1;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire d2h_tvalid;
  output wire d2h_tready;
  input wire [DATA_W-1:0] d2h_tdata;
  input wire d2h_tlast;
  input wire [BE_TAG_W-1:0] d2h_tid;
  input wire regs_fws_tvalid;
  output wire regs_fws_tready;
  input wire [DATA_W-1:0] regs_fws_tdata;
  input wire regs_fws_tlast;
  input wire [TAG_W-1:0] regs_fws_tid;
  input wire [NUM_TAGS-1:0] tags_abort_vec;
  input wire [NUM_FUNC-1:0] ctl_func_stop;
  output wire wdma_seg_req_valid;
  input wire wdma_seg_req_ready;
  output wire [TAG_W-1:0] wdma_seg_req_tag;
  output wire [SEG_W-1:0] wdma_seg_req_max;
  input wire wdma_seg_rsp_valid;
  output wire wdma_seg_rsp_ready;
  input wire [ADDR_W-1:0] wdma_seg_rsp_addr;
  input wire [SEG_W-1:0] wdma_seg_rsp_len;
  input wire wdma_seg_rsp_last;
  input wire wdma_seg_rsp_bucket;
  input wire wdma_seg_rsp_err;
  input wire [SC_W-1:0] wdma_seg_rsp_sc;
  input wire [FUNC_W-1:0] wdma_seg_rsp_func;
  output wire wdma_awvalid;
  input wire wdma_awready;
  output wire [ADDR_W-1:0] wdma_awaddr;
  output wire [AXI_LEN_W-1:0] wdma_awlen;
  output wire [AXI_USER_W-1:0] wdma_awuser;
  output wire wdma_wvalid;
  input wire wdma_wready;
  output wire [DATA_W-1:0] wdma_wdata;
  output wire [STRB_W-1:0] wdma_wstrb;
  output wire wdma_wlast;
  input wire wdma_bvalid;
  input wire [1:0] wdma_bresp;
  output wire wdma_fin_valid;
  output wire [TAG_W-1:0] wdma_fin_tag;
  output wire wdma_fin_fw;
  output wire wdma_fin_err;
  output wire [SC_W-1:0] wdma_fin_sc;
  output wire wdma_idle;

  // Inputs are refused during reset and for the cycle after it.
  reg run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // input slices
  wire d2h_skid_ready;
  wire fws_skid_ready;
  wire d2h_out_valid;
  wire d2h_out_ready;
  wire [D2H_W-1:0] d2h_out_data;
  wire fws_out_valid;
  wire fws_out_ready;
  wire [FWS_W-1:0] fws_out_data;

  nd_skid #(
      .WIDTH(D2H_W)
  ) u_d2h_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (d2h_tvalid && run_q),
      .in_ready (d2h_skid_ready),
      .in_data  ({d2h_tid, d2h_tlast, d2h_tdata}),
      .out_valid(d2h_out_valid),
      .out_ready(d2h_out_ready),
      .out_data (d2h_out_data)
  );

  nd_skid #(
      .WIDTH(FWS_W)
  ) u_fws_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (regs_fws_tvalid && run_q),
      .in_ready (fws_skid_ready),
      .in_data  ({regs_fws_tid, regs_fws_tlast, regs_fws_tdata}),
      .out_valid(fws_out_valid),
      .out_ready(fws_out_ready),
      .out_data (fws_out_data)
  );

  assign d2h_tready = d2h_skid_ready && run_q;
  assign regs_fws_tready = fws_skid_ready && run_q;

  wire [DATA_W-1:0] d2h_beat_data = d2h_out_data[DATA_W-1:0];
  wire d2h_beat_last = d2h_out_data[DATA_W];
  wire [BE_TAG_W-1:0] d2h_beat_tid = d2h_out_data[DATA_W+1+:BE_TAG_W];
  wire [DATA_W-1:0] fws_beat_data = fws_out_data[DATA_W-1:0];
  wire fws_beat_last = fws_out_data[DATA_W];
  wire [TAG_W-1:0] fws_beat_tid = fws_out_data[DATA_W+1+:TAG_W];

  // source choice, held for a whole packet
  reg in_busy_q;
  reg in_fw_q;
  reg in_prefer_fw_q;
  wire data_in_ready;
  wire pkt_in_ready;

  wire in_pick_fw = in_busy_q ? in_fw_q : (fws_out_valid && (!d2h_out_valid || in_prefer_fw_q));
  wire in_valid = in_pick_fw ? fws_out_valid : d2h_out_valid;
  wire in_last = in_pick_fw ? fws_beat_last : d2h_beat_last;
  wire [DATA_W-1:0] in_data = in_pick_fw ? fws_beat_data : d2h_beat_data;
  wire [TAG_W-1:0] in_tag = in_pick_fw ? fws_beat_tid : d2h_beat_tid[TAG_W-1:0];
  wire in_room = data_in_ready && pkt_in_ready;
  wire in_take = in_valid && in_room;

  assign d2h_out_ready = !in_pick_fw && in_room;
  assign fws_out_ready = in_pick_fw && in_room;

  // beats of the packet coming in
  reg [PKT_BEATS_W-1:0] in_beats_q;
  reg [TAG_W-1:0] in_tag_q;
  reg in_pkt_fw_q;
  wire [PKT_BEATS_W-1:0] in_beats_inc = (in_beats_q == PKT_BEATS_MAX) ? in_beats_q : in_beats_q + 1'b1;
  wire in_first = (in_beats_q == {PKT_BEATS_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_busy_q      <= 1'b0;
      in_fw_q        <= 1'b0;
      in_prefer_fw_q <= 1'b0;
      in_beats_q     <= {PKT_BEATS_W{1'b0}};
      in_tag_q       <= {TAG_W{1'b0}};
      in_pkt_fw_q    <= 1'b0;
    end else if (in_take) begin
      in_busy_q <= !in_last;
      in_fw_q   <= in_pick_fw;
      if (in_last) begin
        in_prefer_fw_q <= !in_pick_fw;
        in_beats_q     <= {PKT_BEATS_W{1'b0}};
      end else begin
        in_beats_q <= in_beats_inc;
      end
      if (in_first) begin
        in_tag_q    <= in_tag;
        in_pkt_fw_q <= in_pick_fw;
      end
    end
  end

  // beat queue
  wire dat_valid;
  wire dat_ready;
  wire [IN_W-1:0] dat_data;
  wire [IN_CNT_W-1:0] dat_count;

  nd_fifo_ram #(
      .WIDTH(IN_W),
      .DEPTH(IN_DEPTH)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_take),
      .in_ready (data_in_ready),
      .in_data  ({in_last, in_data}),
      .out_valid(dat_valid),
      .out_ready(dat_ready),
      .out_data (dat_data),
      .count    (dat_count)
  );

  // packets whose last beat is queued
  wire pkt_valid;
  wire pkt_pop;
  wire [PKT_W-1:0] pkt_data;
  wire [PKT_CNT_W-1:0] pkt_count;
  wire [TAG_W-1:0] pkt_in_tag = in_first ? in_tag : in_tag_q;
  wire pkt_in_fw = in_first ? in_pick_fw : in_pkt_fw_q;

  nd_fifo #(
      .WIDTH(PKT_W),
      .DEPTH(PKT_DEPTH)
  ) u_pkt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_take && in_last),
      .in_ready (pkt_in_ready),
      .in_data  ({pkt_in_fw, pkt_in_tag, in_beats_inc}),
      .out_valid(pkt_valid),
      .out_ready(pkt_pop),
      .out_data (pkt_data),
      .count    (pkt_count)
  );

  // The oldest packet not yet fully requested is the head of the packet
  // queue, or the packet still coming in when that queue is empty.
  wire rq_final = pkt_valid;
  wire rq_any = pkt_valid || !in_first;
  wire [PKT_BEATS_W-1:0] rq_beats = pkt_valid ? pkt_data[PKT_BEATS_W-1:0] : in_beats_q;
  wire [TAG_W-1:0] rq_tag = pkt_valid ? pkt_data[PKT_BEATS_W+:TAG_W] : in_tag_q;
  wire rq_fw = pkt_valid ? pkt_data[PKT_W-1] : in_pkt_fw_q;
  wire [SEG_W-1:0] rq_known = {rq_beats, {BEAT_SHIFT{1'b0}}};

  reg [SEG_W-1:0] rq_resv_q;
  reg rq_wait_q;
  reg rq_end_q;
  reg req_valid_q;
  reg [TAG_W-1:0] req_tag_q;
  reg req_fw_q;
  reg [SEG_W-1:0] req_max_q;
  wire seg_in_ready;

  wire [SEG_W-1:0] rq_left = rq_known - rq_resv_q;
  wire rq_busy = req_valid_q || rq_wait_q;
  wire rq_issue = rq_any && !rq_busy && !rq_end_q && (rq_left != {SEG_W{1'b0}}) &&
      (rq_final || (rq_left >= REQ_THRESHOLD));
  wire rq_done = rq_final && !rq_busy && (rq_end_q || (rq_left == {SEG_W{1'b0}}));
  wire req_take = req_valid_q && wdma_seg_req_ready;
  wire rsp_take = wdma_seg_rsp_valid && seg_in_ready;
  wire [SEG_W-1:0] rsp_resv = rq_resv_q - req_max_q + wdma_seg_rsp_len;
  wire rsp_pkt_end = wdma_seg_rsp_last || (rq_final && (rsp_resv == rq_known));

  assign pkt_pop = rq_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_resv_q   <= {SEG_W{1'b0}};
      rq_wait_q   <= 1'b0;
      rq_end_q    <= 1'b0;
      req_valid_q <= 1'b0;
      req_tag_q   <= {TAG_W{1'b0}};
      req_fw_q    <= 1'b0;
      req_max_q   <= {SEG_W{1'b0}};
    end else begin
      if (rq_issue) begin
        req_valid_q <= 1'b1;
        req_tag_q   <= rq_tag;
        req_fw_q    <= rq_fw;
        req_max_q   <= rq_left;
        rq_resv_q   <= rq_known;
      end else if (req_take) begin
        req_valid_q <= 1'b0;
        rq_wait_q   <= 1'b1;
      end else if (rsp_take && rq_wait_q) begin
        rq_wait_q <= 1'b0;
        rq_resv_q <= rsp_resv;
        if (wdma_seg_rsp_last) begin
          rq_end_q <= 1'b1;
        end
      end else if (rq_done) begin
        rq_resv_q <= {SEG_W{1'b0}};
        rq_end_q  <= 1'b0;
      end
    end
  end

  assign wdma_seg_req_valid = req_valid_q;
  assign wdma_seg_req_tag   = req_tag_q;
  assign wdma_seg_req_max   = req_max_q;
  assign wdma_seg_rsp_ready = seg_in_ready && rq_wait_q;

  // segments in walk order
  wire seg_valid;
  wire seg_ready;
  wire [SEG_FIFO_W-1:0] seg_data;
  wire [SEG_CNT_W-1:0] seg_count;

  nd_fifo #(
      .WIDTH(SEG_FIFO_W),
      .DEPTH(SEG_DEPTH)
  ) u_seg_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rsp_take && rq_wait_q),
      .in_ready(seg_in_ready),
      .in_data({
        rsp_pkt_end,
        wdma_seg_rsp_func,
        req_fw_q,
        req_tag_q,
        wdma_seg_rsp_sc,
        wdma_seg_rsp_err,
        wdma_seg_rsp_bucket,
        wdma_seg_rsp_last,
        wdma_seg_rsp_len,
        wdma_seg_rsp_addr
      }),
      .out_valid(seg_valid),
      .out_ready(seg_ready),
      .out_data(seg_data),
      .count(seg_count)
  );

  // packing, burst buffer and write side
  localparam BB_DEPTH = 64;
  localparam BB_AW = $clog2(BB_DEPTH);
  localparam BURST_BEATS_W = 4;
  localparam AQ_W = 1 + FUNC_W + ADDR_W + BURST_BEATS_W + TAG_W + 1 + 1 + 1 + SC_W;
  localparam WQ_W = BB_AW + BURST_BEATS_W + BEAT_SHIFT + BEAT_SHIFT;

  wire bb_wr_en;
  wire [BB_AW-1:0] bb_wr_addr;
  wire [DATA_W-1:0] bb_wr_data;
  wire bb_rd_en;
  wire [BB_AW-1:0] bb_rd_addr;
  wire [DATA_W-1:0] bb_rd_data;
  wire bb_free;
  wire aq_valid;
  wire aq_ready;
  wire [AQ_W-1:0] aq_data;
  wire wq_valid;
  wire wq_ready;
  wire [WQ_W-1:0] wq_data;
  wire [NUM_TAGS-1:0] wr_err_vec;
  wire pack_idle;
  wire wr_idle;

  nd_wdma_pack #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_VF  (NUM_VF),
      .BB_DEPTH(BB_DEPTH)
  ) u_pack (
      .clk       (clk),
      .rst_n     (rst_n),
      .func_stop (ctl_func_stop),
      .seg_valid (seg_valid),
      .seg_ready (seg_ready),
      .seg_data  (seg_data),
      .dat_valid (dat_valid),
      .dat_ready (dat_ready),
      .dat_data  (dat_data),
      .abort_vec (tags_abort_vec),
      .wr_err_vec(wr_err_vec),
      .bb_wr_en  (bb_wr_en),
      .bb_wr_addr(bb_wr_addr),
      .bb_wr_data(bb_wr_data),
      .bb_free   (bb_free),
      .aq_valid  (aq_valid),
      .aq_ready  (aq_ready),
      .aq_data   (aq_data),
      .wq_valid  (wq_valid),
      .wq_ready  (wq_ready),
      .wq_data   (wq_data),
      .pack_idle (pack_idle)
  );

  nd_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(BB_DEPTH)
  ) u_burst_buf (
      .clk    (clk),
      .wr_en  (bb_wr_en),
      .wr_addr(bb_wr_addr),
      .wr_data(bb_wr_data),
      .wr_mask({DATA_W{1'b1}}),
      .rd_en  (bb_rd_en),
      .rd_addr(bb_rd_addr),
      .rd_data(bb_rd_data)
  );

  nd_wdma_wr #(
      .NUM_TAGS(NUM_TAGS),
      .BB_DEPTH(BB_DEPTH)
  ) u_wr (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_clear     (ctl_clear),
      .aq_valid      (aq_valid),
      .aq_ready      (aq_ready),
      .aq_data       (aq_data),
      .wq_valid      (wq_valid),
      .wq_ready      (wq_ready),
      .wq_data       (wq_data),
      .bb_rd_en      (bb_rd_en),
      .bb_rd_addr    (bb_rd_addr),
      .bb_rd_data    (bb_rd_data),
      .bb_free       (bb_free),
      .wdma_awvalid  (wdma_awvalid),
      .wdma_awready  (wdma_awready),
      .wdma_awaddr   (wdma_awaddr),
      .wdma_awlen    (wdma_awlen),
      .wdma_awuser   (wdma_awuser),
      .wdma_wvalid   (wdma_wvalid),
      .wdma_wready   (wdma_wready),
      .wdma_wdata    (wdma_wdata),
      .wdma_wstrb    (wdma_wstrb),
      .wdma_wlast    (wdma_wlast),
      .wdma_bvalid   (wdma_bvalid),
      .wdma_bresp    (wdma_bresp),
      .wdma_fin_valid(wdma_fin_valid),
      .wdma_fin_tag  (wdma_fin_tag),
      .wdma_fin_fw   (wdma_fin_fw),
      .wdma_fin_err  (wdma_fin_err),
      .wdma_fin_sc   (wdma_fin_sc),
      .wr_err_vec    (wr_err_vec),
      .wr_idle       (wr_idle)
  );

  assign wdma_idle = !d2h_out_valid && !fws_out_valid && !in_busy_q && in_first &&
      (dat_count == {IN_CNT_W{1'b0}}) && (pkt_count == {PKT_CNT_W{1'b0}}) && !rq_busy &&
      (seg_count == {SEG_CNT_W{1'b0}}) && pack_idle && wr_idle;

endmodule
