// Write side of nd_wdma. Complete bursts wait in the AW queue, and their beats
// are read from the burst buffer into a short W queue ahead of the AW
// handshake, so W follows AW without gaps. Every AW goes into the write
// tracker, which retires against the in-order B responses and reports each
// command's finish, and a data-less last entry is handed to the tracker from
// the head of the AW queue.

module nd_wdma_wr (
    clk,
    rst_n,
    ctl_clear,
    aq_valid,
    aq_ready,
    aq_data,
    wq_valid,
    wq_ready,
    wq_data,
    bb_rd_en,
    bb_rd_addr,
    bb_rd_data,
    bb_free,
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
    wr_err_vec,
    wr_idle
);

  parameter NUM_TAGS = 1024;
  parameter BB_DEPTH = 64;

  localparam NUM_IOQ = 128;
  localparam NUM_RD = 48;
  localparam NUM_VF = 0;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  localparam BEAT_SHIFT = 5;
  localparam BB_AW = $clog2(BB_DEPTH);
  localparam BURST_BEATS_W = 4;
  localparam AQ_W = 1 + FUNC_W + ADDR_W + BURST_BEATS_W + TAG_W + 1 + 1 + 1 + SC_W;
  localparam WQ_W = BB_AW + BURST_BEATS_W + BEAT_SHIFT + BEAT_SHIFT;
  localparam [1:0] AW_AHEAD = 2'd2;
  localparam AQ_DEPTH = 8;
  localparam WQ_DEPTH = 8;
  localparam WOUT_DEPTH = 4;
  localparam WOUT_W = DATA_W + STRB_W + 1;
  localparam AQ_CNT_W = $clog2(AQ_DEPTH + 1);
  localparam WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam WOUT_CNT_W = $clog2(WOUT_DEPTH + 1);
  localparam [WOUT_CNT_W-1:0] WOUT_LIMIT = WOUT_DEPTH[WOUT_CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire aq_valid;
  output wire aq_ready;
  input wire [AQ_W-1:0] aq_data;
  input wire wq_valid;
  output wire wq_ready;
  input wire [WQ_W-1:0] wq_data;
  output wire bb_rd_en;
  output wire [BB_AW-1:0] bb_rd_addr;
  input wire [DATA_W-1:0] bb_rd_data;
  output wire bb_free;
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
  output wire [NUM_TAGS-1:0] wr_err_vec;
  output wire wr_idle;

  // burst queue
  wire aw_head_valid;
  wire aw_head_pop;
  wire [AQ_W-1:0] aw_head;
  wire [AQ_CNT_W-1:0] aq_count;

  nd_fifo #(
      .WIDTH(AQ_W),
      .DEPTH(AQ_DEPTH)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aq_valid),
      .in_ready (aq_ready),
      .in_data  (aq_data),
      .out_valid(aw_head_valid),
      .out_ready(aw_head_pop),
      .out_data (aw_head),
      .count    (aq_count)
  );

  wire [SC_W-1:0] aw_head_sc = aw_head[0+:SC_W];
  wire aw_head_err = aw_head[SC_W];
  wire aw_head_last = aw_head[SC_W+1];
  wire aw_head_fw = aw_head[SC_W+2];
  wire [TAG_W-1:0] aw_head_tag = aw_head[SC_W+3+:TAG_W];
  wire [BURST_BEATS_W-1:0] aw_head_beats_m1 = aw_head[SC_W+3+TAG_W+:BURST_BEATS_W];
  wire [ADDR_W-1:0] aw_head_addr = aw_head[SC_W+3+TAG_W+BURST_BEATS_W+:ADDR_W];
  wire [FUNC_W-1:0] aw_head_func = aw_head[AQ_W-1-FUNC_W+:FUNC_W];
  wire aw_head_dataless = aw_head[AQ_W-1];

  // Address issue into the tracker. At most two bursts may wait for their
  // W beats, so our AWs never fill the write mux's order queue and a CQE
  // or MSI-X address behind them is still taken at once.
  wire trk_in_ready;
  wire end_take;
  reg [1:0] aw_open_q;
  wire aw_take = wdma_awvalid && wdma_awready;
  wire w_done = wdma_wvalid && wdma_wready && wdma_wlast;

  assign wdma_awvalid = aw_head_valid && !aw_head_dataless && trk_in_ready &&
      (aw_open_q != AW_AHEAD);
  assign wdma_awaddr = aw_head_addr;
  assign wdma_awlen = {{(AXI_LEN_W - BURST_BEATS_W) {1'b0}}, aw_head_beats_m1};
  assign wdma_awuser = aw_head_func;
  assign aw_head_pop = aw_take || end_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_q <= 2'd0;
    end else if (aw_take && !w_done) begin
      aw_open_q <= aw_open_q + 1'b1;
    end else if (!aw_take && w_done) begin
      aw_open_q <= aw_open_q - 1'b1;
    end
  end

  wire track_idle;

  nd_wdma_track #(
      .NUM_TAGS(NUM_TAGS)
  ) u_track (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_clear     (ctl_clear),
      .push_valid    (aw_take),
      .push_ready    (trk_in_ready),
      .push_tag      (aw_head_tag),
      .push_fw       (aw_head_fw),
      .push_last     (aw_head_last),
      .push_err      (aw_head_err),
      .push_sc       (aw_head_sc),
      .end_valid     (aw_head_valid && aw_head_dataless),
      .end_take      (end_take),
      .end_tag       (aw_head_tag),
      .end_fw        (aw_head_fw),
      .end_err       (aw_head_err),
      .end_sc        (aw_head_sc),
      .wdma_bvalid   (wdma_bvalid),
      .wdma_bresp    (wdma_bresp),
      .wdma_fin_valid(wdma_fin_valid),
      .wdma_fin_tag  (wdma_fin_tag),
      .wdma_fin_fw   (wdma_fin_fw),
      .wdma_fin_err  (wdma_fin_err),
      .wdma_fin_sc   (wdma_fin_sc),
      .wr_err_vec    (wr_err_vec),
      .track_idle    (track_idle)
  );

  // beat reader
  wire wr_head_valid;
  wire wr_head_pop;
  wire [WQ_W-1:0] wr_head;
  wire [WQ_CNT_W-1:0] wq_count;

  nd_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wq_valid),
      .in_ready (wq_ready),
      .in_data  (wq_data),
      .out_valid(wr_head_valid),
      .out_ready(wr_head_pop),
      .out_data (wr_head),
      .count    (wq_count)
  );

  wire [BEAT_SHIFT-1:0] wr_end_lane = wr_head[0+:BEAT_SHIFT];
  wire [BEAT_SHIFT-1:0] wr_start_lane = wr_head[BEAT_SHIFT+:BEAT_SHIFT];
  wire [BURST_BEATS_W-1:0] wr_beats_m1 = wr_head[2*BEAT_SHIFT+:BURST_BEATS_W];
  wire [BB_AW-1:0] wr_ptr = wr_head[2*BEAT_SHIFT+BURST_BEATS_W+:BB_AW];

  reg [BURST_BEATS_W-1:0] rd_beat_q;
  reg rd_pend_q;
  reg [STRB_W-1:0] rd_strb_q;
  reg rd_last_q;
  wire [WOUT_CNT_W-1:0] wout_count;
  wire wout_in_ready;

  wire rd_go = wr_head_valid && (wout_count + {{(WOUT_CNT_W - 1) {1'b0}}, rd_pend_q} < WOUT_LIMIT);
  wire rd_first = (rd_beat_q == {BURST_BEATS_W{1'b0}});
  wire rd_final = (rd_beat_q == wr_beats_m1);

  assign wr_head_pop = rd_go && rd_final;
  assign bb_rd_en = rd_go;
  assign bb_rd_addr = wr_ptr + {{(BB_AW - BURST_BEATS_W) {1'b0}}, rd_beat_q};
  assign bb_free = rd_go;

  // byte strobes of a partial first or last beat
  reg [STRB_W-1:0] rd_strb;
  integer lane;

  always @(*) begin
    for (lane = 0; lane < STRB_W; lane = lane + 1) begin
      rd_strb[lane] = (!rd_first || (lane >= wr_start_lane)) &&
          (!rd_final || (wr_end_lane == {BEAT_SHIFT{1'b0}}) || (lane < wr_end_lane));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_beat_q <= {BURST_BEATS_W{1'b0}};
      rd_pend_q <= 1'b0;
    end else begin
      rd_pend_q <= rd_go;
      if (rd_go) begin
        rd_beat_q <= rd_final ? {BURST_BEATS_W{1'b0}} : rd_beat_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_go) begin
      rd_strb_q <= rd_strb;
      rd_last_q <= rd_final;
    end
  end

  wire [WOUT_W-1:0] wout_data;

  nd_fifo #(
      .WIDTH(WOUT_W),
      .DEPTH(WOUT_DEPTH)
  ) u_w_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_pend_q),
      .in_ready (wout_in_ready),
      .in_data  ({bb_rd_data, rd_strb_q, rd_last_q}),
      .out_valid(wdma_wvalid),
      .out_ready(wdma_wready),
      .out_data (wout_data),
      .count    (wout_count)
  );

  assign {wdma_wdata, wdma_wstrb, wdma_wlast} = wout_data;

  assign wr_idle = (aq_count == {AQ_CNT_W{1'b0}}) && track_idle &&
      (wq_count == {WQ_CNT_W{1'b0}}) && !rd_pend_q && (wout_count == {WOUT_CNT_W{1'b0}}) &&
      (aw_open_q == 2'd0);

endmodule
