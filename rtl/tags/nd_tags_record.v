// Command table and completion record. The table read starts in J1 with a
// replay request of nd_cq, else the pending pick, else the tag that finishes
// now, and the output register of the table is the record. The flags that
// choose the final status are registered beside it, so the record ports carry
// only the table outputs and a small mux.

module nd_tags_record (
    clk,
    rst_n,
    ctl_clear,
    new_write,
    new_tag,
    new_sqid,
    new_cqid,
    new_cid,
    ev_be_valid,
    ev_be_tag,
    ev_be_status,
    ev_post_valid,
    ev_post_tag,
    ev_post_dw0,
    ev_post_dw1,
    ev_post_status,
    ev_rdma_tag,
    ev_rdma_sc,
    ev_wdma_tag,
    ev_wdma_sc,
    rdma_err_write,
    wdma_err_write,
    fast_found,
    fast_tag,
    finish_be,
    finish_rdma,
    finish_wdma,
    pick_found,
    pick_tag,
    code_rpl,
    code_pick,
    code_fast,
    pick_take,
    fast_take,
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
    tags_ev_valid,
    tags_ev_data
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;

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

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire new_write;
  input wire [TAG_W-1:0] new_tag;
  input wire [QID_W-1:0] new_sqid;
  input wire [QID_W-1:0] new_cqid;
  input wire [SQE_CID_W-1:0] new_cid;
  input wire ev_be_valid;
  input wire [TAG_W-1:0] ev_be_tag;
  input wire [STATUS_W-1:0] ev_be_status;
  input wire ev_post_valid;
  input wire [TAG_W-1:0] ev_post_tag;
  input wire [31:0] ev_post_dw0;
  input wire [31:0] ev_post_dw1;
  input wire [STATUS_W-1:0] ev_post_status;
  input wire [TAG_W-1:0] ev_rdma_tag;
  input wire [SC_W-1:0] ev_rdma_sc;
  input wire [TAG_W-1:0] ev_wdma_tag;
  input wire [SC_W-1:0] ev_wdma_sc;
  input wire rdma_err_write;
  input wire wdma_err_write;
  input wire fast_found;
  input wire [TAG_W-1:0] fast_tag;
  input wire finish_be;
  input wire finish_rdma;
  input wire finish_wdma;
  input wire pick_found;
  input wire [TAG_W-1:0] pick_tag;
  input wire [CODE_W-1:0] code_rpl;
  input wire [CODE_W-1:0] code_pick;
  input wire [CODE_W-1:0] code_fast;
  output wire pick_take;
  output wire fast_take;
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
  output wire tags_ev_valid;
  output wire [EV_W-1:0] tags_ev_data;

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

  // table read arbitration
  wire tags_out_free = !tags_rec_valid_q || tags_rec_ready;
  wire tags_rpl_take = cq_rpl_valid && tags_out_free;
  wire tags_fresh_slot = tags_out_free && !cq_rpl_valid;
  wire tags_pick_take = tags_fresh_slot && pick_found;
  wire tags_fast_take = tags_fresh_slot && !pick_found && fast_found;
  wire tags_read_en = tags_rpl_take || tags_pick_take || tags_fast_take;
  wire [TAG_W-1:0] tags_read_tag = tags_rpl_take ? cq_rpl_tag :
      tags_pick_take ? pick_tag : fast_tag;
  wire [CODE_W-1:0] tags_read_code = tags_rpl_take ? code_rpl :
      tags_pick_take ? code_pick : code_fast;

  // Table bypass hits are compared for every candidate and chosen like the
  // address, to keep the compare off the end of the finish path.
  wire [5:0] tags_hit_a = {
    rdma_err_write ? (cq_rpl_tag == ev_rdma_tag) : (cq_rpl_tag == new_tag),
    rdma_err_write ? (pick_tag == ev_rdma_tag) : (pick_tag == new_tag),
    rdma_err_write ? (ev_be_tag == ev_rdma_tag) : (ev_be_tag == new_tag),
    rdma_err_write ? 1'b1 : (ev_rdma_tag == new_tag),
    rdma_err_write ? (ev_wdma_tag == ev_rdma_tag) : (ev_wdma_tag == new_tag),
    rdma_err_write ? (ev_post_tag == ev_rdma_tag) : (ev_post_tag == new_tag)
  };
  wire [5:0] tags_hit_b = {
    ev_be_valid ? (cq_rpl_tag == ev_be_tag) : (cq_rpl_tag == ev_post_tag),
    ev_be_valid ? (pick_tag == ev_be_tag) : (pick_tag == ev_post_tag),
    ev_be_valid ? 1'b1 : (ev_be_tag == ev_post_tag),
    ev_be_valid ? (ev_rdma_tag == ev_be_tag) : (ev_rdma_tag == ev_post_tag),
    ev_be_valid ? (ev_wdma_tag == ev_be_tag) : (ev_wdma_tag == ev_post_tag),
    ev_be_valid ? (ev_post_tag == ev_be_tag) : 1'b1
  };
  wire [5:0] tags_hit_c = {
    cq_rpl_tag == ev_wdma_tag,
    pick_tag == ev_wdma_tag,
    ev_be_tag == ev_wdma_tag,
    ev_rdma_tag == ev_wdma_tag,
    1'b1,
    ev_post_tag == ev_wdma_tag
  };
  wire [5:0] tags_read_sel = {
    tags_rpl_take,
    tags_pick_take,
    tags_fast_take && finish_be,
    tags_fast_take && !finish_be && finish_rdma,
    tags_fast_take && !finish_be && !finish_rdma && finish_wdma,
    tags_fast_take && !finish_be && !finish_rdma && !finish_wdma
  };
  wire tags_read_hit_a = |(tags_hit_a & tags_read_sel);
  wire tags_read_hit_b = |(tags_hit_b & tags_read_sel);
  wire tags_read_hit_c = |(tags_hit_c & tags_read_sel);

  // record tables
  wire tags_ra_wr_en = rdma_err_write || new_write;
  wire [RA_W-1:0] tags_ra_wr_data = {ev_rdma_sc, new_cid, new_cqid, new_sqid};
  wire [RA_W-1:0] tags_ra_wr_mask = rdma_err_write ? RA_SC_MASK : RA_STATIC_MASK;
  wire [TAG_W-1:0] tags_ra_wr_addr = rdma_err_write ? ev_rdma_tag : new_tag;
  wire [RA_W-1:0] tags_ra_rd_data;
  wire tags_rb_wr_en = ev_be_valid || ev_post_valid;
  wire [RB_W-1:0] tags_rb_wr_data = ev_be_valid ? {64'd0, ev_be_status} :
      {ev_post_dw1, ev_post_dw0, ev_post_status};
  wire [TAG_W-1:0] tags_rb_wr_addr = ev_be_valid ? ev_be_tag : ev_post_tag;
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
      .wr_en  (wdma_err_write),
      .wr_addr(ev_wdma_tag),
      .wr_data(ev_wdma_sc),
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

  assign pick_take = tags_pick_take;
  assign fast_take = tags_fast_take;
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
  assign tags_ev_data  = tags_err_ev_data_q;

endmodule
