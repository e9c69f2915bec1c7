// BAR0 AXI4-Lite slave. AW and W each have a holding register, so both are
// ready outside reset whatever the other channel does, and a write fires as
// soon as both halves are present and the B register is free. Writes never
// wait on anything else, so the slave takes one write per cycle. Reads run
// one at a time and wait for the MSI-X RAM when nd_irq holds its read port.

module nd_regs_bar (
    clk,
    rst_n,
    bar_awvalid,
    bar_awready,
    bar_awaddr,
    bar_wvalid,
    bar_wready,
    bar_wdata,
    bar_wstrb,
    bar_bvalid,
    bar_bready,
    bar_bresp,
    bar_arvalid,
    bar_arready,
    bar_araddr,
    bar_rvalid,
    bar_rready,
    bar_rdata,
    bar_rresp,
    regs_cc,
    regs_aqa,
    regs_asq,
    regs_acq,
    ctl_csts_rdy,
    ctl_csts_cfs,
    ctl_csts_shst,
    irq_pba,
    bar_db_valid,
    bar_db_cq,
    bar_db_qid,
    bar_db_value,
    bar_msix_wr_valid,
    bar_msix_wr_vec,
    bar_msix_wr_dw,
    bar_msix_wr_data,
    bar_msix_wr_strb,
    bar_msix_rd_valid,
    bar_msix_rd_ready,
    bar_msix_rd_vec,
    bar_msix_rd_dw,
    msix_bar_rd_data,
    msix_bar_mask
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_regmap.vh"

  localparam MSIX_VEC_W = 8;
  localparam PBA_DWORDS = (NUM_Q + REG_DATA_W - 1) / REG_DATA_W;
  localparam PBA_IDX_W = 10;
  localparam [REG_DATA_W-1:0] CAP_LO_VALUE = CAP_VALUE[31:0];
  localparam [REG_DATA_W-1:0] CAP_HI_VALUE = CAP_VALUE[63:32];

  input wire clk;
  input wire rst_n;
  input wire bar_awvalid;
  output wire bar_awready;
  input wire [REG_ADDR_W-1:0] bar_awaddr;
  input wire bar_wvalid;
  output wire bar_wready;
  input wire [REG_DATA_W-1:0] bar_wdata;
  input wire [3:0] bar_wstrb;
  output wire bar_bvalid;
  input wire bar_bready;
  output wire [1:0] bar_bresp;
  input wire bar_arvalid;
  output wire bar_arready;
  input wire [REG_ADDR_W-1:0] bar_araddr;
  output wire bar_rvalid;
  input wire bar_rready;
  output wire [REG_DATA_W-1:0] bar_rdata;
  output wire [1:0] bar_rresp;
  output wire [31:0] regs_cc;
  output wire [31:0] regs_aqa;
  output wire [ADDR_W-1:0] regs_asq;
  output wire [ADDR_W-1:0] regs_acq;
  input wire ctl_csts_rdy;
  input wire ctl_csts_cfs;
  input wire [1:0] ctl_csts_shst;
  input wire [NUM_Q-1:0] irq_pba;
  output wire bar_db_valid;
  output wire bar_db_cq;
  output wire [BAR_DB_QID_W-1:0] bar_db_qid;
  output wire [QPTR_W-1:0] bar_db_value;
  output wire bar_msix_wr_valid;
  output wire [MSIX_VEC_W-1:0] bar_msix_wr_vec;
  output wire [1:0] bar_msix_wr_dw;
  output wire [REG_DATA_W-1:0] bar_msix_wr_data;
  output wire [3:0] bar_msix_wr_strb;
  output wire bar_msix_rd_valid;
  input wire bar_msix_rd_ready;
  output wire [MSIX_VEC_W-1:0] bar_msix_rd_vec;
  output wire [1:0] bar_msix_rd_dw;
  input wire [REG_DATA_W-1:0] msix_bar_rd_data;
  input wire msix_bar_mask;

  // write channel holding registers
  reg bar_aw_held_q;
  reg [REG_ADDR_W-1:0] bar_aw_addr_q;
  reg bar_w_held_q;
  reg [REG_DATA_W-1:0] bar_w_data_q;
  reg [3:0] bar_w_strb_q;
  reg bar_bvalid_q;

  // controller registers
  reg [31:0] bar_cc_q;
  reg [31:0] bar_aqa_q;
  reg [ADDR_W-1:0] bar_asq_q;
  reg [ADDR_W-1:0] bar_acq_q;
  reg [31:0] bar_ivm_q;

  // read side
  reg bar_ar_held_q;
  reg [REG_ADDR_W-1:0] bar_ar_addr_q;
  reg bar_ram_wait_q;
  reg bar_rvalid_q;
  reg [REG_DATA_W-1:0] bar_rdata_q;

  // The ready outputs are gated by the synchronized reset itself so that no
  // transfer is taken while it is asserted, yet they are high in the first
  // cycle after it is released.
  assign bar_awready = rst_n && !bar_aw_held_q;
  assign bar_wready  = rst_n && !bar_w_held_q;
  assign bar_arready = rst_n && !bar_ar_held_q && !bar_ram_wait_q && !bar_rvalid_q;

  // write fire
  wire bar_aw_avail = bar_aw_held_q || (bar_awvalid && bar_awready);
  wire bar_w_avail = bar_w_held_q || (bar_wvalid && bar_wready);
  wire bar_b_free = !bar_bvalid_q || bar_bready;
  wire bar_wr_fire = bar_aw_avail && bar_w_avail && bar_b_free;
  wire [REG_ADDR_W-1:0] bar_wr_addr = bar_aw_held_q ? bar_aw_addr_q : bar_awaddr;
  wire [REG_DATA_W-1:0] bar_wr_data = bar_w_held_q ? bar_w_data_q : bar_wdata;
  wire [3:0] bar_wr_strb = bar_w_held_q ? bar_w_strb_q : bar_wstrb;
  wire [REG_DATA_W-1:0] bar_wr_bits = {
    {8{bar_wr_strb[3]}}, {8{bar_wr_strb[2]}}, {8{bar_wr_strb[1]}}, {8{bar_wr_strb[0]}}
  };

  // write decode
  wire [BAR_WIN_W-1:0] bar_wr_win = bar_wr_addr[BAR_WIN_LSB+:BAR_WIN_W];
  wire [REG_ADDR_W-1:0] bar_wr_reg = {bar_wr_addr[REG_ADDR_W-1:2], 2'b00};
  wire [MSIX_VEC_W-1:0] bar_wr_vec = bar_wr_addr[MSIX_ENTRY_SHIFT+:MSIX_VEC_W];
  wire bar_wr_ctrl = bar_wr_fire && (bar_wr_win == BAR_WIN_CTRL);
  wire [ADDR_W-1:0] bar_wr_bits64 = {bar_wr_bits, bar_wr_bits};
  wire [ADDR_W-1:0] bar_wr_data64 = {bar_wr_data, bar_wr_data};
  wire [ADDR_W-1:0] bar_lo_bits = {{REG_DATA_W{1'b0}}, {REG_DATA_W{1'b1}}};
  wire [ADDR_W-1:0] bar_asq_mask = bar_wr_bits64 &
      ((bar_wr_reg == BAR_ASQ_LO) ? bar_lo_bits : ~bar_lo_bits);
  wire [ADDR_W-1:0] bar_acq_mask = bar_wr_bits64 &
      ((bar_wr_reg == BAR_ACQ_LO) ? bar_lo_bits : ~bar_lo_bits);

  assign bar_db_valid = bar_wr_fire && (bar_wr_win == BAR_WIN_DB);
  assign bar_db_cq = bar_wr_addr[BAR_DB_CQ_BIT];
  assign bar_db_qid = bar_wr_addr[BAR_DB_QID_LSB+:BAR_DB_QID_W];
  assign bar_db_value = bar_wr_data[QPTR_W-1:0];

  assign bar_msix_wr_valid = bar_wr_fire && (bar_wr_win == BAR_WIN_MSIX) &&
      ({1'b0, bar_wr_vec} < NUM_Q[MSIX_VEC_W:0]);
  assign bar_msix_wr_vec = bar_wr_vec;
  assign bar_msix_wr_dw = bar_wr_addr[3:2];
  assign bar_msix_wr_data = bar_wr_data;
  assign bar_msix_wr_strb = bar_wr_strb;

  // write channel state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_aw_held_q <= 1'b0;
      bar_w_held_q  <= 1'b0;
      bar_bvalid_q  <= 1'b0;
    end else begin
      bar_aw_held_q <= bar_aw_avail && !bar_wr_fire;
      bar_w_held_q  <= bar_w_avail && !bar_wr_fire;
      bar_bvalid_q  <= bar_wr_fire || (bar_bvalid_q && !bar_bready);
    end
  end

  always @(posedge clk) begin
    if (bar_awvalid && bar_awready) begin
      bar_aw_addr_q <= bar_awaddr;
    end
    if (bar_wvalid && bar_wready) begin
      bar_w_data_q <= bar_wdata;
      bar_w_strb_q <= bar_wstrb;
    end
  end

  // controller register writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_cc_q  <= 32'd0;
      bar_aqa_q <= 32'd0;
      bar_asq_q <= {ADDR_W{1'b0}};
      bar_acq_q <= {ADDR_W{1'b0}};
      bar_ivm_q <= 32'd0;
    end else if (bar_wr_ctrl) begin
      case (bar_wr_reg)
        BAR_CC: bar_cc_q <= ((bar_cc_q & ~bar_wr_bits) | (bar_wr_data & bar_wr_bits)) & CC_WR_MASK;
        BAR_AQA:
        bar_aqa_q <= ((bar_aqa_q & ~bar_wr_bits) | (bar_wr_data & bar_wr_bits)) & AQA_WR_MASK;
        BAR_INTMS: bar_ivm_q <= bar_ivm_q | (bar_wr_data & bar_wr_bits);
        BAR_INTMC: bar_ivm_q <= bar_ivm_q & ~(bar_wr_data & bar_wr_bits);
        BAR_ASQ_LO, BAR_ASQ_HI:
        bar_asq_q <= (bar_asq_q & ~bar_asq_mask) | (bar_wr_data64 & bar_asq_mask);
        BAR_ACQ_LO, BAR_ACQ_HI:
        bar_acq_q <= (bar_acq_q & ~bar_acq_mask) | (bar_wr_data64 & bar_acq_mask);
        default: ;
      endcase
    end
  end

  assign regs_cc  = bar_cc_q;
  assign regs_aqa = bar_aqa_q;
  assign regs_asq = bar_asq_q;
  assign regs_acq = bar_acq_q;

  // read decode
  wire [BAR_WIN_W-1:0] bar_rd_win = bar_ar_addr_q[BAR_WIN_LSB+:BAR_WIN_W];
  wire [REG_ADDR_W-1:0] bar_rd_reg = {bar_ar_addr_q[REG_ADDR_W-1:2], 2'b00};
  wire [MSIX_VEC_W-1:0] bar_rd_vec = bar_ar_addr_q[MSIX_ENTRY_SHIFT+:MSIX_VEC_W];
  wire bar_rd_vec_ok = {1'b0, bar_rd_vec} < NUM_Q[MSIX_VEC_W:0];
  wire [1:0] bar_rd_dw = bar_ar_addr_q[3:2];
  wire bar_rd_table = (bar_rd_win == BAR_WIN_MSIX) && bar_rd_vec_ok && (bar_rd_dw != MSIX_DW_CTRL);
  wire [PBA_IDX_W-1:0] bar_rd_pba_idx = bar_ar_addr_q[2+:PBA_IDX_W];
  wire [PBA_DWORDS*REG_DATA_W-1:0] bar_pba_pad = {
    {(PBA_DWORDS * REG_DATA_W - NUM_Q) {1'b0}}, irq_pba
  };

  reg [REG_DATA_W-1:0] bar_ctrl_rdata;
  always @(*) begin
    case (bar_rd_reg)
      BAR_CAP_LO: bar_ctrl_rdata = CAP_LO_VALUE;
      BAR_CAP_HI: bar_ctrl_rdata = CAP_HI_VALUE;
      BAR_VS: bar_ctrl_rdata = VS_VALUE;
      BAR_INTMS, BAR_INTMC: bar_ctrl_rdata = bar_ivm_q;
      BAR_CC: bar_ctrl_rdata = bar_cc_q;
      BAR_CSTS: bar_ctrl_rdata = {28'd0, ctl_csts_shst, ctl_csts_cfs, ctl_csts_rdy};
      BAR_AQA: bar_ctrl_rdata = bar_aqa_q;
      BAR_ASQ_LO: bar_ctrl_rdata = bar_asq_q[31:0];
      BAR_ASQ_HI: bar_ctrl_rdata = bar_asq_q[63:32];
      BAR_ACQ_LO: bar_ctrl_rdata = bar_acq_q[31:0];
      BAR_ACQ_HI: bar_ctrl_rdata = bar_acq_q[63:32];
      default: bar_ctrl_rdata = {REG_DATA_W{1'b0}};
    endcase
  end

  reg [REG_DATA_W-1:0] bar_pba_rdata;
  integer pba_dword;
  always @(*) begin
    bar_pba_rdata = {REG_DATA_W{1'b0}};
    for (pba_dword = 0; pba_dword < PBA_DWORDS; pba_dword = pba_dword + 1) begin
      if (bar_rd_pba_idx == pba_dword[PBA_IDX_W-1:0]) begin
        bar_pba_rdata = bar_pba_pad[pba_dword*REG_DATA_W+:REG_DATA_W];
      end
    end
  end

  // Vector control reads come from the mask flops, so they need no RAM slot.
  reg [REG_DATA_W-1:0] bar_now_rdata;
  always @(*) begin
    case (bar_rd_win)
      BAR_WIN_CTRL: bar_now_rdata = bar_ctrl_rdata;
      BAR_WIN_MSIX: bar_now_rdata = {{(REG_DATA_W - 1) {1'b0}}, bar_rd_vec_ok && msix_bar_mask};
      BAR_WIN_PBA: bar_now_rdata = bar_pba_rdata;
      default: bar_now_rdata = {REG_DATA_W{1'b0}};
    endcase
  end

  assign bar_msix_rd_valid = bar_ar_held_q && bar_rd_table;
  assign bar_msix_rd_vec = bar_rd_vec;
  assign bar_msix_rd_dw = bar_rd_dw;

  // read sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_ar_held_q  <= 1'b0;
      bar_ram_wait_q <= 1'b0;
      bar_rvalid_q   <= 1'b0;
    end else begin
      if (bar_arvalid && bar_arready) begin
        bar_ar_held_q <= 1'b1;
      end else if (bar_ar_held_q && (!bar_rd_table || bar_msix_rd_ready)) begin
        bar_ar_held_q <= 1'b0;
      end
      bar_ram_wait_q <= bar_msix_rd_valid && bar_msix_rd_ready;
      if (bar_ram_wait_q || (bar_ar_held_q && !bar_rd_table)) begin
        bar_rvalid_q <= 1'b1;
      end else if (bar_rready) begin
        bar_rvalid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (bar_arvalid && bar_arready) begin
      bar_ar_addr_q <= bar_araddr;
    end
    if (bar_ram_wait_q) begin
      bar_rdata_q <= msix_bar_rd_data;
    end else if (bar_ar_held_q && !bar_rd_table) begin
      bar_rdata_q <= bar_now_rdata;
    end
  end

  assign bar_bvalid = bar_bvalid_q;
  assign bar_bresp  = AXI_RESP_OKAY;
  assign bar_rvalid = bar_rvalid_q;
  assign bar_rdata  = bar_rdata_q;
  assign bar_rresp  = AXI_RESP_OKAY;

endmodule
