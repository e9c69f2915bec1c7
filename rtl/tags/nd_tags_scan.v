// Abort matching and tag release. A second copy of each tag's SQID, CID and
// credit class sits in a RAM whose read port serves tag frees first and the
// abort scan in every other cycle. The scan walks the table one entry per
// free cycle and marks live tags of the target. A firmware abort marks only
// the tags in use when it was taken, kept in a snapshot vector, while an SQ
// deletion also matches the new table entries of its SQ as they go in.

module nd_tags_scan (
    clk,
    rst_n,
    ctl_clear,
    ctl_sq_abort_valid,
    ctl_sq_abort_qid,
    ctl_sq_abort_clear,
    regs_abort_valid,
    regs_abort_ready,
    regs_abort_by_cid,
    regs_abort_sqid,
    regs_abort_cid,
    new_valid,
    new_write,
    new_tag,
    new_sqid,
    new_cid,
    new_cls,
    new_func,
    new_epoch,
    new_mb,
    new_mark,
    new_mark_del,
    active_vec,
    free_valid,
    free_tag,
    free_done_valid,
    free_done_sqid,
    free_done_cls,
    free_done_func,
    free_done_epoch,
    free_done_mb,
    regs_xfer_func_rd_valid,
    regs_xfer_func_rd_ready,
    regs_xfer_func_rd_tag,
    tags_xfer_func_valid,
    tags_xfer_func,
    mark_valid,
    mark_tag,
    mark_del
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
  input wire ctl_sq_abort_valid;
  input wire [QID_W-1:0] ctl_sq_abort_qid;
  input wire ctl_sq_abort_clear;
  input wire regs_abort_valid;
  output wire regs_abort_ready;
  input wire regs_abort_by_cid;
  input wire [QID_W-1:0] regs_abort_sqid;
  input wire [SQE_CID_W-1:0] regs_abort_cid;
  input wire new_valid;
  input wire new_write;
  input wire [TAG_W-1:0] new_tag;
  input wire [QID_W-1:0] new_sqid;
  input wire [SQE_CID_W-1:0] new_cid;
  input wire [CREDIT_CLS_W-1:0] new_cls;
  input wire [FUNC_W-1:0] new_func;
  input wire new_epoch;
  input wire new_mb;
  output wire new_mark;
  output wire new_mark_del;
  input wire [NUM_TAGS-1:0] active_vec;
  input wire free_valid;
  input wire [TAG_W-1:0] free_tag;
  output wire free_done_valid;
  output wire [QID_W-1:0] free_done_sqid;
  output wire [CREDIT_CLS_W-1:0] free_done_cls;
  output wire [FUNC_W-1:0] free_done_func;
  output wire free_done_epoch;
  output wire free_done_mb;
  input wire regs_xfer_func_rd_valid;
  output wire regs_xfer_func_rd_ready;
  input wire [TAG_W-1:0] regs_xfer_func_rd_tag;
  output wire tags_xfer_func_valid;
  output wire [FUNC_W-1:0] tags_xfer_func;
  output wire mark_valid;
  output wire [TAG_W-1:0] mark_tag;
  output wire mark_del;

  // queue table: SQID, CID, credit class, function, epoch, mailbox
  localparam RQ_SQID_LSB = 0;
  localparam RQ_CID_LSB = RQ_SQID_LSB + QID_W;
  localparam RQ_CLS_LSB = RQ_CID_LSB + SQE_CID_W;
  localparam RQ_FUNC_LSB = RQ_CLS_LSB + CREDIT_CLS_W;
  localparam RQ_EPOCH_BIT = RQ_FUNC_LSB + FUNC_W;
  localparam RQ_MB_BIT = RQ_EPOCH_BIT + 1;
  localparam RQ_W = RQ_MB_BIT + 1;
  localparam [TAG_W-1:0] TAG_LAST = {TAG_W{1'b1}};

  reg tags_run_q;

  // SQ deletion in progress
  reg tags_sqdel_active_q;
  reg tags_sqdel_scan_req_q;
  reg [QID_W-1:0] tags_sqdel_qid_q;

  // scan engine
  reg tags_scan_busy_q;
  reg tags_scan_del_q;
  reg tags_scan_by_cid_q;
  reg [QID_W-1:0] tags_scan_sqid_q;
  reg [SQE_CID_W-1:0] tags_scan_cid_q;
  reg [TAG_W-1:0] tags_scan_ptr_q;
  reg tags_scan_check_q;
  reg tags_scan_check_live_q;
  reg [TAG_W-1:0] tags_scan_check_tag_q;
  reg tags_free_done_q;
  reg tags_xfer_done_q;

  // tags a firmware abort may mark
  reg [NUM_TAGS-1:0] tags_snap_q;
  reg tags_snap_new_q;

  wire [RQ_W-1:0] tags_rq_rd_data;
  // The read port serves a free first, then a transfer's function query,
  // then the scan.
  wire tags_xfer_read = regs_xfer_func_rd_valid && regs_xfer_func_rd_ready;
  wire tags_scan_read = tags_scan_busy_q && !free_valid && !regs_xfer_func_rd_valid;
  wire tags_start_del = !tags_scan_busy_q && tags_sqdel_scan_req_q && !ctl_sq_abort_clear;
  wire tags_start_fw = regs_abort_valid && regs_abort_ready;
  wire [NUM_TAGS-1:0] tags_scan_open = active_vec & (tags_snap_q | {NUM_TAGS{tags_scan_del_q}});
  wire tags_req_new_hit = new_valid && (new_sqid == regs_abort_sqid) &&
      (!regs_abort_by_cid || new_cid == regs_abort_cid);

  nd_ram_1r1w #(
      .WIDTH      (RQ_W),
      .DEPTH      (NUM_TAGS),
      .ROW_ONE_HOT(1)
  ) u_queue_table (
      .clk    (clk),
      .wr_en  (new_write),
      .wr_addr(new_tag),
      .wr_data({new_mb, new_epoch, new_func, new_cls, new_cid, new_sqid}),
      .wr_mask({RQ_W{1'b1}}),
      .rd_en  (free_valid || tags_xfer_read || tags_scan_read),
      .rd_addr(free_valid ? free_tag : tags_xfer_read ? regs_xfer_func_rd_tag : tags_scan_ptr_q),
      .rd_data(tags_rq_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_run_q <= 1'b0;
    end else begin
      tags_run_q <= 1'b1;
    end
  end

  // SQ deletion
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_sqdel_active_q   <= 1'b0;
      tags_sqdel_scan_req_q <= 1'b0;
      tags_sqdel_qid_q      <= {QID_W{1'b0}};
    end else if (ctl_clear || ctl_sq_abort_clear) begin
      tags_sqdel_active_q   <= 1'b0;
      tags_sqdel_scan_req_q <= 1'b0;
    end else if (ctl_sq_abort_valid) begin
      tags_sqdel_active_q   <= 1'b1;
      tags_sqdel_scan_req_q <= 1'b1;
      tags_sqdel_qid_q      <= ctl_sq_abort_qid;
    end else if (tags_start_del) begin
      tags_sqdel_scan_req_q <= 1'b0;
    end
  end

  // scan walk
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_scan_busy_q       <= 1'b0;
      tags_scan_del_q        <= 1'b0;
      tags_scan_by_cid_q     <= 1'b0;
      tags_scan_sqid_q       <= {QID_W{1'b0}};
      tags_scan_cid_q        <= {SQE_CID_W{1'b0}};
      tags_scan_ptr_q        <= {TAG_W{1'b0}};
      tags_scan_check_q      <= 1'b0;
      tags_scan_check_live_q <= 1'b0;
      tags_scan_check_tag_q  <= {TAG_W{1'b0}};
    end else if (ctl_clear) begin
      tags_scan_busy_q  <= 1'b0;
      tags_scan_check_q <= 1'b0;
    end else begin
      tags_scan_check_q      <= tags_scan_read;
      tags_scan_check_live_q <= tags_scan_open[tags_scan_ptr_q];
      tags_scan_check_tag_q  <= tags_scan_ptr_q;
      if (tags_start_del) begin
        tags_scan_busy_q   <= 1'b1;
        tags_scan_del_q    <= 1'b1;
        tags_scan_by_cid_q <= 1'b0;
        tags_scan_sqid_q   <= tags_sqdel_qid_q;
        tags_scan_ptr_q    <= {TAG_W{1'b0}};
      end else if (tags_start_fw) begin
        tags_scan_busy_q   <= 1'b1;
        tags_scan_del_q    <= 1'b0;
        tags_scan_by_cid_q <= regs_abort_by_cid;
        tags_scan_sqid_q   <= regs_abort_sqid;
        tags_scan_cid_q    <= regs_abort_cid;
        tags_scan_ptr_q    <= {TAG_W{1'b0}};
      end else if (tags_scan_busy_q && tags_scan_del_q && ctl_sq_abort_clear) begin
        tags_scan_busy_q <= 1'b0;
      end else if (tags_scan_read) begin
        tags_scan_ptr_q <= tags_scan_ptr_q + 1'b1;
        if (tags_scan_ptr_q == TAG_LAST) begin
          tags_scan_busy_q <= 1'b0;
        end
      end
    end
  end

  // The snapshot is the active vector of the cycle the request is taken, and
  // a bit drops once its tag is no longer active. A command stops being
  // active before its tag is freed, so a tag allocated again never carries
  // the old bit. The SQE in dispatch stage 1 holds a tag but may have no
  // table entry yet, so it is matched against the request here and marked as
  // its entry is written.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_snap_q     <= {NUM_TAGS{1'b0}};
      tags_snap_new_q <= 1'b0;
    end else if (ctl_clear) begin
      tags_snap_q     <= {NUM_TAGS{1'b0}};
      tags_snap_new_q <= 1'b0;
    end else begin
      tags_snap_q <= (tags_start_fw ? active_vec : tags_snap_q) & active_vec;
      if (tags_start_fw) begin
        tags_snap_new_q <= tags_req_new_hit && !new_write;
      end else if (new_write) begin
        tags_snap_new_q <= 1'b0;
      end
    end
  end

  // tag release
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_free_done_q <= 1'b0;
      tags_xfer_done_q <= 1'b0;
    end else begin
      tags_free_done_q <= free_valid;
      tags_xfer_done_q <= tags_xfer_read;
    end
  end

  // matches
  wire tags_scan_hit = (tags_rq_rd_data[RQ_SQID_LSB+:QID_W] == tags_scan_sqid_q) &&
      (!tags_scan_by_cid_q || tags_rq_rd_data[RQ_CID_LSB+:SQE_CID_W] == tags_scan_cid_q);
  wire tags_new_scan_hit = tags_scan_busy_q && tags_scan_del_q && (new_sqid == tags_scan_sqid_q);
  wire tags_new_del_hit = tags_sqdel_active_q && (new_sqid == tags_sqdel_qid_q);
  wire tags_new_fw_hit = (tags_start_fw && tags_req_new_hit) || tags_snap_new_q;

  assign new_mark = tags_new_scan_hit || tags_new_del_hit || tags_new_fw_hit;
  assign new_mark_del = tags_new_scan_hit || tags_new_del_hit;

  assign mark_valid = tags_scan_check_q && tags_scan_check_live_q && tags_scan_hit;
  assign mark_tag = tags_scan_check_tag_q;
  assign mark_del = tags_scan_del_q;

  assign regs_abort_ready = tags_run_q && !tags_scan_busy_q && !tags_sqdel_scan_req_q && !ctl_sq_abort_valid;

  assign free_done_valid = tags_free_done_q;
  assign free_done_sqid = tags_rq_rd_data[RQ_SQID_LSB+:QID_W];
  assign free_done_cls = tags_rq_rd_data[RQ_CLS_LSB+:CREDIT_CLS_W];
  assign free_done_func = tags_rq_rd_data[RQ_FUNC_LSB+:FUNC_W];
  assign free_done_epoch = tags_rq_rd_data[RQ_EPOCH_BIT];
  assign free_done_mb = tags_rq_rd_data[RQ_MB_BIT];

  // function query of a firmware transfer
  assign regs_xfer_func_rd_ready = tags_run_q && !free_valid;
  assign tags_xfer_func_valid = tags_xfer_done_q;
  assign tags_xfer_func = tags_rq_rd_data[RQ_FUNC_LSB+:FUNC_W];

endmodule
