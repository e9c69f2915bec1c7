// One ASAP7 single-port SRAM macro, picked by KIND

module nd_ram_sp_macro (
    clk,
    ce,
    we,
    addr,
    wr_data,
    rd_data
);

  // 0: 64x21, 1: 64x25, 2: 64x28, 3: 64x256, 4: 128x64, 5: 256x32,
  // 6: 256x34, 7: 256x256, 8: 2048x39
  parameter KIND = 0;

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

  localparam MACRO_W = macro_width(KIND);
  localparam MACRO_AW = (KIND <= 3) ? 6 : (KIND == 4) ? 7 : (KIND <= 7) ? 8 : 11;

  input wire clk;
  input wire ce;
  input wire we;
  input wire [MACRO_AW-1:0] addr;
  input wire [MACRO_W-1:0] wr_data;
  output wire [MACRO_W-1:0] rd_data;

  generate
    if (KIND == 0) begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wr_data),
          .rd_out (rd_data)
      );
    end else if (KIND == 1) begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wr_data),
          .rd_out (rd_data)
      );
    end else if (KIND == 2) begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wr_data),
          .rd_out (rd_data)
      );
    end else if (KIND == 3) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wr_data),
          .rd_out (rd_data)
      );
    end else if (KIND == 4) begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wr_data),
          .rd_out (rd_data)
      );
    end else if (KIND == 5) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wr_data),
          .rd_out (rd_data)
      );
    end else if (KIND == 6) begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wr_data),
          .rd_out (rd_data)
      );
    end else if (KIND == 7) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wr_data),
          .rd_out (rd_data)
      );
    end else begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wr_data),
          .rd_out (rd_data)
      );
    end

  endgenerate

endmodule
