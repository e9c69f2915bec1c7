// Holding lists of the completion engine. A tag that cannot post is parked on
// its CQ's linked list (head, tail and count in flops, links in a RAM). The
// drain engine replays the list head of a marked CQ through nd_tags, at most
// one replay in flight per CQ, and a replay that still finds its CQ full is
// pushed back on the front, so parked tags post in arrival order. A discard,
// or the stop of the CQ's owner, makes every list eligible without a mark.
module nd_cq_hold (
    clk,
    rst_n,
    ctl_clear,
    ctl_discard,
    stop_vec,
    park_valid,
    park_cqid,
    park_tag,
    park_replay,
    park_room,
    rpl_end_valid,
    rpl_end_cqid,
    rpl_end_posted,
    db_valid,
    db_qid,
    cq_rpl_valid,
    cq_rpl_ready,
    cq_rpl_tag,
    hold_busy,
    hold_idle
);
  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;
  `include "nd_defs.vh"
  `include "nd_params.vh"
  localparam Q_IDX_W = (NUM_Q > 1) ? $clog2(NUM_Q) : 1;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire ctl_discard;
  input wire [NUM_Q-1:0] stop_vec;
  input wire park_valid;
  input wire [Q_IDX_W-1:0] park_cqid;
  input wire [TAG_W-1:0] park_tag;
  input wire park_replay;
  input wire park_room;
  input wire rpl_end_valid;
  input wire [Q_IDX_W-1:0] rpl_end_cqid;
  input wire rpl_end_posted;
  input wire db_valid;
  input wire [Q_IDX_W-1:0] db_qid;
  output wire cq_rpl_valid;
  input wire cq_rpl_ready;
  output wire [TAG_W-1:0] cq_rpl_tag;
  output wire [NUM_Q-1:0] hold_busy;
  output wire hold_idle;

  reg [TAGCNT_W-1:0] hold_cnt[0:NUM_Q-1];
  reg [TAG_W-1:0] hold_head[0:NUM_Q-1];
  reg [TAG_W-1:0] hold_tail[0:NUM_Q-1];
  reg [NUM_Q-1:0] hold_rpl_busy;
  reg [NUM_Q-1:0] hold_mark;

  reg hold_rq_valid;
  reg [TAG_W-1:0] hold_rq_tag;
  reg [NUM_Q-1:0] hold_rr_mask;
  reg hold_pop_pend;
  reg [NUM_Q-1:0] hold_pop_sel;
  reg hold_discard_q;
  reg hold_clear_q;

  wire [TAG_W-1:0] hold_link_rd_data;
  reg hold_link_wr_en;
  reg [TAG_W-1:0] hold_link_wr_addr;
  reg [TAG_W-1:0] hold_link_wr_data;

  reg [NUM_Q-1:0] hold_nonempty;
  reg [NUM_Q-1:0] hold_eligible;
  wire hold_pick_found;
  wire hold_upper_found;
  wire [NUM_Q-1:0] hold_upper_onehot;
  wire [NUM_Q-1:0] hold_any_onehot;
  // The drain keeps its CQs one-hot, so the encoded picks go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [Q_IDX_W-1:0] hold_upper_q;
  wire [Q_IDX_W-1:0] hold_any_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_Q-1:0] hold_pick_sel;
  reg [NUM_Q-1:0] hold_upper_above;
  reg [NUM_Q-1:0] hold_any_above;
  reg [NUM_Q-1:0] hold_rq_excl;
  reg hold_pk_valid;
  reg [NUM_Q-1:0] hold_pk_sel;

  wire hold_pop = hold_rq_valid && cq_rpl_ready;
  wire [Q_IDX_W-1:0] hold_park_q = park_cqid;
  reg [TAGCNT_W-1:0] hold_park_cnt;
  reg [TAG_W-1:0] hold_park_head;
  reg [TAG_W-1:0] hold_park_tail;
  reg [TAGCNT_W-1:0] hold_rq_cnt;
  reg [TAG_W-1:0] hold_pick_head;
  wire hold_park_popped = hold_pop && (|(hold_rq_excl & q_onehot(hold_park_q)));

  // Count steps are formed from the selected counts ahead of the late park and
  // pop strobes, which then only pick a value.
  wire hold_park_cnt_zero = (hold_park_cnt == {TAGCNT_W{1'b0}});
  wire hold_park_cnt_one = (hold_park_cnt == {{(TAGCNT_W - 1) {1'b0}}, 1'b1});
  wire hold_park_left = !hold_park_cnt_zero && !(hold_park_cnt_one && hold_park_popped);
  wire [TAGCNT_W-1:0] hold_park_cnt_inc = hold_park_cnt + 1'b1;
  wire [TAGCNT_W-1:0] hold_rq_cnt_dec = hold_rq_cnt - 1'b1;
  wire hold_rq_cnt_more = (hold_rq_cnt_dec != {TAGCNT_W{1'b0}});

  integer q;
  integer level;

  function [NUM_Q-1:0] q_onehot;
    input [Q_IDX_W-1:0] qid;
    begin
      q_onehot = {{(NUM_Q - 1) {1'b0}}, 1'b1} << qid;
    end
  endfunction

  wire [NUM_Q-1:0] hold_pop_dec = hold_pop ? hold_rq_excl : {NUM_Q{1'b0}};
  wire [NUM_Q-1:0] hold_pend_dec = hold_pop_pend ? hold_pop_sel : {NUM_Q{1'b0}};
  wire [NUM_Q-1:0] hold_park_dec = park_valid ? q_onehot(park_cqid) : {NUM_Q{1'b0}};
  wire [NUM_Q-1:0] hold_end_dec = rpl_end_valid ? q_onehot(rpl_end_cqid) : {NUM_Q{1'b0}};
  wire [NUM_Q-1:0] hold_db_dec = db_valid ? q_onehot(db_qid) : {NUM_Q{1'b0}};

  // Per-CQ state is read through AND-OR muxes, so that no read passes the end
  // of the 129-entry arrays.
  wire [NUM_Q-1:0] hold_park_sel = q_onehot(park_cqid);
  wire [NUM_Q-1:0] hold_rq_sel = hold_rq_excl;

  always @(*) begin
    hold_park_cnt  = {TAGCNT_W{1'b0}};
    hold_park_head = {TAG_W{1'b0}};
    hold_park_tail = {TAG_W{1'b0}};
    hold_rq_cnt    = {TAGCNT_W{1'b0}};
    hold_pick_head = {TAG_W{1'b0}};
    for (q = 0; q < NUM_Q; q = q + 1) begin
      hold_rq_cnt    = hold_rq_cnt | (hold_cnt[q] & {TAGCNT_W{hold_rq_sel[q]}});
      hold_pick_head = hold_pick_head | (hold_head[q] & {TAG_W{hold_pk_sel[q]}});
      hold_park_cnt  = hold_park_cnt | (hold_cnt[q] & {TAGCNT_W{hold_park_sel[q]}});
      hold_park_head = hold_park_head | (hold_head[q] & {TAG_W{hold_park_sel[q]}});
      hold_park_tail = hold_park_tail | (hold_tail[q] & {TAG_W{hold_park_sel[q]}});
    end
  end

  assign hold_busy = hold_nonempty | hold_rpl_busy;
  assign hold_idle = !hold_pk_valid && !hold_rq_valid && !(|hold_busy);
  assign cq_rpl_valid = hold_rq_valid;
  assign cq_rpl_tag = hold_rq_tag;

  // link RAM writes: append behind the tail, or push a replay on the front
  always @(*) begin
    hold_link_wr_en   = 1'b0;
    hold_link_wr_addr = hold_park_tail;
    hold_link_wr_data = park_tag;
    if (park_valid && !park_replay && hold_park_left) begin
      hold_link_wr_en = 1'b1;
    end
    if (park_valid && park_replay && !hold_park_cnt_zero) begin
      hold_link_wr_en   = 1'b1;
      hold_link_wr_addr = park_tag;
      hold_link_wr_data = hold_park_head;
    end
  end

  nd_ram_1r1w #(
      .WIDTH(TAG_W),
      .DEPTH(NUM_TAGS)
  ) u_link (
      .clk    (clk),
      .wr_en  (hold_link_wr_en),
      .wr_addr(hold_link_wr_addr),
      .wr_data(hold_link_wr_data),
      .wr_mask({TAG_W{1'b1}}),
      .rd_en  (hold_pop),
      .rd_addr(hold_rq_tag),
      .rd_data(hold_link_rd_data)
  );

  // per-CQ list state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (q = 0; q < NUM_Q; q = q + 1) begin
        hold_cnt[q]  <= {TAGCNT_W{1'b0}};
        hold_head[q] <= {TAG_W{1'b0}};
        hold_tail[q] <= {TAG_W{1'b0}};
      end
      hold_nonempty <= {NUM_Q{1'b0}};
      hold_rpl_busy <= {NUM_Q{1'b0}};
      hold_mark     <= {NUM_Q{1'b0}};
    end else if (ctl_clear) begin
      for (q = 0; q < NUM_Q; q = q + 1) begin
        hold_cnt[q] <= {TAGCNT_W{1'b0}};
      end
      hold_nonempty <= {NUM_Q{1'b0}};
      hold_rpl_busy <= {NUM_Q{1'b0}};
      hold_mark     <= {NUM_Q{1'b0}};
    end else begin
      for (q = 0; q < NUM_Q; q = q + 1) begin
        // head of a popped list arrives from the link RAM
        if (hold_pend_dec[q]) begin
          hold_head[q] <= hold_link_rd_data;
        end

        if (hold_park_dec[q]) begin
          if (park_replay) begin
            hold_head[q] <= park_tag;
            if (hold_cnt[q] == {TAGCNT_W{1'b0}}) begin
              hold_tail[q] <= park_tag;
            end
          end else begin
            hold_tail[q] <= park_tag;
            if (!hold_park_left) begin
              hold_head[q] <= park_tag;
            end
          end
        end

        // a flop beside each count tells a list that is not empty
        if (hold_park_dec[q] && !hold_pop_dec[q]) begin
          hold_cnt[q] <= hold_park_cnt_inc;
          hold_nonempty[q] <= 1'b1;
        end else if (hold_pop_dec[q] && !hold_park_dec[q]) begin
          hold_cnt[q] <= hold_rq_cnt_dec;
          hold_nonempty[q] <= hold_rq_cnt_more;
        end

        if (hold_pop_dec[q]) begin
          hold_rpl_busy[q] <= 1'b1;
        end else if (hold_end_dec[q]) begin
          hold_rpl_busy[q] <= 1'b0;
        end

        // A doorbell or a park with room sets the mark and wins over a clear in
        // the same cycle, to avoid losing the wake-up.
        if ((hold_db_dec[q] && hold_busy[q]) ||
            (hold_park_dec[q] && !park_replay && park_room)) begin
          hold_mark[q] <= 1'b1;
        end else if (hold_park_dec[q] && park_replay) begin
          hold_mark[q] <= 1'b0;
        end else if (hold_end_dec[q] && rpl_end_posted && !hold_nonempty[q]) begin
          hold_mark[q] <= 1'b0;
        end
      end
    end
  end

  // The drain runs in two steps. The pick registers a CQ in the pick flops,
  // and the request register takes its list head from there when it is free
  // or popped. The pick flops load only while they or the request register
  // are empty, a choice made from flops, so the replay ready never reaches the
  // 129-way pick. That gives two requests in three cycles while nd_tags takes
  // one every cycle. The pick leaves out the CQs of both registers (one-hot
  // flops) and sees the discard a cycle late. A picked CQ stays eligible until
  // it is popped, because only a pop or a replay of that CQ could change its
  // list or its mark.
  wire hold_rq_load = !hold_rq_valid || hold_pop;
  wire hold_pk_load = !hold_pk_valid || !hold_rq_valid;
  wire [NUM_Q-1:0] hold_pk_excl = hold_pk_valid ? hold_pk_sel : {NUM_Q{1'b0}};

  always @(*) begin
    for (q = 0; q < NUM_Q; q = q + 1) begin
      hold_eligible[q] = hold_nonempty[q] && !hold_rpl_busy[q] &&
          (hold_mark[q] || hold_discard_q || stop_vec[q]) && !hold_rq_excl[q] && !hold_pk_excl[q];
    end
  end

  // Round robin from a flop mask of the positions above the last pick, so the
  // pick and the list head mux start from flops and a one-hot. The mask is
  // empty after the last CQ, and the search then covers every CQ. The next
  // mask is the prefix OR of the searched vector moved up one place, formed
  // beside the search rather than behind it.
  wire [NUM_Q-1:0] hold_upper_req = hold_eligible & hold_rr_mask;

  nd_find_first #(
      .WIDTH(NUM_Q)
  ) u_upper (
      .in_vec(hold_upper_req),
      .found (hold_upper_found),
      .onehot(hold_upper_onehot),
      .index (hold_upper_q)
  );

  nd_find_first #(
      .WIDTH(NUM_Q)
  ) u_any (
      .in_vec(hold_eligible),
      .found (hold_pick_found),
      .onehot(hold_any_onehot),
      .index (hold_any_q)
  );

  assign hold_pick_sel = hold_upper_found ? hold_upper_onehot : hold_any_onehot;

  always @(*) begin
    hold_upper_above = hold_upper_req;
    hold_any_above   = hold_eligible;
    for (level = 0; level < Q_IDX_W; level = level + 1) begin
      hold_upper_above = hold_upper_above | (hold_upper_above << (1 << level));
      hold_any_above   = hold_any_above | (hold_any_above << (1 << level));
    end
    hold_upper_above = hold_upper_above << 1;
    hold_any_above   = hold_any_above << 1;
  end

  // The drain registers clear a cycle after the controller reset clear, from a
  // flop, to keep that wide input out of the pick. Both registers are empty by
  // then, because the clear comes only once every unit is idle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_clear_q <= 1'b0;
    end else begin
      hold_clear_q <= ctl_clear;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_rq_valid  <= 1'b0;
      hold_rq_tag    <= {TAG_W{1'b0}};
      hold_rr_mask   <= {NUM_Q{1'b1}};
      hold_rq_excl   <= {NUM_Q{1'b0}};
      hold_pk_valid  <= 1'b0;
      hold_pk_sel    <= {NUM_Q{1'b0}};
      hold_pop_pend  <= 1'b0;
      hold_pop_sel   <= {NUM_Q{1'b0}};
      hold_discard_q <= 1'b0;
    end else if (hold_clear_q) begin
      hold_rq_valid  <= 1'b0;
      hold_rq_excl   <= {NUM_Q{1'b0}};
      hold_pk_valid  <= 1'b0;
      hold_pk_sel    <= {NUM_Q{1'b0}};
      hold_pop_pend  <= 1'b0;
      hold_discard_q <= 1'b0;
    end else begin
      hold_discard_q <= ctl_discard;
      hold_pop_pend  <= hold_pop && hold_rq_cnt_more;
      if (hold_pop) begin
        hold_pop_sel <= hold_rq_excl;
      end
      if (hold_rq_load) begin
        hold_rq_valid <= hold_pk_valid;
        hold_rq_excl  <= hold_pk_excl;
        if (hold_pk_valid) begin
          hold_rq_tag <= hold_pick_head;
        end
      end
      if (hold_pk_load) begin
        hold_pk_valid <= hold_pick_found;
        if (hold_pick_found) begin
          hold_pk_sel  <= hold_pick_sel;
          hold_rr_mask <= hold_upper_found ? hold_upper_above : hold_any_above;
        end
      end else if (hold_rq_load) begin
        hold_pk_valid <= 1'b0;
      end
    end
  end

endmodule
