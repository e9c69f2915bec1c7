// Per-queue count of SQEs and tags in flight, raised when nd_sqfetch issues a
// read and lowered for dropped SQEs and at every tag free

module nd_tags_count (
    clk,
    rst_n,
    ctl_clear,
    sqfetch_cnt_inc_valid,
    sqfetch_cnt_inc_qid,
    sqfetch_cnt_inc_cnt,
    sqfetch_cnt_dec_valid,
    sqfetch_cnt_dec_qid,
    sqfetch_cnt_dec_cnt,
    free_valid,
    free_sqid,
    tags_qidle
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
  input wire sqfetch_cnt_inc_valid;
  input wire [QID_W-1:0] sqfetch_cnt_inc_qid;
  input wire [BURST_W-1:0] sqfetch_cnt_inc_cnt;
  input wire sqfetch_cnt_dec_valid;
  input wire [QID_W-1:0] sqfetch_cnt_dec_qid;
  input wire [BURST_W-1:0] sqfetch_cnt_dec_cnt;
  input wire free_valid;
  input wire [QID_W-1:0] free_sqid;
  output wire [NUM_Q-1:0] tags_qidle;

  localparam [TAGCNT_W-1:0] COUNT_ZERO = {TAGCNT_W{1'b0}};

  // The three count events are registered with their queue already decoded,
  // so that the add of each counter starts from flops.
  reg [BURST_W-1:0] tags_inc_cnt_q;
  reg [BURST_W-1:0] tags_dec_cnt_q;

  always @(posedge clk) begin
    tags_inc_cnt_q <= sqfetch_cnt_inc_cnt;
    tags_dec_cnt_q <= sqfetch_cnt_dec_cnt;
  end

  wire [TAGCNT_W-1:0] tags_count_inc = {{(TAGCNT_W - BURST_W) {1'b0}}, tags_inc_cnt_q};
  wire [TAGCNT_W-1:0] tags_count_dec = {{(TAGCNT_W - BURST_W) {1'b0}}, tags_dec_cnt_q};

  genvar q;
  generate
    for (q = 0; q < NUM_Q; q = q + 1) begin : g_queue
      reg [TAGCNT_W-1:0] tags_count_q;
      reg tags_inc_hit_q;
      reg tags_dec_hit_q;
      reg tags_free_hit_q;
      wire [TAGCNT_W-1:0] tags_count_up = tags_count_q + (tags_inc_hit_q ? tags_count_inc : COUNT_ZERO);
      wire [TAGCNT_W-1:0] tags_count_down = (tags_dec_hit_q ? tags_count_dec : COUNT_ZERO) +
          {{(TAGCNT_W - 1) {1'b0}}, tags_free_hit_q};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tags_inc_hit_q  <= 1'b0;
          tags_dec_hit_q  <= 1'b0;
          tags_free_hit_q <= 1'b0;
        end else if (ctl_clear) begin
          tags_inc_hit_q  <= 1'b0;
          tags_dec_hit_q  <= 1'b0;
          tags_free_hit_q <= 1'b0;
        end else begin
          tags_inc_hit_q  <= sqfetch_cnt_inc_valid && (sqfetch_cnt_inc_qid == q);
          tags_dec_hit_q  <= sqfetch_cnt_dec_valid && (sqfetch_cnt_dec_qid == q);
          tags_free_hit_q <= free_valid && (free_sqid == q);
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tags_count_q <= COUNT_ZERO;
        end else if (ctl_clear) begin
          tags_count_q <= COUNT_ZERO;
        end else if (tags_inc_hit_q || tags_dec_hit_q || tags_free_hit_q) begin
          tags_count_q <= tags_count_up - tags_count_down;
        end
      end

      // A count event still in its register keeps the queue busy.
      assign tags_qidle[q] = (tags_count_q == COUNT_ZERO) && !tags_inc_hit_q;
    end
  endgenerate

endmodule
