// SQE decode and dispatch. An SQE is decoded as it is taken from the fetch
// buffer and waits in the first stage until its table entry is written and it
// has gone to the firmware mailbox or loaded its data pointer. A held Read is
// parked from there, and everything else moves to the second stage, which
// queues a Write's H2D job and then presents the back end command, so the
// back end never sees a tag before its pointer is loaded.

module nd_tags_dispatch (
    clk,
    rst_n,
    ctl_clear,
    ctl_func_stop,
    regs_ns_active,
    regs_func_ns_attach,
    sqfetch_sqe_valid,
    sqfetch_sqe_ready,
    sqfetch_sqe_qid,
    sqfetch_sqe_cqid,
    sqfetch_sqe_cls,
    sqfetch_sqe_data,
    sqfetch_sqe_func,
    sqfetch_sqe_local_qid,
    sqfetch_sqe_epoch,
    alloc_avail,
    alloc_take,
    alloc_tag,
    new_valid,
    new_grant,
    new_tag,
    new_sqid,
    new_cqid,
    new_cid,
    new_cls,
    new_func,
    new_local_sqid,
    new_epoch,
    new_mb,
    new_be,
    new_mover,
    s1_busy,
    cq_free_valid,
    drop_free_valid,
    drop_free_tag,
    tags_pwl_valid,
    tags_pwl_ready,
    tags_pwl_tag,
    tags_pwl_dptr,
    tags_pwl_sgl,
    tags_pwl_len,
    tags_pwl_hold,
    tags_pwl_func,
    ptrwalk_first_valid,
    ptrwalk_first_tag,
    hold_busy,
    tags_rjob_valid,
    tags_rjob_ready,
    tags_rjob_tag,
    tags_rjob_len,
    tags_rjob_func,
    tags_mb_valid,
    tags_mb_ready,
    tags_mb_tag,
    tags_mb_sqid,
    tags_mb_sqe,
    tags_mb_func,
    tags_mb_local_sqid,
    be_cmd_valid,
    be_cmd_ready,
    be_cmd_tag,
    be_cmd_read,
    be_cmd_write,
    be_cmd_flush,
    be_cmd_nsid,
    be_cmd_slba,
    be_cmd_nlb,
    be_cmd_fua,
    be_cmd_bytes,
    be_cmd_func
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
  input wire [NUM_FUNC-1:0] ctl_func_stop;
  input wire [NS_MAX-1:0] regs_ns_active;
  input wire [NUM_FUNC*NS_ATTACH_W-1:0] regs_func_ns_attach;
  input wire sqfetch_sqe_valid;
  output wire sqfetch_sqe_ready;
  input wire [QID_W-1:0] sqfetch_sqe_qid;
  input wire [QID_W-1:0] sqfetch_sqe_cqid;
  input wire [CREDIT_CLS_W-1:0] sqfetch_sqe_cls;
  input wire [SQE_W-1:0] sqfetch_sqe_data;
  input wire [FUNC_W-1:0] sqfetch_sqe_func;
  input wire [QID_W-1:0] sqfetch_sqe_local_qid;
  input wire sqfetch_sqe_epoch;
  input wire alloc_avail;
  output wire alloc_take;
  input wire [TAG_W-1:0] alloc_tag;
  output wire new_valid;
  input wire new_grant;
  output wire [TAG_W-1:0] new_tag;
  output wire [QID_W-1:0] new_sqid;
  output wire [QID_W-1:0] new_cqid;
  output wire [SQE_CID_W-1:0] new_cid;
  output wire [CREDIT_CLS_W-1:0] new_cls;
  output wire [FUNC_W-1:0] new_func;
  output wire [QID_W-1:0] new_local_sqid;
  output wire new_epoch;
  output wire new_mb;
  output wire new_be;
  output wire new_mover;
  output wire s1_busy;
  input wire cq_free_valid;
  output wire drop_free_valid;
  output wire [TAG_W-1:0] drop_free_tag;
  output wire tags_pwl_valid;
  input wire tags_pwl_ready;
  output wire [TAG_W-1:0] tags_pwl_tag;
  output wire [DPTR_W-1:0] tags_pwl_dptr;
  output wire tags_pwl_sgl;
  output wire [LEN_W-1:0] tags_pwl_len;
  output wire tags_pwl_hold;
  output wire [FUNC_W-1:0] tags_pwl_func;
  input wire ptrwalk_first_valid;
  input wire [TAG_W-1:0] ptrwalk_first_tag;
  output wire hold_busy;
  output wire tags_rjob_valid;
  input wire tags_rjob_ready;
  output wire [TAG_W-1:0] tags_rjob_tag;
  output wire [LEN_W-1:0] tags_rjob_len;
  output wire [FUNC_W-1:0] tags_rjob_func;
  output wire tags_mb_valid;
  input wire tags_mb_ready;
  output wire [TAG_W-1:0] tags_mb_tag;
  output wire [QID_W-1:0] tags_mb_sqid;
  output wire [SQE_W-1:0] tags_mb_sqe;
  output wire [FUNC_W-1:0] tags_mb_func;
  output wire [QID_W-1:0] tags_mb_local_sqid;
  output wire be_cmd_valid;
  input wire be_cmd_ready;
  output wire [BE_TAG_W-1:0] be_cmd_tag;
  output wire be_cmd_read;
  output wire be_cmd_write;
  output wire be_cmd_flush;
  output wire [NSID_W-1:0] be_cmd_nsid;
  output wire [LBA_W-1:0] be_cmd_slba;
  output wire [NLB_W-1:0] be_cmd_nlb;
  output wire be_cmd_fua;
  output wire [LEN_W-1:0] be_cmd_bytes;
  output wire [FUNC_W-1:0] be_cmd_func;

  // NLB values within MDTS use the low bits only
  localparam MDTS_NLB_W = $clog2(MDTS_BYTES) - LBA_SHIFT;
  localparam NS_IDX_W = $clog2(NS_MAX);
  localparam [NSID_W-1:0] NSID_ALL = {NSID_W{1'b1}};
  localparam [NSID_W-1:0] NSID_LAST = NS_MAX;

  // route of a decoded SQE
  localparam ROUTE_W = 2;
  localparam [ROUTE_W-1:0] ROUTE_MB = 2'd0;
  localparam [ROUTE_W-1:0] ROUTE_READ = 2'd1;
  localparam [ROUTE_W-1:0] ROUTE_WRITE = 2'd2;
  localparam [ROUTE_W-1:0] ROUTE_FLUSH = 2'd3;

  // Namespaces attached to the function of the SQE on offer. Retire shows
  // the function a cycle before the handshake, so the register holds the
  // right word by then. An SQE whose function differs from the registered
  // one waits a cycle for the reload.
  reg [NS_ATTACH_W-1:0] tags_attach_q;
  reg [FUNC_W-1:0] tags_attach_func_q;
  reg [NS_ATTACH_W-1:0] tags_attach_sel;
  integer func_index;

  // The stop bit of the same function is registered beside it, so an SQE
  // decoded in the cycle a stop rises still goes on, and none after that.
  reg tags_stop_q;
  reg tags_stop_sel;

  always @(*) begin
    tags_attach_sel = {NS_ATTACH_W{1'b0}};
    tags_stop_sel   = 1'b0;
    for (func_index = 0; func_index < NUM_FUNC; func_index = func_index + 1) begin
      if (sqfetch_sqe_func == func_index[FUNC_W-1:0]) begin
        tags_attach_sel = regs_func_ns_attach[func_index*NS_ATTACH_W+:NS_ATTACH_W];
        tags_stop_sel   = ctl_func_stop[func_index];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_attach_q      <= {NS_ATTACH_W{1'b0}};
      tags_attach_func_q <= FUNC_PF;
      tags_stop_q        <= 1'b0;
    end else begin
      tags_attach_q      <= tags_attach_sel;
      tags_attach_func_q <= sqfetch_sqe_func;
      tags_stop_q        <= tags_stop_sel;
    end
  end

  wire tags_attach_match = (tags_attach_func_q == sqfetch_sqe_func);

  // decode of the incoming SQE
  wire [SQE_OPC_W-1:0] tags_dec_opc = sqfetch_sqe_data[SQE_OPC_LSB+:SQE_OPC_W];
  wire [SQE_FUSE_W-1:0] tags_dec_fuse = sqfetch_sqe_data[SQE_FUSE_LSB+:SQE_FUSE_W];
  wire [SQE_PSDT_W-1:0] tags_dec_psdt = sqfetch_sqe_data[SQE_PSDT_LSB+:SQE_PSDT_W];
  wire [NSID_W-1:0] tags_dec_nsid = sqfetch_sqe_data[SQE_NSID_LSB+:NSID_W];
  wire [NLB_W-MDTS_NLB_W-1:0] tags_dec_nlb_high =
      sqfetch_sqe_data[SQE_NLB_LSB+MDTS_NLB_W+:NLB_W-MDTS_NLB_W];
  wire [NS_IDX_W-1:0] tags_dec_nsid_index = tags_dec_nsid[NS_IDX_W-1:0] - 1'b1;
  wire tags_dec_ns_in_range = (tags_dec_nsid != {NSID_W{1'b0}}) && (tags_dec_nsid <= NSID_LAST);
  wire tags_dec_ns_ok = tags_dec_ns_in_range && regs_ns_active[tags_dec_nsid_index] &&
      tags_attach_q[tags_dec_nsid_index];
  wire tags_dec_len_ok = (tags_dec_nlb_high == {(NLB_W - MDTS_NLB_W) {1'b0}});
  wire tags_dec_common_ok = (sqfetch_sqe_cls != CRD_ADMIN) && (tags_dec_fuse == 2'b00) &&
      (tags_dec_psdt != PSDT_RSVD);
  wire tags_dec_rw_ok = tags_dec_common_ok && tags_dec_ns_ok && tags_dec_len_ok;
  wire tags_dec_flush_ok = tags_dec_common_ok &&
      (tags_dec_ns_ok || (tags_dec_nsid == NSID_ALL && sqfetch_sqe_func == FUNC_PF));
  reg [ROUTE_W-1:0] tags_dec_route;

  // An SGL Read whose SGL1 points to a segment is held until its first list
  // line is on chip.
  wire [3:0] tags_dec_sgl1_type = sqfetch_sqe_data[SQE_DPTR_LSB+SGL_TYPE_LSB+:4];
  wire tags_dec_hold = (tags_dec_opc == OPC_READ) && (tags_dec_psdt != PSDT_PRP) &&
      ((tags_dec_sgl1_type == SGL_TYPE_SEG) || (tags_dec_sgl1_type == SGL_TYPE_LAST));

  always @(*) begin
    tags_dec_route = ROUTE_MB;
    if (tags_dec_opc == OPC_READ && tags_dec_rw_ok) begin
      tags_dec_route = ROUTE_READ;
    end else if (tags_dec_opc == OPC_WRITE && tags_dec_rw_ok) begin
      tags_dec_route = ROUTE_WRITE;
    end else if (tags_dec_opc == OPC_FLUSH && tags_dec_flush_ok) begin
      tags_dec_route = ROUTE_FLUSH;
    end
  end

  // stage 1: table write, mailbox or pointer load
  reg tags_s1_valid_q;
  reg tags_s1_written_q;
  reg tags_s1_pwl_done_q;
  reg [ROUTE_W-1:0] tags_s1_route_q;
  reg [TAG_W-1:0] tags_s1_tag_q;
  reg [QID_W-1:0] tags_s1_qid_q;
  reg [QID_W-1:0] tags_s1_cqid_q;
  reg [CREDIT_CLS_W-1:0] tags_s1_cls_q;
  reg [SQE_W-1:0] tags_s1_sqe_q;
  reg [FUNC_W-1:0] tags_s1_func_q;
  reg [QID_W-1:0] tags_s1_local_qid_q;
  reg tags_s1_epoch_q;
  reg tags_s1_hold_q;
  reg tags_s1_drop_q;

  // The route drives the join's 1,024-bit vectors, so the valids of the
  // mailbox and the pointer load take their route bits from copies.
  reg tags_s1_mb_q;
  reg tags_s1_mover_q;

  // stage 2: H2D job and back end command
  reg tags_s2_valid_q;
  reg tags_s2_rjob_done_q;
  reg [ROUTE_W-1:0] tags_s2_route_q;
  reg [TAG_W-1:0] tags_s2_tag_q;
  reg [NSID_W-1:0] tags_s2_nsid_q;
  reg [LBA_W-1:0] tags_s2_slba_q;
  reg [NLB_W-1:0] tags_s2_nlb_q;
  reg tags_s2_fua_q;
  reg [LEN_W-1:0] tags_s2_len_q;
  reg [FUNC_W-1:0] tags_s2_func_q;

  // held Reads and their turn against S1
  reg tags_turn_hold_q;
  wire tags_hold_out_valid;
  wire [TAG_W-1:0] tags_hold_out_tag;
  wire [NSID_W-1:0] tags_hold_out_nsid;
  wire [LBA_W-1:0] tags_hold_out_slba;
  wire [NLB_W-1:0] tags_hold_out_nlb;
  wire tags_hold_out_fua;
  wire [FUNC_W-1:0] tags_hold_out_func;

  reg tags_run_q;
  reg [BE_TAG_W-1:0] tags_s2_tag_wide;

  wire tags_sqe_take = sqfetch_sqe_valid && sqfetch_sqe_ready;
  wire tags_s1_mb = tags_s1_mb_q;
  wire tags_s1_mover = tags_s1_mover_q;
  wire tags_s1_write_now = new_valid && new_grant;

  wire tags_s1_written = tags_s1_written_q || tags_s1_write_now;
  wire [NLB_W-1:0] tags_s1_nlb = tags_s1_sqe_q[SQE_NLB_LSB+:NLB_W];
  wire [MDTS_NLB_W:0] tags_s1_blocks = {1'b0, tags_s1_nlb[MDTS_NLB_W-1:0]} + 1'b1;
  wire [LEN_W-1:0] tags_s1_len = {tags_s1_blocks, {LBA_SHIFT{1'b0}}};
  wire tags_mb_fire = tags_mb_valid && tags_mb_ready;
  wire tags_pwl_fire = tags_pwl_valid && tags_pwl_ready;
  wire tags_rjob_fire = tags_rjob_valid && tags_rjob_ready;
  wire tags_be_fire = be_cmd_valid && be_cmd_ready;
  wire tags_s2_free = !tags_s2_valid_q || tags_be_fire;
  wire tags_s1_done = tags_s1_valid_q && !tags_s1_drop_q && !tags_s1_mb && tags_s1_written &&
      (!tags_s1_mover || tags_s1_pwl_done_q || tags_pwl_fire);

  // An SQE of a stopped function frees its tag once the table entry is in,
  // in a cycle without a free from nd_cq.
  wire tags_drop_free = tags_s1_valid_q && tags_s1_drop_q && tags_s1_written_q && !cq_free_valid;
  wire tags_s1_park = tags_s1_done && tags_s1_hold_q;
  wire tags_s1_ready = tags_s1_done && !tags_s1_hold_q;

  // S2 loads the command of S1 ahead of a read-back held Read, and the Read
  // goes first once it has lost one load to S1.
  wire tags_hold_wins = tags_hold_out_valid && (!tags_s1_ready || tags_turn_hold_q);
  wire tags_s1_to_s2 = tags_s1_ready && tags_s2_free && !tags_hold_wins;
  wire tags_hold_to_s2 = tags_hold_wins && tags_s2_free;
  wire tags_contest = tags_s1_ready && tags_hold_out_valid && tags_s2_free;
  wire tags_hold_lost = tags_contest && !tags_turn_hold_q;
  wire tags_s1_leave = tags_mb_fire || tags_s1_to_s2 || tags_s1_park || tags_drop_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_run_q <= 1'b0;
    end else begin
      tags_run_q <= 1'b1;
    end
  end

  // stage 1 control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_s1_valid_q    <= 1'b0;
      tags_s1_written_q  <= 1'b0;
      tags_s1_pwl_done_q <= 1'b0;
      tags_s1_hold_q     <= 1'b0;
      tags_s1_drop_q     <= 1'b0;
    end else if (ctl_clear) begin
      tags_s1_valid_q    <= 1'b0;
      tags_s1_written_q  <= 1'b0;
      tags_s1_pwl_done_q <= 1'b0;
      tags_s1_hold_q     <= 1'b0;
      tags_s1_drop_q     <= 1'b0;
    end else if (tags_sqe_take) begin
      tags_s1_valid_q    <= 1'b1;
      tags_s1_written_q  <= 1'b0;
      tags_s1_pwl_done_q <= 1'b0;
      tags_s1_hold_q     <= (tags_dec_route == ROUTE_READ) && tags_dec_hold && !tags_stop_q;
      tags_s1_drop_q     <= tags_stop_q;
    end else if (tags_s1_leave) begin
      tags_s1_valid_q <= 1'b0;
    end else begin
      tags_s1_written_q  <= tags_s1_written_q || tags_s1_write_now;
      tags_s1_pwl_done_q <= tags_s1_pwl_done_q || tags_pwl_fire;
    end
  end

  always @(posedge clk) begin
    if (tags_sqe_take) begin
      tags_s1_route_q <= tags_dec_route;
      tags_s1_mb_q <= (tags_dec_route == ROUTE_MB) && !tags_stop_q;
      tags_s1_mover_q <= ((tags_dec_route == ROUTE_READ) || (tags_dec_route == ROUTE_WRITE)) &&
          !tags_stop_q;
      tags_s1_tag_q <= alloc_tag;
      tags_s1_qid_q <= sqfetch_sqe_qid;
      tags_s1_cqid_q <= sqfetch_sqe_cqid;
      tags_s1_cls_q <= sqfetch_sqe_cls;
      tags_s1_sqe_q <= sqfetch_sqe_data;
      tags_s1_func_q <= sqfetch_sqe_func;
      tags_s1_local_qid_q <= sqfetch_sqe_local_qid;
      tags_s1_epoch_q <= sqfetch_sqe_epoch;
    end
  end

  // stage 2 control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_s2_valid_q     <= 1'b0;
      tags_s2_rjob_done_q <= 1'b0;
    end else if (ctl_clear) begin
      tags_s2_valid_q     <= 1'b0;
      tags_s2_rjob_done_q <= 1'b0;
    end else if (tags_s1_to_s2 || tags_hold_to_s2) begin
      tags_s2_valid_q     <= 1'b1;
      tags_s2_rjob_done_q <= 1'b0;
    end else if (tags_be_fire) begin
      tags_s2_valid_q <= 1'b0;
    end else if (tags_rjob_fire) begin
      tags_s2_rjob_done_q <= 1'b1;
    end
  end

  // set when the read-back Read loses a load to S1, cleared when it loads
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_turn_hold_q <= 1'b0;
    end else if (ctl_clear) begin
      tags_turn_hold_q <= 1'b0;
    end else if (tags_hold_to_s2) begin
      tags_turn_hold_q <= 1'b0;
    end else if (tags_hold_lost) begin
      tags_turn_hold_q <= 1'b1;
    end
  end

  wire [MDTS_NLB_W:0] tags_hold_blocks = {1'b0, tags_hold_out_nlb[MDTS_NLB_W-1:0]} + 1'b1;

  always @(posedge clk) begin
    if (tags_s1_to_s2) begin
      tags_s2_route_q <= tags_s1_route_q;
      tags_s2_tag_q   <= tags_s1_tag_q;
      tags_s2_nsid_q  <= tags_s1_sqe_q[SQE_NSID_LSB+:NSID_W];
      tags_s2_slba_q  <= tags_s1_sqe_q[SQE_SLBA_LSB+:LBA_W];
      tags_s2_nlb_q   <= tags_s1_nlb;
      tags_s2_fua_q   <= tags_s1_sqe_q[SQE_FUA_BIT];
      tags_s2_len_q   <= (tags_s1_route_q == ROUTE_FLUSH) ? {LEN_W{1'b0}} : tags_s1_len;
      tags_s2_func_q  <= tags_s1_func_q;
    end else if (tags_hold_to_s2) begin
      tags_s2_route_q <= ROUTE_READ;
      tags_s2_tag_q   <= tags_hold_out_tag;
      tags_s2_nsid_q  <= tags_hold_out_nsid;
      tags_s2_slba_q  <= tags_hold_out_slba;
      tags_s2_nlb_q   <= tags_hold_out_nlb;
      tags_s2_fua_q   <= tags_hold_out_fua;
      tags_s2_len_q   <= {tags_hold_blocks, {LBA_SHIFT{1'b0}}};
      tags_s2_func_q  <= tags_hold_out_func;
    end
  end

  nd_tags_hold #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_hold (
      .clk        (clk),
      .rst_n      (rst_n),
      .ctl_clear  (ctl_clear),
      .park_valid (tags_s1_park),
      .park_tag   (tags_s1_tag_q),
      .park_nsid  (tags_s1_sqe_q[SQE_NSID_LSB+:NSID_W]),
      .park_slba  (tags_s1_sqe_q[SQE_SLBA_LSB+:LBA_W]),
      .park_nlb   (tags_s1_nlb),
      .park_fua   (tags_s1_sqe_q[SQE_FUA_BIT]),
      .park_func  (tags_s1_func_q),
      .first_valid(ptrwalk_first_valid),
      .first_tag  (ptrwalk_first_tag),
      .out_valid  (tags_hold_out_valid),
      .out_take   (tags_hold_to_s2),
      .out_tag    (tags_hold_out_tag),
      .out_nsid   (tags_hold_out_nsid),
      .out_slba   (tags_hold_out_slba),
      .out_nlb    (tags_hold_out_nlb),
      .out_fua    (tags_hold_out_fua),
      .out_func   (tags_hold_out_func),
      .busy       (hold_busy)
  );

  // allocation
  assign sqfetch_sqe_ready = tags_run_q && !tags_s1_valid_q && alloc_avail && !ctl_clear &&
      tags_attach_match;
  assign alloc_take = tags_sqe_take;

  // table write request
  assign new_valid = tags_s1_valid_q && !tags_s1_written_q;
  assign new_tag = tags_s1_tag_q;
  assign new_sqid = tags_s1_qid_q;
  assign new_cqid = tags_s1_cqid_q;
  assign new_cid = tags_s1_sqe_q[SQE_CID_LSB+:SQE_CID_W];
  assign new_cls = tags_s1_cls_q;
  assign new_func = tags_s1_func_q;
  assign new_local_sqid = tags_s1_local_qid_q;
  assign new_epoch = tags_s1_epoch_q;
  // a dropped SQE waits for nothing, so its tag never finishes
  assign new_mb = (tags_s1_route_q == ROUTE_MB) && !tags_s1_drop_q;
  assign new_be = (tags_s1_route_q != ROUTE_MB) && !tags_s1_drop_q;
  assign new_mover = ((tags_s1_route_q == ROUTE_READ) || (tags_s1_route_q == ROUTE_WRITE)) &&
      !tags_s1_drop_q;
  assign s1_busy = tags_s1_valid_q;

  // tag free of a dropped SQE
  assign drop_free_valid = tags_drop_free;
  assign drop_free_tag = tags_s1_tag_q;

  // mailbox
  assign tags_mb_valid = tags_s1_valid_q && tags_s1_mb && tags_s1_written;
  assign tags_mb_tag = tags_s1_tag_q;
  assign tags_mb_sqid = tags_s1_qid_q;
  assign tags_mb_sqe = tags_s1_sqe_q;
  assign tags_mb_func = tags_s1_func_q;
  assign tags_mb_local_sqid = tags_s1_local_qid_q;

  // data pointer load
  assign tags_pwl_valid = tags_s1_valid_q && tags_s1_mover && tags_s1_written && !tags_s1_pwl_done_q;
  assign tags_pwl_tag = tags_s1_tag_q;
  assign tags_pwl_dptr = tags_s1_sqe_q[SQE_DPTR_LSB+:DPTR_W];
  assign tags_pwl_sgl = (tags_s1_sqe_q[SQE_PSDT_LSB+:SQE_PSDT_W] != PSDT_PRP);
  assign tags_pwl_len = tags_s1_len;
  assign tags_pwl_hold = tags_s1_hold_q;
  assign tags_pwl_func = tags_s1_func_q;

  // H2D job of a Write
  assign tags_rjob_valid = tags_s2_valid_q && (tags_s2_route_q == ROUTE_WRITE) && !tags_s2_rjob_done_q;
  assign tags_rjob_tag = tags_s2_tag_q;
  assign tags_rjob_len = tags_s2_len_q;
  assign tags_rjob_func = tags_s2_func_q;

  // back end command
  always @(*) begin
    tags_s2_tag_wide = {BE_TAG_W{1'b0}};
    tags_s2_tag_wide[TAG_W-1:0] = tags_s2_tag_q;
  end

  assign be_cmd_valid = tags_s2_valid_q && ((tags_s2_route_q != ROUTE_WRITE) || tags_s2_rjob_done_q);
  assign be_cmd_tag = tags_s2_tag_wide;
  assign be_cmd_read = (tags_s2_route_q == ROUTE_READ);
  assign be_cmd_write = (tags_s2_route_q == ROUTE_WRITE);
  assign be_cmd_flush = (tags_s2_route_q == ROUTE_FLUSH);
  assign be_cmd_nsid = tags_s2_nsid_q;
  assign be_cmd_slba = tags_s2_slba_q;
  assign be_cmd_nlb = tags_s2_nlb_q;
  assign be_cmd_fua = tags_s2_fua_q;
  assign be_cmd_bytes = tags_s2_len_q;
  assign be_cmd_func = tags_s2_func_q;

endmodule
