// First list lines of held loads. The walk pipeline starts them in the tag's
// line slots and queues them here, one entry per load with a second line
// when the first descriptor straddles two lines. The fetch issues them as
// read IDs free up, in turns with the walk's own refills. Once the lines are
// in, the walk pipeline names the tag, and the report goes out registered.
// nd_tags holds at most DEPTH Reads that wait for their report, so the
// queue never fills.

module nd_ptrwalk_first (
    clk,
    rst_n,
    clear,
    push_valid,
    push_tag,
    push_slot,
    push_two,
    push_line,
    report_valid,
    report_tag,
    issue_valid,
    issue_take,
    issue_tag,
    issue_slot,
    issue_line,
    ptrwalk_first_valid,
    ptrwalk_first_tag,
    first_idle
);

  parameter NUM_TAGS = 1024;
  parameter DEPTH = 32;

  `include "nd_defs.vh"
  `include "nd_ptrwalk_defs.vh"

  localparam TAG_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;
  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = PTR_W + 1;
  localparam ENTRY_W = TAG_W + 2 + LINE_ADDR_W;
  localparam LINE_LO_W = HALF_W - LINE_SHIFT;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire push_valid;
  input wire [TAG_W-1:0] push_tag;
  input wire push_slot;
  input wire push_two;
  input wire [LINE_ADDR_W-1:0] push_line;
  input wire report_valid;
  input wire [TAG_W-1:0] report_tag;
  output wire issue_valid;
  input wire issue_take;
  output wire [TAG_W-1:0] issue_tag;
  output wire issue_slot;
  output wire [LINE_ADDR_W-1:0] issue_line;
  output wire ptrwalk_first_valid;
  output wire [TAG_W-1:0] ptrwalk_first_tag;
  output wire first_idle;

  // report
  reg report_q;
  reg [TAG_W-1:0] report_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q <= 1'b0;
    end else if (clear) begin
      report_q <= 1'b0;
    end else begin
      report_q <= report_valid;
    end
  end

  always @(posedge clk) begin
    report_tag_q <= report_tag;
  end

  assign ptrwalk_first_valid = report_q;
  assign ptrwalk_first_tag   = report_tag_q;

  // queue
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [CNT_W-1:0] stored_q;
  reg head_valid_q;
  reg head_second_q;
  wire [ENTRY_W-1:0] head_data;

  wire [TAG_W-1:0] head_tag = head_data[2+LINE_ADDR_W+:TAG_W];
  wire head_slot = head_data[1+LINE_ADDR_W];
  wire head_two = head_data[LINE_ADDR_W];
  wire [LINE_ADDR_W-1:0] head_line = head_data[0+:LINE_ADDR_W];
  wire head_pop = issue_take && (!head_two || head_second_q);
  wire head_read = (stored_q != {CNT_W{1'b0}}) && (!head_valid_q || head_pop);

  nd_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_queue (
      .clk    (clk),
      .wr_en  (push_valid),
      .wr_addr(wr_ptr_q),
      .wr_data({push_tag, push_slot, push_two, push_line}),
      .wr_mask({ENTRY_W{1'b1}}),
      .rd_en  (head_read),
      .rd_addr(rd_ptr_q),
      .rd_data(head_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q      <= {PTR_W{1'b0}};
      rd_ptr_q      <= {PTR_W{1'b0}};
      stored_q      <= {CNT_W{1'b0}};
      head_valid_q  <= 1'b0;
      head_second_q <= 1'b0;
    end else if (clear) begin
      wr_ptr_q      <= {PTR_W{1'b0}};
      rd_ptr_q      <= {PTR_W{1'b0}};
      stored_q      <= {CNT_W{1'b0}};
      head_valid_q  <= 1'b0;
      head_second_q <= 1'b0;
    end else begin
      if (push_valid) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (head_read) rd_ptr_q <= rd_ptr_q + 1'b1;
      stored_q <= stored_q + {{(CNT_W - 1) {1'b0}}, push_valid} - {{(CNT_W - 1) {1'b0}}, head_read};
      if (head_read) begin
        head_valid_q <= 1'b1;
      end else if (head_pop) begin
        head_valid_q <= 1'b0;
      end
      if (head_pop) begin
        head_second_q <= 1'b0;
      end else if (issue_take) begin
        head_second_q <= 1'b1;
      end
    end
  end

  // The second line is the next one, counted up in two halves with the
  // carry taken from the low half being all ones.
  wire [LINE_LO_W-1:0] head_lo_up = head_line[LINE_LO_W-1:0] + 1'b1;
  wire [HALF_W-1:0] head_hi_up = head_line[LINE_ADDR_W-1:LINE_LO_W] + 1'b1;
  wire [LINE_ADDR_W-1:0] head_next = {
    (&head_line[LINE_LO_W-1:0]) ? head_hi_up : head_line[LINE_ADDR_W-1:LINE_LO_W], head_lo_up
  };

  assign issue_valid = head_valid_q;
  assign issue_tag   = head_tag;
  assign issue_slot  = head_slot ^ head_second_q;
  assign issue_line  = head_second_q ? head_next : head_line;
  assign first_idle  = !head_valid_q && (stored_q == {CNT_W{1'b0}}) && !report_q;

endmodule
