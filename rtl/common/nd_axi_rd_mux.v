// Host read multiplexer. AR goes to the host in fixed priority (s0, then s1,
// then s2) through a register slice, and an s1 address is taken only when it
// goes straight into the slice's output register. The tag of the s1 read in
// that register is kept beside it, and its next state is passed on so that a
// copy can follow the register cycle for cycle. Read data comes back through
// one register and is steered by the source field of RID, since every source
// takes its beats at once and RREADY stays high outside reset.

module nd_axi_rd_mux (
    clk,
    rst_n,
    s0_arvalid,
    s0_arready,
    s0_arid,
    s0_araddr,
    s0_arlen,
    s0_aruser,
    s1_arvalid,
    s1_arready,
    s1_arid,
    s1_araddr,
    s1_arlen,
    s1_aruser,
    s1_artag,
    s2_arvalid,
    s2_arready,
    s2_arid,
    s2_araddr,
    s2_arlen,
    s2_aruser,
    s0_rvalid,
    s1_rvalid,
    s2_rvalid,
    s_rid,
    s_rdata,
    s_rresp,
    s_rlast,
    m_arvalid,
    m_arready,
    m_arid,
    m_araddr,
    m_arlen,
    m_arsize,
    m_arburst,
    m_aruser,
    m_rvalid,
    m_rready,
    m_rid,
    m_rdata,
    m_rresp,
    m_rlast,
    list_next_valid,
    list_next_tag
);

  parameter NUM_TAGS = 1024;

  `include "nd_defs.vh"

  localparam TAG_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;
  localparam AR_W = AXI_USER_W + AXI_ID_W + ADDR_W + AXI_LEN_W;
  localparam SRC_W = AXI_ID_W - RID_SRC_LSB;

  input wire clk;
  input wire rst_n;
  input wire s0_arvalid;
  output wire s0_arready;
  input wire [AXI_ID_W-1:0] s0_arid;
  input wire [ADDR_W-1:0] s0_araddr;
  input wire [AXI_LEN_W-1:0] s0_arlen;
  input wire [AXI_USER_W-1:0] s0_aruser;
  input wire s1_arvalid;
  output wire s1_arready;
  input wire [AXI_ID_W-1:0] s1_arid;
  input wire [ADDR_W-1:0] s1_araddr;
  input wire [AXI_LEN_W-1:0] s1_arlen;
  input wire [AXI_USER_W-1:0] s1_aruser;
  input wire [TAG_W-1:0] s1_artag;
  input wire s2_arvalid;
  output wire s2_arready;
  input wire [AXI_ID_W-1:0] s2_arid;
  input wire [ADDR_W-1:0] s2_araddr;
  input wire [AXI_LEN_W-1:0] s2_arlen;
  input wire [AXI_USER_W-1:0] s2_aruser;
  output wire s0_rvalid;
  output wire s1_rvalid;
  output wire s2_rvalid;
  output wire [AXI_ID_W-1:0] s_rid;
  output wire [DATA_W-1:0] s_rdata;
  output wire [1:0] s_rresp;
  output wire s_rlast;
  output wire m_arvalid;
  input wire m_arready;
  output wire [AXI_ID_W-1:0] m_arid;
  output wire [ADDR_W-1:0] m_araddr;
  output wire [AXI_LEN_W-1:0] m_arlen;
  output wire [2:0] m_arsize;
  output wire [1:0] m_arburst;
  output wire [AXI_USER_W-1:0] m_aruser;
  input wire m_rvalid;
  output wire m_rready;
  input wire [AXI_ID_W-1:0] m_rid;
  input wire [DATA_W-1:0] m_rdata;
  input wire [1:0] m_rresp;
  input wire m_rlast;
  output wire list_next_valid;
  output wire [TAG_W-1:0] list_next_tag;

  reg ready_q;
  reg r_valid_q;
  reg [AXI_ID_W-1:0] r_id_q;
  reg [DATA_W-1:0] r_data_q;
  reg [1:0] r_resp_q;
  reg r_last_q;
  wire ar_ready;
  wire [AR_W-1:0] ar_out;

  // address arbitration
  wire gnt0 = s0_arvalid;
  wire gnt1 = s1_arvalid && !s0_arvalid;
  wire gnt2 = s2_arvalid && !s0_arvalid && !s1_arvalid;

  // A walker address never waits in the spare register of the slice, where
  // it could reach the host long after the walk that asked for it has ended.
  // It waits in the walker instead, which can still withdraw it. s2 stays
  // behind a waiting s1, so the slice drains and s1 goes next.
  wire s1_slice_free = ar_ready && (!m_arvalid || m_arready);
  wire ar_valid = gnt0 || (gnt1 && s1_slice_free) || gnt2;

  wire [AR_W-1:0] ar_in = gnt0 ? {s0_aruser, s0_arid, s0_araddr, s0_arlen} :
                          gnt1 ? {s1_aruser, s1_arid, s1_araddr, s1_arlen} :
                                 {s2_aruser, s2_arid, s2_araddr, s2_arlen};

  nd_skid #(
      .WIDTH(AR_W)
  ) u_ar (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_valid),
      .in_ready (ar_ready),
      .in_data  (ar_in),
      .out_valid(m_arvalid),
      .out_ready(m_arready),
      .out_data (ar_out)
  );

  assign s0_arready = ar_ready && gnt0;
  assign s1_arready = s1_slice_free && gnt1;
  assign s2_arready = ar_ready && gnt2;
  assign {m_aruser, m_arid, m_araddr, m_arlen} = ar_out;
  assign m_arsize = AXI_SIZE_32B;
  assign m_arburst = AXI_BURST_INCR;

  // s1 read in the output register
  reg list_valid_q;
  reg [TAG_W-1:0] list_tag_q;

  wire s1_take = s1_arvalid && s1_arready;

  assign list_next_valid = s1_take || (list_valid_q && !m_arready);
  assign list_next_tag   = s1_take ? s1_artag : list_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_valid_q <= 1'b0;
    end else begin
      list_valid_q <= list_next_valid;
    end
  end

  always @(posedge clk) begin
    list_tag_q <= list_next_tag;
  end

  // read data register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q   <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      ready_q   <= 1'b1;
      r_valid_q <= m_rvalid && ready_q;
    end
  end

  always @(posedge clk) begin
    if (m_rvalid && ready_q) begin
      r_id_q   <= m_rid;
      r_data_q <= m_rdata;
      r_resp_q <= m_rresp;
      r_last_q <= m_rlast;
    end
  end

  wire [SRC_W-1:0] r_src = r_id_q[AXI_ID_W-1:RID_SRC_LSB];

  assign m_rready  = ready_q;
  assign s0_rvalid = r_valid_q && (r_src == RID_SRC_SQFETCH);
  assign s1_rvalid = r_valid_q && (r_src == RID_SRC_PTRWALK);
  assign s2_rvalid = r_valid_q && (r_src == RID_SRC_RDMA);
  assign s_rid     = r_id_q;
  assign s_rdata   = r_data_q;
  assign s_rresp   = r_resp_q;
  assign s_rlast   = r_last_q;

endmodule
