// Two-entry register slice. Both in_ready and out_valid come straight from
// flops, so the slice cuts every path between its two sides at full rate.

module nd_skid (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data
);

  parameter WIDTH = 8;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;

  reg main_valid_q;
  reg [WIDTH-1:0] main_data_q;
  reg spare_valid_q;
  reg [WIDTH-1:0] spare_data_q;

  wire in_take = in_valid && !spare_valid_q;
  wire out_take = main_valid_q && out_ready;

  // main register feeds the output, spare catches a beat taken under stall
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else begin
      if (!main_valid_q || out_take) begin
        main_valid_q  <= spare_valid_q || in_take;
        spare_valid_q <= 1'b0;
      end else if (in_take) begin
        spare_valid_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!main_valid_q || out_take) begin
      if (spare_valid_q) begin
        main_data_q <= spare_data_q;
      end else if (in_take) begin
        main_data_q <= in_data;
      end
    end
    if (in_take && main_valid_q && !out_take) begin
      spare_data_q <= in_data;
    end
  end

  assign in_ready  = !spare_valid_q;
  assign out_valid = main_valid_q;
  assign out_data  = main_data_q;

endmodule
