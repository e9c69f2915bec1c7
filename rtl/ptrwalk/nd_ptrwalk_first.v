// First list lines of held loads. The walk pipeline starts them in the tag's
// line slots and pushes the tag here, which sets its pending bit and writes
// the line, the slot and whether a second line follows into a table at the
// tag. Pending tags are picked round robin, with a pointer in every group, into
// a head register from which the fetch issues one line and then the second.

module nd_ptrwalk_first (
    clk,
    rst_n,
    clear,
    push_valid,
    push_tag,
    push_slot,
    push_two,
    push_line,
    push_func,
    report_valid,
    report_tag,
    issue_valid,
    issue_take,
    issue_tag,
    issue_slot,
    issue_line,
    issue_func,
    issue_pending,
    ptrwalk_first_valid,
    ptrwalk_first_tag,
    first_idle
);

  parameter NUM_TAGS = 1024;

  `include "nd_defs.vh"
  `include "nd_ptrwalk_defs.vh"

  localparam TAG_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;
  localparam GROUP = (NUM_TAGS > 32) ? 32 : NUM_TAGS;
  localparam ENTRY_W = FUNC_W + 2 + LINE_ADDR_W;
  localparam LINE_LO_W = HALF_W - LINE_SHIFT;
  localparam [NUM_TAGS-1:0] ONE_TAG = {{(NUM_TAGS - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire push_valid;
  input wire [TAG_W-1:0] push_tag;
  input wire push_slot;
  input wire push_two;
  input wire [LINE_ADDR_W-1:0] push_line;
  input wire [FUNC_W-1:0] push_func;
  input wire report_valid;
  input wire [TAG_W-1:0] report_tag;
  output wire issue_valid;
  input wire issue_take;
  output wire [TAG_W-1:0] issue_tag;
  output wire issue_slot;
  output wire [LINE_ADDR_W-1:0] issue_line;
  output wire [FUNC_W-1:0] issue_func;
  output wire issue_pending;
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

  // pending vector and pick
  reg [NUM_TAGS-1:0] pend_q;
  reg pend_any_q;
  reg take_q;
  reg [TAG_W-1:0] take_tag_q;
  reg head_valid_q;
  reg head_second_q;
  reg [TAG_W-1:0] head_tag_q;

  wire [NUM_TAGS-1:0] push_vec = push_valid ? (ONE_TAG << push_tag) : {NUM_TAGS{1'b0}};
  wire pick_found;
  wire [TAG_W-1:0] pick_tag;
  wire [GROUP-1:0] pick_onehot;

  // Takes are at least two cycles apart, because the head register fills in
  // the cycle after one. The taken bit is therefore cleared from a register a
  // cycle late, which keeps the find-first off the 1,024 bit clears.
  wire pick_take = !head_valid_q && pick_found;

  nd_group_pick #(
      .NUM_TAGS(NUM_TAGS),
      .INNER_ROUND_ROBIN(1)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .clr    (clear),
      .req    (pend_q),
      .req_new(push_vec),
      .take   (pick_take),
      .found  (pick_found),
      .index  (pick_tag),
      .onehot (pick_onehot)
  );

  wire [NUM_TAGS-1:0] take_vec = take_q ? (ONE_TAG << take_tag_q) : {NUM_TAGS{1'b0}};
  wire [NUM_TAGS-1:0] pend_next = (pend_q & ~take_vec) | push_vec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q     <= {NUM_TAGS{1'b0}};
      pend_any_q <= 1'b0;
      take_q     <= 1'b0;
      take_tag_q <= {TAG_W{1'b0}};
    end else if (clear) begin
      pend_q     <= {NUM_TAGS{1'b0}};
      pend_any_q <= 1'b0;
      take_q     <= 1'b0;
      take_tag_q <= {TAG_W{1'b0}};
    end else begin
      pend_q     <= pend_next;
      pend_any_q <= |pend_next;
      take_q     <= pick_take;
      if (pick_take) take_tag_q <= pick_tag;
    end
  end

  // first-line table
  wire [ENTRY_W-1:0] head_data;
  wire head_slot = head_data[1+LINE_ADDR_W];
  wire head_two = head_data[LINE_ADDR_W];
  wire [LINE_ADDR_W-1:0] head_line = head_data[0+:LINE_ADDR_W];

  nd_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(NUM_TAGS)
  ) u_table (
      .clk    (clk),
      .wr_en  (push_valid),
      .wr_addr(push_tag),
      .wr_data({push_func, push_slot, push_two, push_line}),
      .wr_mask({ENTRY_W{1'b1}}),
      .rd_en  (pick_take),
      .rd_addr(pick_tag),
      .rd_data(head_data)
  );

  // head register
  wire head_pop = issue_take && (!head_two || head_second_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      head_second_q <= 1'b0;
    end else if (clear) begin
      head_valid_q  <= 1'b0;
      head_second_q <= 1'b0;
    end else begin
      if (pick_take) begin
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

  always @(posedge clk) begin
    if (pick_take) head_tag_q <= pick_tag;
  end

  // The second line is the next one, counted up in two halves with the
  // carry taken from the low half being all ones.
  wire [LINE_LO_W-1:0] head_lo_up = head_line[LINE_LO_W-1:0] + 1'b1;
  wire [HALF_W-1:0] head_hi_up = head_line[LINE_ADDR_W-1:LINE_LO_W] + 1'b1;
  wire [LINE_ADDR_W-1:0] head_next = {
    (&head_line[LINE_LO_W-1:0]) ? head_hi_up : head_line[LINE_ADDR_W-1:LINE_LO_W], head_lo_up
  };

  assign issue_valid = head_valid_q;
  assign issue_tag = head_tag_q;
  assign issue_slot = head_slot ^ head_second_q;
  assign issue_line = head_second_q ? head_next : head_line;
  assign issue_func = head_data[ENTRY_W-1-:FUNC_W];
  assign issue_pending = pend_any_q;
  assign first_idle = !pend_any_q && !head_valid_q && !report_q;

endmodule
