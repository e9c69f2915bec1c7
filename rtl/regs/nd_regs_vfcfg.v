// AQA, ASQ and ACQ of every VF in one RAM entry per VF, VF n at entry n - 1.
// nd_ctl reads an entry when it enables the VF and wins the read port, and
// BAR0 reads take the cycles it leaves. A dword that was never written reads
// 0, so the first write of a dword also clears the bytes its strobes skip.
// The clear step of an FLR returns an entry to 0 by clearing those flags, so
// it needs no RAM write and nothing waits for the port.

module nd_regs_vfcfg (
    clk,
    rst_n,
    vf_wr_valid,
    vf_wr_func,
    vf_wr_reg,
    vf_wr_data,
    vf_wr_strb,
    vf_clr_valid,
    vf_clr_func,
    vf_rd_valid,
    vf_rd_ready,
    vf_rd_func,
    vf_rd_reg,
    vf_rd_data,
    ctl_vf_cfg_rd_valid,
    ctl_vf_cfg_rd_func,
    regs_vf_cfg_aqa,
    regs_vf_cfg_asq,
    regs_vf_cfg_acq
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_regmap.vh"

  localparam DEPTH = (NUM_VF > 0) ? NUM_VF : 1;
  localparam ENTRY_AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam QS2_W = 2 * AQA_QS_W;
  localparam ENTRY_W = QS2_W + 2 * ADDR_W;
  localparam ASQ_LSB = QS2_W;
  localparam ACQ_LSB = QS2_W + ADDR_W;
  localparam DWORDS = 5;

  input wire clk;
  input wire rst_n;
  input wire vf_wr_valid;
  input wire [FUNC_W-1:0] vf_wr_func;
  input wire [REG_ADDR_W-1:0] vf_wr_reg;
  input wire [REG_DATA_W-1:0] vf_wr_data;
  input wire [3:0] vf_wr_strb;
  input wire vf_clr_valid;
  input wire [FUNC_W-1:0] vf_clr_func;
  input wire vf_rd_valid;
  output wire vf_rd_ready;
  input wire [FUNC_W-1:0] vf_rd_func;
  input wire [REG_ADDR_W-1:0] vf_rd_reg;
  output reg [REG_DATA_W-1:0] vf_rd_data;
  input wire ctl_vf_cfg_rd_valid;
  input wire [FUNC_W-1:0] ctl_vf_cfg_rd_func;
  output wire [REG_DATA_W-1:0] regs_vf_cfg_aqa;
  output wire [ADDR_W-1:0] regs_vf_cfg_asq;
  output wire [ADDR_W-1:0] regs_vf_cfg_acq;

  // written bits, one per dword: AQA, ASQ low, high, ACQ low, high
  reg [DWORDS-1:0] vf_written_q[0:DEPTH-1];
  reg [DWORDS-1:0] vf_rd_written_q;
  reg [REG_ADDR_W-1:0] vf_rd_reg_q;
  wire [ENTRY_W-1:0] vf_rd_entry;

  // write of one dword
  wire [FUNC_W-1:0] vf_wr_index = vf_wr_func - 6'd1;
  wire [ENTRY_AW-1:0] vf_wr_addr = vf_wr_index[ENTRY_AW-1:0];
  reg [DWORDS-1:0] vf_wr_dword;
  always @(*) begin
    case (vf_wr_reg)
      BAR_AQA: vf_wr_dword = 5'b00001;
      BAR_ASQ_LO: vf_wr_dword = 5'b00010;
      BAR_ASQ_HI: vf_wr_dword = 5'b00100;
      BAR_ACQ_LO: vf_wr_dword = 5'b01000;
      BAR_ACQ_HI: vf_wr_dword = 5'b10000;
      default: vf_wr_dword = 5'b00000;
    endcase
  end

  reg [DWORDS-1:0] vf_wr_old;
  integer vf;
  always @(*) begin
    vf_wr_old = {DWORDS{1'b0}};
    for (vf = 0; vf < DEPTH; vf = vf + 1) begin
      if (vf_wr_addr == vf[ENTRY_AW-1:0]) begin
        vf_wr_old = vf_written_q[vf];
      end
    end
  end

  wire vf_wr_first = ~|(vf_wr_old & vf_wr_dword);
  wire [REG_DATA_W-1:0] vf_strb_bits = {
    {8{vf_wr_strb[3]}}, {8{vf_wr_strb[2]}}, {8{vf_wr_strb[1]}}, {8{vf_wr_strb[0]}}
  };
  wire [REG_DATA_W-1:0] vf_dw_bits = vf_wr_first ? {REG_DATA_W{1'b1}} : vf_strb_bits;
  wire [REG_DATA_W-1:0] vf_dw_data = vf_wr_data & vf_strb_bits;
  wire [QS2_W-1:0] vf_aqa_data = {
    vf_dw_data[AQA_ACQS_LSB+:AQA_QS_W], vf_dw_data[AQA_ASQS_LSB+:AQA_QS_W]
  };
  wire [QS2_W-1:0] vf_aqa_bits = {
    vf_dw_bits[AQA_ACQS_LSB+:AQA_QS_W], vf_dw_bits[AQA_ASQS_LSB+:AQA_QS_W]
  };
  wire [ENTRY_W-1:0] vf_wr_data_all = {vf_dw_data, vf_dw_data, vf_dw_data, vf_dw_data, vf_aqa_data};
  wire [ENTRY_W-1:0] vf_wr_mask = {
    vf_dw_bits & {REG_DATA_W{vf_wr_dword[4]}},
    vf_dw_bits & {REG_DATA_W{vf_wr_dword[3]}},
    vf_dw_bits & {REG_DATA_W{vf_wr_dword[2]}},
    vf_dw_bits & {REG_DATA_W{vf_wr_dword[1]}},
    vf_aqa_bits & {QS2_W{vf_wr_dword[0]}}
  };
  wire vf_wr_en = vf_wr_valid && (vf_wr_dword != {DWORDS{1'b0}});
  wire [FUNC_W-1:0] vf_clr_index = vf_clr_func - 6'd1;
  wire [ENTRY_AW-1:0] vf_clr_addr = vf_clr_index[ENTRY_AW-1:0];

  // a clear wins over a write of the same entry in its cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (vf = 0; vf < DEPTH; vf = vf + 1) begin
        vf_written_q[vf] <= {DWORDS{1'b0}};
      end
    end else begin
      for (vf = 0; vf < DEPTH; vf = vf + 1) begin
        if (vf_clr_valid && (vf_clr_addr == vf[ENTRY_AW-1:0])) begin
          vf_written_q[vf] <= {DWORDS{1'b0}};
        end else if (vf_wr_en && (vf_wr_addr == vf[ENTRY_AW-1:0])) begin
          vf_written_q[vf] <= vf_written_q[vf] | vf_wr_dword;
        end
      end
    end
  end

  // read port, nd_ctl first
  assign vf_rd_ready = !ctl_vf_cfg_rd_valid;
  wire [FUNC_W-1:0] vf_rd_index = (ctl_vf_cfg_rd_valid ? ctl_vf_cfg_rd_func : vf_rd_func) - 6'd1;
  wire [ENTRY_AW-1:0] vf_rd_addr = vf_rd_index[ENTRY_AW-1:0];
  wire vf_rd_en = ctl_vf_cfg_rd_valid || vf_rd_valid;

  nd_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_cfg (
      .clk    (clk),
      .wr_en  (vf_wr_en),
      .wr_addr(vf_wr_addr),
      .wr_data(vf_wr_data_all),
      .wr_mask(vf_wr_mask),
      .rd_en  (vf_rd_en),
      .rd_addr(vf_rd_addr),
      .rd_data(vf_rd_entry)
  );

  reg [DWORDS-1:0] vf_rd_old;
  always @(*) begin
    vf_rd_old = {DWORDS{1'b0}};
    for (vf = 0; vf < DEPTH; vf = vf + 1) begin
      if (vf_rd_addr == vf[ENTRY_AW-1:0]) begin
        vf_rd_old = vf_written_q[vf];
      end
    end
  end

  always @(posedge clk) begin
    if (vf_rd_en) begin
      vf_rd_written_q <= vf_rd_old;
    end
    if (vf_rd_valid && vf_rd_ready) begin
      vf_rd_reg_q <= vf_rd_reg;
    end
  end

  // answer, with dwords never written as 0
  wire [ADDR_W-1:0] vf_asq_ok = {
    {REG_DATA_W{vf_rd_written_q[2]}}, {REG_DATA_W{vf_rd_written_q[1]}}
  };
  wire [ADDR_W-1:0] vf_acq_ok = {
    {REG_DATA_W{vf_rd_written_q[4]}}, {REG_DATA_W{vf_rd_written_q[3]}}
  };
  wire [REG_DATA_W-1:0] vf_aqa = {
    4'd0,
    vf_rd_entry[AQA_QS_W+:AQA_QS_W],
    4'd0,
    vf_rd_entry[0+:AQA_QS_W]
  } & {REG_DATA_W{vf_rd_written_q[0]}};
  wire [ADDR_W-1:0] vf_asq = vf_rd_entry[ASQ_LSB+:ADDR_W] & vf_asq_ok;
  wire [ADDR_W-1:0] vf_acq = vf_rd_entry[ACQ_LSB+:ADDR_W] & vf_acq_ok;

  always @(*) begin
    case (vf_rd_reg_q)
      BAR_AQA: vf_rd_data = vf_aqa;
      BAR_ASQ_LO: vf_rd_data = vf_asq[31:0];
      BAR_ASQ_HI: vf_rd_data = vf_asq[63:32];
      BAR_ACQ_LO: vf_rd_data = vf_acq[31:0];
      BAR_ACQ_HI: vf_rd_data = vf_acq[63:32];
      default: vf_rd_data = {REG_DATA_W{1'b0}};
    endcase
  end

  assign regs_vf_cfg_aqa = vf_aqa;
  assign regs_vf_cfg_asq = vf_asq;
  assign regs_vf_cfg_acq = vf_acq;

endmodule
