// Round-robin pick for the arbiter's candidate stage. The start position
// comes in as a mask of the bits that may win first, and the pick also
// returns the mask of the bits above the winner, so the next pick starts
// from a register instead of an incremented index and a compare per bit.
// The search runs in two levels over groups of eight bits: the group that
// wins gives the upper index bits and its own short search the lower ones,
// and the two run side by side.

module nd_sqarb_pick (
    req,
    upper,
    found,
    index,
    above
);

  parameter WIDTH = 129;
  localparam IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam SPAN = 8;
  localparam SPAN_W = 3;
  localparam GROUPS = (WIDTH + SPAN - 1) / SPAN;
  localparam GRP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam GRP_LEVELS = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam PAD_W = GROUPS * SPAN;
  localparam FULL_W = GRP_W + SPAN_W;

  input wire [WIDTH-1:0] req;
  input wire [WIDTH-1:0] upper;
  output wire found;
  output wire [IDX_W-1:0] index;
  output wire [WIDTH-1:0] above;

  wire [PAD_W-1:0] upper_req = {{(PAD_W - WIDTH) {1'b0}}, req & upper};
  wire [PAD_W-1:0] any_req = {{(PAD_W - WIDTH) {1'b0}}, req};

  // group terms
  reg [GROUPS-1:0] upper_grp;
  reg [GROUPS-1:0] any_grp;
  reg [GROUPS-1:0] upper_grp_prefix;
  reg [GROUPS-1:0] any_grp_prefix;
  integer level;
  integer j;
  integer b;

  always @(*) begin
    for (j = 0; j < GROUPS; j = j + 1) begin
      upper_grp[j] = |upper_req[j*SPAN+:SPAN];
      any_grp[j]   = |any_req[j*SPAN+:SPAN];
    end

    // Shift by indexing from the top down, which also holds for one group,
    // where a shift of the one-bit vector would not compile cleanly.
    upper_grp_prefix = {GROUPS{1'b0}};
    any_grp_prefix   = {GROUPS{1'b0}};
    for (j = GROUPS - 1; j > 0; j = j - 1) begin
      upper_grp_prefix[j] = upper_grp[j-1];
      any_grp_prefix[j]   = any_grp[j-1];
    end
    for (level = 0; level < GRP_LEVELS; level = level + 1) begin
      for (j = GROUPS - 1; j >= (1 << level); j = j - 1) begin
        upper_grp_prefix[j] = upper_grp_prefix[j] | upper_grp_prefix[j-(1<<level)];
        any_grp_prefix[j]   = any_grp_prefix[j] | any_grp_prefix[j-(1<<level)];
      end
    end
  end

  wire [GROUPS-1:0] upper_grp_first = upper_grp & ~upper_grp_prefix;
  wire [GROUPS-1:0] any_grp_first = any_grp & ~any_grp_prefix;

  // Bit terms in_group each group, as a prefix OR whose shifts stop at the
  // group edge, and the winner's place in each group from its first bit.
  reg [PAD_W-1:0] upper_local;
  reg [PAD_W-1:0] any_local;
  reg [PAD_W-1:0] in_group;
  reg [SPAN_W-1:0] upper_low[0:GROUPS-1];
  reg [SPAN_W-1:0] any_low[0:GROUPS-1];

  always @(*) begin
    for (b = 0; b < PAD_W; b = b + 1) begin
      in_group[b] = (b % SPAN) != 0;
    end
    upper_local = (upper_req << 1) & in_group;
    any_local   = (any_req << 1) & in_group;
    for (level = 0; level < SPAN_W; level = level + 1) begin
      for (b = 0; b < PAD_W; b = b + 1) begin
        in_group[b] = (b % SPAN) >= (1 << level);
      end
      upper_local = upper_local | ((upper_local << (1 << level)) & in_group);
      any_local   = any_local | ((any_local << (1 << level)) & in_group);
    end
  end

  wire [PAD_W-1:0] upper_local_first = upper_req & ~upper_local;
  wire [PAD_W-1:0] any_local_first = any_req & ~any_local;

  always @(*) begin
    for (j = 0; j < GROUPS; j = j + 1) begin
      upper_low[j] = {SPAN_W{1'b0}};
      any_low[j]   = {SPAN_W{1'b0}};
      for (b = 0; b < SPAN; b = b + 1) begin
        upper_low[j] = upper_low[j] | (b[SPAN_W-1:0] & {SPAN_W{upper_local_first[j*SPAN+b]}});
        any_low[j]   = any_low[j] | (b[SPAN_W-1:0] & {SPAN_W{any_local_first[j*SPAN+b]}});
      end
    end
  end

  // index of the winner, upper half and lower half chosen by the group
  reg [ GRP_W-1:0] upper_grp_index;
  reg [ GRP_W-1:0] any_grp_index;
  reg [SPAN_W-1:0] upper_low_index;
  reg [SPAN_W-1:0] any_low_index;

  always @(*) begin
    upper_grp_index = {GRP_W{1'b0}};
    any_grp_index   = {GRP_W{1'b0}};
    upper_low_index = {SPAN_W{1'b0}};
    any_low_index   = {SPAN_W{1'b0}};
    for (j = 0; j < GROUPS; j = j + 1) begin
      upper_grp_index = upper_grp_index | (j[GRP_W-1:0] & {GRP_W{upper_grp_first[j]}});
      any_grp_index   = any_grp_index | (j[GRP_W-1:0] & {GRP_W{any_grp_first[j]}});
      upper_low_index = upper_low_index | (upper_low[j] & {SPAN_W{upper_grp_first[j]}});
      any_low_index   = any_low_index | (any_low[j] & {SPAN_W{any_grp_first[j]}});
    end
  end

  // bits above the winner
  reg [WIDTH-1:0] upper_prefix;
  reg [WIDTH-1:0] any_prefix;

  always @(*) begin
    for (b = 0; b < WIDTH; b = b + 1) begin
      upper_prefix[b] = upper_grp_prefix[b/SPAN] | upper_local[b];
      any_prefix[b]   = any_grp_prefix[b/SPAN] | any_local[b];
    end
  end

  wire upper_found = |upper_grp;
  wire [FULL_W-1:0] upper_full = {upper_grp_index, upper_low_index};
  wire [FULL_W-1:0] any_full = {any_grp_index, any_low_index};

  assign found = |any_grp;
  assign above = upper_found ? upper_prefix : any_prefix;
  assign index = upper_found ? upper_full[IDX_W-1:0] : any_full[IDX_W-1:0];

endmodule
