// Controller sequencing. One state machine runs enable, the controller
// reset drain and shutdown from CC, and a second one runs the queue
// deletions that firmware requests, so that a deletion can finish while the
// host resets or shuts down the controller. Every wait ends on the state of
// the fetch path itself: the work bits, the arbiter's candidates and grants
// in flight, and the per-queue command counts of nd_tags.

module nd_ctl (
    clk,
    rst_n,
    regs_cc,
    regs_aqa,
    regs_asq,
    regs_acq,
    regs_shn_ack,
    regs_qdel_valid,
    regs_qdel_ready,
    regs_qdel_cq,
    regs_qdel_qid,
    sqfetch_cfs_set,
    cq_cfs_set,
    irq_cfs_set,
    sqfetch_idle,
    ptrwalk_idle,
    rdma_idle,
    wdma_idle,
    cq_idle,
    irq_idle,
    tags_idle,
    tags_hw_idle,
    tags_qidle,
    cq_busy,
    qctx_sq_work,
    sqarb_sq_busy,
    sqarb_gnt_busy,
    ctl_csts_rdy,
    ctl_csts_cfs,
    ctl_csts_shst,
    ctl_fw_shn_req,
    ctl_fw_rst_req,
    ctl_stop_all,
    ctl_stop_io,
    ctl_abort_all,
    ctl_discard,
    ctl_clear,
    ctl_load_admin,
    ctl_qdis_valid,
    ctl_qdis_cq,
    ctl_qdis_qid,
    ctl_sq_abort_valid,
    ctl_sq_abort_qid,
    ctl_sq_abort_clear,
    ctl_qdel_done_valid,
    ctl_qdel_done_cq,
    ctl_qdel_done_qid
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_regmap.vh"

  // bits of sqarb_gnt_busy
  localparam GNT_BUSY_ADMIN = 0;
  localparam GNT_BUSY_IO = 1;

  localparam [2:0] CS_IDLE = 3'd0;
  localparam [2:0] CS_FAIL = 3'd1;
  localparam [2:0] CS_READY = 3'd2;
  localparam [2:0] CS_SHN_WAIT = 3'd3;
  localparam [2:0] CS_SHN_DONE = 3'd4;
  localparam [2:0] CS_DRAIN = 3'd5;

  localparam [1:0] DS_IDLE = 2'd0;
  localparam [1:0] DS_SQ_WAIT = 2'd1;
  localparam [1:0] DS_CQ_WAIT = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire [31:0] regs_cc;
  input wire [31:0] regs_aqa;
  input wire [ADDR_W-1:0] regs_asq;
  input wire [ADDR_W-1:0] regs_acq;
  input wire regs_shn_ack;
  input wire regs_qdel_valid;
  output wire regs_qdel_ready;
  input wire regs_qdel_cq;
  input wire [QID_W-1:0] regs_qdel_qid;
  input wire sqfetch_cfs_set;
  input wire cq_cfs_set;
  input wire irq_cfs_set;
  input wire sqfetch_idle;
  input wire ptrwalk_idle;
  input wire rdma_idle;
  input wire wdma_idle;
  input wire cq_idle;
  input wire irq_idle;
  input wire tags_idle;
  input wire tags_hw_idle;
  input wire [NUM_Q-1:0] tags_qidle;
  input wire [NUM_Q-1:0] cq_busy;
  input wire [NUM_Q-1:0] qctx_sq_work;
  input wire [NUM_Q-1:0] sqarb_sq_busy;
  input wire [1:0] sqarb_gnt_busy;
  output wire ctl_csts_rdy;
  output wire ctl_csts_cfs;
  output wire [1:0] ctl_csts_shst;
  output wire ctl_fw_shn_req;
  output wire ctl_fw_rst_req;
  output wire ctl_stop_all;
  output wire ctl_stop_io;
  output wire ctl_abort_all;
  output wire ctl_discard;
  output wire ctl_clear;
  output wire ctl_load_admin;
  output wire ctl_qdis_valid;
  output wire ctl_qdis_cq;
  output wire [QID_W-1:0] ctl_qdis_qid;
  output wire ctl_sq_abort_valid;
  output wire [QID_W-1:0] ctl_sq_abort_qid;
  output wire ctl_sq_abort_clear;
  output wire ctl_qdel_done_valid;
  output wire ctl_qdel_done_cq;
  output wire [QID_W-1:0] ctl_qdel_done_qid;

  reg [2:0] ctl_state_q;
  reg ctl_rdy_q;
  reg ctl_cfs_q;
  reg [1:0] ctl_shst_q;
  reg ctl_shn_ack_q;
  reg ctl_idle_q;
  reg ctl_load_admin_q;
  reg ctl_clear_q;
  reg ctl_fw_shn_req_q;
  reg ctl_fw_rst_req_q;

  reg [1:0] del_state_q;
  reg del_cq_q;
  reg [QID_W-1:0] del_qid_q;
  reg del_qdis_q;
  reg del_qdis_cq_q;
  reg del_sq_abort_q;
  reg del_sq_abort_clear_q;
  reg del_done_q;

  // host settings
  wire cc_en = regs_cc[CC_EN_BIT];
  wire [CC_SHN_W-1:0] cc_shn = regs_cc[CC_SHN_LSB+:CC_SHN_W];
  wire [CC_CSS_W-1:0] cc_css = regs_cc[CC_CSS_LSB+:CC_CSS_W];
  wire [CC_MPS_W-1:0] cc_mps = regs_cc[CC_MPS_LSB+:CC_MPS_W];
  wire [CC_AMS_W-1:0] cc_ams = regs_cc[CC_AMS_LSB+:CC_AMS_W];
  wire [CC_IOSQES_W-1:0] cc_iosqes = regs_cc[CC_IOSQES_LSB+:CC_IOSQES_W];
  wire [CC_IOCQES_W-1:0] cc_iocqes = regs_cc[CC_IOCQES_LSB+:CC_IOCQES_W];
  wire [AQA_QS_W-1:0] aqa_asqs = regs_aqa[AQA_ASQS_LSB+:AQA_QS_W];
  wire [AQA_QS_W-1:0] aqa_acqs = regs_aqa[AQA_ACQS_LSB+:AQA_QS_W];

  // enable checks, the 12-bit AQA sizes never exceed MQES
  wire ctl_cfg_ok = (aqa_asqs != {AQA_QS_W{1'b0}}) && (aqa_acqs != {AQA_QS_W{1'b0}}) &&
      (regs_asq[ASQ_ALIGN_W-1:0] == {ASQ_ALIGN_W{1'b0}}) &&
      (regs_acq[ASQ_ALIGN_W-1:0] == {ASQ_ALIGN_W{1'b0}}) &&
      (cc_mps == {CC_MPS_W{1'b0}}) && (cc_css == {CC_CSS_W{1'b0}}) &&
      ((cc_ams == CC_AMS_RR) || (cc_ams == CC_AMS_WRR)) &&
      (cc_iosqes == CC_IOSQES_VAL) && (cc_iocqes == CC_IOCQES_VAL);

  wire ctl_movers_idle = sqfetch_idle && ptrwalk_idle && rdma_idle && wdma_idle && cq_idle &&
      irq_idle;
  wire ctl_units_idle = ctl_movers_idle && tags_idle;
  // grants in flight, per class
  wire ctl_adm_gnt_busy = sqarb_gnt_busy[GNT_BUSY_ADMIN];
  wire ctl_io_gnt_busy = sqarb_gnt_busy[GNT_BUSY_IO];
  wire ctl_enable = (ctl_state_q == CS_IDLE) && cc_en;
  wire ctl_running = (ctl_state_q == CS_READY) || (ctl_state_q == CS_SHN_WAIT) ||
      (ctl_state_q == CS_SHN_DONE);
  wire ctl_disable = ctl_running && !cc_en;

  // controller state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_state_q <= CS_IDLE;
      ctl_rdy_q <= 1'b0;
      ctl_cfs_q <= 1'b0;
      ctl_shst_q <= SHST_NORMAL;
      ctl_shn_ack_q <= 1'b0;
      ctl_idle_q <= 1'b0;
      ctl_load_admin_q <= 1'b0;
      ctl_clear_q <= 1'b0;
      ctl_fw_shn_req_q <= 1'b0;
      ctl_fw_rst_req_q <= 1'b0;
    end else begin
      ctl_load_admin_q <= ctl_enable && ctl_cfg_ok;
      ctl_clear_q <= 1'b0;
      ctl_fw_shn_req_q <= 1'b0;
      ctl_fw_rst_req_q <= ctl_disable;
      ctl_idle_q <= ctl_units_idle;
      ctl_cfs_q <= ctl_cfs_q || sqfetch_cfs_set || cq_cfs_set || irq_cfs_set ||
          (ctl_enable && !ctl_cfg_ok);
      if (ctl_disable) begin
        ctl_state_q <= CS_DRAIN;
      end else begin
        case (ctl_state_q)
          CS_IDLE: begin
            if (cc_en) begin
              ctl_state_q <= ctl_cfg_ok ? CS_READY : CS_FAIL;
            end
          end
          CS_FAIL: begin
            if (!cc_en) begin
              ctl_state_q <= CS_IDLE;
            end
          end
          CS_READY: begin
            // RDY follows the admin load by a cycle, so no doorbell is
            // checked against the unloaded admin pair.
            ctl_rdy_q <= 1'b1;
            if (cc_shn != {CC_SHN_W{1'b0}}) begin
              ctl_state_q <= CS_SHN_WAIT;
              ctl_shst_q <= SHST_BUSY;
              ctl_shn_ack_q <= 1'b0;
              ctl_fw_shn_req_q <= 1'b1;
            end
          end
          CS_SHN_WAIT: begin
            // Commands held by firmware do not hold up shutdown, the
            // acknowledge covers them. The movers must still be idle,
            // because the last CQE frees its tag before its MSI-X write and
            // a held command can have a transfer under way.
            if (regs_shn_ack) begin
              ctl_shn_ack_q <= 1'b1;
            end
            if (!ctl_io_gnt_busy && ctl_shn_ack_q && tags_hw_idle && ctl_movers_idle) begin
              ctl_state_q <= CS_SHN_DONE;
              ctl_shst_q  <= SHST_DONE;
            end
          end
          CS_SHN_DONE: ;
          default: begin
            if (!ctl_adm_gnt_busy && !ctl_io_gnt_busy && ctl_units_idle && ctl_idle_q) begin
              ctl_state_q <= CS_IDLE;
              ctl_rdy_q   <= 1'b0;
              ctl_shst_q  <= SHST_NORMAL;
              ctl_clear_q <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  assign ctl_csts_rdy = ctl_rdy_q;
  assign ctl_csts_cfs = ctl_cfs_q;
  assign ctl_csts_shst = ctl_shst_q;
  assign ctl_fw_shn_req = ctl_fw_shn_req_q;
  assign ctl_fw_rst_req = ctl_fw_rst_req_q;
  assign ctl_stop_all = !ctl_running || !ctl_rdy_q;
  assign ctl_stop_io = (ctl_state_q == CS_SHN_WAIT) || (ctl_state_q == CS_SHN_DONE);
  assign ctl_abort_all = ctl_state_q == CS_DRAIN;
  assign ctl_discard = ctl_state_q == CS_DRAIN;
  assign ctl_clear = ctl_clear_q;
  assign ctl_load_admin = ctl_load_admin_q;

  // State of the queue being deleted. The SQ is quiet once it has no work
  // bit, no candidate or grant in the arbiter and no command counted in
  // nd_tags. Each step hands over to the next in the same cycle, so a
  // fetch on its way is always seen in one of them.
  reg del_sq_idle;
  reg del_cq_busy;
  integer q;
  always @(*) begin
    del_sq_idle = 1'b1;
    del_cq_busy = 1'b0;
    for (q = 0; q < NUM_Q; q = q + 1) begin
      if (del_qid_q == q[QID_W-1:0]) begin
        del_sq_idle = tags_qidle[q] && !qctx_sq_work[q] && !sqarb_sq_busy[q];
        del_cq_busy = cq_busy[q];
      end
    end
  end

  // queue deletion
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      del_state_q <= DS_IDLE;
      del_cq_q <= 1'b0;
      del_qid_q <= {QID_W{1'b0}};
      del_qdis_q <= 1'b0;
      del_qdis_cq_q <= 1'b0;
      del_sq_abort_q <= 1'b0;
      del_sq_abort_clear_q <= 1'b0;
      del_done_q <= 1'b0;
    end else begin
      del_qdis_q <= 1'b0;
      del_sq_abort_q <= 1'b0;
      del_sq_abort_clear_q <= 1'b0;
      del_done_q <= 1'b0;
      case (del_state_q)
        DS_IDLE: begin
          if (regs_qdel_valid) begin
            del_state_q <= regs_qdel_cq ? DS_CQ_WAIT : DS_SQ_WAIT;
            del_cq_q <= regs_qdel_cq;
            del_qid_q <= regs_qdel_qid;
            del_qdis_q <= !regs_qdel_cq;
            del_qdis_cq_q <= 1'b0;
            del_sq_abort_q <= !regs_qdel_cq;
          end
        end
        DS_SQ_WAIT: begin
          if (del_sq_idle) begin
            del_state_q <= DS_IDLE;
            del_sq_abort_clear_q <= 1'b1;
            del_done_q <= 1'b1;
          end
        end
        default: begin
          if (!del_cq_busy) begin
            del_state_q <= DS_IDLE;
            del_qdis_q <= 1'b1;
            del_qdis_cq_q <= 1'b1;
            del_done_q <= 1'b1;
          end
        end
      endcase
    end
  end

  assign regs_qdel_ready = del_state_q == DS_IDLE;
  assign ctl_qdis_valid = del_qdis_q;
  assign ctl_qdis_cq = del_qdis_cq_q;
  assign ctl_qdis_qid = del_qid_q;
  assign ctl_sq_abort_valid = del_sq_abort_q;
  assign ctl_sq_abort_qid = del_qid_q;
  assign ctl_sq_abort_clear = del_sq_abort_clear_q;
  assign ctl_qdel_done_valid = del_done_q;
  assign ctl_qdel_done_cq = del_cq_q;
  assign ctl_qdel_done_qid = del_qid_q;

endmodule
