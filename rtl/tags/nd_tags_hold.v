// Held SGL Reads, one held bit, one reported bit and one RAM word per tag. S1
// parks a Read by writing its back end fields at its tag and setting its held
// bit, and the walker's report sets its reported bit. A tag with both bits
// set is ready, and ready tags are picked round robin, read back from the RAM
// and handed to S2 from the read-back register.

module nd_tags_hold (
    clk,
    rst_n,
    ctl_clear,
    park_valid,
    park_tag,
    park_nsid,
    park_slba,
    park_nlb,
    park_fua,
    park_func,
    first_valid,
    first_tag,
    out_valid,
    out_take,
    out_tag,
    out_nsid,
    out_slba,
    out_nlb,
    out_fua,
    out_func,
    busy
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  // A held command is a Read on an active namespace within MDTS, so its NSID
  // is at most NS_MAX and its NLB fits the blocks of MDTS. The RAM keeps
  // only those bits.
  localparam WORD_NSID_W = $clog2(NS_MAX + 1);
  localparam WORD_NLB_W = $clog2(MDTS_BYTES) - LBA_SHIFT;
  localparam WORD_W = FUNC_W + WORD_NSID_W + LBA_W + WORD_NLB_W + 1;
  localparam GROUP = (NUM_TAGS > 32) ? 32 : NUM_TAGS;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire park_valid;
  input wire [TAG_W-1:0] park_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NSID_W-1:0] park_nsid;
  input wire [NLB_W-1:0] park_nlb;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LBA_W-1:0] park_slba;
  input wire park_fua;
  input wire [FUNC_W-1:0] park_func;
  input wire first_valid;
  input wire [TAG_W-1:0] first_tag;
  output wire out_valid;
  input wire out_take;
  output wire [TAG_W-1:0] out_tag;
  output wire [NSID_W-1:0] out_nsid;
  output wire [LBA_W-1:0] out_slba;
  output wire [NLB_W-1:0] out_nlb;
  output wire out_fua;
  output wire [FUNC_W-1:0] out_func;
  output wire busy;

  // H0: the walker's report
  reg tags_hold_first_valid_q;
  reg [TAG_W-1:0] tags_hold_first_tag_q;

  // per-tag state
  reg [NUM_TAGS-1:0] tags_hold_held_q;
  reg [NUM_TAGS-1:0] tags_hold_reported_q;

  // H1 take, acted on a cycle later
  reg tags_hold_take_q;
  reg [TAG_W-1:0] tags_hold_take_tag_q;

  // H2: the read-back register in front of S2
  reg tags_hold_back_valid_q;
  reg [TAG_W-1:0] tags_hold_back_tag_q;

  reg tags_hold_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_hold_first_valid_q <= 1'b0;
      tags_hold_first_tag_q   <= {TAG_W{1'b0}};
    end else if (ctl_clear) begin
      tags_hold_first_valid_q <= 1'b0;
      tags_hold_first_tag_q   <= {TAG_W{1'b0}};
    end else begin
      tags_hold_first_valid_q <= first_valid;
      tags_hold_first_tag_q   <= first_tag;
    end
  end

  // tag decodes of the park, the report and the registered take
  reg [NUM_TAGS-1:0] tags_hold_park_dec;
  reg [NUM_TAGS-1:0] tags_hold_first_dec;
  reg [NUM_TAGS-1:0] tags_hold_take_dec;
  integer tag;

  always @(*) begin
    for (tag = 0; tag < NUM_TAGS; tag = tag + 1) begin
      tags_hold_park_dec[tag] = park_valid && (park_tag == tag[TAG_W-1:0]);
      tags_hold_first_dec[tag] = tags_hold_first_valid_q && (tags_hold_first_tag_q == tag[TAG_W-1:0]);
      tags_hold_take_dec[tag] = tags_hold_take_q && (tags_hold_take_tag_q == tag[TAG_W-1:0]);
    end
  end

  // The park falls in the cycle of the pointer load, so the report always
  // finds the held bit set and makes the tag ready.
  wire [NUM_TAGS-1:0] tags_hold_ready = tags_hold_held_q & tags_hold_reported_q;
  wire [NUM_TAGS-1:0] tags_hold_ready_new = tags_hold_first_dec & tags_hold_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_hold_held_q     <= {NUM_TAGS{1'b0}};
      tags_hold_reported_q <= {NUM_TAGS{1'b0}};
    end else if (ctl_clear) begin
      tags_hold_held_q     <= {NUM_TAGS{1'b0}};
      tags_hold_reported_q <= {NUM_TAGS{1'b0}};
    end else begin
      tags_hold_held_q     <= (tags_hold_held_q | tags_hold_park_dec) & ~tags_hold_take_dec;
      tags_hold_reported_q <= (tags_hold_reported_q | tags_hold_first_dec) & ~tags_hold_take_dec;
    end
  end

  // H1: pick a ready tag. The take may fall in the cycle in which S2 empties
  // the read-back register, and the pick gives nothing in the cycle after a
  // take, so the bits and pointers are cleared from registered state.
  wire tags_hold_pick_found;
  wire [TAG_W-1:0] tags_hold_pick_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [GROUP-1:0] tags_hold_pick_onehot;
  /* verilator lint_on UNUSEDSIGNAL */
  wire tags_hold_back_free = !tags_hold_back_valid_q || out_take;
  wire tags_hold_take = tags_hold_pick_found && tags_hold_back_free;

  nd_group_pick #(
      .NUM_TAGS         (NUM_TAGS),
      .INNER_ROUND_ROBIN(1)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .clr    (ctl_clear),
      .req    (tags_hold_ready),
      .req_new(tags_hold_ready_new),
      .take   (tags_hold_take),
      .found  (tags_hold_pick_found),
      .index  (tags_hold_pick_tag),
      .onehot (tags_hold_pick_onehot)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_hold_take_q     <= 1'b0;
      tags_hold_take_tag_q <= {TAG_W{1'b0}};
    end else if (ctl_clear) begin
      tags_hold_take_q     <= 1'b0;
      tags_hold_take_tag_q <= {TAG_W{1'b0}};
    end else begin
      tags_hold_take_q <= tags_hold_take;
      if (tags_hold_take) begin
        tags_hold_take_tag_q <= tags_hold_pick_tag;
      end
    end
  end

  // held command RAM, written at the park and read a cycle after the take
  wire [WORD_W-1:0] tags_hold_park_word = {
    park_func, park_nsid[WORD_NSID_W-1:0], park_slba, park_nlb[WORD_NLB_W-1:0], park_fua
  };
  wire [WORD_W-1:0] tags_hold_back_word;

  nd_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(NUM_TAGS)
  ) u_ram (
      .clk    (clk),
      .wr_en  (park_valid),
      .wr_addr(park_tag),
      .wr_data(tags_hold_park_word),
      .wr_mask({WORD_W{1'b1}}),
      .rd_en  (tags_hold_take_q),
      .rd_addr(tags_hold_take_tag_q),
      .rd_data(tags_hold_back_word)
  );

  // H2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_hold_back_valid_q <= 1'b0;
      tags_hold_back_tag_q   <= {TAG_W{1'b0}};
    end else if (ctl_clear) begin
      tags_hold_back_valid_q <= 1'b0;
      tags_hold_back_tag_q   <= {TAG_W{1'b0}};
    end else if (tags_hold_take_q) begin
      tags_hold_back_valid_q <= 1'b1;
      tags_hold_back_tag_q   <= tags_hold_take_tag_q;
    end else if (out_take) begin
      tags_hold_back_valid_q <= 1'b0;
    end
  end

  assign out_valid = tags_hold_back_valid_q;
  assign out_tag = tags_hold_back_tag_q;
  assign out_nsid = {
    {(NSID_W - WORD_NSID_W) {1'b0}}, tags_hold_back_word[WORD_W-FUNC_W-1-:WORD_NSID_W]
  };
  assign out_slba = tags_hold_back_word[WORD_NLB_W+1+:LBA_W];
  assign out_nlb = {{(NLB_W - WORD_NLB_W) {1'b0}}, tags_hold_back_word[1+:WORD_NLB_W]};
  assign out_fua = tags_hold_back_word[0];
  assign out_func = tags_hold_back_word[WORD_W-1-:FUNC_W];

  // The wide OR sits behind a flop. A park shows in the flop a cycle later,
  // and H0, the take and the read-back register cover the rest.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_hold_busy_q <= 1'b0;
    end else if (ctl_clear) begin
      tags_hold_busy_q <= 1'b0;
    end else begin
      tags_hold_busy_q <= (|tags_hold_held_q) || park_valid;
    end
  end

  assign busy = tags_hold_busy_q || tags_hold_first_valid_q || tags_hold_take_q ||
      tags_hold_back_valid_q;

endmodule
