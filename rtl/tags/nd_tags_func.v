// Tag counts and barriers per function. Each count rises with the bursts of
// nd_sqfetch and falls at every tag free and dropped SQE, and the room and
// ample room flags for nd_sqarb are registered from it. A TAG_QUOTA or NS_ATTACH write flips
// the function's epoch and loads the count of the old epoch less the tags
// held by firmware, and the barrier bit sets once that count is 0.

module nd_tags_func (
    clk,
    rst_n,
    ctl_clear,
    regs_func_tag_quota,
    regs_func_barrier_valid,
    regs_func_barrier_func,
    sqfetch_cnt_inc_valid,
    sqfetch_cnt_inc_func,
    sqfetch_cnt_inc_cnt,
    sqfetch_cnt_dec_valid,
    sqfetch_cnt_dec_func,
    sqfetch_cnt_dec_epoch,
    sqfetch_cnt_dec_cnt,
    free_valid,
    free_func,
    free_epoch,
    free_mb,
    mb_valid,
    mb_func,
    mb_epoch,
    tags_func_room_io,
    tags_func_room_admin,
    tags_pf_room_urgent,
    tags_func_ample_io,
    tags_func_ample_admin,
    tags_pf_ample_urgent,
    tags_func_count,
    tags_func_epoch,
    tags_func_barrier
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
  input wire [NUM_FUNC*TAG_QUOTA_W-1:0] regs_func_tag_quota;
  input wire regs_func_barrier_valid;
  input wire [FUNC_W-1:0] regs_func_barrier_func;
  input wire sqfetch_cnt_inc_valid;
  input wire [FUNC_W-1:0] sqfetch_cnt_inc_func;
  input wire [BURST_W-1:0] sqfetch_cnt_inc_cnt;
  input wire sqfetch_cnt_dec_valid;
  input wire [FUNC_W-1:0] sqfetch_cnt_dec_func;
  input wire sqfetch_cnt_dec_epoch;
  input wire [BURST_W-1:0] sqfetch_cnt_dec_cnt;
  input wire free_valid;
  input wire [FUNC_W-1:0] free_func;
  input wire free_epoch;
  input wire free_mb;
  input wire mb_valid;
  input wire [FUNC_W-1:0] mb_func;
  input wire mb_epoch;
  output wire [NUM_FUNC-1:0] tags_func_room_io;
  output wire [NUM_FUNC-1:0] tags_func_room_admin;
  output wire tags_pf_room_urgent;
  output wire [NUM_FUNC-1:0] tags_func_ample_io;
  output wire [NUM_FUNC-1:0] tags_func_ample_admin;
  output wire tags_pf_ample_urgent;
  output wire [NUM_FUNC*TAGCNT_W-1:0] tags_func_count;
  output wire [NUM_FUNC-1:0] tags_func_epoch;
  output wire [NUM_FUNC-1:0] tags_func_barrier;

  // Room compares carry two more bits than the widest operand, so a quota
  // below the count or the reserve never wraps round to room.
  localparam CMP_W = ((TAGCNT_W > TAG_QUOTA_W) ? TAGCNT_W : TAG_QUOTA_W) + 2;
  localparam [CMP_W-1:0] RESERVE_ONE = TAG_RESERVE[CMP_W-1:0];
  localparam [CMP_W-1:0] RESERVE_TWO = {RESERVE_ONE[CMP_W-2:0], 1'b0};
  localparam [TAGCNT_W-1:0] COUNT_ZERO = {TAGCNT_W{1'b0}};

  // A burst reaches the count in F2 of nd_sqfetch, three cycles after its
  // grant is taken. The flag register, the work register and stage 1 of
  // nd_sqarb follow, so the six grants decided after a grant do not see its
  // burst. The ample flags leave a full burst for those six and for the
  // grant being made.
  localparam GRANTS_UNSEEN = 7;
  localparam [CMP_W-1:0] AMPLE_MARGIN = SQ_BURST_MAX * GRANTS_UNSEEN;

  // free and mailbox events, registered before they meet the counts
  reg tags_free_valid_q;
  reg [FUNC_W-1:0] tags_free_func_q;
  reg tags_free_epoch_q;
  reg tags_free_mb_q;
  reg tags_mb_valid_q;
  reg [FUNC_W-1:0] tags_mb_func_q;
  reg tags_mb_epoch_q;
  reg tags_barrier_valid_q;
  reg [FUNC_W-1:0] tags_barrier_func_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_free_valid_q    <= 1'b0;
      tags_mb_valid_q      <= 1'b0;
      tags_barrier_valid_q <= 1'b0;
    end else if (ctl_clear) begin
      tags_free_valid_q    <= 1'b0;
      tags_mb_valid_q      <= 1'b0;
      tags_barrier_valid_q <= 1'b0;
    end else begin
      tags_free_valid_q    <= free_valid;
      tags_mb_valid_q      <= mb_valid;
      tags_barrier_valid_q <= regs_func_barrier_valid;
    end
  end

  always @(posedge clk) begin
    tags_free_func_q    <= free_func;
    tags_free_epoch_q   <= free_epoch;
    tags_free_mb_q      <= free_mb;
    tags_mb_func_q      <= mb_func;
    tags_mb_epoch_q     <= mb_epoch;
    tags_barrier_func_q <= regs_func_barrier_func;
  end

  wire [TAGCNT_W-1:0] tags_inc_amount = {{(TAGCNT_W - BURST_W) {1'b0}}, sqfetch_cnt_inc_cnt};
  wire [TAGCNT_W-1:0] tags_dec_amount = {{(TAGCNT_W - BURST_W) {1'b0}}, sqfetch_cnt_dec_cnt};

  genvar f;
  generate
    for (f = 0; f < NUM_FUNC; f = f + 1) begin : g_func
      reg [TAGCNT_W-1:0] tags_count_q;
      reg [TAGCNT_W-1:0] tags_fw_count_q;
      reg [TAGCNT_W-1:0] tags_old_count_q;
      reg tags_epoch_q;
      reg tags_rearm_q;
      reg tags_barrier_q;
      reg tags_room_io_q;
      reg tags_room_admin_q;
      reg tags_ample_io_q;
      reg tags_ample_admin_q;

      wire [TAG_QUOTA_W-1:0] tags_quota = regs_func_tag_quota[f*TAG_QUOTA_W+:TAG_QUOTA_W];

      // events of this function
      wire tags_inc_hit = sqfetch_cnt_inc_valid && (sqfetch_cnt_inc_func == f);
      wire tags_dec_hit = sqfetch_cnt_dec_valid && (sqfetch_cnt_dec_func == f);
      wire tags_free_hit = tags_free_valid_q && (tags_free_func_q == f);
      wire tags_mb_hit = tags_mb_valid_q && (tags_mb_func_q == f);
      wire tags_barrier_hit = tags_barrier_valid_q && (tags_barrier_func_q == f);

      // count without the rise, then with it
      wire [TAGCNT_W-1:0] tags_count_fall = tags_count_q -
          (tags_dec_hit ? tags_dec_amount : COUNT_ZERO) - {{(TAGCNT_W - 1) {1'b0}}, tags_free_hit};
      wire [TAGCNT_W-1:0] tags_count_next = tags_count_fall +
          (tags_inc_hit ? tags_inc_amount : COUNT_ZERO);

      wire tags_fw_up = tags_mb_hit;
      wire tags_fw_down = tags_free_hit && tags_free_mb_q;
      wire [TAGCNT_W-1:0] tags_fw_next = tags_fw_count_q + {{(TAGCNT_W - 1) {1'b0}}, tags_fw_up} -
          {{(TAGCNT_W - 1) {1'b0}}, tags_fw_down};

      // Tags of the old epoch leave its count when dropped, freed outside
      // firmware, or sent to the mailbox.
      wire tags_dec_old = tags_dec_hit && (sqfetch_cnt_dec_epoch != tags_epoch_q);
      wire tags_free_old = tags_free_hit && !tags_free_mb_q && (tags_free_epoch_q != tags_epoch_q);
      wire tags_mb_old = tags_mb_hit && (tags_mb_epoch_q != tags_epoch_q);
      wire [TAGCNT_W-1:0] tags_old_next = tags_old_count_q -
          (tags_dec_old ? tags_dec_amount : COUNT_ZERO) -
          {{(TAGCNT_W - 1) {1'b0}}, tags_free_old} - {{(TAGCNT_W - 1) {1'b0}}, tags_mb_old};

      // A flip waits until the old count is empty, so one epoch bit per tag
      // is enough. A write that meets a nonzero count arms a later flip.
      wire tags_old_empty = (tags_old_count_q == COUNT_ZERO);
      wire tags_flip = (tags_barrier_hit || tags_rearm_q) && tags_old_empty;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tags_count_q     <= COUNT_ZERO;
          tags_fw_count_q  <= COUNT_ZERO;
          tags_old_count_q <= COUNT_ZERO;
          tags_epoch_q     <= 1'b0;
          tags_rearm_q     <= 1'b0;
          tags_barrier_q   <= 1'b1;
        end else if (ctl_clear) begin
          tags_count_q     <= COUNT_ZERO;
          tags_fw_count_q  <= COUNT_ZERO;
          tags_old_count_q <= COUNT_ZERO;
          tags_epoch_q     <= 1'b0;
          tags_rearm_q     <= 1'b0;
          tags_barrier_q   <= 1'b1;
        end else begin
          tags_count_q    <= tags_count_next;
          tags_fw_count_q <= tags_fw_next;
          tags_epoch_q    <= tags_epoch_q ^ tags_flip;
          tags_rearm_q    <= !tags_flip && (tags_rearm_q || tags_barrier_hit);
          tags_barrier_q  <= !tags_barrier_hit && !tags_rearm_q && tags_old_empty;

          // the flip leaves out the rise of its cycle, which takes the new epoch
          if (tags_flip) begin
            tags_old_count_q <= tags_count_fall - tags_fw_next;
          end else begin
            tags_old_count_q <= tags_old_next;
          end
        end
      end

      // room flags
      wire [CMP_W-1:0] tags_count_wide = {{(CMP_W - TAGCNT_W) {1'b0}}, tags_count_next};
      wire [CMP_W-1:0] tags_quota_wide = {{(CMP_W - TAG_QUOTA_W) {1'b0}}, tags_quota};
      wire [CMP_W-1:0] tags_io_reserve = (f == 0) ? RESERVE_TWO : RESERVE_ONE;
      wire [CMP_W-1:0] tags_io_need = tags_count_wide + tags_io_reserve;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tags_room_io_q     <= 1'b0;
          tags_room_admin_q  <= 1'b0;
          tags_ample_io_q    <= 1'b0;
          tags_ample_admin_q <= 1'b0;
        end else begin
          tags_room_io_q     <= tags_io_need < tags_quota_wide;
          tags_room_admin_q  <= tags_count_wide < tags_quota_wide;
          tags_ample_io_q    <= (tags_io_need + AMPLE_MARGIN) <= tags_quota_wide;
          tags_ample_admin_q <= (tags_count_wide + AMPLE_MARGIN) <= tags_quota_wide;
        end
      end

      if (f == 0) begin : g_pf
        reg tags_room_urgent_q;
        reg tags_ample_urgent_q;
        wire [CMP_W-1:0] tags_urgent_need = tags_count_wide + RESERVE_ONE;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            tags_room_urgent_q  <= 1'b0;
            tags_ample_urgent_q <= 1'b0;
          end else begin
            tags_room_urgent_q  <= tags_urgent_need < tags_quota_wide;
            tags_ample_urgent_q <= (tags_urgent_need + AMPLE_MARGIN) <= tags_quota_wide;
          end
        end

        assign tags_pf_room_urgent  = tags_room_urgent_q;
        assign tags_pf_ample_urgent = tags_ample_urgent_q;
      end

      assign tags_func_room_io[f] = tags_room_io_q;
      assign tags_func_room_admin[f] = tags_room_admin_q;
      assign tags_func_ample_io[f] = tags_ample_io_q;
      assign tags_func_ample_admin[f] = tags_ample_admin_q;
      assign tags_func_count[f*TAGCNT_W+:TAGCNT_W] = tags_count_q;
      assign tags_func_epoch[f] = tags_epoch_q ^ tags_flip;
      assign tags_func_barrier[f] = tags_barrier_q;
    end
  endgenerate

endmodule
