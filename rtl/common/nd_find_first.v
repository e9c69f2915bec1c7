// Lowest set bit of a vector, as one-hot and as index. The bits below each
// position are ORed in a log-depth prefix network rather than through the
// carry chain of in & -in, which is too slow at 129 bits.

module nd_find_first (
    in_vec,
    found,
    onehot,
    index
);

  parameter WIDTH = 8;

  localparam IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  input wire [WIDTH-1:0] in_vec;
  output wire found;
  output wire [WIDTH-1:0] onehot;
  output reg [IDX_W-1:0] index;

  reg [WIDTH-1:0] prefix_or;
  integer level;
  integer bit_pos;
  integer idx_bit;

  // prefix OR, bit i = OR of in_vec[i:0]
  always @(*) begin
    prefix_or = in_vec;
    for (level = 0; level < LEVELS; level = level + 1) begin
      prefix_or = prefix_or | (prefix_or << (1 << level));
    end
  end

  assign found  = |in_vec;
  assign onehot = in_vec & ~(prefix_or << 1);

  // encoder as an OR tree per index bit
  always @(*) begin
    index = {IDX_W{1'b0}};
    for (bit_pos = 0; bit_pos < WIDTH; bit_pos = bit_pos + 1) begin
      for (idx_bit = 0; idx_bit < IDX_W; idx_bit = idx_bit + 1) begin
        if (((bit_pos >> idx_bit) & 1) == 1) begin
          index[idx_bit] = index[idx_bit] | onehot[bit_pos];
        end
      end
    end
  end

endmodule
