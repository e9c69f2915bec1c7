// List reads that wait for a read ID. First lines of held loads are started
// by the walk pipeline in the tag's line slots and queued here, one entry per
// load with a second line when the first descriptor straddles two lines, and
// the fetch issues them as IDs free up. nd_tags holds at most DEPTH Reads that
// wait for their report, so that queue never fills. A refill that found no ID
// leaves its tag in a second queue, which sends the tag down the pipeline
// again once an ID is free, and first lines wait while it holds any.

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
    miss_valid,
    miss_tag,
    id_free,
    retry_valid,
    retry_take,
    retry_tag,
    retry_done,
    retry_pending,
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
  localparam RETRY_CNT_W = TAG_W + 1;
  localparam [RETRY_CNT_W-1:0] RETRY_FULL = NUM_TAGS[RETRY_CNT_W-1:0];
  localparam FLIGHT_W = 3;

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
  input wire miss_valid;
  input wire [TAG_W-1:0] miss_tag;
  input wire id_free;
  output wire retry_valid;
  input wire retry_take;
  output wire [TAG_W-1:0] retry_tag;
  input wire retry_done;
  output wire retry_pending;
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

  // Refills to try again, one tag per refused refill. A tag may be queued
  // more than once, and a retry that finds nothing left to fetch does
  // nothing, so a refusal that meets a full queue is simply dropped.
  reg [TAG_W-1:0] retry_wr_ptr_q;
  reg [TAG_W-1:0] retry_rd_ptr_q;
  reg [RETRY_CNT_W-1:0] retry_stored_q;
  reg retry_head_q;
  reg [FLIGHT_W-1:0] retry_flight_q;
  wire [TAG_W-1:0] retry_head_tag;

  wire retry_push = miss_valid && (retry_stored_q != RETRY_FULL);
  wire retry_read = (retry_stored_q != {RETRY_CNT_W{1'b0}}) && (!retry_head_q || retry_take);

  nd_ram_1r1w #(
      .WIDTH(TAG_W),
      .DEPTH(NUM_TAGS)
  ) u_retry (
      .clk    (clk),
      .wr_en  (retry_push),
      .wr_addr(retry_wr_ptr_q),
      .wr_data(miss_tag),
      .wr_mask({TAG_W{1'b1}}),
      .rd_en  (retry_read),
      .rd_addr(retry_rd_ptr_q),
      .rd_data(retry_head_tag)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_wr_ptr_q <= {TAG_W{1'b0}};
      retry_rd_ptr_q <= {TAG_W{1'b0}};
      retry_stored_q <= {RETRY_CNT_W{1'b0}};
      retry_head_q   <= 1'b0;
      retry_flight_q <= {FLIGHT_W{1'b0}};
    end else if (clear) begin
      retry_wr_ptr_q <= {TAG_W{1'b0}};
      retry_rd_ptr_q <= {TAG_W{1'b0}};
      retry_stored_q <= {RETRY_CNT_W{1'b0}};
      retry_head_q   <= 1'b0;
      retry_flight_q <= {FLIGHT_W{1'b0}};
    end else begin
      if (retry_push) retry_wr_ptr_q <= retry_wr_ptr_q + 1'b1;
      if (retry_read) retry_rd_ptr_q <= retry_rd_ptr_q + 1'b1;
      retry_stored_q <= retry_stored_q + {{(RETRY_CNT_W - 1) {1'b0}}, retry_push} -
          {{(RETRY_CNT_W - 1) {1'b0}}, retry_read};
      if (retry_read) begin
        retry_head_q <= 1'b1;
      end else if (retry_take) begin
        retry_head_q <= 1'b0;
      end
      retry_flight_q <= retry_flight_q + {{(FLIGHT_W - 1) {1'b0}}, retry_take} -
          {{(FLIGHT_W - 1) {1'b0}}, retry_done};
    end
  end

  // A retry goes only while an ID is free, so that it can take one in w4.
  assign retry_valid = retry_head_q && id_free;
  assign retry_tag = retry_head_tag;
  assign retry_pending = retry_head_q || (retry_stored_q != {RETRY_CNT_W{1'b0}}) ||
      (retry_flight_q != {FLIGHT_W{1'b0}});

  assign first_idle = !head_valid_q && (stored_q == {CNT_W{1'b0}}) && !report_q && !retry_pending;

endmodule
