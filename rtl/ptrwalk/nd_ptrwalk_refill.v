// Refills of the walker that found no free read ID. Each tag has a pending
// bit, written by every operation of the tag that passes w4: set when its own
// refill was refused, clear otherwise. The write is registered once after w4.
// Pending tags are picked round robin in groups of 32 into a retry register,
// which offers the tag to w0 as a retry operation while more IDs are free than
// retries are in the pipeline, one more when the next ID is a first line's.

module nd_ptrwalk_refill (
    clk,
    rst_n,
    clear,
    gone_vec,
    note_valid,
    note_tag,
    note_refused,
    note_retry,
    free_count,
    first_ahead,
    retry_valid,
    retry_take,
    retry_tag,
    refill_wait
);

  parameter NUM_TAGS = 1024;
  parameter COUNT_W = 6;

  localparam TAG_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;
  localparam GROUP = (NUM_TAGS > 32) ? 32 : NUM_TAGS;
  localparam BIT_W = $clog2(GROUP);
  localparam FLIGHT_W = 3;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [NUM_TAGS-1:0] gone_vec;
  input wire note_valid;
  input wire [TAG_W-1:0] note_tag;
  input wire note_refused;
  input wire note_retry;
  input wire [COUNT_W-1:0] free_count;
  input wire first_ahead;
  output wire retry_valid;
  input wire retry_take;
  output wire [TAG_W-1:0] retry_tag;
  output wire refill_wait;

  reg [NUM_TAGS-1:0] pending_q;
  reg any_q;
  reg write_valid_q;
  reg [TAG_W-1:0] write_tag_q;
  reg write_set_q;
  reg cand_valid_q;
  reg [TAG_W-1:0] cand_tag_q;
  reg [FLIGHT_W-1:0] flight_q;

  wire pick_found;
  wire [TAG_W-1:0] pick_index;
  wire [GROUP-1:0] pick_onehot;

  // write ports, one-hot each
  reg [NUM_TAGS-1:0] note_hot;
  reg [NUM_TAGS-1:0] write_hot;
  reg [NUM_TAGS-1:0] pick_hot;
  wire pick_take = !cand_valid_q && pick_found;
  wire [31:0] pick_wide = {{(32 - TAG_W) {1'b0}}, pick_index};
  integer note_bit;
  integer write_bit;
  integer pick_bit;

  always @(*) begin
    for (note_bit = 0; note_bit < NUM_TAGS; note_bit = note_bit + 1) begin
      note_hot[note_bit] = note_valid && (note_tag == note_bit[TAG_W-1:0]);
    end
  end

  always @(*) begin
    for (write_bit = 0; write_bit < NUM_TAGS; write_bit = write_bit + 1) begin
      write_hot[write_bit] = write_valid_q && (write_tag_q == write_bit[TAG_W-1:0]);
    end
  end

  always @(*) begin
    for (pick_bit = 0; pick_bit < NUM_TAGS; pick_bit = pick_bit + 1) begin
      pick_hot[pick_bit] = pick_take &&
          ((pick_wide >> BIT_W) == (pick_bit[31:0] >> BIT_W)) &&
          pick_onehot[pick_bit%GROUP];
    end
  end

  // Tags at w4 and in the write register are left out of the pick, because
  // their own write is under way and decides the bit.
  wire [NUM_TAGS-1:0] write_set = write_set_q ? write_hot : {NUM_TAGS{1'b0}};

  nd_group_pick #(
      .NUM_TAGS(NUM_TAGS)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .clr    (clear),
      .req    (pending_q & ~note_hot & ~write_hot),
      .req_new(write_set),
      .take   (pick_take),
      .found  (pick_found),
      .index  (pick_index),
      .onehot (pick_onehot)
  );

  // Bits of aborted tags and of walks that are over are cleared as a level.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q     <= {NUM_TAGS{1'b0}};
      any_q         <= 1'b0;
      write_valid_q <= 1'b0;
      write_set_q   <= 1'b0;
    end else if (clear) begin
      pending_q     <= {NUM_TAGS{1'b0}};
      any_q         <= 1'b0;
      write_valid_q <= 1'b0;
      write_set_q   <= 1'b0;
    end else begin
      pending_q     <= ((pending_q & ~write_hot & ~pick_hot) | write_set) & ~gone_vec;
      any_q         <= (|pending_q) || write_set_q;
      write_valid_q <= note_valid;
      write_set_q   <= note_valid && note_refused;
    end
  end

  always @(posedge clk) begin
    write_tag_q <= note_tag;
  end

  // Both counts are formed ahead, so the late take at w0 only selects.
  wire retry_leaves = note_valid && note_retry;
  wire [FLIGHT_W-1:0] flight_less = flight_q - {{(FLIGHT_W - 1) {1'b0}}, retry_leaves};
  wire [FLIGHT_W-1:0] flight_kept = retry_leaves ? flight_q : flight_q + 1'b1;

  // A retry register whose tag reaches w4 by another operation is dropped,
  // because that operation writes the bit afresh.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_q <= 1'b0;
      flight_q     <= {FLIGHT_W{1'b0}};
    end else if (clear) begin
      cand_valid_q <= 1'b0;
      flight_q     <= {FLIGHT_W{1'b0}};
    end else begin
      if (pick_take) begin
        cand_valid_q <= 1'b1;
      end else if (retry_take || (note_valid && note_tag == cand_tag_q)) begin
        cand_valid_q <= 1'b0;
      end
      flight_q <= retry_take ? flight_kept : flight_less;
    end
  end

  always @(posedge clk) begin
    if (pick_take) begin
      cand_tag_q <= pick_index;
    end
  end

  wire [COUNT_W-1:0] claim_count = {{(COUNT_W - FLIGHT_W) {1'b0}}, flight_q} +
      {{(COUNT_W - 1) {1'b0}}, first_ahead};

  assign retry_valid = cand_valid_q && (claim_count < free_count);
  assign retry_tag   = cand_tag_q;
  assign refill_wait = any_q || write_set_q || cand_valid_q || (flight_q != {FLIGHT_W{1'b0}});

endmodule
