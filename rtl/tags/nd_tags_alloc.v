// Free-tag allocator. After reset the tags are counted out in order from a
// counter, so no initialization pass is needed, and freed tags come back
// through a FIFO in RAM. A clear restarts the counter and drops the tags
// that sat in the FIFO at that moment, one per cycle, while new tags come
// from the counter.

module nd_tags_alloc (
    clk,
    rst_n,
    ctl_clear,
    alloc_avail,
    alloc_take,
    alloc_tag,
    free_valid,
    free_tag
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  output wire alloc_avail;
  input wire alloc_take;
  output wire [TAG_W-1:0] alloc_tag;
  input wire free_valid;
  input wire [TAG_W-1:0] free_tag;

  localparam FIFO_CNT_W = $clog2(NUM_TAGS + 1);

  reg [TAGCNT_W-1:0] tags_alloc_fresh_q;
  reg [FIFO_CNT_W-1:0] tags_alloc_drop_q;
  wire tags_alloc_use_fresh = !tags_alloc_fresh_q[TAG_W];
  wire tags_alloc_dropping = (tags_alloc_drop_q != {FIFO_CNT_W{1'b0}});
  wire tags_alloc_fifo_valid;
  wire [TAG_W-1:0] tags_alloc_fifo_tag;
  wire tags_alloc_fifo_in_ready;
  wire [FIFO_CNT_W-1:0] tags_alloc_fifo_count;
  // A recycled tag leaves the FIFO in the cycle after its take, so that the
  // take stays off the FIFO's count logic. Dispatch never takes in two cycles
  // in a row, and the head is hidden meanwhile.
  reg tags_alloc_pop_q;
  wire tags_alloc_fifo_pop = tags_alloc_dropping ? tags_alloc_fifo_valid : tags_alloc_pop_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_alloc_pop_q <= 1'b0;
    end else begin
      tags_alloc_pop_q <= alloc_take && !tags_alloc_use_fresh && !ctl_clear;
    end
  end

  // fresh tags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_alloc_fresh_q <= {TAGCNT_W{1'b0}};
    end else if (ctl_clear) begin
      tags_alloc_fresh_q <= {TAGCNT_W{1'b0}};
    end else if (alloc_take && tags_alloc_use_fresh) begin
      tags_alloc_fresh_q <= tags_alloc_fresh_q + 1'b1;
    end
  end

  // Tags left in the FIFO by a clear are dropped. Dropping takes at most
  // NUM_TAGS cycles, far less than it takes to use up the counter.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_alloc_drop_q <= {FIFO_CNT_W{1'b0}};
    end else if (ctl_clear) begin
      tags_alloc_drop_q <= tags_alloc_fifo_count - {{(FIFO_CNT_W - 1) {1'b0}}, tags_alloc_fifo_pop};
    end else if (tags_alloc_dropping && tags_alloc_fifo_valid) begin
      tags_alloc_drop_q <= tags_alloc_drop_q - 1'b1;
    end
  end

  // recycled tags
  nd_fifo_ram #(
      .WIDTH(TAG_W),
      .DEPTH(NUM_TAGS)
  ) u_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (free_valid),
      .in_ready (tags_alloc_fifo_in_ready),
      .in_data  (free_tag),
      .out_valid(tags_alloc_fifo_valid),
      .out_ready(tags_alloc_fifo_pop),
      .out_data (tags_alloc_fifo_tag),
      .count    (tags_alloc_fifo_count)
  );

  assign alloc_avail = tags_alloc_use_fresh ||
      (tags_alloc_fifo_valid && !tags_alloc_dropping && !tags_alloc_pop_q);
  assign alloc_tag = tags_alloc_use_fresh ? tags_alloc_fresh_q[TAG_W-1:0] : tags_alloc_fifo_tag;

endmodule
