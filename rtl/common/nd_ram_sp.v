// One port: a read when en is high and we low, a write when both are high.
// Read data is registered one cycle after the read and held until the next
// one. Arrays of up to 4,096 bits are built in flops. Larger ones use the
// single-port SRAM macro that divides the array into the fewest whole
// macros, and where none does they go to nd_ram_1r1w.

module nd_ram_sp (
    clk,
    en,
    we,
    addr,
    wr_data,
    rd_data
);

  parameter WIDTH = 32;
  parameter DEPTH = 64;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam FLOP_MAX_BITS = 4096;
  localparam NUM_KINDS = 9;

  // macro geometry: 0: 64x21, 1: 64x25, 2: 64x28, 3: 64x256, 4: 128x64,
  // 5: 256x32, 6: 256x34, 7: 256x256, 8: 2048x39
  function integer macro_depth;
    input integer kind;
    begin
      macro_depth = (kind <= 3) ? 64 : (kind == 4) ? 128 : (kind <= 7) ? 256 : 2048;
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 21;
        1: macro_width = 25;
        2: macro_width = 28;
        3: macro_width = 256;
        4: macro_width = 64;
        5: macro_width = 32;
        6: macro_width = 34;
        7: macro_width = 256;
        default: macro_width = 39;
      endcase
    end
  endfunction

  function integer macro_count;
    input integer kind;
    begin
      if ((DEPTH % macro_depth(kind) == 0) && (WIDTH % macro_width(kind) == 0)) begin
        macro_count = (DEPTH / macro_depth(kind)) * (WIDTH / macro_width(kind));
      end else begin
        macro_count = 0;
      end
    end
  endfunction

  // -2 builds flops, -1 the 1R1W path, otherwise the macro kind
  function integer pick_kind;
    input integer unused;
    integer kind;
    begin
      if (WIDTH * DEPTH <= FLOP_MAX_BITS) begin
        pick_kind = -2;
      end else begin
        pick_kind = -1;
        for (kind = 0; kind < NUM_KINDS; kind = kind + 1) begin
          if (macro_count(
                  kind
              ) != 0 && (pick_kind < 0 || macro_count(
                  kind
              ) < macro_count(
                  pick_kind
              ))) begin
            pick_kind = kind;
          end
        end
      end
    end
  endfunction

  localparam KIND = pick_kind(0);

  input wire clk;
  input wire en;
  input wire we;
  input wire [ADDR_W-1:0] addr;
  input wire [WIDTH-1:0] wr_data;
  output wire [WIDTH-1:0] rd_data;

  generate
    if (KIND == -2) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_q;

      always @(posedge clk) begin
        if (en && we) begin
          mem[addr] <= wr_data;
        end
        if (en && !we) begin
          rd_data_q <= mem[addr];
        end
      end

      assign rd_data = rd_data_q;
    end else if (KIND == -1) begin : g_1r1w
      nd_ram_1r1w #(
          .WIDTH(WIDTH),
          .DEPTH(DEPTH)
      ) u_ram (
          .clk    (clk),
          .wr_en  (en && we),
          .wr_addr(addr),
          .wr_data(wr_data),
          .wr_mask({WIDTH{1'b1}}),
          .rd_en  (en && !we),
          .rd_addr(addr),
          .rd_data(rd_data)
      );
    end else begin : g_macros
      localparam MACRO_D = macro_depth(KIND);
      localparam MACRO_W = macro_width(KIND);
      localparam MACRO_AW = $clog2(MACRO_D);
      localparam ROWS = DEPTH / MACRO_D;
      localparam COLS = WIDTH / MACRO_W;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam FULL_AW = MACRO_AW + ROW_W;
      localparam ROWS_POW2 = 1 << ROW_W;

      reg [FULL_AW-1:0] addr_full;
      wire [ROW_W-1:0] row_sel;
      wire [ROWS_POW2*WIDTH-1:0] macro_rdata;
      reg [ROW_W-1:0] rd_row_q;

      always @(*) begin
        addr_full = {FULL_AW{1'b0}};
        addr_full[ADDR_W-1:0] = addr;
      end

      assign row_sel = addr_full[MACRO_AW+:ROW_W];

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          nd_ram_sp_macro #(
              .KIND(KIND)
          ) u_macro (
              .clk    (clk),
              .ce     (en && (row_sel == row)),
              .we     (we),
              .addr   (addr_full[MACRO_AW-1:0]),
              .wr_data(wr_data[col*MACRO_W+:MACRO_W]),
              .rd_data(macro_rdata[row*WIDTH+col*MACRO_W+:MACRO_W])
          );
        end
      end

      // rows past the last read as zero, so the select stays in range
      if (ROWS_POW2 > ROWS) begin : g_pad_rows
        assign macro_rdata[ROWS_POW2*WIDTH-1:ROWS*WIDTH] = {(ROWS_POW2 - ROWS) * WIDTH{1'b0}};
      end

      // row select behind the macro outputs
      always @(posedge clk) begin
        if (en && !we) begin
          rd_row_q <= row_sel;
        end
      end

      assign rd_data = macro_rdata[rd_row_q*WIDTH+:WIDTH];
    end
  endgenerate

endmodule
