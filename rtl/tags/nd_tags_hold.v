// Hold entries of the SGL Reads that wait for their first list line. S1 takes
// the lowest free entry and writes the tag into it before the pointer load
// goes out, S2 parks the back end command in it, and the walker's report marks
// it. An entry that is parked and reported is ready, and ready entries leave
// lowest first. Only reset clears the entries, so a held Read always reaches
// the back end in the end.

module nd_tags_hold (
    clk,
    rst_n,
    take_valid,
    take_tag,
    free_any,
    free_entry,
    park_valid,
    park_entry,
    park_nsid,
    park_slba,
    park_nlb,
    park_fua,
    first_valid,
    first_tag,
    out_valid,
    out_take,
    out_tag,
    out_nsid,
    out_slba,
    out_nlb,
    out_fua,
    busy
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  // A held command is a Read on an active namespace within MDTS, so its NSID
  // is at most NS_MAX and its NLB fits the blocks of MDTS. The entries keep
  // only those bits.
  localparam ENTRY_NSID_W = $clog2(NS_MAX + 1);
  localparam ENTRY_NLB_W = $clog2(MDTS_BYTES) - LBA_SHIFT;

  input wire clk;
  input wire rst_n;
  input wire take_valid;
  input wire [TAG_W-1:0] take_tag;
  output wire free_any;
  output wire [HOLD_W-1:0] free_entry;
  input wire park_valid;
  input wire [HOLD_W-1:0] park_entry;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NSID_W-1:0] park_nsid;
  input wire [NLB_W-1:0] park_nlb;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [LBA_W-1:0] park_slba;
  input wire park_fua;
  input wire first_valid;
  input wire [TAG_W-1:0] first_tag;
  output wire out_valid;
  input wire out_take;
  output reg [TAG_W-1:0] out_tag;
  output wire [NSID_W-1:0] out_nsid;
  output reg [LBA_W-1:0] out_slba;
  output wire [NLB_W-1:0] out_nlb;
  output reg out_fua;
  output wire busy;

  // entry state
  reg [HOLD_N-1:0] tags_hold_taken_q;
  reg [HOLD_N-1:0] tags_hold_parked_q;
  reg [HOLD_N-1:0] tags_hold_reported_q;
  reg [TAG_W-1:0] tags_hold_tag_q[0:HOLD_N-1];
  reg [ENTRY_NSID_W-1:0] tags_hold_nsid_q[0:HOLD_N-1];
  reg [LBA_W-1:0] tags_hold_slba_q[0:HOLD_N-1];
  reg [ENTRY_NLB_W-1:0] tags_hold_nlb_q[0:HOLD_N-1];
  reg [HOLD_N-1:0] tags_hold_fua_q;

  integer entry;

  // lowest free entry
  wire [HOLD_N-1:0] tags_hold_free = ~tags_hold_taken_q;
  wire [HOLD_N-1:0] tags_hold_free_onehot;

  nd_find_first #(
      .WIDTH(HOLD_N)
  ) u_free (
      .in_vec(tags_hold_free),
      .found (free_any),
      .onehot(tags_hold_free_onehot),
      .index (free_entry)
  );

  // lowest ready entry
  wire [HOLD_N-1:0] tags_hold_ready = tags_hold_taken_q & tags_hold_parked_q & tags_hold_reported_q;
  wire [HOLD_N-1:0] tags_hold_out_onehot;
  // A ready entry leaves by its one-hot pick, so the encoded index goes unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HOLD_W-1:0] tags_hold_out_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  nd_find_first #(
      .WIDTH(HOLD_N)
  ) u_ready (
      .in_vec(tags_hold_ready),
      .found (out_valid),
      .onehot(tags_hold_out_onehot),
      .index (tags_hold_out_entry)
  );

  // A report is matched against the tag of every taken entry, one compare per
  // entry. It may land in the cycle in which S2 parks the command.
  reg [HOLD_N-1:0] tags_hold_first_hit;

  always @(*) begin
    for (entry = 0; entry < HOLD_N; entry = entry + 1) begin
      tags_hold_first_hit[entry] = first_valid && tags_hold_taken_q[entry] &&
          (tags_hold_tag_q[entry] == first_tag);
    end
  end

  wire [HOLD_N-1:0] tags_hold_take_dec = take_valid ? tags_hold_free_onehot : {HOLD_N{1'b0}};
  wire [HOLD_N-1:0] tags_hold_release = out_take ? tags_hold_out_onehot : {HOLD_N{1'b0}};

  // entry control, left alone by a controller reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_hold_taken_q    <= {HOLD_N{1'b0}};
      tags_hold_parked_q   <= {HOLD_N{1'b0}};
      tags_hold_reported_q <= {HOLD_N{1'b0}};
    end else begin
      tags_hold_taken_q <= (tags_hold_taken_q | tags_hold_take_dec) & ~tags_hold_release;
      tags_hold_reported_q <= (tags_hold_reported_q | tags_hold_first_hit) & ~tags_hold_release;
      for (entry = 0; entry < HOLD_N; entry = entry + 1) begin
        if (tags_hold_release[entry]) begin
          tags_hold_parked_q[entry] <= 1'b0;
        end else if (park_valid && park_entry == entry[HOLD_W-1:0]) begin
          tags_hold_parked_q[entry] <= 1'b1;
        end
      end
    end
  end

  // entry data
  always @(posedge clk) begin
    for (entry = 0; entry < HOLD_N; entry = entry + 1) begin
      if (tags_hold_take_dec[entry]) begin
        tags_hold_tag_q[entry] <= take_tag;
      end
      if (park_valid && park_entry == entry[HOLD_W-1:0]) begin
        tags_hold_nsid_q[entry] <= park_nsid[ENTRY_NSID_W-1:0];
        tags_hold_slba_q[entry] <= park_slba;
        tags_hold_nlb_q[entry]  <= park_nlb[ENTRY_NLB_W-1:0];
        tags_hold_fua_q[entry]  <= park_fua;
      end
    end
  end

  // ready entry out, as an AND-OR on the one-hot pick
  reg [ENTRY_NSID_W-1:0] tags_hold_out_nsid;
  reg [ ENTRY_NLB_W-1:0] tags_hold_out_nlb;

  always @(*) begin
    out_tag = {TAG_W{1'b0}};
    tags_hold_out_nsid = {ENTRY_NSID_W{1'b0}};
    out_slba = {LBA_W{1'b0}};
    tags_hold_out_nlb = {ENTRY_NLB_W{1'b0}};
    out_fua = 1'b0;
    for (entry = 0; entry < HOLD_N; entry = entry + 1) begin
      out_tag = out_tag | (tags_hold_tag_q[entry] & {TAG_W{tags_hold_out_onehot[entry]}});
      tags_hold_out_nsid = tags_hold_out_nsid |
          (tags_hold_nsid_q[entry] & {ENTRY_NSID_W{tags_hold_out_onehot[entry]}});
      out_slba = out_slba | (tags_hold_slba_q[entry] & {LBA_W{tags_hold_out_onehot[entry]}});
      tags_hold_out_nlb = tags_hold_out_nlb |
          (tags_hold_nlb_q[entry] & {ENTRY_NLB_W{tags_hold_out_onehot[entry]}});
      out_fua = out_fua | (tags_hold_fua_q[entry] && tags_hold_out_onehot[entry]);
    end
  end

  assign out_nsid = {{(NSID_W - ENTRY_NSID_W) {1'b0}}, tags_hold_out_nsid};
  assign out_nlb = {{(NLB_W - ENTRY_NLB_W) {1'b0}}, tags_hold_out_nlb};
  assign busy = |tags_hold_taken_q;

endmodule
