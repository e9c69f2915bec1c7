// Command table and completion join. Flop vectors hold what each tag still
// waits for, so the join needs no table read: the cycle the last awaited
// event arrives, the table read starts with that tag and its output register
// is the completion record. Tags that finish while the read port is taken
// wait in a pending vector and leave in round-robin order, replays first.
// The error and abort flags of the record are looked up with the read and
// registered beside it, so no per-tag vector sits between a flop and a port.

module nd_tags_join (
    clk,
    rst_n,
    ctl_clear,
    ctl_abort_all,
    new_valid,
    new_grant,
    new_tag,
    new_sqid,
    new_cqid,
    new_cid,
    new_mb,
    new_be,
    new_mover,
    new_mark,
    new_mark_del,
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
    regs_xfer_start_valid,
    regs_xfer_start_tag,
    regs_xfer_start_d2h,
    rdma_fin_valid,
    rdma_fin_tag,
    rdma_fin_fw,
    rdma_fin_err,
    rdma_fin_sc,
    wdma_fin_valid,
    wdma_fin_tag,
    wdma_fin_fw,
    wdma_fin_err,
    wdma_fin_sc,
    mark_valid,
    mark_tag,
    mark_del,
    free_valid,
    free_tag,
    tags_rec_valid,
    tags_rec_ready,
    tags_rec_replay,
    tags_rec_tag,
    tags_rec_sqid,
    tags_rec_cqid,
    tags_rec_cid,
    tags_rec_status,
    tags_rec_dw0,
    tags_rec_dw1,
    cq_rpl_valid,
    cq_rpl_ready,
    cq_rpl_tag,
    tags_abort_vec,
    active_vec,
    live_any,
    hw_busy,
    tags_ev_valid,
    tags_ev_data
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire ctl_abort_all;
  input wire new_valid;
  output wire new_grant;
  input wire [TAG_W-1:0] new_tag;
  input wire [QID_W-1:0] new_sqid;
  input wire [QID_W-1:0] new_cqid;
  input wire [SQE_CID_W-1:0] new_cid;
  input wire new_mb;
  input wire new_be;
  input wire new_mover;
  input wire new_mark;
  input wire new_mark_del;
  input wire be_done_valid;
  output wire be_done_ready;
  input wire [TAG_W-1:0] be_done_tag;
  input wire [STATUS_W-1:0] be_done_status;
  input wire regs_post_valid;
  output wire regs_post_ready;
  input wire [TAG_W-1:0] regs_post_tag;
  input wire [31:0] regs_post_dw0;
  input wire [31:0] regs_post_dw1;
  input wire [STATUS_W-1:0] regs_post_status;
  input wire regs_xfer_start_valid;
  input wire [TAG_W-1:0] regs_xfer_start_tag;
  input wire regs_xfer_start_d2h;
  input wire rdma_fin_valid;
  input wire [TAG_W-1:0] rdma_fin_tag;
  input wire rdma_fin_fw;
  input wire rdma_fin_err;
  input wire [SC_W-1:0] rdma_fin_sc;
  input wire wdma_fin_valid;
  input wire [TAG_W-1:0] wdma_fin_tag;
  input wire wdma_fin_fw;
  input wire wdma_fin_err;
  input wire [SC_W-1:0] wdma_fin_sc;
  input wire mark_valid;
  input wire [TAG_W-1:0] mark_tag;
  input wire mark_del;
  input wire free_valid;
  input wire [TAG_W-1:0] free_tag;
  output wire tags_rec_valid;
  input wire tags_rec_ready;
  output wire tags_rec_replay;
  output wire [TAG_W-1:0] tags_rec_tag;
  output wire [QID_W-1:0] tags_rec_sqid;
  output wire [QID_W-1:0] tags_rec_cqid;
  output wire [SQE_CID_W-1:0] tags_rec_cid;
  output wire [STATUS_W-1:0] tags_rec_status;
  output wire [31:0] tags_rec_dw0;
  output wire [31:0] tags_rec_dw1;
  input wire cq_rpl_valid;
  output wire cq_rpl_ready;
  input wire [TAG_W-1:0] cq_rpl_tag;
  output wire [NUM_TAGS-1:0] tags_abort_vec;
  output wire [NUM_TAGS-1:0] active_vec;
  output wire live_any;
  output wire hw_busy;
  output wire tags_ev_valid;
  output wire [EV_W-1:0] tags_ev_data;

  // command error event payload
  localparam EVC_SQID_LSB = 16;
  localparam EVC_CID_LSB = 24;
  localparam EVC_STATUS_LSB = 40;

  localparam [NUM_TAGS-1:0] TAG_NONE = {NUM_TAGS{1'b0}};

  // record table: SQID, CQID, CID, rdma error code
  localparam RA_SQID_LSB = 0;
  localparam RA_CQID_LSB = RA_SQID_LSB + QID_W;
  localparam RA_CID_LSB = RA_CQID_LSB + QID_W;
  localparam RA_SC_LSB = RA_CID_LSB + SQE_CID_W;
  localparam RA_W = RA_SC_LSB + SC_W;
  localparam [RA_W-1:0] RA_STATIC_MASK = {{SC_W{1'b0}}, {(RA_SC_LSB) {1'b1}}};
  localparam [RA_W-1:0] RA_SC_MASK = {{SC_W{1'b1}}, {(RA_SC_LSB) {1'b0}}};

  // Status table: back end or firmware status, DW0, DW1. A back end done
  // writes DW0 and DW1 as zero, so the record needs no firmware flag.
  localparam RB_STATUS_LSB = 0;
  localparam RB_DW0_LSB = RB_STATUS_LSB + STATUS_W;
  localparam RB_DW1_LSB = RB_DW0_LSB + 32;
  localparam RB_W = RB_DW1_LSB + 32;

  // Record flags: an error with its source, else an abort with its kind.
  // CODE_SEL is the nd_wdma source for an error and the abort mark otherwise.
  localparam CODE_W = 3;
  localparam CODE_ERR = 2;
  localparam CODE_SEL = 1;
  localparam CODE_DEL = 0;

  // groups of the pending pick, as in nd_tags_pick
  localparam PICK_GROUP = (NUM_TAGS > 32) ? 32 : NUM_TAGS;
  localparam PICK_BIT_W = $clog2(PICK_GROUP);

  // one-hot decode of a tag, as a plain decoder rather than a shifter
  function [NUM_TAGS-1:0] tag_dec;
    input en;
    input [TAG_W-1:0] tag;
    integer index;
    begin
      for (index = 0; index < NUM_TAGS; index = index + 1) begin
        tag_dec[index] = en && (tag == index[TAG_W-1:0]);
      end
    end
  endfunction

  function hot_bit;
    input [NUM_TAGS-1:0] vec;
    input [NUM_TAGS-1:0] hot;
    begin
      hot_bit = |(vec & hot);
    end
  endfunction

  // The group part of the tag is a flop in nd_tags_pick and the bit comes
  // late from its search, so the group is selected first and the bit as a
  // one-hot.
  function pick_bit;
    input [NUM_TAGS-1:0] vec;
    input [TAG_W-1:0] tag;
    input [PICK_GROUP-1:0] onehot;
    reg [31:0] wide_tag;
    reg [PICK_GROUP-1:0] slice;
    begin
      wide_tag = {{(32 - TAG_W) {1'b0}}, tag};
      slice = vec[(wide_tag>>PICK_BIT_W)*PICK_GROUP+:PICK_GROUP];
      pick_bit = |(slice & onehot);
    end
  endfunction

  // flags after the events of this cycle, for a tag that finishes now
  function [CODE_W-1:0] code_after;
    input [CODE_W-1:0] code;
    input err_rdma;
    input err_wdma;
    input abort;
    input abort_del;
    begin
      if (code[CODE_ERR]) begin
        code_after = code;
      end else if (err_rdma || err_wdma) begin
        code_after = {1'b1, err_wdma && !err_rdma, 1'b0};
      end else if (code[CODE_SEL]) begin
        code_after = code;
      end else if (abort) begin
        code_after = {1'b0, 1'b1, abort_del};
      end else begin
        code_after = code;
      end
    end
  endfunction

  // one-hot choice of the record status: nd_rdma error, nd_wdma error, abort,
  // SQ deletion abort, back end or firmware status
  function [4:0] status_pick;
    input [CODE_W-1:0] code;
    begin
      status_pick = {
        code[CODE_ERR] && !code[CODE_SEL],
        code[CODE_ERR] && code[CODE_SEL],
        !code[CODE_ERR] && code[CODE_SEL] && !code[CODE_DEL],
        !code[CODE_ERR] && code[CODE_SEL] && code[CODE_DEL],
        !code[CODE_ERR] && !code[CODE_SEL]
      };
    end
  endfunction

  function [STATUS_W-1:0] generic_status;
    input [SC_W-1:0] sc;
    begin
      generic_status = {{(STATUS_W - SC_W) {1'b0}}, sc};
    end
  endfunction

  reg tags_run_q;

  // per-tag state
  reg [NUM_TAGS-1:0] tags_join_live_q;
  reg [NUM_TAGS-1:0] tags_join_wait_be_q;
  reg [NUM_TAGS-1:0] tags_join_wait_mover_q;
  reg [NUM_TAGS-1:0] tags_join_wait_post_q;
  reg [NUM_TAGS-1:0] tags_join_xfer_h2d_q;
  reg [NUM_TAGS-1:0] tags_join_xfer_d2h_q;
  reg [NUM_TAGS-1:0] tags_join_abort_q;
  reg [NUM_TAGS-1:0] tags_join_abort_del_q;
  reg [NUM_TAGS-1:0] tags_join_err_q;
  reg [NUM_TAGS-1:0] tags_join_err_wdma_q;
  reg [NUM_TAGS-1:0] tags_join_pend_q;

  // Any live tag, and any live tag not held by firmware, reduced from the
  // next state. The reduction spans the whole vector, so it ends in a flop
  // rather than at the idle ports.
  reg tags_live_any_q;
  reg tags_hw_live_q;

  // record output
  reg tags_rec_valid_q;
  reg tags_rec_replay_q;
  reg tags_rec_first_q;
  reg [TAG_W-1:0] tags_rec_tag_q;
  reg [CODE_W-1:0] tags_rec_code_q;
  reg [4:0] tags_rec_pick_q;

  // command error event
  reg tags_err_ev_valid_q;
  reg [EV_W-1:0] tags_err_ev_data_q;

  // Events from other units are registered, their tags already decoded, before
  // they meet the per-tag vectors. The decode registers load on every cycle and
  // count only with their valid bit. The controller abort is delayed with them,
  // so that it still marks exactly the commands whose last event came later.
  reg tags_ev_abort_all_q;
  reg tags_grant_q;
  reg tags_ev_be_valid_q;
  reg [TAG_W-1:0] tags_ev_be_tag_q;
  reg [STATUS_W-1:0] tags_ev_be_status_q;
  reg [NUM_TAGS-1:0] tags_ev_be_hot_q;
  reg tags_ev_post_valid_q;
  reg [TAG_W-1:0] tags_ev_post_tag_q;
  reg [31:0] tags_ev_post_dw0_q;
  reg [31:0] tags_ev_post_dw1_q;
  reg [STATUS_W-1:0] tags_ev_post_status_q;
  reg [NUM_TAGS-1:0] tags_ev_post_hot_q;
  reg tags_ev_xfer_valid_q;
  reg [TAG_W-1:0] tags_ev_xfer_tag_q;
  reg tags_ev_xfer_d2h_q;
  reg tags_ev_rdma_valid_q;
  reg [TAG_W-1:0] tags_ev_rdma_tag_q;
  reg tags_ev_rdma_fw_q;
  reg tags_ev_rdma_err_q;
  reg [SC_W-1:0] tags_ev_rdma_sc_q;
  reg [NUM_TAGS-1:0] tags_ev_rdma_hot_q;
  reg tags_ev_wdma_valid_q;
  reg [TAG_W-1:0] tags_ev_wdma_tag_q;
  reg tags_ev_wdma_fw_q;
  reg tags_ev_wdma_err_q;
  reg [SC_W-1:0] tags_ev_wdma_sc_q;
  reg [NUM_TAGS-1:0] tags_ev_wdma_hot_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_ev_abort_all_q  <= 1'b0;
      tags_ev_be_valid_q   <= 1'b0;
      tags_ev_post_valid_q <= 1'b0;
      tags_ev_xfer_valid_q <= 1'b0;
      tags_ev_rdma_valid_q <= 1'b0;
      tags_ev_wdma_valid_q <= 1'b0;
      tags_grant_q         <= 1'b1;
    end else if (ctl_clear) begin
      tags_ev_abort_all_q  <= 1'b0;
      tags_ev_be_valid_q   <= 1'b0;
      tags_ev_post_valid_q <= 1'b0;
      tags_ev_xfer_valid_q <= 1'b0;
      tags_ev_rdma_valid_q <= 1'b0;
      tags_ev_wdma_valid_q <= 1'b0;
      tags_grant_q         <= 1'b1;
    end else begin
      tags_ev_abort_all_q  <= ctl_abort_all;
      tags_ev_be_valid_q   <= be_done_valid;
      tags_ev_post_valid_q <= regs_post_valid && regs_post_ready;
      tags_ev_xfer_valid_q <= regs_xfer_start_valid;
      tags_ev_rdma_valid_q <= rdma_fin_valid;
      tags_ev_wdma_valid_q <= wdma_fin_valid;
      tags_grant_q         <= !(rdma_fin_valid && rdma_fin_err);
    end
  end

  always @(posedge clk) begin
    tags_ev_be_tag_q      <= be_done_tag;
    tags_ev_be_status_q   <= be_done_status;
    tags_ev_be_hot_q      <= tag_dec(1'b1, be_done_tag);
    tags_ev_post_tag_q    <= regs_post_tag;
    tags_ev_post_dw0_q    <= regs_post_dw0;
    tags_ev_post_dw1_q    <= regs_post_dw1;
    tags_ev_post_status_q <= regs_post_status;
    tags_ev_post_hot_q    <= tag_dec(1'b1, regs_post_tag);
    tags_ev_xfer_tag_q    <= regs_xfer_start_tag;
    tags_ev_xfer_d2h_q    <= regs_xfer_start_d2h;
    tags_ev_rdma_tag_q    <= rdma_fin_tag;
    tags_ev_rdma_fw_q     <= rdma_fin_fw;
    tags_ev_rdma_err_q    <= rdma_fin_err;
    tags_ev_rdma_sc_q     <= rdma_fin_sc;
    tags_ev_rdma_hot_q    <= tag_dec(1'b1, rdma_fin_tag);
    tags_ev_wdma_tag_q    <= wdma_fin_tag;
    tags_ev_wdma_fw_q     <= wdma_fin_fw;
    tags_ev_wdma_err_q    <= wdma_fin_err;
    tags_ev_wdma_sc_q     <= wdma_fin_sc;
    tags_ev_wdma_hot_q    <= tag_dec(1'b1, wdma_fin_tag);
  end

  // event strobes
  wire tags_new_grant = !(tags_ev_rdma_valid_q && tags_ev_rdma_err_q);
  wire tags_post_fire = tags_ev_post_valid_q;
  wire tags_new_write = new_valid && tags_new_grant;
  wire tags_rdma_err_write = tags_ev_rdma_valid_q && tags_ev_rdma_err_q &&
      !tags_join_err_q[tags_ev_rdma_tag_q];
  wire tags_wdma_err_write = tags_ev_wdma_valid_q && tags_ev_wdma_err_q &&
      !tags_join_err_q[tags_ev_wdma_tag_q];

  wire tags_rdma_hw = tags_ev_rdma_valid_q && !tags_ev_rdma_fw_q;
  wire tags_rdma_fw = tags_ev_rdma_valid_q && tags_ev_rdma_fw_q;
  wire tags_wdma_hw = tags_ev_wdma_valid_q && !tags_ev_wdma_fw_q;
  wire tags_wdma_fw = tags_ev_wdma_valid_q && tags_ev_wdma_fw_q;

  wire [NUM_TAGS-1:0] tags_new_dec = tag_dec(tags_new_write, new_tag);
  wire [NUM_TAGS-1:0] tags_be_dec = tags_ev_be_hot_q & {NUM_TAGS{tags_ev_be_valid_q}};
  wire [NUM_TAGS-1:0] tags_post_dec = tags_ev_post_hot_q & {NUM_TAGS{tags_post_fire}};
  wire [NUM_TAGS-1:0] tags_rdma_dec = tags_ev_rdma_hot_q & {NUM_TAGS{tags_rdma_hw}};
  wire [NUM_TAGS-1:0] tags_rdma_fw_dec = tags_ev_rdma_hot_q & {NUM_TAGS{tags_rdma_fw}};
  wire [NUM_TAGS-1:0] tags_wdma_dec = tags_ev_wdma_hot_q & {NUM_TAGS{tags_wdma_hw}};
  wire [NUM_TAGS-1:0] tags_wdma_fw_dec = tags_ev_wdma_hot_q & {NUM_TAGS{tags_wdma_fw}};
  wire [NUM_TAGS-1:0] tags_xfer_h2d_dec = tag_dec(
      tags_ev_xfer_valid_q && !tags_ev_xfer_d2h_q, tags_ev_xfer_tag_q
  );
  wire [NUM_TAGS-1:0] tags_xfer_d2h_dec = tag_dec(
      tags_ev_xfer_valid_q && tags_ev_xfer_d2h_q, tags_ev_xfer_tag_q
  );
  wire [NUM_TAGS-1:0] tags_rdma_err_dec = tags_ev_rdma_hot_q &
      {NUM_TAGS{tags_ev_rdma_valid_q && tags_ev_rdma_err_q}};
  wire [NUM_TAGS-1:0] tags_wdma_err_dec = tags_ev_wdma_hot_q &
      {NUM_TAGS{tags_ev_wdma_valid_q && tags_ev_wdma_err_q}};
  wire [NUM_TAGS-1:0] tags_mark_dec = tag_dec(mark_valid, mark_tag);
  wire [NUM_TAGS-1:0] tags_keep = ~tag_dec(free_valid, free_tag);

  // join, with the free mask applied last, to keep it off the finish path
  wire [NUM_TAGS-1:0] tags_wait_be_left = tags_join_wait_be_q & ~tags_be_dec;
  wire [NUM_TAGS-1:0] tags_wait_mover_left = tags_join_wait_mover_q & ~tags_rdma_dec &
      ~tags_wdma_dec;
  wire [NUM_TAGS-1:0] tags_wait_post_left = tags_join_wait_post_q & ~tags_post_dec;
  wire [NUM_TAGS-1:0] tags_wait_be_set = tags_wait_be_left | (tags_new_dec & {NUM_TAGS{new_be}});
  wire [NUM_TAGS-1:0] tags_wait_mover_set = tags_wait_mover_left |
      (tags_new_dec & {NUM_TAGS{new_mover}});
  wire [NUM_TAGS-1:0] tags_wait_post_set = tags_wait_post_left |
      (tags_new_dec & {NUM_TAGS{new_mb}});
  wire [NUM_TAGS-1:0] tags_xfer_h2d_set = (tags_join_xfer_h2d_q & ~tags_rdma_fw_dec) |
      tags_xfer_h2d_dec;
  wire [NUM_TAGS-1:0] tags_xfer_d2h_set = (tags_join_xfer_d2h_q & ~tags_wdma_fw_dec) |
      tags_xfer_d2h_dec;
  wire [NUM_TAGS-1:0] tags_wait_be_next = tags_wait_be_set & tags_keep;
  wire [NUM_TAGS-1:0] tags_wait_mover_next = tags_wait_mover_set & tags_keep;
  wire [NUM_TAGS-1:0] tags_wait_post_next = tags_wait_post_set & tags_keep;
  wire [NUM_TAGS-1:0] tags_xfer_h2d_next = tags_xfer_h2d_set & tags_keep;
  wire [NUM_TAGS-1:0] tags_xfer_d2h_next = tags_xfer_d2h_set & tags_keep;
  wire [NUM_TAGS-1:0] tags_live_next = (tags_join_live_q | tags_new_dec) & tags_keep;
  wire [NUM_TAGS-1:0] tags_waiting = tags_join_wait_be_q | tags_join_wait_mover_q |
      tags_join_wait_post_q | tags_join_xfer_h2d_q | tags_join_xfer_d2h_q;
  wire [NUM_TAGS-1:0] tags_active = tags_join_live_q & tags_waiting;
  // A new entry always takes a tag that is not live, so its wait bits never
  // meet an active tag and stay out of the finish.
  wire [NUM_TAGS-1:0] tags_waiting_left = tags_wait_be_left | tags_wait_mover_left |
      tags_wait_post_left | tags_xfer_h2d_set | tags_xfer_d2h_set;
  wire [NUM_TAGS-1:0] tags_finish_set = tags_active & ~tags_waiting_left;
  wire [NUM_TAGS-1:0] tags_finish = tags_finish_set & tags_keep;

  // error and abort marks
  wire [NUM_TAGS-1:0] tags_err_set = (tags_rdma_err_dec | tags_wdma_err_dec) & tags_active & ~tags_join_err_q;
  wire [NUM_TAGS-1:0] tags_err_next = (tags_join_err_q | tags_err_set) & tags_keep;
  wire [NUM_TAGS-1:0] tags_err_wdma_next = ((tags_join_err_q & tags_join_err_wdma_q) |
      (tags_err_set & tags_wdma_err_dec & ~tags_rdma_err_dec)) & tags_keep;
  wire [NUM_TAGS-1:0] tags_abort_all_set = {NUM_TAGS{tags_ev_abort_all_q}} & tags_active;
  wire [NUM_TAGS-1:0] tags_abort_scan_set = tags_mark_dec & tags_active;
  wire [NUM_TAGS-1:0] tags_abort_new_set = tags_new_dec & {NUM_TAGS{new_mark}};
  wire [NUM_TAGS-1:0] tags_abort_del_set = tags_abort_all_set |
      (tags_abort_scan_set & {NUM_TAGS{mark_del}}) |
      (tags_abort_new_set & {NUM_TAGS{new_mark_del}});
  wire [NUM_TAGS-1:0] tags_abort_next = (tags_join_abort_q | tags_abort_all_set |
      tags_abort_scan_set | tags_abort_new_set) & tags_keep;
  wire [NUM_TAGS-1:0] tags_abort_del_next = ((tags_join_abort_q & tags_join_abort_del_q) |
      (~tags_join_abort_q & tags_abort_del_set)) & tags_keep;

  // finishing event that can take the read port at once
  // A tag freed in this cycle is compared by number rather than by its decode.
  wire tags_free_be = free_valid && (free_tag == tags_ev_be_tag_q);
  wire tags_free_rdma = free_valid && (free_tag == tags_ev_rdma_tag_q);
  wire tags_free_wdma = free_valid && (free_tag == tags_ev_wdma_tag_q);
  wire tags_free_post = free_valid && (free_tag == tags_ev_post_tag_q);
  wire tags_finish_be = |(tags_finish_set & tags_be_dec) && !tags_free_be;
  wire tags_finish_rdma = |(tags_finish_set & tags_ev_rdma_hot_q &
      {NUM_TAGS{tags_ev_rdma_valid_q}}) && !tags_free_rdma;
  wire tags_finish_wdma = |(tags_finish_set & tags_ev_wdma_hot_q &
      {NUM_TAGS{tags_ev_wdma_valid_q}}) && !tags_free_wdma;
  wire tags_finish_post = |(tags_finish_set & tags_post_dec) && !tags_free_post;
  wire tags_fast_found = tags_finish_be || tags_finish_rdma || tags_finish_wdma || tags_finish_post;
  wire [TAG_W-1:0] tags_fast_tag = tags_finish_be ? tags_ev_be_tag_q :
      tags_finish_rdma ? tags_ev_rdma_tag_q : tags_finish_wdma ? tags_ev_wdma_tag_q :
      tags_ev_post_tag_q;

  // The fast tag is cleared from the pending vector through the event decoders,
  // to keep a decoder off the end of the finish path.
  wire [NUM_TAGS-1:0] tags_fast_dec = tags_finish_be ? tags_be_dec :
      tags_finish_rdma ? (tags_rdma_dec | tags_rdma_fw_dec) :
      tags_finish_wdma ? (tags_wdma_dec | tags_wdma_fw_dec) : tags_post_dec;

  // record flags of every read candidate
  wire [NUM_TAGS-1:0] tags_code_err = tags_join_err_q;
  wire [NUM_TAGS-1:0] tags_code_sel = (tags_join_err_q & tags_join_err_wdma_q) |
      (~tags_join_err_q & tags_join_abort_q);
  wire [NUM_TAGS-1:0] tags_code_del = ~tags_join_err_q & tags_join_abort_q & tags_join_abort_del_q;
  wire tags_rdma_err_now = tags_ev_rdma_valid_q && tags_ev_rdma_err_q;
  wire tags_wdma_err_now = tags_ev_wdma_valid_q && tags_ev_wdma_err_q;

  wire [CODE_W-1:0] tags_code_be = code_after(
      {
        hot_bit(tags_code_err, tags_ev_be_hot_q),
        hot_bit(tags_code_sel, tags_ev_be_hot_q),
        hot_bit(tags_code_del, tags_ev_be_hot_q)
      },
      tags_rdma_err_now && (tags_ev_rdma_tag_q == tags_ev_be_tag_q),
      tags_wdma_err_now && (tags_ev_wdma_tag_q == tags_ev_be_tag_q),
      tags_ev_abort_all_q || (mark_valid && mark_tag == tags_ev_be_tag_q),
      tags_ev_abort_all_q || (mark_valid && mark_del && mark_tag == tags_ev_be_tag_q)
  );
  wire [CODE_W-1:0] tags_code_rdma = code_after(
      {
        hot_bit(tags_code_err, tags_ev_rdma_hot_q),
        hot_bit(tags_code_sel, tags_ev_rdma_hot_q),
        hot_bit(tags_code_del, tags_ev_rdma_hot_q)
      },
      tags_rdma_err_now,
      tags_wdma_err_now && (tags_ev_wdma_tag_q == tags_ev_rdma_tag_q),
      tags_ev_abort_all_q || (mark_valid && mark_tag == tags_ev_rdma_tag_q),
      tags_ev_abort_all_q || (mark_valid && mark_del && mark_tag == tags_ev_rdma_tag_q)
  );
  wire [CODE_W-1:0] tags_code_wdma = code_after(
      {
        hot_bit(tags_code_err, tags_ev_wdma_hot_q),
        hot_bit(tags_code_sel, tags_ev_wdma_hot_q),
        hot_bit(tags_code_del, tags_ev_wdma_hot_q)
      },
      tags_rdma_err_now && (tags_ev_rdma_tag_q == tags_ev_wdma_tag_q),
      tags_wdma_err_now,
      tags_ev_abort_all_q || (mark_valid && mark_tag == tags_ev_wdma_tag_q),
      tags_ev_abort_all_q || (mark_valid && mark_del && mark_tag == tags_ev_wdma_tag_q)
  );
  wire [CODE_W-1:0] tags_code_post = code_after(
      {
        hot_bit(tags_code_err, tags_ev_post_hot_q),
        hot_bit(tags_code_sel, tags_ev_post_hot_q),
        hot_bit(tags_code_del, tags_ev_post_hot_q)
      },
      tags_rdma_err_now && (tags_ev_rdma_tag_q == tags_ev_post_tag_q),
      tags_wdma_err_now && (tags_ev_wdma_tag_q == tags_ev_post_tag_q),
      tags_ev_abort_all_q || (mark_valid && mark_tag == tags_ev_post_tag_q),
      tags_ev_abort_all_q || (mark_valid && mark_del && mark_tag == tags_ev_post_tag_q)
  );
  wire [CODE_W-1:0] tags_code_fast = tags_finish_be ? tags_code_be :
      tags_finish_rdma ? tags_code_rdma : tags_finish_wdma ? tags_code_wdma : tags_code_post;

  // pending records
  wire tags_pick_found;
  wire [TAG_W-1:0] tags_pick_tag;
  wire [PICK_GROUP-1:0] tags_pick_onehot;
  wire tags_pick_take;

  nd_tags_pick #(
      .NUM_TAGS(NUM_TAGS)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .clr    (ctl_clear),
      .req    (tags_join_pend_q),
      .req_new(tags_finish_set),
      .take   (tags_pick_take),
      .found  (tags_pick_found),
      .index  (tags_pick_tag),
      .onehot (tags_pick_onehot)
  );

  // table read arbitration
  wire tags_out_free = !tags_rec_valid_q || tags_rec_ready;
  wire tags_rpl_take = cq_rpl_valid && tags_out_free;
  wire tags_fresh_slot = tags_out_free && !cq_rpl_valid;
  assign tags_pick_take = tags_fresh_slot && tags_pick_found;
  wire tags_fast_take = tags_fresh_slot && !tags_pick_found && tags_fast_found;
  wire tags_read_en = tags_rpl_take || tags_pick_take || tags_fast_take;
  wire [TAG_W-1:0] tags_read_tag = tags_rpl_take ? cq_rpl_tag :
      tags_pick_take ? tags_pick_tag : tags_fast_tag;
  wire [NUM_TAGS-1:0] tags_take_dec = tag_dec(
      tags_pick_take, tags_pick_tag
  ) | (tags_fast_take ? tags_fast_dec : TAG_NONE);
  wire [NUM_TAGS-1:0] tags_pend_next = (tags_join_pend_q | tags_finish) & ~tags_take_dec & tags_keep;

  // A replayed or pending tag has finished in an earlier cycle, so its flags
  // are final in the flops.
  wire [CODE_W-1:0] tags_code_rpl = {
    tags_code_err[cq_rpl_tag], tags_code_sel[cq_rpl_tag], tags_code_del[cq_rpl_tag]
  };
  wire [CODE_W-1:0] tags_code_pick = {
    pick_bit(tags_code_err, tags_pick_tag, tags_pick_onehot),
    pick_bit(tags_code_sel, tags_pick_tag, tags_pick_onehot),
    pick_bit(tags_code_del, tags_pick_tag, tags_pick_onehot)
  };
  wire [CODE_W-1:0] tags_read_code = tags_rpl_take ? tags_code_rpl :
      tags_pick_take ? tags_code_pick : tags_code_fast;

  // Table bypass hits are compared for every candidate and chosen like the
  // address, to keep the compare off the end of the finish path.
  wire [5:0] tags_hit_a = {
    tags_rdma_err_write ? (cq_rpl_tag == tags_ev_rdma_tag_q) : (cq_rpl_tag == new_tag),
    tags_rdma_err_write ? (tags_pick_tag == tags_ev_rdma_tag_q) : (tags_pick_tag == new_tag),
    tags_rdma_err_write ? (tags_ev_be_tag_q == tags_ev_rdma_tag_q) : (tags_ev_be_tag_q == new_tag),
    tags_rdma_err_write ? 1'b1 : (tags_ev_rdma_tag_q == new_tag),
    tags_rdma_err_write ? (tags_ev_wdma_tag_q == tags_ev_rdma_tag_q) : (tags_ev_wdma_tag_q == new_tag),
    tags_rdma_err_write ? (tags_ev_post_tag_q == tags_ev_rdma_tag_q) : (tags_ev_post_tag_q == new_tag)
  };
  wire [5:0] tags_hit_b = {
    tags_ev_be_valid_q ? (cq_rpl_tag == tags_ev_be_tag_q) : (cq_rpl_tag == tags_ev_post_tag_q),
    tags_ev_be_valid_q ? (tags_pick_tag == tags_ev_be_tag_q) :
        (tags_pick_tag == tags_ev_post_tag_q),
    tags_ev_be_valid_q ? 1'b1 : (tags_ev_be_tag_q == tags_ev_post_tag_q),
    tags_ev_be_valid_q ? (tags_ev_rdma_tag_q == tags_ev_be_tag_q) :
        (tags_ev_rdma_tag_q == tags_ev_post_tag_q),
    tags_ev_be_valid_q ? (tags_ev_wdma_tag_q == tags_ev_be_tag_q) :
        (tags_ev_wdma_tag_q == tags_ev_post_tag_q),
    tags_ev_be_valid_q ? (tags_ev_post_tag_q == tags_ev_be_tag_q) : 1'b1
  };
  wire [5:0] tags_hit_c = {
    cq_rpl_tag == tags_ev_wdma_tag_q,
    tags_pick_tag == tags_ev_wdma_tag_q,
    tags_ev_be_tag_q == tags_ev_wdma_tag_q,
    tags_ev_rdma_tag_q == tags_ev_wdma_tag_q,
    1'b1,
    tags_ev_post_tag_q == tags_ev_wdma_tag_q
  };
  wire [5:0] tags_read_sel = {
    tags_rpl_take,
    tags_pick_take,
    tags_fast_take && tags_finish_be,
    tags_fast_take && !tags_finish_be && tags_finish_rdma,
    tags_fast_take && !tags_finish_be && !tags_finish_rdma && tags_finish_wdma,
    tags_fast_take && !tags_finish_be && !tags_finish_rdma && !tags_finish_wdma
  };
  wire tags_read_hit_a = |(tags_hit_a & tags_read_sel);
  wire tags_read_hit_b = |(tags_hit_b & tags_read_sel);
  wire tags_read_hit_c = |(tags_hit_c & tags_read_sel);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_run_q <= 1'b0;
    end else begin
      tags_run_q <= 1'b1;
    end
  end

  // per-tag state update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_join_live_q       <= TAG_NONE;
      tags_join_wait_be_q    <= TAG_NONE;
      tags_join_wait_mover_q <= TAG_NONE;
      tags_join_wait_post_q  <= TAG_NONE;
      tags_join_xfer_h2d_q   <= TAG_NONE;
      tags_join_xfer_d2h_q   <= TAG_NONE;
      tags_join_abort_q      <= TAG_NONE;
      tags_join_abort_del_q  <= TAG_NONE;
      tags_join_err_q        <= TAG_NONE;
      tags_join_err_wdma_q   <= TAG_NONE;
      tags_join_pend_q       <= TAG_NONE;
      tags_live_any_q        <= 1'b0;
      tags_hw_live_q         <= 1'b0;
    end else if (ctl_clear) begin
      tags_join_live_q       <= TAG_NONE;
      tags_join_wait_be_q    <= TAG_NONE;
      tags_join_wait_mover_q <= TAG_NONE;
      tags_join_wait_post_q  <= TAG_NONE;
      tags_join_xfer_h2d_q   <= TAG_NONE;
      tags_join_xfer_d2h_q   <= TAG_NONE;
      tags_join_abort_q      <= TAG_NONE;
      tags_join_abort_del_q  <= TAG_NONE;
      tags_join_err_q        <= TAG_NONE;
      tags_join_err_wdma_q   <= TAG_NONE;
      tags_join_pend_q       <= TAG_NONE;
      tags_live_any_q        <= 1'b0;
      tags_hw_live_q         <= 1'b0;
    end else begin
      tags_join_live_q       <= tags_live_next;
      tags_join_wait_be_q    <= tags_wait_be_next;
      tags_join_wait_mover_q <= tags_wait_mover_next;
      tags_join_wait_post_q  <= tags_wait_post_next;
      tags_join_xfer_h2d_q   <= tags_xfer_h2d_next;
      tags_join_xfer_d2h_q   <= tags_xfer_d2h_next;
      tags_join_abort_q      <= tags_abort_next;
      tags_join_abort_del_q  <= tags_abort_del_next;
      tags_join_err_q        <= tags_err_next;
      tags_join_err_wdma_q   <= tags_err_wdma_next;
      tags_join_pend_q       <= tags_pend_next;
      tags_live_any_q        <= |tags_live_next;
      tags_hw_live_q         <= |(tags_live_next & ~tags_wait_post_next);
    end
  end

  // record tables
  wire tags_ra_wr_en = tags_rdma_err_write || tags_new_write;
  wire [RA_W-1:0] tags_ra_wr_data = {tags_ev_rdma_sc_q, new_cid, new_cqid, new_sqid};
  wire [RA_W-1:0] tags_ra_wr_mask = tags_rdma_err_write ? RA_SC_MASK : RA_STATIC_MASK;
  wire [TAG_W-1:0] tags_ra_wr_addr = tags_rdma_err_write ? tags_ev_rdma_tag_q : new_tag;
  wire [RA_W-1:0] tags_ra_rd_data;
  wire tags_rb_wr_en = tags_ev_be_valid_q || tags_post_fire;
  wire [RB_W-1:0] tags_rb_wr_data = tags_ev_be_valid_q ? {64'd0, tags_ev_be_status_q} :
      {tags_ev_post_dw1_q, tags_ev_post_dw0_q, tags_ev_post_status_q};
  wire [TAG_W-1:0] tags_rb_wr_addr = tags_ev_be_valid_q ? tags_ev_be_tag_q : tags_ev_post_tag_q;
  wire [RB_W-1:0] tags_rb_rd_data;
  wire [SC_W-1:0] tags_rc_rd_data;

  // A new entry never meets a read, because it takes a tag that is not live,
  // so only the nd_rdma error code has a bypass.
  nd_tags_table #(
      .WIDTH (RA_W),
      .DEPTH (NUM_TAGS),
      .BYPASS(RA_SC_MASK)
  ) u_table_a (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (tags_ra_wr_en),
      .wr_addr(tags_ra_wr_addr),
      .wr_data(tags_ra_wr_data),
      .wr_mask(tags_ra_wr_mask),
      .rd_en  (tags_read_en),
      .rd_addr(tags_read_tag),
      .rd_hit (tags_read_hit_a),
      .rd_data(tags_ra_rd_data)
  );

  nd_tags_table #(
      .WIDTH(RB_W),
      .DEPTH(NUM_TAGS)
  ) u_table_b (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (tags_rb_wr_en),
      .wr_addr(tags_rb_wr_addr),
      .wr_data(tags_rb_wr_data),
      .wr_mask({RB_W{1'b1}}),
      .rd_en  (tags_read_en),
      .rd_addr(tags_read_tag),
      .rd_hit (tags_read_hit_b),
      .rd_data(tags_rb_rd_data)
  );

  nd_tags_table #(
      .WIDTH(SC_W),
      .DEPTH(NUM_TAGS)
  ) u_table_c (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (tags_wdma_err_write),
      .wr_addr(tags_ev_wdma_tag_q),
      .wr_data(tags_ev_wdma_sc_q),
      .wr_mask({SC_W{1'b1}}),
      .rd_en  (tags_read_en),
      .rd_addr(tags_read_tag),
      .rd_hit (tags_read_hit_c),
      .rd_data(tags_rc_rd_data)
  );

  // record register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_rec_valid_q  <= 1'b0;
      tags_rec_replay_q <= 1'b0;
      tags_rec_first_q  <= 1'b0;
      tags_rec_tag_q    <= {TAG_W{1'b0}};
    end else if (ctl_clear) begin
      tags_rec_valid_q <= 1'b0;
      tags_rec_first_q <= 1'b0;
    end else if (tags_read_en) begin
      tags_rec_valid_q  <= 1'b1;
      tags_rec_replay_q <= tags_rpl_take;
      tags_rec_first_q  <= 1'b1;
      tags_rec_tag_q    <= tags_read_tag;
    end else begin
      tags_rec_first_q <= 1'b0;
      if (tags_rec_ready) begin
        tags_rec_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (tags_read_en) begin
      tags_rec_code_q <= tags_read_code;
      tags_rec_pick_q <= status_pick(tags_read_code);
    end
  end

  // final status: transfer error, then abort, then back end or firmware
  wire tags_rec_err = tags_rec_code_q[CODE_ERR];
  wire tags_rec_err_wdma = tags_rec_code_q[CODE_SEL];
  wire [SC_W-1:0] tags_rec_err_sc = tags_rec_err_wdma ? tags_rc_rd_data : tags_ra_rd_data[RA_SC_LSB+:SC_W];
  wire [STATUS_W-1:0] tags_rec_err_status = generic_status(tags_rec_err_sc);
  wire [STATUS_W-1:0] tags_rec_done_status = tags_rb_rd_data[RB_STATUS_LSB+:STATUS_W];

  // The status is an AND-OR of the table outputs with registered choices,
  // because it leaves the unit straight from the RAM.
  wire [STATUS_W-1:0] tags_rec_rdma_status = generic_status(tags_ra_rd_data[RA_SC_LSB+:SC_W]);
  wire [STATUS_W-1:0] tags_rec_wdma_status = generic_status(tags_rc_rd_data);
  wire [STATUS_W-1:0] tags_rec_req_status = generic_status(SC_ABORT_REQ);
  wire [STATUS_W-1:0] tags_rec_del_status = generic_status(SC_ABORT_SQ_DEL);
  wire [STATUS_W-1:0] tags_rec_final_status = (tags_rec_rdma_status & {STATUS_W{tags_rec_pick_q[4]}}) |
      (tags_rec_wdma_status & {STATUS_W{tags_rec_pick_q[3]}}) |
      (tags_rec_req_status & {STATUS_W{tags_rec_pick_q[2]}}) |
      (tags_rec_del_status & {STATUS_W{tags_rec_pick_q[1]}}) |
      (tags_rec_done_status & {STATUS_W{tags_rec_pick_q[0]}});

  // An nd_rdma error takes the port of the record table. The grant leaves
  // from a copy of that condition in a flop of its own, because the one the
  // join uses drives every tag's new-entry decode.
  assign new_grant = tags_grant_q;
  assign be_done_ready = rst_n;
  assign regs_post_ready = tags_run_q && !be_done_valid;
  assign cq_rpl_ready = tags_out_free;

  assign tags_rec_valid = tags_rec_valid_q;
  assign tags_rec_replay = tags_rec_replay_q;
  assign tags_rec_tag = tags_rec_tag_q;
  assign tags_rec_sqid = tags_ra_rd_data[RA_SQID_LSB+:QID_W];
  assign tags_rec_cqid = tags_ra_rd_data[RA_CQID_LSB+:QID_W];
  assign tags_rec_cid = tags_ra_rd_data[RA_CID_LSB+:SQE_CID_W];
  assign tags_rec_status = tags_rec_final_status;
  assign tags_rec_dw0 = tags_rb_rd_data[RB_DW0_LSB+:32];
  assign tags_rec_dw1 = tags_rb_rd_data[RB_DW1_LSB+:32];

  // Command error event, one cycle after the first showing of a fresh
  // record. It is registered because nd_regs queues it without a ready.
  wire tags_err_ev_fire = tags_rec_valid_q && tags_rec_first_q && !tags_rec_replay_q && tags_rec_err;
  reg [EV_W-1:0] tags_err_ev_word;

  always @(*) begin
    tags_err_ev_word = {EV_W{1'b0}};
    tags_err_ev_word[EV_CODE_LSB+:EV_CODE_W] = EV_CMD_ERR;
    tags_err_ev_word[TAG_W-1:0] = tags_rec_tag_q;
    tags_err_ev_word[EVC_SQID_LSB+:QID_W] = tags_rec_sqid;
    tags_err_ev_word[EVC_CID_LSB+:SQE_CID_W] = tags_rec_cid;
    tags_err_ev_word[EVC_STATUS_LSB+:STATUS_W] = tags_rec_err_status;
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
  assign tags_ev_data = tags_err_ev_data_q;

  assign tags_abort_vec = tags_join_abort_q;
  assign active_vec = tags_active;
  assign live_any = tags_live_any_q;
  assign hw_busy = tags_hw_live_q || tags_post_fire;

endmodule
