// Holding lists of the completion engine. A tag that cannot post is parked on
// its CQ's linked list (head, tail and count in flops, links in a RAM). The
// drain engine replays the list head of a marked CQ through nd_tags, at most
// one replay in flight per CQ, and a replay that still finds its CQ full is
// pushed back on the front, so parked tags post in arrival order.
module nd_cq_hold (
    clk,
    rst_n,
    ctl_clear,
    ctl_discard,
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
  `include "nd_defs.vh"
  `include "nd_params.vh"
  localparam Q_IDX_W = (NUM_Q > 1) ? $clog2(NUM_Q) : 1;
  localparam [Q_IDX_W-1:0] Q_LAST = NUM_Q - 1;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire ctl_discard;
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
  reg [Q_IDX_W-1:0] hold_rq_q;
  reg [TAG_W-1:0] hold_rq_tag;
  reg [Q_IDX_W-1:0] hold_rr_ptr;
  reg hold_pop_pend;
  reg [Q_IDX_W-1:0] hold_pop_q;

  wire [TAG_W-1:0] hold_link_rd_data;
  reg hold_link_wr_en;
  reg [TAG_W-1:0] hold_link_wr_addr;
  reg [TAG_W-1:0] hold_link_wr_data;

  reg [NUM_Q-1:0] hold_nonempty;
  reg [NUM_Q-1:0] hold_eligible;
  wire hold_pick_found;
  wire [Q_IDX_W-1:0] hold_pick_q;

  wire hold_pop = hold_rq_valid && cq_rpl_ready;
  wire [Q_IDX_W-1:0] hold_park_q = park_cqid;
  reg [TAGCNT_W-1:0] hold_park_cnt;
  reg [TAG_W-1:0] hold_park_head;
  reg [TAG_W-1:0] hold_park_tail;
  reg [TAGCNT_W-1:0] hold_rq_cnt;
  reg [TAG_W-1:0] hold_pick_head;
  wire hold_park_popped = hold_pop && (hold_rq_q == hold_park_q);
  wire [TAGCNT_W-1:0] hold_park_cnt_left = hold_park_cnt - {{(TAGCNT_W - 1) {1'b0}}, hold_park_popped};

  integer q;

  function [NUM_Q-1:0] q_onehot;
    input [Q_IDX_W-1:0] qid;
    begin
      q_onehot = {{(NUM_Q - 1) {1'b0}}, 1'b1} << qid;
    end
  endfunction

  wire [NUM_Q-1:0] hold_pop_dec = hold_pop ? q_onehot(hold_rq_q) : {NUM_Q{1'b0}};
  wire [NUM_Q-1:0] hold_pend_dec = hold_pop_pend ? q_onehot(hold_pop_q) : {NUM_Q{1'b0}};
  wire [NUM_Q-1:0] hold_park_dec = park_valid ? q_onehot(park_cqid) : {NUM_Q{1'b0}};
  wire [NUM_Q-1:0] hold_end_dec = rpl_end_valid ? q_onehot(rpl_end_cqid) : {NUM_Q{1'b0}};
  wire [NUM_Q-1:0] hold_db_dec = db_valid ? q_onehot(db_qid) : {NUM_Q{1'b0}};

  always @(*) begin
    for (q = 0; q < NUM_Q; q = q + 1) begin
      hold_nonempty[q] = (hold_cnt[q] != {TAGCNT_W{1'b0}});
    end
  end

  // Per-CQ state is read through AND-OR muxes, so that no read passes the end
  // of the 129-entry arrays.
  wire [NUM_Q-1:0] hold_park_sel = q_onehot(park_cqid);
  wire [NUM_Q-1:0] hold_rq_sel = q_onehot(hold_rq_q);
  wire [NUM_Q-1:0] hold_pick_sel = q_onehot(hold_pick_q);

  always @(*) begin
    hold_park_cnt  = {TAGCNT_W{1'b0}};
    hold_park_head = {TAG_W{1'b0}};
    hold_park_tail = {TAG_W{1'b0}};
    hold_rq_cnt    = {TAGCNT_W{1'b0}};
    hold_pick_head = {TAG_W{1'b0}};
    for (q = 0; q < NUM_Q; q = q + 1) begin
      hold_rq_cnt    = hold_rq_cnt | (hold_cnt[q] & {TAGCNT_W{hold_rq_sel[q]}});
      hold_pick_head = hold_pick_head | (hold_head[q] & {TAG_W{hold_pick_sel[q]}});
      hold_park_cnt  = hold_park_cnt | (hold_cnt[q] & {TAGCNT_W{hold_park_sel[q]}});
      hold_park_head = hold_park_head | (hold_head[q] & {TAG_W{hold_park_sel[q]}});
      hold_park_tail = hold_park_tail | (hold_tail[q] & {TAG_W{hold_park_sel[q]}});
    end
  end

  assign hold_busy = hold_nonempty | hold_rpl_busy;
  assign hold_idle = !hold_rq_valid && !(|hold_busy);
  assign cq_rpl_valid = hold_rq_valid;
  assign cq_rpl_tag = hold_rq_tag;

  // link RAM writes: append behind the tail, or push a replay on the front
  always @(*) begin
    hold_link_wr_en   = 1'b0;
    hold_link_wr_addr = hold_park_tail;
    hold_link_wr_data = park_tag;
    if (park_valid && !park_replay && (hold_park_cnt_left != {TAGCNT_W{1'b0}})) begin
      hold_link_wr_en = 1'b1;
    end
    if (park_valid && park_replay && (hold_park_cnt != {TAGCNT_W{1'b0}})) begin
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
      hold_rpl_busy <= {NUM_Q{1'b0}};
      hold_mark     <= {NUM_Q{1'b0}};
    end else if (ctl_clear) begin
      for (q = 0; q < NUM_Q; q = q + 1) begin
        hold_cnt[q] <= {TAGCNT_W{1'b0}};
      end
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
            if (hold_park_cnt_left == {TAGCNT_W{1'b0}}) begin
              hold_head[q] <= park_tag;
            end
          end
        end

        hold_cnt[q] <= hold_cnt[q]
            - {{(TAGCNT_W - 1) {1'b0}}, hold_pop_dec[q]}
            + {{(TAGCNT_W - 1) {1'b0}}, hold_park_dec[q]};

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

  // drain pick
  always @(*) begin
    for (q = 0; q < NUM_Q; q = q + 1) begin
      hold_eligible[q] = hold_nonempty[q] && !hold_rpl_busy[q] &&
          (hold_mark[q] || ctl_discard) && !hold_pop_dec[q];
    end
  end

  nd_rr_pick #(
      .WIDTH(NUM_Q)
  ) u_pick (
      .req  (hold_eligible),
      .ptr  (hold_rr_ptr),
      .found(hold_pick_found),
      .index(hold_pick_q)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_rq_valid <= 1'b0;
      hold_rq_q     <= {Q_IDX_W{1'b0}};
      hold_rq_tag   <= {TAG_W{1'b0}};
      hold_rr_ptr   <= {Q_IDX_W{1'b0}};
      hold_pop_pend <= 1'b0;
      hold_pop_q    <= {Q_IDX_W{1'b0}};
    end else if (ctl_clear) begin
      hold_rq_valid <= 1'b0;
      hold_pop_pend <= 1'b0;
    end else begin
      hold_pop_pend <= hold_pop && (hold_rq_cnt > {{(TAGCNT_W - 1) {1'b0}}, 1'b1});
      if (hold_pop) begin
        hold_pop_q <= hold_rq_q;
      end
      if (!hold_rq_valid || hold_pop) begin
        hold_rq_valid <= hold_pick_found;
        if (hold_pick_found) begin
          hold_rq_q   <= hold_pick_q;
          hold_rq_tag <= hold_pick_head;
          hold_rr_ptr <= (hold_pick_q == Q_LAST) ? {Q_IDX_W{1'b0}} : hold_pick_q + 1'b1;
        end
      end
    end
  end

endmodule
