// FIFO in nd_ram_1r1w with the ports and flags of nd_fifo. Reads of the RAM
// are issued ahead into a two-entry output stage, which covers the read
// latency, so entries leave at one per cycle once DEPTH is 4 or more. An
// entry that arrives while the RAM and the stage are empty goes straight into
// the stage.

module nd_fifo_ram (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_ready,
    out_data,
    count
);

  parameter WIDTH = 64;
  parameter DEPTH = 128;

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam [PTR_W-1:0] LAST = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [CNT_W-1:0] FULL = DEPTH[CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  output wire in_ready;
  input wire [WIDTH-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [WIDTH-1:0] out_data;
  output wire [CNT_W-1:0] count;

  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [CNT_W-1:0] ram_count_q;
  reg [CNT_W-1:0] count_q;
  reg full_q;
  reg read_pending_q;
  reg [1:0] stage_count_q;
  reg [WIDTH-1:0] stage_head_q;
  reg [WIDTH-1:0] stage_tail_q;
  wire [WIDTH-1:0] ram_rd_data;

  wire push = in_valid && !full_q;
  wire pop = out_ready && (stage_count_q != 2'd0);
  wire ram_empty = (ram_count_q == {CNT_W{1'b0}});

  // stage slots already taken or promised, after this cycle's pop
  wire [1:0] stage_used = stage_count_q + {1'b0, read_pending_q} - {1'b0, pop};
  wire bypass = push && ram_empty && !read_pending_q && (stage_used != 2'd2);
  wire ram_write = push && !bypass;
  wire ram_read = !ram_empty && (stage_used != 2'd2);

  wire stage_fill = bypass || read_pending_q;
  wire [WIDTH-1:0] stage_fill_data = read_pending_q ? ram_rd_data : in_data;
  wire [1:0] stage_after_pop = stage_count_q - {1'b0, pop};
  wire [CNT_W-1:0] count_next = count_q + {{(CNT_W - 1) {1'b0}}, push} -
      {{(CNT_W - 1) {1'b0}}, pop};

  nd_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_write),
      .wr_addr(wr_ptr_q),
      .wr_data(in_data),
      .wr_mask({WIDTH{1'b1}}),
      .rd_en  (ram_read),
      .rd_addr(rd_ptr_q),
      .rd_data(ram_rd_data)
  );

  // RAM pointers and counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q       <= {PTR_W{1'b0}};
      rd_ptr_q       <= {PTR_W{1'b0}};
      ram_count_q    <= {CNT_W{1'b0}};
      count_q        <= {CNT_W{1'b0}};
      full_q         <= 1'b0;
      read_pending_q <= 1'b0;
      stage_count_q  <= 2'd0;
    end else begin
      if (ram_write) begin
        wr_ptr_q <= (wr_ptr_q == LAST) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= (rd_ptr_q == LAST) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      if (ram_write && !ram_read) begin
        ram_count_q <= ram_count_q + 1'b1;
      end else if (ram_read && !ram_write) begin
        ram_count_q <= ram_count_q - 1'b1;
      end
      count_q        <= count_next;
      full_q         <= (count_next == FULL);
      read_pending_q <= ram_read;
      stage_count_q  <= stage_after_pop + {1'b0, stage_fill};
    end
  end

  // output stage, head first
  always @(posedge clk) begin
    if (pop) begin
      stage_head_q <= stage_tail_q;
    end
    if (stage_fill && stage_after_pop == 2'd0) begin
      stage_head_q <= stage_fill_data;
    end
    if (stage_fill && stage_after_pop == 2'd1) begin
      stage_tail_q <= stage_fill_data;
    end
  end

  assign in_ready  = !full_q;
  assign out_valid = (stage_count_q != 2'd0);
  assign out_data  = stage_head_q;
  assign count     = count_q;

endmodule
