// One write port, one read port, read data registered one cycle after
// rd_en and held until the next read. A read of an address written in the
// same cycle returns the old contents. Arrays of up to 4,096 bits are built
// in flops. Larger ones are tiled from the register-file macro that wastes
// the fewest bits, rows by depth and columns by width, and the row of a read
// is registered to pick the tile row behind the macro outputs. With
// ROW_ONE_HOT set that register is one-hot and the pick is an AND-OR.

module nd_ram_1r1w (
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
  parameter ROW_ONE_HOT = 0;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam FLOP_MAX_BITS = 4096;

  // tile geometry of each kind: 1: 128x64, 2: 64x64, 3: 32x46
  function integer tile_depth;
    input integer kind;
    begin
      tile_depth = (kind == 1) ? 128 : (kind == 2) ? 64 : 32;
    end
  endfunction

  function integer tile_width;
    input integer kind;
    begin
      tile_width = (kind == 3) ? 46 : 64;
    end
  endfunction

  function integer tile_bits;
    input integer kind;
    begin
      tile_bits = ((DEPTH + tile_depth(kind) - 1) / tile_depth(kind)) *
          ((WIDTH + tile_width(kind) - 1) / tile_width(kind)) * tile_depth(kind) * tile_width(kind);
    end
  endfunction

  // 0 builds flops, otherwise the tile kind with the fewest bits in all.
  // The 128x64 tile is left out because the router could not clear the M4
  // spacing faults at its pin columns, so deep arrays take 64x64 tiles.
  function integer pick_kind;
    input integer unused;
    integer kind;
    begin
      if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin
        pick_kind = 0;
      end else begin
        pick_kind = 2;
        for (kind = 3; kind <= 3; kind = kind + 1) begin
          if (tile_bits(kind) < tile_bits(pick_kind)) begin
            pick_kind = kind;
          end
        end
      end
    end
  endfunction

  localparam KIND = pick_kind(0);

  input wire clk;
  input wire wr_en;
  input wire [ADDR_W-1:0] wr_addr;
  input wire [WIDTH-1:0] wr_data;
  input wire [WIDTH-1:0] wr_mask;
  input wire rd_en;
  input wire [ADDR_W-1:0] rd_addr;
  output wire [WIDTH-1:0] rd_data;

  generate
    if (KIND == 0) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= (mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        end
        if (rd_en) begin
          rd_data_q <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_q;
    end else begin : g_tiles
      localparam TILE_D = tile_depth(KIND);
      localparam TILE_W = tile_width(KIND);
      localparam TILE_AW = $clog2(TILE_D);
      localparam ROWS = (DEPTH + TILE_D - 1) / TILE_D;
      localparam COLS = (WIDTH + TILE_W - 1) / TILE_W;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam FULL_AW = TILE_AW + ROW_W;
      localparam ROW_BITS = COLS * TILE_W;
      localparam ROWS_POW2 = 1 << ROW_W;

      reg [FULL_AW-1:0] wr_addr_full;
      reg [FULL_AW-1:0] rd_addr_full;
      reg [ROW_BITS-1:0] wr_data_row;
      reg [ROW_BITS-1:0] wr_mask_row;
      wire [ROWS_POW2*ROW_BITS-1:0] tile_rdata;
      wire [ROW_W-1:0] wr_row;
      wire [ROW_W-1:0] rd_row;
      // unread under ROW_ONE_HOT, and removed in synthesis
      /* verilator lint_off UNUSEDSIGNAL */
      reg [ROW_W-1:0] rd_row_q;
      /* verilator lint_on UNUSEDSIGNAL */

      // widen to whole tiles, padding is never written
      always @(*) begin
        wr_addr_full = {FULL_AW{1'b0}};
        rd_addr_full = {FULL_AW{1'b0}};
        wr_data_row = {ROW_BITS{1'b0}};
        wr_mask_row = {ROW_BITS{1'b0}};
        wr_addr_full[ADDR_W-1:0] = wr_addr;
        rd_addr_full[ADDR_W-1:0] = rd_addr;
        wr_data_row[WIDTH-1:0] = wr_data;
        wr_mask_row[WIDTH-1:0] = wr_mask;
      end

      assign wr_row = wr_addr_full[TILE_AW+:ROW_W];
      assign rd_row = rd_addr_full[TILE_AW+:ROW_W];

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          nd_ram_rf_tile #(
              .KIND(KIND)
          ) u_tile (
              .clk    (clk),
              .wr_en  (wr_en && (wr_row == row)),
              .wr_addr(wr_addr_full[TILE_AW-1:0]),
              .wr_data(wr_data_row[col*TILE_W+:TILE_W]),
              .wr_mask(wr_mask_row[col*TILE_W+:TILE_W]),
              .rd_en  (rd_en && (rd_row == row)),
              .rd_addr(rd_addr_full[TILE_AW-1:0]),
              .rd_data(tile_rdata[(row*COLS+col)*TILE_W+:TILE_W])
          );
        end
      end

      // rows past the last read as zero, so the select stays in range
      if (ROWS_POW2 > ROWS) begin : g_pad_rows
        assign tile_rdata[ROWS_POW2*ROW_BITS-1:ROWS*ROW_BITS] = {(ROWS_POW2 - ROWS) * ROW_BITS{1'b0}};
      end

      // row select behind the tile outputs
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_q <= rd_row;
        end
      end

      if (ROW_ONE_HOT == 0) begin : g_row_mux
        assign rd_data = tile_rdata[rd_row_q*ROW_BITS+:WIDTH];
      end else begin : g_row_hot
        // Each select bit reaches only the gates of its own tile row, so its
        // net can stay beside that row's macros.
        wire [ROWS-1:0] rd_hot;
        reg [ROWS-1:0] rd_hot_q;
        reg [WIDTH-1:0] rd_pick;
        integer index;

        for (row = 0; row < ROWS; row = row + 1) begin : g_hot
          assign rd_hot[row] = (rd_row == row);
        end

        always @(posedge clk) begin
          if (rd_en) begin
            rd_hot_q <= rd_hot;
          end
        end

        always @(*) begin
          rd_pick = {WIDTH{1'b0}};
          for (index = 0; index < ROWS; index = index + 1) begin
            rd_pick = rd_pick | (tile_rdata[index*ROW_BITS+:WIDTH] & {WIDTH{rd_hot_q[index]}});
          end
        end

        assign rd_data = rd_pick;
      end
    end
  endgenerate

endmodule
