// Host write multiplexer. AW goes to the host through a register slice,
// s0 and s1 by the earlier deadline that their slack hints give and s2 after
// both, and the source of every accepted AW is queued so that W beats follow
// in AW order, one whole burst at a time. Each source has its own share of
// that queue, so a later AW can go ahead while W of earlier bursts still
// streams. B is steered back by BID.

module nd_axi_wr_mux (
    clk,
    rst_n,
    s0_awvalid,
    s0_awready,
    s0_awaddr,
    s0_awlen,
    s0_awuser,
    s0_awslack,
    s0_wvalid,
    s0_wready,
    s0_wdata,
    s0_wstrb,
    s0_wlast,
    s0_bvalid,
    s0_bresp,
    s1_awvalid,
    s1_awready,
    s1_awaddr,
    s1_awlen,
    s1_awuser,
    s1_awdue,
    s1_awlate,
    s1_wvalid,
    s1_wready,
    s1_wdata,
    s1_wstrb,
    s1_wlast,
    s1_bvalid,
    s1_bresp,
    s2_awvalid,
    s2_awready,
    s2_awaddr,
    s2_awlen,
    s2_awuser,
    s2_wvalid,
    s2_wready,
    s2_wdata,
    s2_wstrb,
    s2_wlast,
    s2_bvalid,
    s2_bresp,
    m_awvalid,
    m_awready,
    m_awid,
    m_awaddr,
    m_awlen,
    m_awsize,
    m_awburst,
    m_awuser,
    m_wvalid,
    m_wready,
    m_wdata,
    m_wstrb,
    m_wlast,
    m_bvalid,
    m_bready,
    m_bid,
    m_bresp
);

  `include "nd_defs.vh"

  parameter [AXI_ID_W-1:0] S0_ID = 8'h01;
  parameter [AXI_ID_W-1:0] S1_ID = 8'h02;
  parameter [AXI_ID_W-1:0] S2_ID = 8'h03;
  // Bursts of each source whose AW has gone ahead of their last W beat. The
  // first two match the W queues of nd_irq and nd_cq.
  parameter S0_AHEAD = 16;
  parameter S1_AHEAD = 8;
  parameter S2_AHEAD = 4;

  localparam AW_W = AXI_USER_W + AXI_ID_W + ADDR_W + AXI_LEN_W;
  localparam W_W = DATA_W + STRB_W + 1;
  localparam ORDER_DEPTH = S0_AHEAD + S1_AHEAD + S2_AHEAD;
  localparam ORDER_CNT_W = $clog2(ORDER_DEPTH + 1);
  localparam S0_CNT_W = $clog2(S0_AHEAD + 1);
  localparam S1_CNT_W = $clog2(S1_AHEAD + 1);
  localparam S2_CNT_W = $clog2(S2_AHEAD + 1);
  localparam [S0_CNT_W-1:0] S0_FULL = S0_AHEAD[S0_CNT_W-1:0];
  localparam [S1_CNT_W-1:0] S1_FULL = S1_AHEAD[S1_CNT_W-1:0];
  localparam [S2_CNT_W-1:0] S2_FULL = S2_AHEAD[S2_CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire s0_awvalid;
  output wire s0_awready;
  input wire [ADDR_W-1:0] s0_awaddr;
  input wire [AXI_LEN_W-1:0] s0_awlen;
  input wire [AXI_USER_W-1:0] s0_awuser;
  input wire [SLACK_W-1:0] s0_awslack;
  input wire s0_wvalid;
  output wire s0_wready;
  input wire [DATA_W-1:0] s0_wdata;
  input wire [STRB_W-1:0] s0_wstrb;
  input wire s0_wlast;
  output wire s0_bvalid;
  output wire [1:0] s0_bresp;
  input wire s1_awvalid;
  output wire s1_awready;
  input wire [ADDR_W-1:0] s1_awaddr;
  input wire [AXI_LEN_W-1:0] s1_awlen;
  input wire [AXI_USER_W-1:0] s1_awuser;
  input wire s1_awdue;
  input wire s1_awlate;
  input wire s1_wvalid;
  output wire s1_wready;
  input wire [DATA_W-1:0] s1_wdata;
  input wire [STRB_W-1:0] s1_wstrb;
  input wire s1_wlast;
  output wire s1_bvalid;
  output wire [1:0] s1_bresp;
  input wire s2_awvalid;
  output wire s2_awready;
  input wire [ADDR_W-1:0] s2_awaddr;
  input wire [AXI_LEN_W-1:0] s2_awlen;
  input wire [AXI_USER_W-1:0] s2_awuser;
  input wire s2_wvalid;
  output wire s2_wready;
  input wire [DATA_W-1:0] s2_wdata;
  input wire [STRB_W-1:0] s2_wstrb;
  input wire s2_wlast;
  output wire s2_bvalid;
  output wire [1:0] s2_bresp;
  output wire m_awvalid;
  input wire m_awready;
  output wire [AXI_ID_W-1:0] m_awid;
  output wire [ADDR_W-1:0] m_awaddr;
  output wire [AXI_LEN_W-1:0] m_awlen;
  output wire [2:0] m_awsize;
  output wire [1:0] m_awburst;
  output wire [AXI_USER_W-1:0] m_awuser;
  output wire m_wvalid;
  input wire m_wready;
  output wire [DATA_W-1:0] m_wdata;
  output wire [STRB_W-1:0] m_wstrb;
  output wire m_wlast;
  input wire m_bvalid;
  output wire m_bready;
  input wire [AXI_ID_W-1:0] m_bid;
  input wire [1:0] m_bresp;

  reg ready_q;
  reg [S0_CNT_W-1:0] s0_ahead_q;
  reg [S1_CNT_W-1:0] s1_ahead_q;
  reg [S2_CNT_W-1:0] s2_ahead_q;
  wire aw_ready;
  wire [AW_W-1:0] aw_out;
  wire order_in_ready;
  wire order_out_valid;
  wire [1:0] order_src;
  wire [ORDER_CNT_W-1:0] order_count;
  wire w_ready;
  wire [W_W-1:0] w_out;

  wire s0_room = (s0_ahead_q != S0_FULL);
  wire s1_room = (s1_ahead_q != S1_FULL);
  wire s2_room = (s2_ahead_q != S2_FULL);

  // Address arbitration. A source at its share holds the lower ones off. The
  // order queue is as deep as the three shares, so it is full only if they are.
  // Between CQE and MSI-X addresses the earlier deadline goes first. Each
  // source tells how many cycles its address may still lose: nd_irq counts
  // them for the head of its queue, and a CQE address behind which a Read
  // waits has one (s1_awdue) or none (s1_awlate). On a tie the MSI-X address
  // goes, so a message at its idle bound never waits.
  wire s0_spare_one = (s0_awslack != {SLACK_W{1'b0}});
  wire s0_spare_two = (s0_awslack > {{(SLACK_W - 1) {1'b0}}, 1'b1});
  wire s1_first = s1_awvalid && s1_room &&
      ((s1_awlate && s0_spare_one) || (s1_awdue && s0_spare_two));
  wire gnt0 = s0_awvalid && !s1_first;
  wire gnt1 = s1_awvalid && (!s0_awvalid || s1_first);
  wire gnt2 = s2_awvalid && !s0_awvalid && !s1_awvalid;

  // An MSI-X address is taken only straight into the output register, never
  // into the spare one behind a stalled address. nd_irq checks the vector mask
  // as the address leaves it, so the message is on the host port the next
  // cycle and cannot wait unseen after a later mask.
  wire s0_slice_free = !m_awvalid || m_awready;
  wire aw_valid = order_in_ready &&
      ((gnt0 && s0_room && s0_slice_free) || (gnt1 && s1_room) || (gnt2 && s2_room));
  wire aw_take = aw_valid && aw_ready;

  wire [AW_W-1:0] aw_in = gnt0 ? {s0_awuser, S0_ID, s0_awaddr, s0_awlen} :
                          gnt1 ? {s1_awuser, S1_ID, s1_awaddr, s1_awlen} :
                                 {s2_awuser, S2_ID, s2_awaddr, s2_awlen};
  wire [1:0] aw_src = gnt0 ? 2'd0 : gnt1 ? 2'd1 : 2'd2;

  nd_skid #(
      .WIDTH(AW_W)
  ) u_aw (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_valid),
      .in_ready (aw_ready),
      .in_data  (aw_in),
      .out_valid(m_awvalid),
      .out_ready(m_awready),
      .out_data (aw_out)
  );

  assign s0_awready = aw_ready && aw_valid && gnt0;
  assign s1_awready = aw_ready && aw_valid && gnt1;
  assign s2_awready = aw_ready && aw_valid && gnt2;
  assign {m_awuser, m_awid, m_awaddr, m_awlen} = aw_out;
  assign m_awsize = AXI_SIZE_32B;
  assign m_awburst = AXI_BURST_INCR;

  // data routing in AW order
  wire w_sel0 = order_out_valid && (order_src == 2'd0);
  wire w_sel1 = order_out_valid && (order_src == 2'd1);
  wire w_sel2 = order_out_valid && (order_src == 2'd2);
  wire w_valid = (w_sel0 && s0_wvalid) || (w_sel1 && s1_wvalid) || (w_sel2 && s2_wvalid);
  wire [W_W-1:0] w_in = w_sel0 ? {s0_wdata, s0_wstrb, s0_wlast} :
                        w_sel1 ? {s1_wdata, s1_wstrb, s1_wlast} :
                                 {s2_wdata, s2_wstrb, s2_wlast};
  wire w_last_take = w_valid && w_ready && w_in[0];

  // bursts of each source between AW and the last W beat
  wire s0_aw_take = aw_take && gnt0;
  wire s1_aw_take = aw_take && gnt1;
  wire s2_aw_take = aw_take && gnt2;
  wire s0_w_done = w_last_take && w_sel0;
  wire s1_w_done = w_last_take && w_sel1;
  wire s2_w_done = w_last_take && w_sel2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_ahead_q <= {S0_CNT_W{1'b0}};
      s1_ahead_q <= {S1_CNT_W{1'b0}};
      s2_ahead_q <= {S2_CNT_W{1'b0}};
    end else begin
      if (s0_aw_take && !s0_w_done) begin
        s0_ahead_q <= s0_ahead_q + 1'b1;
      end else if (!s0_aw_take && s0_w_done) begin
        s0_ahead_q <= s0_ahead_q - 1'b1;
      end

      if (s1_aw_take && !s1_w_done) begin
        s1_ahead_q <= s1_ahead_q + 1'b1;
      end else if (!s1_aw_take && s1_w_done) begin
        s1_ahead_q <= s1_ahead_q - 1'b1;
      end

      if (s2_aw_take && !s2_w_done) begin
        s2_ahead_q <= s2_ahead_q + 1'b1;
      end else if (!s2_aw_take && s2_w_done) begin
        s2_ahead_q <= s2_ahead_q - 1'b1;
      end
    end
  end

  // sources of accepted AWs, oldest first
  nd_fifo #(
      .WIDTH(2),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_take),
      .in_ready (order_in_ready),
      .in_data  (aw_src),
      .out_valid(order_out_valid),
      .out_ready(w_last_take),
      .out_data (order_src),
      .count    (order_count)
  );

  nd_skid #(
      .WIDTH(W_W)
  ) u_w (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_valid),
      .in_ready (w_ready),
      .in_data  (w_in),
      .out_valid(m_wvalid),
      .out_ready(m_wready),
      .out_data (w_out)
  );

  assign s0_wready = w_ready && w_sel0;
  assign s1_wready = w_ready && w_sel1;
  assign s2_wready = w_ready && w_sel2;
  assign {m_wdata, m_wstrb, m_wlast} = w_out;

  // write responses by BID
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign m_bready  = ready_q;
  assign s0_bvalid = m_bvalid && ready_q && (m_bid == S0_ID);
  assign s1_bvalid = m_bvalid && ready_q && (m_bid == S1_ID);
  assign s2_bvalid = m_bvalid && ready_q && (m_bid == S2_ID);
  assign s0_bresp  = m_bresp;
  assign s1_bresp  = m_bresp;
  assign s2_bresp  = m_bresp;

endmodule
