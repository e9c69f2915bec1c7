// Command table and completion record. The table read starts in J1 with a
// replay request of nd_cq, else the final read of a fixed record, else the
// pending pick, else the tag that finishes now. The status in the table is
// the final one, so the record ports are the table outputs with nothing after
// them. A fresh record with an error or abort first takes a fix pass, which
// reads the error codes, writes the final status and reads the record again.

module nd_tags_record (
    clk,
    rst_n,
    ctl_clear,
    new_write,
    new_tag,
    new_sqid,
    new_func,
    new_local_sqid,
    new_cqid,
    new_cid,
    be_done_valid,
    be_done_ready,
    be_done_tag,
    be_done_status,
    regs_post_valid,
    regs_post_ready,
    regs_post_tag,
    regs_post_dw0,
    regs_post_dw1,
    regs_post_status,
    ev_rdma_tag,
    ev_rdma_sc,
    ev_wdma_tag,
    ev_wdma_sc,
    rdma_err_write,
    wdma_err_write,
    fast_found,
    fast_tag,
    fast_data,
    fast_late,
    pick_found,
    pick_tag,
    pick_late,
    code_pick,
    code_fast,
    pick_take,
    fast_take,
    requeue_valid,
    requeue_tag,
    tags_rec_valid,
    tags_rec_ready,
    tags_rec_replay,
    tags_rec_due,
    tags_rec_late,
    tags_rec_tag,
    tags_rec_sqid,
    tags_rec_local_sqid,
    tags_rec_cqid,
    tags_rec_cid,
    tags_rec_status,
    tags_rec_dw0,
    tags_rec_dw1,
    cq_rpl_valid,
    cq_rpl_ready,
    cq_rpl_tag,
    tags_ev_valid,
    tags_ev_data
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  // record flags, as in nd_tags_finish
  localparam CODE_W = 3;
  localparam CODE_ERR = 2;
  localparam CODE_SEL = 1;
  localparam CODE_DEL = 0;

  // command error event payload
  localparam EVC_SQID_LSB = 16;
  localparam EVC_CID_LSB = 24;
  localparam EVC_STATUS_LSB = 40;

  // record table: SQID, CQID, CID, function, local SQID, rdma error code
  localparam RA_SQID_LSB = 0;
  localparam RA_CQID_LSB = RA_SQID_LSB + QID_W;
  localparam RA_CID_LSB = RA_CQID_LSB + QID_W;
  localparam RA_FUNC_LSB = RA_CID_LSB + SQE_CID_W;
  localparam RA_LOCAL_LSB = RA_FUNC_LSB + FUNC_W;
  localparam RA_SC_LSB = RA_LOCAL_LSB + QID_W;
  localparam RA_W = RA_SC_LSB + SC_W;
  localparam [RA_W-1:0] RA_STATIC_MASK = {{SC_W{1'b0}}, {(RA_SC_LSB) {1'b1}}};
  localparam [RA_W-1:0] RA_SC_MASK = {{SC_W{1'b1}}, {(RA_SC_LSB) {1'b0}}};

  // Status and dword tables: back end or firmware status, DW0, DW1, read as
  // one word. A back end done writes DW0 and DW1 as zero, so the record
  // needs no firmware flag.
  localparam RB_STATUS_LSB = 0;
  localparam RB_DW0_LSB = RB_STATUS_LSB + STATUS_W;
  localparam RB_DW1_LSB = RB_DW0_LSB + 32;
  localparam RB_W = RB_DW1_LSB + 32;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire new_write;
  input wire [TAG_W-1:0] new_tag;
  input wire [QID_W-1:0] new_sqid;
  input wire [FUNC_W-1:0] new_func;
  input wire [QID_W-1:0] new_local_sqid;
  input wire [QID_W-1:0] new_cqid;
  input wire [SQE_CID_W-1:0] new_cid;
  input wire be_done_valid;
  input wire be_done_ready;
  input wire [TAG_W-1:0] be_done_tag;
  input wire [STATUS_W-1:0] be_done_status;
  input wire regs_post_valid;
  input wire regs_post_ready;
  input wire [TAG_W-1:0] regs_post_tag;
  input wire [31:0] regs_post_dw0;
  input wire [31:0] regs_post_dw1;
  input wire [STATUS_W-1:0] regs_post_status;
  input wire [TAG_W-1:0] ev_rdma_tag;
  input wire [SC_W-1:0] ev_rdma_sc;
  input wire [TAG_W-1:0] ev_wdma_tag;
  input wire [SC_W-1:0] ev_wdma_sc;
  input wire rdma_err_write;
  input wire wdma_err_write;
  input wire fast_found;
  input wire [TAG_W-1:0] fast_tag;
  input wire fast_data;
  input wire fast_late;
  input wire pick_found;
  input wire [TAG_W-1:0] pick_tag;
  input wire pick_late;
  input wire [CODE_W-1:0] code_pick;
  input wire [CODE_W-1:0] code_fast;
  output wire pick_take;
  output wire fast_take;
  output wire requeue_valid;
  output wire [TAG_W-1:0] requeue_tag;
  output wire tags_rec_valid;
  input wire tags_rec_ready;
  output wire tags_rec_replay;
  output wire tags_rec_due;
  output wire tags_rec_late;
  output wire [TAG_W-1:0] tags_rec_tag;
  output wire [QID_W-1:0] tags_rec_sqid;
  output wire [QID_W-1:0] tags_rec_local_sqid;
  output wire [QID_W-1:0] tags_rec_cqid;
  output wire [SQE_CID_W-1:0] tags_rec_cid;
  output wire [STATUS_W-1:0] tags_rec_status;
  output wire [31:0] tags_rec_dw0;
  output wire [31:0] tags_rec_dw1;
  input wire cq_rpl_valid;
  output wire cq_rpl_ready;
  input wire [TAG_W-1:0] cq_rpl_tag;
  output wire tags_ev_valid;
  output wire [EV_W-1:0] tags_ev_data;

  // one-hot choice of the fixed status: nd_rdma error, nd_wdma error, abort,
  // SQ deletion abort
  function [3:0] fix_pick;
    input [CODE_W-1:0] code;
    begin
      fix_pick = {
        code[CODE_ERR] && !code[CODE_SEL],
        code[CODE_ERR] && code[CODE_SEL],
        !code[CODE_ERR] && code[CODE_SEL] && !code[CODE_DEL],
        !code[CODE_ERR] && code[CODE_SEL] && code[CODE_DEL]
      };
    end
  endfunction

  function [STATUS_W-1:0] generic_status;
    input [SC_W-1:0] sc;
    begin
      generic_status = {{(STATUS_W - SC_W) {1'b0}}, sc};
    end
  endfunction

  // fix stage
  localparam FIX_W = 2;
  localparam [FIX_W-1:0] FIX_IDLE = 2'd0;
  localparam [FIX_W-1:0] FIX_CHOOSE = 2'd1;
  localparam [FIX_W-1:0] FIX_WRITE = 2'd2;
  localparam [FIX_W-1:0] FIX_READ = 2'd3;

  // record output
  reg tags_rec_valid_q;
  reg tags_rec_replay_q;
  reg tags_rec_due_q;
  reg tags_rec_late_q;
  reg tags_rec_first_q;
  reg [TAG_W-1:0] tags_rec_tag_q;
  reg [CODE_W-1:0] tags_rec_code_q;

  // status fix and requeue
  reg [FIX_W-1:0] tags_fix_state_q;
  reg [TAG_W-1:0] tags_fix_tag_q;
  reg [CODE_W-1:0] tags_fix_code_q;
  reg [3:0] tags_fix_pick_q;
  reg [STATUS_W-1:0] tags_fix_status_q;
  reg tags_requeue_valid_q;
  reg [TAG_W-1:0] tags_requeue_tag_q;

  // command error event
  reg tags_err_ev_valid_q;
  reg [EV_W-1:0] tags_err_ev_data_q;

  // Table read arbitration. Any read replaces the table outputs, so every read
  // waits until the record shown has been taken.
  wire tags_out_free = !tags_rec_valid_q || tags_rec_ready;
  wire tags_fix_due = (tags_fix_state_q == FIX_READ);
  wire tags_rpl_take = cq_rpl_valid && tags_out_free;
  wire tags_fix_read = tags_fix_due && tags_out_free && !cq_rpl_valid;
  wire tags_fresh_slot = tags_out_free && !cq_rpl_valid && !tags_fix_due;
  wire tags_pick_take = tags_fresh_slot && pick_found;
  wire tags_fast_take = tags_fresh_slot && !pick_found && fast_found;
  wire tags_read_en = tags_rpl_take || tags_fix_read || tags_pick_take || tags_fast_take;
  wire [TAG_W-1:0] tags_read_tag = tags_rpl_take ? cq_rpl_tag :
      tags_fix_read ? tags_fix_tag_q : tags_pick_take ? pick_tag : fast_tag;
  wire [CODE_W-1:0] tags_read_code = tags_pick_take ? code_pick : code_fast;

  // A fresh read with an error or abort flag is a fix pass and shows no
  // record. It goes back to the pending vector if a fix is under way.
  wire tags_read_fix = (tags_pick_take || tags_fast_take) && (tags_read_code != {CODE_W{1'b0}});
  wire tags_fix_start = tags_read_fix && (tags_fix_state_q == FIX_IDLE);
  wire tags_requeue = tags_read_fix && (tags_fix_state_q != FIX_IDLE);
  wire tags_read_final = tags_read_en && !tags_read_fix;

  // record tables
  wire tags_ra_wr_en = rdma_err_write || new_write;
  wire [RA_W-1:0] tags_ra_wr_data = {
    ev_rdma_sc, new_local_sqid, new_func, new_cid, new_cqid, new_sqid
  };
  wire [RA_W-1:0] tags_ra_wr_mask = rdma_err_write ? RA_SC_MASK : RA_STATIC_MASK;
  wire [TAG_W-1:0] tags_ra_wr_addr = rdma_err_write ? ev_rdma_tag : new_tag;
  wire [RA_W-1:0] tags_ra_rd_data;

  // A done or post writes the status table in the cycle it is taken at the
  // port, a cycle before the join sees it, so that its tag can be read in the
  // next cycle. The fixed status waits for a cycle without one.
  wire tags_be_write = be_done_valid && be_done_ready;
  wire tags_post_write = regs_post_valid && regs_post_ready;
  wire tags_rb_event = tags_be_write || tags_post_write;
  wire tags_fix_write = (tags_fix_state_q == FIX_WRITE) && !tags_rb_event;
  wire tags_rb_wr_en = tags_rb_event || tags_fix_write;
  wire [STATUS_W-1:0] tags_rb_wr_status = tags_be_write ? be_done_status :
      tags_post_write ? regs_post_status : tags_fix_status_q;
  wire [63:0] tags_rb_wr_dw = tags_be_write ? 64'd0 : {regs_post_dw1, regs_post_dw0};
  wire [TAG_W-1:0] tags_rb_wr_addr = tags_be_write ? be_done_tag :
      tags_post_write ? regs_post_tag : tags_fix_tag_q;
  wire [RB_W-1:0] tags_rb_rd_data;
  wire [SC_W-1:0] tags_rc_rd_data;

  nd_tags_table #(
      .WIDTH(RA_W),
      .DEPTH(NUM_TAGS)
  ) u_table_a (
      .clk    (clk),
      .wr_en  (tags_ra_wr_en),
      .wr_addr(tags_ra_wr_addr),
      .wr_data(tags_ra_wr_data),
      .wr_mask(tags_ra_wr_mask),
      .rd_en  (tags_read_en),
      .rd_addr(tags_read_tag),
      .rd_data(tags_ra_rd_data)
  );

  // The status and the two dwords sit in tables of their own, so that every
  // write is a whole word and no mask net reaches the pins of all the tiles.
  // One shared mask of the dwords fanned out to over 2,000 tile pins and
  // could not be buffered across the die.
  nd_tags_table #(
      .WIDTH(STATUS_W),
      .DEPTH(NUM_TAGS)
  ) u_table_b (
      .clk    (clk),
      .wr_en  (tags_rb_wr_en),
      .wr_addr(tags_rb_wr_addr),
      .wr_data(tags_rb_wr_status),
      .wr_mask({STATUS_W{1'b1}}),
      .rd_en  (tags_read_en),
      .rd_addr(tags_read_tag),
      .rd_data(tags_rb_rd_data[RB_STATUS_LSB+:STATUS_W])
  );

  nd_tags_table #(
      .WIDTH(64),
      .DEPTH(NUM_TAGS)
  ) u_table_d (
      .clk    (clk),
      .wr_en  (tags_rb_event),
      .wr_addr(tags_rb_wr_addr),
      .wr_data(tags_rb_wr_dw),
      .wr_mask({64{1'b1}}),
      .rd_en  (tags_read_en),
      .rd_addr(tags_read_tag),
      .rd_data(tags_rb_rd_data[RB_DW0_LSB+:64])
  );

  nd_tags_table #(
      .WIDTH(SC_W),
      .DEPTH(NUM_TAGS)
  ) u_table_c (
      .clk    (clk),
      .wr_en  (wdma_err_write),
      .wr_addr(ev_wdma_tag),
      .wr_data(ev_wdma_sc),
      .wr_mask({SC_W{1'b1}}),
      .rd_en  (tags_read_en),
      .rd_addr(tags_read_tag),
      .rd_data(tags_rc_rd_data)
  );

  // Record register. A record read at once on the data write response that
  // finished its tag, or released from its list wait, is marked due, because
  // its CQE address then has a bound from that response or release. A
  // released record that has lost two cycles on the way is also late.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_rec_valid_q  <= 1'b0;
      tags_rec_replay_q <= 1'b0;
      tags_rec_due_q    <= 1'b0;
      tags_rec_late_q   <= 1'b0;
      tags_rec_first_q  <= 1'b0;
      tags_rec_tag_q    <= {TAG_W{1'b0}};
    end else if (ctl_clear) begin
      tags_rec_valid_q <= 1'b0;
      tags_rec_first_q <= 1'b0;
    end else if (tags_read_final) begin
      tags_rec_valid_q  <= 1'b1;
      tags_rec_replay_q <= tags_rpl_take;
      tags_rec_due_q    <= (tags_fast_take && fast_data) || (tags_pick_take && pick_late);
      tags_rec_late_q   <= (tags_fast_take && fast_late) || (tags_pick_take && pick_late);
      tags_rec_first_q  <= 1'b1;
      tags_rec_tag_q    <= tags_read_tag;
    end else begin
      tags_rec_first_q <= 1'b0;
      if (tags_rec_ready) begin
        tags_rec_valid_q <= 1'b0;
      end
    end
  end

  // The flags of a fresh record are kept for its error event. A replay shows
  // the status fixed before its first showing.
  always @(posedge clk) begin
    if (tags_read_final && !tags_rpl_take) begin
      tags_rec_code_q <= tags_fix_read ? tags_fix_code_q : tags_read_code;
    end
  end

  // Fix pass: the table outputs of the fix read give the error codes in the
  // next cycle, the chosen status is registered, written when the status table
  // port is free, and the record is read again.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_fix_state_q <= FIX_IDLE;
    end else if (ctl_clear) begin
      tags_fix_state_q <= FIX_IDLE;
    end else begin
      case (tags_fix_state_q)
        FIX_IDLE: begin
          if (tags_fix_start) begin
            tags_fix_state_q <= FIX_CHOOSE;
          end
        end
        FIX_CHOOSE: begin
          tags_fix_state_q <= FIX_WRITE;
        end
        FIX_WRITE: begin
          if (tags_fix_write) begin
            tags_fix_state_q <= FIX_READ;
          end
        end
        default: begin
          if (tags_fix_read) begin
            tags_fix_state_q <= FIX_IDLE;
          end
        end
      endcase
    end
  end

  wire [STATUS_W-1:0] tags_fix_rdma_status = generic_status(tags_ra_rd_data[RA_SC_LSB+:SC_W]);
  wire [STATUS_W-1:0] tags_fix_wdma_status = generic_status(tags_rc_rd_data);
  wire [STATUS_W-1:0] tags_fix_req_status = generic_status(SC_ABORT_REQ);
  wire [STATUS_W-1:0] tags_fix_del_status = generic_status(SC_ABORT_SQ_DEL);

  // The fix registers follow every read while the stage is idle, so the late
  // fix decision only moves the state.
  always @(posedge clk) begin
    if (tags_fix_state_q == FIX_IDLE) begin
      tags_fix_tag_q  <= tags_read_tag;
      tags_fix_code_q <= tags_read_code;
      tags_fix_pick_q <= fix_pick(tags_read_code);
    end
    if (tags_fix_state_q == FIX_CHOOSE) begin
      tags_fix_status_q <= (tags_fix_rdma_status & {STATUS_W{tags_fix_pick_q[3]}}) |
          (tags_fix_wdma_status & {STATUS_W{tags_fix_pick_q[2]}}) |
          (tags_fix_req_status & {STATUS_W{tags_fix_pick_q[1]}}) |
          (tags_fix_del_status & {STATUS_W{tags_fix_pick_q[0]}});
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_requeue_valid_q <= 1'b0;
    end else if (ctl_clear) begin
      tags_requeue_valid_q <= 1'b0;
    end else begin
      tags_requeue_valid_q <= tags_requeue;
    end
  end

  always @(posedge clk) begin
    tags_requeue_tag_q <= tags_read_tag;
  end

  assign pick_take = tags_pick_take;
  assign fast_take = tags_fast_take;
  assign requeue_valid = tags_requeue_valid_q;
  assign requeue_tag = tags_requeue_tag_q;
  assign cq_rpl_ready = tags_out_free;

  assign tags_rec_valid = tags_rec_valid_q;
  assign tags_rec_replay = tags_rec_replay_q;
  assign tags_rec_due = tags_rec_due_q;
  assign tags_rec_late = tags_rec_late_q;
  assign tags_rec_tag = tags_rec_tag_q;
  assign tags_rec_sqid = tags_ra_rd_data[RA_SQID_LSB+:QID_W];
  assign tags_rec_cqid = tags_ra_rd_data[RA_CQID_LSB+:QID_W];
  assign tags_rec_cid = tags_ra_rd_data[RA_CID_LSB+:SQE_CID_W];
  assign tags_rec_local_sqid = tags_ra_rd_data[RA_LOCAL_LSB+:QID_W];
  assign tags_rec_status = tags_rb_rd_data[RB_STATUS_LSB+:STATUS_W];
  assign tags_rec_dw0 = tags_rb_rd_data[RB_DW0_LSB+:32];
  assign tags_rec_dw1 = tags_rb_rd_data[RB_DW1_LSB+:32];

  // Command error event, one cycle after the first showing of a fresh
  // record. It is registered because nd_regs queues it without a ready.
  wire tags_err_ev_fire = tags_rec_valid_q && tags_rec_first_q && !tags_rec_replay_q &&
      tags_rec_code_q[CODE_ERR];
  reg [EV_W-1:0] tags_err_ev_word;

  always @(*) begin
    tags_err_ev_word = {EV_W{1'b0}};
    tags_err_ev_word[EV_CODE_LSB+:EV_CODE_W] = EV_CMD_ERR;
    tags_err_ev_word[TAG_W-1:0] = tags_rec_tag_q;
    tags_err_ev_word[EV_FUNC_LSB+:FUNC_W] = tags_ra_rd_data[RA_FUNC_LSB+:FUNC_W];
    tags_err_ev_word[EVC_SQID_LSB+:QID_W] = tags_rec_sqid;
    tags_err_ev_word[EVC_CID_LSB+:SQE_CID_W] = tags_rec_cid;
    tags_err_ev_word[EVC_STATUS_LSB+:STATUS_W] = tags_rec_status;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_err_ev_valid_q <= 1'b0;
    end else begin
      tags_err_ev_valid_q <= tags_err_ev_fire;
    end
  end

  always @(posedge clk) begin
    if (tags_err_ev_fire) begin
      tags_err_ev_data_q <= tags_err_ev_word;
    end
  end

  assign tags_ev_valid = tags_err_ev_valid_q;
  assign tags_ev_data  = tags_err_ev_data_q;

endmodule
