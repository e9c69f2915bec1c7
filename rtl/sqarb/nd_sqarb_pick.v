// Round-robin pick for the arbiter's candidate stage. The start position
// comes in as a mask of the bits that may win first, and the pick also
// returns the mask of the bits above the winner, so the next pick starts
// from a register instead of an incremented index and a compare per bit.
// Both come from one prefix OR, which is log deep where a find-first chain
// is linear. The winner itself is the lowest bit that is clear in the mask
// and set in the mask shifted down by one.

module nd_sqarb_pick (
    req,
    upper,
    found,
    index,
    above
);

  parameter WIDTH = 129;
  localparam IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  input wire [WIDTH-1:0] req;
  input wire [WIDTH-1:0] upper;
  output wire found;
  output reg [IDX_W-1:0] index;
  output wire [WIDTH-1:0] above;

  wire [WIDTH-1:0] upper_req = req & upper;

  // bit b of a prefix is set when any bit below b is set
  reg [WIDTH-1:0] upper_prefix;
  reg [WIDTH-1:0] any_prefix;
  integer level;
  integer b;

  always @(*) begin
    upper_prefix = upper_req << 1;
    any_prefix   = req << 1;
    for (level = 0; level < LEVELS; level = level + 1) begin
      upper_prefix = upper_prefix | (upper_prefix << (1 << level));
      any_prefix   = any_prefix | (any_prefix << (1 << level));
    end
  end

  wire upper_found = |upper_req;
  wire [WIDTH-1:0] upper_first = upper_req & ~upper_prefix;
  wire [WIDTH-1:0] any_first = req & ~any_prefix;

  assign found = |req;
  assign above = upper_found ? upper_prefix : any_prefix;

  // one-hot to index, each half encoded before the choice
  reg [IDX_W-1:0] upper_index;
  reg [IDX_W-1:0] any_index;
  always @(*) begin
    upper_index = {IDX_W{1'b0}};
    any_index   = {IDX_W{1'b0}};
    for (b = 0; b < WIDTH; b = b + 1) begin
      upper_index = upper_index | (b[IDX_W-1:0] & {IDX_W{upper_first[b]}});
      any_index   = any_index | (b[IDX_W-1:0] & {IDX_W{any_first[b]}});
    end
    index = upper_found ? upper_index : any_index;
  end

endmodule
