// Host write multiplexer. AW goes to the host in fixed priority (s0, then
// s1, then s2) through a register slice, and the source of every accepted
// AW is queued so that W beats follow in AW order, one whole burst at a
// time. Each source has its own AWID, and B is steered back by BID. Sources
// present AW only with the whole burst buffered, so W never waits on them.

module nd_axi_wr_mux (
    clk,
    rst_n,
    s0_awvalid,
    s0_awready,
    s0_awaddr,
    s0_awlen,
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
  // bursts whose AW has gone ahead of their W
  parameter ORDER_DEPTH = 4;

  localparam AW_W = AXI_ID_W + ADDR_W + AXI_LEN_W;
  localparam W_W = DATA_W + STRB_W + 1;
  localparam ORDER_CNT_W = $clog2(ORDER_DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire s0_awvalid;
  output wire s0_awready;
  input wire [ADDR_W-1:0] s0_awaddr;
  input wire [AXI_LEN_W-1:0] s0_awlen;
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
  wire aw_ready;
  wire [AW_W-1:0] aw_out;
  wire order_in_ready;
  wire order_out_valid;
  wire [1:0] order_src;
  wire [ORDER_CNT_W-1:0] order_count;
  wire w_ready;
  wire [W_W-1:0] w_out;

  // address arbitration, held off while the order queue is full
  wire gnt0 = s0_awvalid;
  wire gnt1 = s1_awvalid && !s0_awvalid;
  wire gnt2 = s2_awvalid && !s0_awvalid && !s1_awvalid;
  wire aw_valid = (s0_awvalid || s1_awvalid || s2_awvalid) && order_in_ready;
  wire aw_take = aw_valid && aw_ready;

  wire [AW_W-1:0] aw_in = gnt0 ? {S0_ID, s0_awaddr, s0_awlen} :
                          gnt1 ? {S1_ID, s1_awaddr, s1_awlen} :
                                 {S2_ID, s2_awaddr, s2_awlen};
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

  assign s0_awready = aw_ready && order_in_ready && gnt0;
  assign s1_awready = aw_ready && order_in_ready && gnt1;
  assign s2_awready = aw_ready && order_in_ready && gnt2;
  assign {m_awid, m_awaddr, m_awlen} = aw_out;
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
