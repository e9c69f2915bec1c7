// Pointer and flag invariants of the queue primitives, bound into every
// instance that a harness holds

module nd_fv_fifo_inv #(
    parameter int DEPTH = 4,
    parameter int PTR_W = 2,
    parameter int CNT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic [PTR_W-1:0] wr_ptr_q,
    input logic [PTR_W-1:0] rd_ptr_q,
    input logic [CNT_W-1:0] count_q,
    input logic full_q,
    input logic empty_q
);

  logic [CNT_W:0] wr_expect;
  always_comb begin
    wr_expect = {1'b0, count_q} + (CNT_W + 1)'(rd_ptr_q);
    if (wr_expect >= (CNT_W + 1)'(DEPTH)) wr_expect = wr_expect - (CNT_W + 1)'(DEPTH);
  end

  wire inv_fifo_ok = count_q <= CNT_W'(DEPTH) && {1'b0, rd_ptr_q} < (PTR_W + 1)'(DEPTH) &&
      (CNT_W + 1)'(wr_ptr_q) == wr_expect && full_q == (count_q == CNT_W'(DEPTH)) &&
      empty_q == (count_q == '0);
  always_comb begin
    if (rst_n) begin
      inv_fifo : assert (inv_fifo_ok);
    end
  end

endmodule

module nd_fv_skid_inv (
    input logic clk,
    input logic rst_n,
    input logic main_valid_q,
    input logic spare_valid_q
);

  always_comb begin
    if (rst_n) begin
      inv_skid : assert (!spare_valid_q || main_valid_q);
    end
  end

endmodule

module nd_fv_fifo_ram_inv #(
    parameter int DEPTH = 4,
    parameter int PTR_W = 2,
    parameter int CNT_W = 3
) (
    input logic rst_n,
    input logic [PTR_W-1:0] wr_ptr_q,
    input logic [PTR_W-1:0] rd_ptr_q,
    input logic [CNT_W-1:0] ram_count_q,
    input logic [CNT_W-1:0] count_q,
    input logic full_q,
    input logic read_pending_q,
    input logic [1:0] stage_count_q
);

  logic [CNT_W:0] wr_expect;
  always_comb begin
    wr_expect = {1'b0, ram_count_q} + (CNT_W + 1)'(rd_ptr_q);
    if (wr_expect >= (CNT_W + 1)'(DEPTH)) wr_expect = wr_expect - (CNT_W + 1)'(DEPTH);
  end

  wire inv_fifo_ram_ok = count_q <= CNT_W'(DEPTH) && ram_count_q <= CNT_W'(DEPTH) &&
      {1'b0, rd_ptr_q} < (PTR_W + 1)'(DEPTH) &&
      (CNT_W + 1)'(wr_ptr_q) == wr_expect && full_q == (count_q == CNT_W'(DEPTH)) &&
      count_q == ram_count_q + CNT_W'(stage_count_q) + CNT_W'(read_pending_q) &&
      {1'b0, stage_count_q} + {2'd0, read_pending_q} <= 3'd2;
  always_comb begin
    if (rst_n) begin
      inv_fifo_ram : assert (inv_fifo_ram_ok);
    end
  end

endmodule

bind nd_fifo_ram nd_fv_fifo_ram_inv #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W),
    .CNT_W(CNT_W)
) u_fv_inv (
    .rst_n         (rst_n),
    .wr_ptr_q      (wr_ptr_q),
    .rd_ptr_q      (rd_ptr_q),
    .ram_count_q   (ram_count_q),
    .count_q       (count_q),
    .full_q        (full_q),
    .read_pending_q(read_pending_q),
    .stage_count_q (stage_count_q)
);

bind nd_fifo nd_fv_fifo_inv #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W),
    .CNT_W(CNT_W)
) u_fv_inv (
    .clk     (clk),
    .rst_n   (rst_n),
    .wr_ptr_q(wr_ptr_q),
    .rd_ptr_q(rd_ptr_q),
    .count_q (count_q),
    .full_q  (full_q),
    .empty_q (empty_q)
);

bind nd_skid nd_fv_skid_inv u_fv_inv (
    .clk          (clk),
    .rst_n        (rst_n),
    .main_valid_q (main_valid_q),
    .spare_valid_q(spare_valid_q)
);
