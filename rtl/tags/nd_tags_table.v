// Command-table RAM. The join never reads a tag in the cycle in which it is
// written, so the read data leaves the RAM with only the one-hot tile row
// pick after it.

module nd_tags_table (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    wr_mask,
    rd_en,
    rd_addr,
    rd_data
);

  parameter WIDTH = 32;
  parameter DEPTH = 64;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input wire clk;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire [WIDTH-1:0] wr_mask;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;

  nd_ram_1r1w #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .ROW_ONE_HOT(1)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask(wr_mask),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

endmodule
