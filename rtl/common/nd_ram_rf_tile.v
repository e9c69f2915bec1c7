// One ASAP7 1R1W register-file tile, picked by KIND

module nd_ram_rf_tile (
    clk,
    wr_en,
    wr_addr,
    wr_data,
    wr_mask,
    rd_en,
    rd_addr,
    rd_data
);

  // 1: 128x64, 2: 64x64, 3: 32x46
  parameter KIND = 1;

  localparam TILE_W = (KIND == 3) ? 46 : 64;
  localparam TILE_AW = (KIND == 1) ? 7 : (KIND == 2) ? 6 : 5;

  input wire clk;
  input wire wr_en;
  input wire [TILE_AW-1:0] wr_addr;
  input wire [TILE_W-1:0] wr_data;
  input wire [TILE_W-1:0] wr_mask;
  input wire rd_en;
  input wire [TILE_AW-1:0] rd_addr;
  output wire [TILE_W-1:0] rd_data;

  generate
    if (KIND == 1) begin : g_128x64
      fakeregfile_128x64 u_tile (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (wr_mask)
      );
    end else if (KIND == 2) begin : g_64x64
      fakeregfile_64x64 u_tile (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (wr_mask)
      );
    end else begin : g_32x46
      fakeregfile_32x46 u_tile (
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(rd_data),
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in (wr_mask)
      );
    end

  endgenerate

endmodule
