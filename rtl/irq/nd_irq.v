// Each CQE response with IEN set is registered, counts on its vector and
// starts the vector's timer, and the vector fires when the count passes the
// threshold or a sweep finds the timer expired. A fire reads the vector's
// MSI-X table entry and sends one 4-byte write, or sets the vector's pending
// bit when it is masked or the table port is busy. Pending unmasked vectors
// take the port ahead of fresh fires in round-robin order. A fire merges into
// a pending vector, or into a message of its vector that is still queued. A
// message whose vector is masked by the time its address leaves is dropped
// and the vector is left pending. The address on AW comes with the number of
// cycles it may still lose in the write multiplexer and meet its bound.
module nd_irq (
    clk,
    rst_n,
    ctl_clear,
    cq_irq_valid,
    cq_irq_vec,
    irq_tbl_rd_valid,
    irq_tbl_rd_vec,
    regs_tbl_rd_addr,
    regs_tbl_rd_data,
    regs_tbl_rd_func,
    regs_msix_mask,
    regs_vec_clear,
    irq_pba,
    regs_coal_wr_valid,
    regs_coal_vec,
    regs_coal_thr,
    regs_coal_time,
    regs_coal_cd,
    irq_awvalid,
    irq_awready,
    irq_awaddr,
    irq_awlen,
    irq_awuser,
    irq_aw_slack,
    irq_wvalid,
    irq_wready,
    irq_wdata,
    irq_wstrb,
    irq_wlast,
    irq_bvalid,
    irq_bresp,
    irq_cfs_set,
    irq_cfs_func,
    irq_ev_valid,
    irq_ev_data,
    irq_idle,
    irq_func_busy
);
  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;
  // clock cycles per 100 us coalescing tick
  parameter PRESCALE = 48000;
  `include "nd_defs.vh"
  `include "nd_params.vh"

  localparam Q_IDX_W = (NUM_Q > 1) ? $clog2(NUM_Q) : 1;
  localparam [Q_IDX_W-1:0] Q_LAST = NUM_Q[Q_IDX_W-1:0] - 1'b1;
  localparam [VEC_W-1:0] VEC_COUNT = NUM_Q[VEC_W-1:0];
  localparam COAL_W = 8;
  localparam PRE_W = (PRESCALE > 1) ? $clog2(PRESCALE) : 1;
  localparam [PRE_W-1:0] PRE_LAST = PRESCALE[PRE_W-1:0] - 1'b1;
  localparam MSG_DEPTH = 4;
  localparam MSG_CNT_W = $clog2(MSG_DEPTH + 1);
  localparam MSG_W = 1 + FUNC_W + NUM_Q + VEC_W + 32 + ADDR_W;
  localparam [MSG_CNT_W:0] MSG_ROOM = MSG_DEPTH;
  // messages from AW to B, as many as nd_cq has CQE writes in flight
  localparam TRK_DEPTH = 64;
  localparam TRK_CNT_W = $clog2(TRK_DEPTH + 1);
  localparam [TRK_CNT_W:0] TRK_ROOM = TRK_DEPTH;
  // message beats whose AW has gone ahead of W
  localparam WQ_DEPTH = 16;
  localparam WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam LANE_SHIFT = 2;
  localparam LANE_W = $clog2(STRB_W) - LANE_SHIFT;
  localparam LANES = DATA_W / 32;
  // messages of one function from the table answer to the B response
  localparam FCNT_W = $clog2(MSG_DEPTH + TRK_DEPTH + 2);
  // Cycles a message read at once on its CQE event may lose on AW: its bound
  // less the 4 cycles from the response to the host port. A paced class has
  // a bound of 6 and a faster burst one of 11 or more.
  localparam [SLACK_W-1:0] SLACK_PACED = 3'd2;
  localparam [SLACK_W-1:0] SLACK_BURST = 3'd7;
  // cycles since the last counted event, held at the value that starts a
  // new class
  localparam QUIET_W = 3;
  localparam [QUIET_W-1:0] QUIET_NEW = 3'd4;
  localparam [QUIET_W-1:0] QUIET_NEXT = 3'd1;
  // cycles since the last CQE event of any vector, held at 31
  localparam RECENT_W = 5;
  localparam [RECENT_W-1:0] RECENT_NONE = 5'd31;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire cq_irq_valid;
  input wire [VEC_W-1:0] cq_irq_vec;
  output wire irq_tbl_rd_valid;
  output wire [VEC_W-1:0] irq_tbl_rd_vec;
  input wire [ADDR_W-1:0] regs_tbl_rd_addr;
  input wire [31:0] regs_tbl_rd_data;
  input wire [FUNC_W-1:0] regs_tbl_rd_func;
  input wire [NUM_Q-1:0] regs_msix_mask;
  input wire [NUM_Q-1:0] regs_vec_clear;
  output wire [NUM_Q-1:0] irq_pba;
  input wire regs_coal_wr_valid;
  input wire [VEC_W-1:0] regs_coal_vec;
  input wire [7:0] regs_coal_thr;
  input wire [7:0] regs_coal_time;
  input wire regs_coal_cd;
  output wire irq_awvalid;
  input wire irq_awready;
  output wire [ADDR_W-1:0] irq_awaddr;
  output wire [AXI_LEN_W-1:0] irq_awlen;
  output wire [AXI_USER_W-1:0] irq_awuser;
  output wire [SLACK_W-1:0] irq_aw_slack;
  output wire irq_wvalid;
  input wire irq_wready;
  output wire [DATA_W-1:0] irq_wdata;
  output wire [STRB_W-1:0] irq_wstrb;
  output wire irq_wlast;
  input wire irq_bvalid;
  input wire [1:0] irq_bresp;
  output reg irq_cfs_set;
  output reg [FUNC_W-1:0] irq_cfs_func;
  output reg irq_ev_valid;
  output reg [EV_W-1:0] irq_ev_data;
  output wire irq_idle;
  output reg [NUM_FUNC-1:0] irq_func_busy;

  // coalescing configuration
  reg [COAL_W-1:0] irq_thr[0:NUM_Q-1];
  reg [COAL_W-1:0] irq_time[0:NUM_Q-1];
  reg [NUM_Q-1:0] irq_cd;

  // per-vector count and timer
  reg [COAL_W-1:0] irq_cnt[0:NUM_Q-1];
  reg [COAL_W-1:0] irq_timer[0:NUM_Q-1];
  reg [NUM_Q-1:0] irq_run;
  reg [NUM_Q-1:0] irq_want;

  reg [PRE_W-1:0] irq_pre;
  reg irq_sweep_act;
  reg [Q_IDX_W-1:0] irq_sweep_idx;

  // registered CQE event
  reg irq_ev_valid_q;
  reg [Q_IDX_W-1:0] irq_ev_q;
  reg [NUM_Q-1:0] irq_ev_sel_q;

  reg irq_rd_pend;
  reg [Q_IDX_W-1:0] irq_rr_ptr;
  reg [NUM_Q-1:0] irq_ready_q;
  reg [NUM_Q-1:0] irq_queued;
  wire [NUM_Q-1:0] irq_drop_dec;
  wire [NUM_Q-1:0] irq_left_dec;

  // Room in the message queue is reserved at the table read, and every B
  // response has its tracker entry. The checker asserts both.
  /* verilator lint_off UNUSEDSIGNAL */
  wire irq_msg_in_ready;
  wire irq_trk_valid;
  wire irq_trk_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire irq_msg_valid;
  wire [MSG_W-1:0] irq_msg_data;
  wire [MSG_CNT_W-1:0] irq_msg_count;
  wire [VEC_W-1:0] irq_trk_vec;
  wire [FUNC_W-1:0] irq_trk_func;
  wire [TRK_CNT_W-1:0] irq_trk_count;
  wire irq_wq_in_ready;
  wire irq_wq_valid;
  wire [31:0] irq_wq_word;
  wire [LANE_W-1:0] irq_wq_lane;
  wire [WQ_CNT_W-1:0] irq_wq_count;

  integer q;
  integer f;

  function [NUM_Q-1:0] q_onehot;
    input [Q_IDX_W-1:0] qid;
    begin
      q_onehot = {{(NUM_Q - 1) {1'b0}}, 1'b1} << qid;
    end
  endfunction

  assign irq_pba = irq_want & regs_msix_mask;

  // The CQE event is registered with its one-hot vector before it selects any
  // vector state, so no path runs from cq_irq_vec to the table port.
  wire irq_ev_in = cq_irq_valid && (cq_irq_vec < VEC_COUNT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_ev_valid_q <= 1'b0;
      irq_ev_q       <= {Q_IDX_W{1'b0}};
      irq_ev_sel_q   <= {NUM_Q{1'b0}};
    end else begin
      irq_ev_valid_q <= irq_ev_in && !ctl_clear;
      irq_ev_q       <= cq_irq_vec[Q_IDX_W-1:0];
      irq_ev_sel_q   <= irq_ev_in ? q_onehot(cq_irq_vec[Q_IDX_W-1:0]) : {NUM_Q{1'b0}};
    end
  end

  // registered event: fire now or count
  wire irq_ev = irq_ev_valid_q;
  wire [NUM_Q-1:0] irq_ev_sel = irq_ev_sel_q;
  reg [COAL_W-1:0] irq_ev_cnt;
  reg [COAL_W-1:0] irq_ev_timer;
  reg [COAL_W-1:0] irq_ev_time;

  // Every vector compares its count with its threshold ahead of the event, so
  // only one bit per vector is selected on the way to the table read.
  reg [NUM_Q-1:0] irq_at_thr;

  always @(*) begin
    for (q = 0; q < NUM_Q; q = q + 1) begin
      irq_at_thr[q] = irq_cnt[q] >= irq_thr[q];
    end
  end

  // State of the event's vector as an AND-OR mux, so that no read passes the
  // end of the 129-entry arrays.
  always @(*) begin
    irq_ev_cnt   = {COAL_W{1'b0}};
    irq_ev_timer = {COAL_W{1'b0}};
    irq_ev_time  = {COAL_W{1'b0}};
    for (q = 0; q < NUM_Q; q = q + 1) begin
      irq_ev_cnt   = irq_ev_cnt | (irq_cnt[q] & {COAL_W{irq_ev_sel[q]}});
      irq_ev_timer = irq_ev_timer | (irq_timer[q] & {COAL_W{irq_ev_sel[q]}});
      irq_ev_time  = irq_ev_time | (irq_time[q] & {COAL_W{irq_ev_sel[q]}});
    end
  end

  wire irq_ev_coal = !(|(irq_cd & irq_ev_sel)) && (irq_ev_q != {Q_IDX_W{1'b0}});
  wire irq_ev_run = |(irq_run & irq_ev_sel);
  wire irq_ev_masked = |(regs_msix_mask & irq_ev_sel);

  // A fire of an unmasked vector whose message is still queued merges into
  // it, because that message leaves after the fire.
  wire irq_ev_merge = |(irq_queued & irq_ev_sel) && !irq_ev_masked;

  // timer sweep
  wire [Q_IDX_W-1:0] irq_sw_q = irq_sweep_idx;
  wire [NUM_Q-1:0] irq_sw_sel = q_onehot(irq_sw_q);
  wire irq_sw_run = |(irq_run & irq_sw_sel);
  reg [COAL_W-1:0] irq_sw_timer;

  always @(*) begin
    irq_sw_timer = {COAL_W{1'b0}};
    for (q = 0; q < NUM_Q; q = q + 1) begin
      irq_sw_timer = irq_sw_timer | (irq_timer[q] & {COAL_W{irq_sw_sel[q]}});
    end
  end
  wire irq_sw_expire = irq_sweep_act && irq_sw_run && (irq_sw_timer <= {{(COAL_W - 1) {1'b0}}, 1'b1});
  wire irq_same = irq_ev && irq_sweep_act && (irq_ev_q == irq_sw_q);

  wire irq_ev_at_thr = |(irq_at_thr & irq_ev_sel);
  wire irq_fire_ev = irq_ev && (!irq_ev_coal || irq_ev_at_thr || (irq_same && irq_sw_expire));
  wire irq_fire_sw = irq_sw_expire && !irq_same;
  wire irq_sw_merge = |(irq_queued & irq_sw_sel) && !(|(regs_msix_mask & irq_sw_sel));

  wire [COAL_W-1:0] irq_ev_timer_next = !irq_ev_run ? irq_ev_time :
      (irq_same ? irq_ev_timer - 1'b1 : irq_ev_timer);

  // table port: pending unmasked vectors in turn, then the CQE event
  wire irq_port_free = ({1'b0, irq_msg_count} + {{MSG_CNT_W{1'b0}}, irq_rd_pend}) < MSG_ROOM;
  wire irq_scan_any;
  wire [Q_IDX_W-1:0] irq_scan_q;

  // The scan runs on pending bits masked a cycle earlier, so the vector masks
  // never reach the 129-way pick. A ready vector masked in this cycle holds
  // the port idle for a cycle instead of a check of the vector picked.
  nd_rr_pick #(
      .WIDTH(NUM_Q)
  ) u_scan (
      .req  (irq_ready_q),
      .ptr  (irq_rr_ptr),
      .found(irq_scan_any),
      .index(irq_scan_q)
  );

  wire irq_scan_found = irq_scan_any;
  wire irq_ready_masked = |(regs_msix_mask & irq_ready_q);
  wire irq_fast = irq_fire_ev && !irq_ev_masked && !irq_ev_merge && irq_port_free &&
      !irq_scan_found;
  wire irq_serve = irq_scan_found && irq_port_free && !irq_ready_masked;
  wire [Q_IDX_W-1:0] irq_rd_q = irq_scan_any ? irq_scan_q : irq_ev_q;
  assign irq_tbl_rd_valid = irq_fast || irq_serve;
  assign irq_tbl_rd_vec   = {{(VEC_W - Q_IDX_W) {1'b0}}, irq_rd_q};

  // Traffic class of the CQE events, as the Interrupts table bounds it, for
  // the slack of a message read at once. Only unmasked events of vectors
  // without coalescing count. The class starts again 4 cycles after the last
  // one, which is never later than the table lets it start, so the bound we
  // take is never above the one that applies.
  reg [QUIET_W-1:0] irq_quiet_q;
  reg irq_burst_q;
  wire irq_ev_timed = irq_ev && !irq_ev_coal && !irq_ev_masked;
  wire irq_ev_fresh = (irq_quiet_q == QUIET_NEW);
  wire irq_ev_burst = !irq_ev_fresh && (irq_burst_q || (irq_quiet_q == QUIET_NEXT));
  wire irq_rd_class = irq_fast && irq_ev_timed && !irq_ev_fresh;

  // A coalesced fire read at once is held to the bound of a faster burst when
  // another CQE event came in the 30 cycles before, and to the idle one
  // otherwise.
  reg [RECENT_W-1:0] irq_recent_q;
  wire irq_rd_coal = irq_fast && irq_ev_coal && (irq_recent_q != RECENT_NONE);
  wire [SLACK_W-1:0] irq_rd_slack = (irq_rd_class && !irq_ev_burst) ? SLACK_PACED :
      (irq_rd_class || irq_rd_coal) ? SLACK_BURST : {SLACK_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_quiet_q <= QUIET_NEW;
      irq_burst_q <= 1'b0;
    end else if (ctl_clear) begin
      irq_quiet_q <= QUIET_NEW;
      irq_burst_q <= 1'b0;
    end else if (irq_ev_timed) begin
      irq_quiet_q <= QUIET_NEXT;
      irq_burst_q <= irq_ev_burst;
    end else if (irq_quiet_q != QUIET_NEW) begin
      irq_quiet_q <= irq_quiet_q + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_recent_q <= RECENT_NONE;
    end else if (ctl_clear) begin
      irq_recent_q <= RECENT_NONE;
    end else if (irq_ev) begin
      irq_recent_q <= {{(RECENT_W - 1) {1'b0}}, 1'b1};
    end else if (irq_recent_q != RECENT_NONE) begin
      irq_recent_q <= irq_recent_q + 1'b1;
    end
  end

  wire [NUM_Q-1:0] irq_ev_dec = irq_ev ? irq_ev_sel : {NUM_Q{1'b0}};
  wire [NUM_Q-1:0] irq_sw_dec = irq_sweep_act ? q_onehot(irq_sw_q) : {NUM_Q{1'b0}};
  wire [NUM_Q-1:0] irq_serve_dec = irq_tbl_rd_valid ? q_onehot(irq_rd_q) : {NUM_Q{1'b0}};
  wire [NUM_Q-1:0] irq_set_want =
      (irq_fire_ev && !irq_fast && !irq_ev_merge ? irq_ev_dec : {NUM_Q{1'b0}}) |
      (irq_fire_sw && !irq_sw_merge ? irq_sw_dec : {NUM_Q{1'b0}}) | irq_drop_dec;
  wire [NUM_Q-1:0] irq_want_next = (irq_want | irq_set_want) & ~irq_serve_dec & ~regs_vec_clear;

  // A vector counts as queued from its table read until its message leaves
  // the head. A read in a clear cycle belongs to the old owner and does not
  // count, and only a message of the current owner clears the flag.
  wire [NUM_Q-1:0] irq_queued_next = ((irq_queued & ~irq_left_dec) | irq_serve_dec) &
      ~regs_vec_clear;
  wire [NUM_Q-1:0] irq_ready_next = irq_want_next & ~regs_msix_mask & ~irq_queued_next;
  wire [Q_IDX_W-1:0] irq_coal_q = regs_coal_vec[Q_IDX_W-1:0];
  wire [NUM_Q-1:0] irq_coal_dec = (regs_coal_wr_valid && (regs_coal_vec < VEC_COUNT)) ? q_onehot(
      irq_coal_q
  ) : {NUM_Q{1'b0}};

  // Configuration, kept over the controller reset. A vector starts with
  // coalescing disabled, which fires on every CQE as a threshold of 0 would,
  // so that only a vector that firmware has set counts as coalescing.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (q = 0; q < NUM_Q; q = q + 1) begin
        irq_thr[q]  <= {COAL_W{1'b0}};
        irq_time[q] <= {COAL_W{1'b0}};
      end
      irq_cd <= {NUM_Q{1'b1}};
    end else begin
      for (q = 0; q < NUM_Q; q = q + 1) begin
        if (regs_vec_clear[q]) begin
          irq_cd[q] <= 1'b1;
        end else if (irq_coal_dec[q]) begin
          irq_thr[q]  <= regs_coal_thr;
          irq_time[q] <= regs_coal_time;
          irq_cd[q]   <= regs_coal_cd;
        end
      end
    end
  end

  // vector state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (q = 0; q < NUM_Q; q = q + 1) begin
        irq_cnt[q]   <= {COAL_W{1'b0}};
        irq_timer[q] <= {COAL_W{1'b0}};
      end
      irq_run     <= {NUM_Q{1'b0}};
      irq_want    <= {NUM_Q{1'b0}};
      irq_ready_q <= {NUM_Q{1'b0}};
      irq_queued  <= {NUM_Q{1'b0}};
    end else if (ctl_clear) begin
      for (q = 0; q < NUM_Q; q = q + 1) begin
        irq_cnt[q] <= {COAL_W{1'b0}};
      end
      irq_run     <= {NUM_Q{1'b0}};
      irq_want    <= {NUM_Q{1'b0}};
      irq_ready_q <= {NUM_Q{1'b0}};
      irq_queued  <= {NUM_Q{1'b0}};
    end else begin
      for (q = 0; q < NUM_Q; q = q + 1) begin
        if (regs_vec_clear[q]) begin
          irq_cnt[q]   <= {COAL_W{1'b0}};
          irq_timer[q] <= {COAL_W{1'b0}};
          irq_run[q]   <= 1'b0;
        end else if (irq_ev_dec[q]) begin
          if (irq_fire_ev) begin
            irq_cnt[q] <= {COAL_W{1'b0}};
            irq_run[q] <= 1'b0;
          end else begin
            irq_cnt[q]   <= irq_ev_cnt + 1'b1;
            irq_run[q]   <= 1'b1;
            irq_timer[q] <= irq_ev_timer_next;
          end
        end else if (irq_sw_dec[q] && irq_sw_run) begin
          if (irq_sw_expire) begin
            irq_cnt[q] <= {COAL_W{1'b0}};
            irq_run[q] <= 1'b0;
          end else begin
            irq_timer[q] <= irq_sw_timer - 1'b1;
          end
        end
      end
      // A read covers the pending bit and any fire of the same vector in the
      // read cycle, because the message is read after that fire. A pending
      // vector whose message is still queued waits for it to leave, so no
      // vector ever has two messages of one owner in flight.
      irq_want    <= irq_want_next;
      irq_ready_q <= irq_ready_next;
      irq_queued  <= irq_queued_next;
    end
  end

  // round-robin start, just above the last pending vector served
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_rr_ptr <= {Q_IDX_W{1'b0}};
    end else if (irq_serve) begin
      irq_rr_ptr <= (irq_scan_q == Q_LAST) ? {Q_IDX_W{1'b0}} : irq_scan_q + 1'b1;
    end
  end

  // 100 us prescaler and the sweep it starts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_pre <= {PRE_W{1'b0}};
      irq_sweep_act <= 1'b0;
      irq_sweep_idx <= {Q_IDX_W{1'b0}};
    end else begin
      irq_pre <= (irq_pre == PRE_LAST) ? {PRE_W{1'b0}} : irq_pre + 1'b1;
      if (irq_pre == PRE_LAST) begin
        irq_sweep_act <= 1'b1;
        irq_sweep_idx <= {Q_IDX_W{1'b0}};
      end else if (irq_sweep_act) begin
        irq_sweep_act <= (irq_sweep_idx != Q_LAST);
        irq_sweep_idx <= irq_sweep_idx + 1'b1;
      end
    end
  end

  // The table answers one cycle after the read, and room for the answer was
  // taken when the read went out.
  reg [  VEC_W-1:0] irq_rd_vec_q;
  reg [  NUM_Q-1:0] irq_rd_sel_q;
  reg [SLACK_W-1:0] irq_rd_slack_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_rd_pend    <= 1'b0;
      irq_rd_vec_q   <= {VEC_W{1'b0}};
      irq_rd_sel_q   <= {NUM_Q{1'b0}};
      irq_rd_slack_q <= {SLACK_W{1'b0}};
    end else begin
      irq_rd_pend    <= irq_tbl_rd_valid;
      irq_rd_vec_q   <= irq_tbl_rd_vec;
      irq_rd_sel_q   <= irq_serve_dec;
      irq_rd_slack_q <= irq_rd_slack;
    end
  end

  // A vector that changes owner flips its generation bit at the first cycle of
  // its clear, and every message carries the generation of its read. A read
  // in a clear cycle takes the old one. A message of an older generation
  // that meets the new mask is dropped without making the vector pending,
  // however long it waited behind other messages.
  reg [NUM_Q-1:0] irq_clear_q;
  reg [NUM_Q-1:0] irq_gen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_clear_q <= {NUM_Q{1'b0}};
      irq_gen <= {NUM_Q{1'b0}};
    end else begin
      irq_clear_q <= regs_vec_clear;
      irq_gen <= irq_gen ^ (regs_vec_clear & ~irq_clear_q);
    end
  end

  wire irq_answer_stale = |(irq_rd_sel_q & irq_clear_q);
  wire irq_answer_gen = (|(irq_rd_sel_q & irq_gen)) ^ irq_answer_stale;

  // The head message is the oldest one queued or, with the queue empty, the
  // table answer of this cycle, which goes into the queue only if its address
  // does not leave at once. Each message carries its vector one-hot, so a
  // vector mask reaches AW valid through one AND-OR.
  wire irq_head_done;
  wire irq_head_valid = irq_msg_valid || irq_rd_pend;
  wire [MSG_W-1:0] irq_answer = {
    irq_answer_gen, regs_tbl_rd_func, irq_rd_sel_q, irq_rd_vec_q, regs_tbl_rd_data, regs_tbl_rd_addr
  };
  wire [MSG_W-1:0] irq_head = irq_msg_valid ? irq_msg_data : irq_answer;

  nd_fifo #(
      .WIDTH(MSG_W),
      .DEPTH(MSG_DEPTH)
  ) u_msg (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (irq_rd_pend && (irq_msg_valid || !irq_head_done)),
      .in_ready (irq_msg_in_ready),
      .in_data  (irq_answer),
      .out_valid(irq_msg_valid),
      .out_ready(irq_head_done),
      .out_data (irq_msg_data),
      .count    (irq_msg_count)
  );

  // message address, then its beat into the W queue
  wire [ADDR_W-1:0] irq_msg_addr = irq_head[ADDR_W-1:0];
  wire [31:0] irq_msg_word = irq_head[ADDR_W+:32];
  wire [VEC_W-1:0] irq_msg_vec = irq_head[ADDR_W+32+:VEC_W];
  wire [NUM_Q-1:0] irq_msg_sel = irq_head[ADDR_W+32+VEC_W+:NUM_Q];
  wire [FUNC_W-1:0] irq_msg_func = irq_head[ADDR_W+32+VEC_W+NUM_Q+:FUNC_W];
  wire irq_msg_gen = irq_head[MSG_W-1];
  wire [LANE_W-1:0] irq_msg_lane = irq_msg_addr[LANE_SHIFT+:LANE_W];

  // A vector masked after its table read loses the message here, before the
  // write multiplexer, and goes back to pending. Its beat never enters the W
  // queue, and the unmask reads the table again.
  wire irq_msg_masked = |(regs_msix_mask & irq_msg_sel);
  wire irq_msg_drop = irq_head_valid && irq_msg_masked;
  wire irq_msg_current = irq_msg_valid ? |(irq_msg_sel & ~(irq_gen ^ {NUM_Q{irq_msg_gen}})) :
      !irq_answer_stale;
  assign irq_drop_dec = (irq_msg_drop && irq_msg_current) ? irq_msg_sel : {NUM_Q{1'b0}};
  wire irq_aw_take = irq_awvalid && irq_awready;
  assign irq_head_done = irq_aw_take || irq_msg_drop;

  // The vector enters the tracker a cycle after its address leaves, which
  // keeps the address handshake off the tracker's write enables. Its B
  // response cannot return before that. The queued flag is cleared from the
  // same register, so a fire in the cycle after the handshake still merges.
  // Its response came at least two cycles before the decision, and the
  // address is on the host port by then.
  reg irq_trk_push_q;
  reg irq_trk_push_current_q;
  reg [VEC_W-1:0] irq_trk_push_vec_q;
  reg [FUNC_W-1:0] irq_trk_push_func_q;
  wire irq_trk_room = ({1'b0, irq_trk_count} + {{TRK_CNT_W{1'b0}}, irq_trk_push_q}) < TRK_ROOM;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_trk_push_q <= 1'b0;
      irq_trk_push_current_q <= 1'b0;
      irq_trk_push_vec_q <= {VEC_W{1'b0}};
      irq_trk_push_func_q <= {FUNC_W{1'b0}};
    end else begin
      irq_trk_push_q <= irq_aw_take;
      irq_trk_push_current_q <= irq_msg_current;
      irq_trk_push_vec_q <= irq_msg_vec;
      irq_trk_push_func_q <= irq_msg_func;
    end
  end

  assign irq_left_dec = irq_drop_dec | ((irq_trk_push_q && irq_trk_push_current_q) ? q_onehot(
      irq_trk_push_vec_q[Q_IDX_W-1:0]
  ) : {NUM_Q{1'b0}});

  // message address
  assign irq_awvalid = irq_head_valid && !irq_msg_masked && irq_trk_room && irq_wq_in_ready;
  assign irq_awaddr = irq_msg_addr;
  assign irq_awlen = {AXI_LEN_W{1'b0}};
  assign irq_awuser = irq_msg_func;

  // Slack of the queued messages, in queue order, counting down while they
  // wait. A message that loses a cycle on AW holds back every one behind it,
  // so each entry is kept at or below the slack of those behind it less their
  // distance. The write multiplexer reads the slack of the head, and none is
  // offered while a pending vector waits for the table port.
  localparam SLACKS_W = MSG_DEPTH * SLACK_W;
  localparam [MSG_CNT_W-1:0] ONE_CYCLE = 1;

  function [SLACK_W-1:0] slack_less;
    input [SLACK_W-1:0] slack;
    input [MSG_CNT_W-1:0] cycles;
    reg [SLACK_W+MSG_CNT_W-1:0] wide_slack;
    reg [SLACK_W+MSG_CNT_W-1:0] wide_cycles;
    begin
      wide_slack  = {{MSG_CNT_W{1'b0}}, slack};
      wide_cycles = {{SLACK_W{1'b0}}, cycles};
      slack_less  = (wide_slack > wide_cycles) ? slack - wide_cycles[SLACK_W-1:0] : {SLACK_W{1'b0}};
    end
  endfunction

  function [SLACK_W-1:0] slack_min;
    input [SLACK_W-1:0] first;
    input [SLACK_W-1:0] second;
    begin
      slack_min = (first < second) ? first : second;
    end
  endfunction

  // The queue entries after one cycle, with the answer of this cycle pushed
  // at push_at if push is set and the head popped if pop is set.
  function [SLACKS_W-1:0] slacks_next;
    input [SLACKS_W-1:0] slacks;
    input pop;
    input push;
    input [MSG_CNT_W-1:0] push_at;
    input [SLACK_W-1:0] answer;
    integer entry;
    reg [SLACK_W-1:0] shifted;
    reg [SLACK_W-1:0] aged;
    reg [SLACK_W-1:0] ahead;
    begin
      for (entry = 0; entry < MSG_DEPTH; entry = entry + 1) begin
        if (!pop) begin
          shifted = slacks[entry*SLACK_W+:SLACK_W];
        end else if (entry == MSG_DEPTH - 1) begin
          shifted = {SLACK_W{1'b0}};
        end else begin
          shifted = slacks[((entry+1)%MSG_DEPTH)*SLACK_W+:SLACK_W];
        end
        aged  = slack_less(shifted, ONE_CYCLE);
        ahead = slack_less(answer, push_at - entry[MSG_CNT_W-1:0]);
        if (push && (entry[MSG_CNT_W-1:0] == push_at)) begin
          slacks_next[entry*SLACK_W+:SLACK_W] = answer;
        end else if (push && (entry[MSG_CNT_W-1:0] < push_at)) begin
          slacks_next[entry*SLACK_W+:SLACK_W] = slack_min(aged, ahead);
        end else begin
          slacks_next[entry*SLACK_W+:SLACK_W] = aged;
        end
      end
    end
  endfunction

  // The slack offered in the next cycle: the head is the oldest queued
  // message, else the answer, and an answer behind the queue takes its
  // distance off the head.
  function [SLACK_W-1:0] hint_next;
    input [SLACK_W-1:0] head;
    input [MSG_CNT_W-1:0] count;
    input answer_valid;
    input [SLACK_W-1:0] answer;
    begin
      if (count == {MSG_CNT_W{1'b0}}) begin
        hint_next = answer_valid ? answer : {SLACK_W{1'b0}};
      end else if (answer_valid) begin
        hint_next = slack_min(head, slack_less(answer, count));
      end else begin
        hint_next = head;
      end
    end
  endfunction

  reg [SLACKS_W-1:0] irq_slacks_q;
  reg [SLACK_W-1:0] irq_aw_slack_q;
  wire [SLACK_W-1:0] irq_answer_left = slack_less(irq_rd_slack_q, ONE_CYCLE);
  wire irq_pend_wait_d = |irq_ready_next && !ctl_clear;

  // Both outcomes of the head are formed ahead and the AW handshake picks
  // one, because it comes late in the cycle. A head that stays makes the
  // answer join the queue behind it.
  wire [MSG_CNT_W-1:0] irq_count_held = irq_msg_count + {{(MSG_CNT_W - 1) {1'b0}}, irq_rd_pend};
  wire [SLACKS_W-1:0] irq_slacks_held = slacks_next(
      irq_slacks_q, 1'b0, irq_rd_pend, irq_msg_count, irq_answer_left
  );

  // A head that leaves takes the queue one place up, and the answer joins
  // only if it was not the head itself.
  wire irq_push_done = irq_rd_pend && irq_msg_valid;
  wire [MSG_CNT_W-1:0] irq_push_done_at = irq_msg_count - {{(MSG_CNT_W - 1) {1'b0}}, irq_msg_valid};
  wire [MSG_CNT_W-1:0] irq_count_done = irq_push_done_at +
      {{(MSG_CNT_W - 1) {1'b0}}, irq_push_done};
  wire [SLACKS_W-1:0] irq_slacks_done = slacks_next(
      irq_slacks_q, irq_msg_valid, irq_push_done, irq_push_done_at, irq_answer_left
  );

  wire [SLACK_W-1:0] irq_hint_held = hint_next(
      irq_slacks_held[SLACK_W-1:0], irq_count_held, irq_tbl_rd_valid, irq_rd_slack
  );
  wire [SLACK_W-1:0] irq_hint_done = hint_next(
      irq_slacks_done[SLACK_W-1:0], irq_count_done, irq_tbl_rd_valid, irq_rd_slack
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_slacks_q   <= {SLACKS_W{1'b0}};
      irq_aw_slack_q <= {SLACK_W{1'b0}};
    end else begin
      irq_slacks_q <= irq_head_done ? irq_slacks_done : irq_slacks_held;
      if (irq_pend_wait_d) begin
        irq_aw_slack_q <= {SLACK_W{1'b0}};
      end else begin
        irq_aw_slack_q <= irq_head_done ? irq_hint_done : irq_hint_held;
      end
    end
  end

  assign irq_aw_slack = irq_aw_slack_q;

  // The beat waits apart from the address, so the next message AW never
  // waits for data bursts that the W channel still owes.
  nd_fifo #(
      .WIDTH(LANE_W + 32),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (irq_aw_take),
      .in_ready (irq_wq_in_ready),
      .in_data  ({irq_msg_lane, irq_msg_word}),
      .out_valid(irq_wq_valid),
      .out_ready(irq_wready),
      .out_data ({irq_wq_lane, irq_wq_word}),
      .count    (irq_wq_count)
  );

  // one dword lane of a 32-byte beat
  assign irq_wvalid = irq_wq_valid;
  assign irq_wdata  = {LANES{irq_wq_word}};
  assign irq_wstrb  = {{(STRB_W - 4) {1'b0}}, 4'hF} << {irq_wq_lane, {LANE_SHIFT{1'b0}}};
  assign irq_wlast  = 1'b1;

  // vectors and functions of messages waiting for their B response
  nd_fifo #(
      .WIDTH(FUNC_W + VEC_W),
      .DEPTH(TRK_DEPTH)
  ) u_trk (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (irq_trk_push_q),
      .in_ready (irq_trk_in_ready),
      .in_data  ({irq_trk_push_func_q, irq_trk_push_vec_q}),
      .out_valid(irq_trk_valid),
      .out_ready(irq_bvalid),
      .out_data ({irq_trk_func, irq_trk_vec}),
      .count    (irq_trk_count)
  );

  // write errors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_cfs_set  <= 1'b0;
      irq_cfs_func <= {FUNC_W{1'b0}};
      irq_ev_valid <= 1'b0;
      irq_ev_data  <= {EV_W{1'b0}};
    end else begin
      irq_cfs_set <= irq_bvalid && irq_bresp[1];
      irq_cfs_func <= irq_trk_func;
      irq_ev_valid <= irq_bvalid && irq_bresp[1];
      irq_ev_data <= {EV_W{1'b0}};
      irq_ev_data[EV_CODE_LSB+:EV_CODE_W] <= EV_MSIX_WR_ERR;
      irq_ev_data[VEC_W-1:0] <= irq_trk_vec;
      irq_ev_data[EV_FUNC_LSB+:FUNC_W] <= irq_trk_func;
    end
  end

  // Messages of every function, counted from the table answer, which brings
  // the function, until the B response or the drop of a masked message. An
  // answer dropped at once makes its function busy for one cycle.
  reg [FCNT_W-1:0] irq_func_cnt[0:NUM_FUNC-1];
  reg [FCNT_W-1:0] irq_func_cnt_d[0:NUM_FUNC-1];
  wire irq_answer_kept = irq_rd_pend && !(irq_msg_drop && !irq_msg_valid);
  wire irq_queue_drop = irq_msg_drop && irq_msg_valid;

  always @(*) begin
    for (f = 0; f < NUM_FUNC; f = f + 1) begin
      irq_func_cnt_d[f] = irq_func_cnt[f]
          + {{(FCNT_W - 1) {1'b0}}, irq_answer_kept && (regs_tbl_rd_func == f[FUNC_W-1:0])}
          - {{(FCNT_W - 1) {1'b0}}, irq_queue_drop && (irq_msg_func == f[FUNC_W-1:0])}
          - {{(FCNT_W - 1) {1'b0}}, irq_bvalid && (irq_trk_func == f[FUNC_W-1:0])};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_func_busy <= {NUM_FUNC{1'b0}};
      for (f = 0; f < NUM_FUNC; f = f + 1) begin
        irq_func_cnt[f] <= {FCNT_W{1'b0}};
      end
    end else begin
      for (f = 0; f < NUM_FUNC; f = f + 1) begin
        irq_func_cnt[f] <= irq_func_cnt_d[f];
        irq_func_busy[f] <= (irq_func_cnt_d[f] != {FCNT_W{1'b0}}) ||
            (irq_rd_pend && (regs_tbl_rd_func == f[FUNC_W-1:0]));
      end
    end
  end

  assign irq_idle = !irq_ev_valid_q && !irq_rd_pend && !irq_trk_push_q &&
      (irq_msg_count == {MSG_CNT_W{1'b0}}) &&
      (irq_wq_count == {WQ_CNT_W{1'b0}}) && (irq_trk_count == {TRK_CNT_W{1'b0}}) &&
      !irq_scan_found;

endmodule
