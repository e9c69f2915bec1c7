// Command-table RAM with a same-cycle write bypass. A read that meets a write
// to the same address returns the newly written bits, so the join can read a
// tag in the cycle its last status lands. The caller compares the addresses
// (rd_hit), because it can do so for each read candidate ahead of its choice.

module nd_tags_table (
    clk,
    rst_n,
    wr_en,
    wr_addr,
    wr_data,
    wr_mask,
    rd_en,
    rd_addr,
    rd_hit,
    rd_data
);

  parameter WIDTH = 32;
  parameter DEPTH = 64;
  parameter [WIDTH-1:0] BYPASS = {WIDTH{1'b1}};

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  input wire clk;
  input wire rst_n;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire [WIDTH-1:0] wr_mask;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  input wire rd_hit;
  output wire [WIDTH-1:0] rd_data;

  wire [WIDTH-1:0] tags_table_ram_data;
  reg  [WIDTH-1:0] tags_table_byp_mask_q;
  reg  [WIDTH-1:0] tags_table_byp_data_q;

  nd_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask(wr_mask),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(tags_table_ram_data)
  );

  // bypass of a write to the read address
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_table_byp_mask_q <= {WIDTH{1'b0}};
    end else if (rd_en) begin
      tags_table_byp_mask_q <= (wr_en && rd_hit) ? (wr_mask & BYPASS) : {WIDTH{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      tags_table_byp_data_q <= wr_data;
    end
  end

  assign rd_data = (tags_table_ram_data & ~tags_table_byp_mask_q) | (tags_table_byp_data_q & tags_table_byp_mask_q);

endmodule
