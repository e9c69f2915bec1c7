// Behavioural models of the ASAP7 register-file and SRAM macros, written
// from their Liberty pin lists, for simulation only

// 1R1W with a bit mask, read registered on rclk
module nd_sim_regfile (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);

  parameter DEPTH = 64;
  parameter WIDTH = 64;

  localparam AW = $clog2(DEPTH);

  input wire rclk;
  input wire ren_in;
  input wire [AW-1:0] raddr_in;
  output reg [WIDTH-1:0] rdata_out;
  input wire wclk;
  input wire wen_in;
  input wire [AW-1:0] waddr_in;
  input wire [WIDTH-1:0] wdata_in;
  input wire [WIDTH-1:0] wmask_in;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule

// one port, no mask, read registered on clk and held through writes
module nd_sim_sram (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  parameter DEPTH = 64;
  parameter WIDTH = 64;

  localparam AW = $clog2(DEPTH);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [AW-1:0] addr_in;
  input wire [WIDTH-1:0] wd_in;
  output reg [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule

module fakeregfile_128x64 (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);

  input wire rclk;
  input wire ren_in;
  input wire [6:0] raddr_in;
  output wire [63:0] rdata_out;
  input wire wclk;
  input wire wen_in;
  input wire [6:0] waddr_in;
  input wire [63:0] wdata_in;
  input wire [63:0] wmask_in;

  nd_sim_regfile #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule

module fakeregfile_64x64 (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);

  input wire rclk;
  input wire ren_in;
  input wire [5:0] raddr_in;
  output wire [63:0] rdata_out;
  input wire wclk;
  input wire wen_in;
  input wire [5:0] waddr_in;
  input wire [63:0] wdata_in;
  input wire [63:0] wmask_in;

  nd_sim_regfile #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule

module fakeregfile_32x46 (
    rclk,
    ren_in,
    raddr_in,
    rdata_out,
    wclk,
    wen_in,
    waddr_in,
    wdata_in,
    wmask_in
);

  input wire rclk;
  input wire ren_in;
  input wire [4:0] raddr_in;
  output wire [45:0] rdata_out;
  input wire wclk;
  input wire wen_in;
  input wire [4:0] waddr_in;
  input wire [45:0] wdata_in;
  input wire [45:0] wmask_in;

  nd_sim_regfile #(
      .DEPTH(32),
      .WIDTH(46)
  ) u_model (
      .rclk     (rclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wclk     (wclk),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule

module fakeram7_64x21 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [5:0] addr_in;
  input wire [20:0] wd_in;
  output wire [20:0] rd_out;

  nd_sim_sram #(
      .DEPTH(64),
      .WIDTH(21)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x25 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [5:0] addr_in;
  input wire [24:0] wd_in;
  output wire [24:0] rd_out;

  nd_sim_sram #(
      .DEPTH(64),
      .WIDTH(25)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x28 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [5:0] addr_in;
  input wire [27:0] wd_in;
  output wire [27:0] rd_out;

  nd_sim_sram #(
      .DEPTH(64),
      .WIDTH(28)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x256 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [5:0] addr_in;
  input wire [255:0] wd_in;
  output wire [255:0] rd_out;

  nd_sim_sram #(
      .DEPTH(64),
      .WIDTH(256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_128x64 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [6:0] addr_in;
  input wire [63:0] wd_in;
  output wire [63:0] rd_out;

  nd_sim_sram #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x32 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [7:0] addr_in;
  input wire [31:0] wd_in;
  output wire [31:0] rd_out;

  nd_sim_sram #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x34 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [7:0] addr_in;
  input wire [33:0] wd_in;
  output wire [33:0] rd_out;

  nd_sim_sram #(
      .DEPTH(256),
      .WIDTH(34)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_256x256 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [7:0] addr_in;
  input wire [255:0] wd_in;
  output wire [255:0] rd_out;

  nd_sim_sram #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_2048x39 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  input wire clk;
  input wire ce_in;
  input wire we_in;
  input wire [10:0] addr_in;
  input wire [38:0] wd_in;
  output wire [38:0] rd_out;

  nd_sim_sram #(
      .DEPTH(2048),
      .WIDTH(39)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
