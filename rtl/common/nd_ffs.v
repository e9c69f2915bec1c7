// Lowest set bit of a vector

module nd_ffs (
    in_vec,
    found,
    index
);
  parameter WIDTH = 8;
  localparam IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  input wire [WIDTH-1:0] in_vec;
  output wire found;
  output wire [IDX_W-1:0] index;

  wire [WIDTH-1:0] ffs_onehot;

  nd_find_first #(
      .WIDTH(WIDTH)
  ) u_find_first (
      .in_vec(in_vec),
      .found (found),
      .onehot(ffs_onehot),
      .index (index)
  );

endmodule
