// FIFO in flops. The head entry is read straight from the array, so data
// written in one cycle can leave in the next.

module nd_fifo (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    count
);

  parameter WIDTH = 8;
  parameter DEPTH = 4;

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam [PTR_W-1:0] LAST = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [CNT_W-1:0] FULL = DEPTH[CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  output wire [CNT_W-1:0] count;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [CNT_W-1:0] count_q;
  reg full_q;
  reg empty_q;

  wire push = in_valid && !full_q;
  wire pop = out_ready && !empty_q;

  // pointers and flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
      full_q   <= 1'b0;
      empty_q  <= 1'b1;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
        full_q  <= (count_q == FULL - 1'b1);
        empty_q <= 1'b0;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
        full_q  <= 1'b0;
        empty_q <= (count_q == {{(CNT_W - 1) {1'b0}}, 1'b1});
      end
    end
  end

  // storage
  always @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_q] <= in_data;
    end
  end

  assign in_ready  = !full_q;
  assign out_valid = !empty_q;
  assign out_data  = mem[rd_ptr_q];
  assign count     = count_q;

endmodule
