// MSI-X table: address and data of every vector in one RAM, the mask bits in
// flops. nd_irq owns the read port whenever it asks, and BAR0 reads take the
// cycles it leaves free. The mask seen by nd_irq also holds the function
// term of the vector's owner, from registered copies of the port bits and
// the stop bit of a function in reset.

module nd_regs_msix (
    clk,
    rst_n,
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
    msix_bar_mask,
    irq_tbl_rd_valid,
    irq_tbl_rd_vec,
    regs_tbl_rd_addr,
    regs_tbl_rd_data,
    regs_tbl_rd_func,
    regs_msix_mask,
    func_vec_owner,
    func_vec_move,
    pcie_msix_enable,
    pcie_msix_func_mask,
    ctl_func_stop
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_regmap.vh"

  localparam MSIX_VEC_W = 8;
  localparam ENTRY_W = 3 * REG_DATA_W;
  localparam ENTRY_AW = (NUM_Q > 1) ? $clog2(NUM_Q) : 1;

  input wire clk;
  input wire rst_n;
  input wire bar_msix_wr_valid;
  input wire [MSIX_VEC_W-1:0] bar_msix_wr_vec;
  input wire [1:0] bar_msix_wr_dw;
  input wire [REG_DATA_W-1:0] bar_msix_wr_data;
  input wire [3:0] bar_msix_wr_strb;
  input wire bar_msix_rd_valid;
  output wire bar_msix_rd_ready;
  input wire [MSIX_VEC_W-1:0] bar_msix_rd_vec;
  input wire [1:0] bar_msix_rd_dw;
  output wire [REG_DATA_W-1:0] msix_bar_rd_data;
  output wire msix_bar_mask;
  input wire irq_tbl_rd_valid;
  input wire [VEC_W-1:0] irq_tbl_rd_vec;
  output wire [ADDR_W-1:0] regs_tbl_rd_addr;
  output wire [31:0] regs_tbl_rd_data;
  output wire [FUNC_W-1:0] regs_tbl_rd_func;
  output wire [NUM_Q-1:0] regs_msix_mask;
  input wire [NUM_Q*FUNC_W-1:0] func_vec_owner;
  input wire [NUM_Q-1:0] func_vec_move;
  input wire [NUM_FUNC-1:0] pcie_msix_enable;
  input wire [NUM_FUNC-1:0] pcie_msix_func_mask;
  input wire [NUM_FUNC-1:0] ctl_func_stop;

  reg [NUM_Q-1:0] msix_mask_q;
  reg [1:0] msix_rd_dw_q;
  wire [ENTRY_W-1:0] msix_rd_entry;

  // table write, one dword of an entry
  wire msix_wr_ctrl = bar_msix_wr_valid && (bar_msix_wr_dw == MSIX_DW_CTRL);
  wire msix_wr_ram = bar_msix_wr_valid && (bar_msix_wr_dw != MSIX_DW_CTRL);
  wire [REG_DATA_W-1:0] msix_wr_bits = {
    {8{bar_msix_wr_strb[3]}},
    {8{bar_msix_wr_strb[2]}},
    {8{bar_msix_wr_strb[1]}},
    {8{bar_msix_wr_strb[0]}}
  };
  reg [ENTRY_W-1:0] msix_wr_mask;
  always @(*) begin
    case (bar_msix_wr_dw)
      MSIX_DW_ADDR_LO: msix_wr_mask = {{(2 * REG_DATA_W) {1'b0}}, msix_wr_bits};
      MSIX_DW_ADDR_HI: msix_wr_mask = {{REG_DATA_W{1'b0}}, msix_wr_bits, {REG_DATA_W{1'b0}}};
      default: msix_wr_mask = {msix_wr_bits, {(2 * REG_DATA_W) {1'b0}}};
    endcase
  end

  // read port, nd_irq first
  assign bar_msix_rd_ready = !irq_tbl_rd_valid;
  wire msix_rd_en = irq_tbl_rd_valid || bar_msix_rd_valid;
  wire [ENTRY_AW-1:0] msix_rd_addr = irq_tbl_rd_valid ? irq_tbl_rd_vec[ENTRY_AW-1:0] :
      bar_msix_rd_vec[ENTRY_AW-1:0];

  nd_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(NUM_Q)
  ) u_table (
      .clk    (clk),
      .wr_en  (msix_wr_ram),
      .wr_addr(bar_msix_wr_vec[ENTRY_AW-1:0]),
      .wr_data({3{bar_msix_wr_data}}),
      .wr_mask(msix_wr_mask),
      .rd_en  (msix_rd_en),
      .rd_addr(msix_rd_addr),
      .rd_data(msix_rd_entry)
  );

  // Mask flops, every vector masked after reset. A vector that changes
  // owner is masked at the edge that starts its clear pulse, over any write.
  integer vec;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msix_mask_q <= {NUM_Q{1'b1}};
    end else begin
      for (vec = 0; vec < NUM_Q; vec = vec + 1) begin
        if (func_vec_move[vec]) begin
          msix_mask_q[vec] <= 1'b1;
        end else if (msix_wr_ctrl && bar_msix_wr_strb[0] &&
                     (bar_msix_wr_vec == vec[MSIX_VEC_W-1:0])) begin
          msix_mask_q[vec] <= bar_msix_wr_data[MSIX_CTRL_MASK_BIT];
        end
      end
    end
  end

  // Function term of every vector. The stop bit leaves a flop of nd_ctl, so
  // it skips the port register and masks the vector a cycle after it rises.
  reg [NUM_FUNC-1:0] msix_func_off_q;
  reg [NUM_Q-1:0] msix_vec_off_q;
  reg [FUNC_W-1:0] msix_tbl_func_q;
  integer f;
  wire [NUM_FUNC-1:0] msix_func_off = msix_func_off_q | ctl_func_stop;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msix_func_off_q <= {NUM_FUNC{1'b0}};
      msix_vec_off_q  <= {NUM_Q{1'b0}};
    end else begin
      msix_func_off_q <= ~pcie_msix_enable | pcie_msix_func_mask;
      for (vec = 0; vec < NUM_Q; vec = vec + 1) begin
        msix_vec_off_q[vec] <= 1'b0;
        for (f = 0; f < NUM_FUNC; f = f + 1) begin
          if (func_vec_owner[FUNC_W*vec+:FUNC_W] == f[FUNC_W-1:0]) begin
            msix_vec_off_q[vec] <= msix_func_off[f];
          end
        end
      end
    end
  end

  // owner of the vector nd_irq reads, beside the RAM answer
  reg [FUNC_W-1:0] msix_irq_owner;
  always @(*) begin
    msix_irq_owner = FUNC_PF;
    for (vec = 0; vec < NUM_Q; vec = vec + 1) begin
      if (irq_tbl_rd_vec == vec[VEC_W-1:0]) begin
        msix_irq_owner = func_vec_owner[FUNC_W*vec+:FUNC_W];
      end
    end
  end

  always @(posedge clk) begin
    if (irq_tbl_rd_valid) begin
      msix_tbl_func_q <= msix_irq_owner;
    end
  end

  always @(posedge clk) begin
    if (bar_msix_rd_valid && bar_msix_rd_ready) begin
      msix_rd_dw_q <= bar_msix_rd_dw;
    end
  end

  reg msix_bar_mask_sel;
  always @(*) begin
    msix_bar_mask_sel = 1'b0;
    for (vec = 0; vec < NUM_Q; vec = vec + 1) begin
      if (bar_msix_rd_vec == vec[MSIX_VEC_W-1:0]) begin
        msix_bar_mask_sel = msix_mask_q[vec];
      end
    end
  end

  assign msix_bar_mask = msix_bar_mask_sel;
  assign msix_bar_rd_data = (msix_rd_dw_q == MSIX_DW_ADDR_LO) ? msix_rd_entry[0+:REG_DATA_W] :
      (msix_rd_dw_q == MSIX_DW_ADDR_HI) ? msix_rd_entry[REG_DATA_W+:REG_DATA_W] :
      msix_rd_entry[2*REG_DATA_W+:REG_DATA_W];
  assign regs_tbl_rd_addr = msix_rd_entry[0+:ADDR_W];
  assign regs_tbl_rd_data = msix_rd_entry[ADDR_W+:REG_DATA_W];
  assign regs_tbl_rd_func = msix_tbl_func_q;
  assign regs_msix_mask = msix_mask_q | msix_vec_off_q;

endmodule
