// First set bit at or above a start index, wrapping around

module nd_rr_pick (
    req,
    ptr,
    found,
    index
);
  parameter WIDTH = 8;
  localparam IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  input wire [WIDTH-1:0] req;
  input wire [IDX_W-1:0] ptr;
  output wire found;
  output wire [IDX_W-1:0] index;

  reg [WIDTH-1:0] pick_upper_mask;
  wire [WIDTH-1:0] pick_upper_req;
  wire pick_upper_found;
  wire [IDX_W-1:0] pick_upper_index;
  wire pick_any_found;
  wire [IDX_W-1:0] pick_any_index;
  integer bit_pos;

  // requests at or above the pointer
  always @(*) begin
    for (bit_pos = 0; bit_pos < WIDTH; bit_pos = bit_pos + 1) begin
      pick_upper_mask[bit_pos] = (bit_pos >= ptr);
    end
  end

  assign pick_upper_req = req & pick_upper_mask;

  nd_ffs #(
      .WIDTH(WIDTH)
  ) u_upper (
      .in_vec(pick_upper_req),
      .found (pick_upper_found),
      .index (pick_upper_index)
  );

  nd_ffs #(
      .WIDTH(WIDTH)
  ) u_any (
      .in_vec(req),
      .found (pick_any_found),
      .index (pick_any_index)
  );

  assign found = pick_any_found;
  assign index = pick_upper_found ? pick_upper_index : pick_any_index;

endmodule
