// Controller sequencing. One state machine runs enable, the controller
// reset drain and shutdown from CC, and a second one runs the queue
// deletions that firmware requests, so that a deletion can finish while the
// host resets or shuts down the controller. Every wait ends on the state of
// the fetch path itself: the work bits, the arbiter's candidates and grants
// in flight, and the per-queue command counts of nd_tags. A third machine
// enables the VFs one at a time: it reads the VF's CC, AQA, ASQ and ACQ,
// checks them with the VF's table entry, and loads the VF's admin pair.
// The function reset of the VFs runs beside these in nd_ctl_func.

module nd_ctl (
    clk,
    rst_n,
    regs_cc,
    regs_aqa,
    regs_asq,
    regs_acq,
    regs_func_qbase,
    regs_func_qcount,
    regs_func_vbase,
    regs_func_vcount,
    regs_func_tag_quota,
    regs_func_online,
    regs_func_cc_en,
    ctl_vf_cfg_rd_valid,
    ctl_vf_cfg_rd_func,
    regs_vf_cfg_cc,
    regs_vf_cfg_aqa,
    regs_vf_cfg_asq,
    regs_vf_cfg_acq,
    qctx_pair_valid,
    regs_shn_ack,
    regs_qdel_valid,
    regs_qdel_ready,
    regs_qdel_cq,
    regs_qdel_qid,
    sqfetch_cfs_set,
    cq_cfs_set,
    irq_cfs_set,
    sqfetch_cfs_func,
    cq_cfs_func,
    irq_cfs_func,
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
    ctl_func_rdy,
    ctl_func_cfs,
    ctl_func_shst,
    ctl_drain_busy,
    ctl_vf_load_valid,
    ctl_vf_load_func,
    ctl_vf_load_qid,
    ctl_vf_load_vec,
    ctl_vf_load_aqa,
    ctl_vf_load_asq,
    ctl_vf_load_acq,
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
    ctl_qdel_done_qid,
    pcie_vf_flr_req,
    pcie_vf_flr_done,
    regs_func_rst_valid,
    regs_func_rst_func,
    tags_func_count,
    sqarb_func_busy,
    ptrwalk_func_busy,
    cq_func_busy,
    irq_func_busy,
    qctx_sq_owner,
    qctx_cq_owner_vec,
    ctl_func_stop,
    ctl_func_rst_take,
    ctl_func_rip,
    ctl_func_flr,
    ctl_func_clear_valid,
    ctl_func_clear_func,
    ctl_func_clear_flr,
    ctl_func_clear_regs,
    ctl_func_clear_offline
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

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

  localparam [1:0] VS_IDLE = 2'd0;
  localparam [1:0] VS_READ = 2'd1;
  localparam [1:0] VS_CHECK = 2'd2;
  localparam [1:0] VS_WAIT = 2'd3;

  // The load pulse is followed by the SQ write, the CQ write and then the
  // first cycle in which every read port sees the pair, where RDY rises.
  localparam [1:0] VS_WAIT_CYCLES = 2'd2;

  localparam FUNC_IDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam VF_PORT_W = (NUM_VF > 0) ? NUM_VF : 1;
  localparam [NUM_FUNC-1:0] PF_ONEHOT = 1;
  localparam [NUM_FUNC-1:0] VF_MASK = ~PF_ONEHOT;
  localparam [QID_W:0] QID_LIMIT = NUM_Q;
  localparam [TAG_QUOTA_W-1:0] VF_QUOTA_MIN = TAG_RESERVE[TAG_QUOTA_W-1:0];

  localparam [1:0] DS_IDLE = 2'd0;
  localparam [1:0] DS_SQ_WAIT = 2'd1;
  localparam [1:0] DS_CQ_WAIT = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire [31:0] regs_cc;
  input wire [31:0] regs_aqa;
  input wire [ADDR_W-1:0] regs_asq;
  input wire [ADDR_W-1:0] regs_acq;
  input wire [NUM_FUNC*QID_W-1:0] regs_func_qbase;
  input wire [NUM_FUNC*QID_W-1:0] regs_func_qcount;
  input wire [NUM_FUNC*VEC_W-1:0] regs_func_vbase;
  input wire [NUM_FUNC*VEC_W-1:0] regs_func_vcount;
  input wire [NUM_FUNC*TAG_QUOTA_W-1:0] regs_func_tag_quota;
  input wire [NUM_FUNC-1:0] regs_func_online;
  input wire [NUM_FUNC-1:0] regs_func_cc_en;
  output wire ctl_vf_cfg_rd_valid;
  output wire [FUNC_W-1:0] ctl_vf_cfg_rd_func;
  input wire [REG_DATA_W-1:0] regs_vf_cfg_cc;
  input wire [REG_DATA_W-1:0] regs_vf_cfg_aqa;
  input wire [ADDR_W-1:0] regs_vf_cfg_asq;
  input wire [ADDR_W-1:0] regs_vf_cfg_acq;
  input wire [NUM_Q-1:0] qctx_pair_valid;
  input wire regs_shn_ack;
  input wire regs_qdel_valid;
  output wire regs_qdel_ready;
  input wire regs_qdel_cq;
  input wire [QID_W-1:0] regs_qdel_qid;
  input wire sqfetch_cfs_set;
  input wire cq_cfs_set;
  input wire irq_cfs_set;
  input wire [FUNC_W-1:0] sqfetch_cfs_func;
  input wire [FUNC_W-1:0] cq_cfs_func;
  input wire [FUNC_W-1:0] irq_cfs_func;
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
  output wire [NUM_FUNC-1:0] ctl_func_rdy;
  output wire [NUM_FUNC-1:0] ctl_func_cfs;
  output wire [2*NUM_FUNC-1:0] ctl_func_shst;
  output wire ctl_drain_busy;
  output wire ctl_vf_load_valid;
  output wire [FUNC_W-1:0] ctl_vf_load_func;
  output wire [QID_W-1:0] ctl_vf_load_qid;
  output wire [VEC_W-1:0] ctl_vf_load_vec;
  output wire [REG_DATA_W-1:0] ctl_vf_load_aqa;
  output wire [ADDR_W-1:0] ctl_vf_load_asq;
  output wire [ADDR_W-1:0] ctl_vf_load_acq;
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
  input wire [VF_PORT_W-1:0] pcie_vf_flr_req;
  output wire [VF_PORT_W-1:0] pcie_vf_flr_done;
  input wire regs_func_rst_valid;
  input wire [FUNC_W-1:0] regs_func_rst_func;
  input wire [NUM_FUNC*TAGCNT_W-1:0] tags_func_count;
  input wire [NUM_FUNC-1:0] sqarb_func_busy;
  input wire [NUM_FUNC-1:0] ptrwalk_func_busy;
  input wire [NUM_FUNC-1:0] cq_func_busy;
  input wire [NUM_FUNC-1:0] irq_func_busy;
  input wire [NUM_Q*FUNC_W-1:0] qctx_sq_owner;
  input wire [NUM_Q*FUNC_W-1:0] qctx_cq_owner_vec;
  output wire [NUM_FUNC-1:0] ctl_func_stop;
  output wire [NUM_FUNC-1:0] ctl_func_rst_take;
  output wire [NUM_FUNC-1:0] ctl_func_rip;
  output wire [NUM_FUNC-1:0] ctl_func_flr;
  output wire ctl_func_clear_valid;
  output wire [FUNC_W-1:0] ctl_func_clear_func;
  output wire ctl_func_clear_flr;
  output wire ctl_func_clear_regs;
  output wire ctl_func_clear_offline;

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
  wire ctl_drain_end = (ctl_state_q == CS_DRAIN) && !ctl_adm_gnt_busy && !ctl_io_gnt_busy &&
      ctl_units_idle && ctl_idle_q;

  // host error pulses set CFS of the function that owns the failed access
  wire pf_err_set = (sqfetch_cfs_set && (sqfetch_cfs_func == FUNC_PF)) ||
      (cq_cfs_set && (cq_cfs_func == FUNC_PF)) || (irq_cfs_set && (irq_cfs_func == FUNC_PF));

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
      ctl_cfs_q <= ctl_cfs_q || pf_err_set || (ctl_enable && !ctl_cfg_ok);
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
            if (ctl_drain_end) begin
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
  assign ctl_drain_busy = (ctl_state_q == CS_DRAIN) || ctl_clear_q;

  // VF enables. A rise of CC.EN while the VF's RDY is 0 is kept as a pending
  // bit, and the pending VFs are served one at a time in round robin. None
  // starts while the PF's controller reset drains.
  reg [NUM_FUNC-1:0] vf_en_q;
  reg [NUM_FUNC-1:0] vf_pend_q;
  reg [NUM_FUNC-1:0] vf_rdy_q;
  reg [NUM_FUNC-1:0] vf_cfs_q;
  reg [1:0] vs_state_q;
  reg [FUNC_IDX_W-1:0] vs_ptr_q;
  reg [FUNC_W-1:0] vs_func_q;
  reg vs_rd_q;
  reg [1:0] vs_wait_q;
  reg [QID_W-1:0] vs_qbase_q;
  reg [QID_W-1:0] vs_qcount_q;
  reg [VEC_W-1:0] vs_vbase_q;
  reg [VEC_W-1:0] vs_vcount_q;
  reg [TAG_QUOTA_W-1:0] vs_quota_q;
  reg vs_online_q;
  reg vs_load_q;
  reg [REG_DATA_W-1:0] vs_aqa_q;
  reg [ADDR_W-1:0] vs_asq_q;
  reg [ADDR_W-1:0] vs_acq_q;

  wire vs_hold = (ctl_state_q == CS_DRAIN) || ctl_disable;
  wire [NUM_FUNC-1:0] vf_rise = regs_func_cc_en & ~vf_en_q & VF_MASK;

  // from the function reset: VFs in reset or with one due, and the end step
  wire [NUM_FUNC-1:0] fr_hold;
  wire [NUM_FUNC-1:0] fr_end;
  wire [NUM_FUNC-1:0] fr_cfs_clear;
  wire [NUM_FUNC-1:0] fr_cfs_set;
  // RDY of a VF in reset does not stop its enable from being kept
  wire [NUM_FUNC-1:0] vf_live = vf_rdy_q & ~fr_hold;
  wire vs_found;
  wire [FUNC_IDX_W-1:0] vs_index;

  generate
    if (NUM_FUNC > 1) begin : g_vf_pick
      nd_rr_pick #(
          .WIDTH(NUM_FUNC)
      ) u_vf_pick (
          .req  (vf_pend_q & ~fr_hold),
          .ptr  (vs_ptr_q),
          .found(vs_found),
          .index(vs_index)
      );
    end else begin : g_no_vf
      assign vs_found = 1'b0;
      assign vs_index = {FUNC_IDX_W{1'b0}};
    end
  endgenerate

  wire vs_start = (vs_state_q == VS_IDLE) && vs_found && !vs_hold;

  // table entry of the VF being served
  reg [QID_W-1:0] vs_qbase_sel;
  reg [QID_W-1:0] vs_qcount_sel;
  reg [VEC_W-1:0] vs_vbase_sel;
  reg [VEC_W-1:0] vs_vcount_sel;
  reg [TAG_QUOTA_W-1:0] vs_quota_sel;
  reg vs_online_sel;
  reg vs_pair_valid;
  reg [FUNC_W-1:0] vs_index_func;
  reg [NUM_FUNC-1:0] vs_func_dec;
  reg [NUM_FUNC-1:0] vs_start_dec;
  reg [NUM_FUNC-1:0] vf_err_set;
  integer f;

  always @(*) begin
    vs_qbase_sel = {QID_W{1'b0}};
    vs_qcount_sel = {QID_W{1'b0}};
    vs_vbase_sel = {VEC_W{1'b0}};
    vs_vcount_sel = {VEC_W{1'b0}};
    vs_quota_sel = {TAG_QUOTA_W{1'b0}};
    vs_online_sel = 1'b0;
    vs_index_func = FUNC_PF;
    vs_index_func[FUNC_IDX_W-1:0] = vs_index;
    for (f = 0; f < NUM_FUNC; f = f + 1) begin
      vs_func_dec[f] = vs_func_q == f[FUNC_W-1:0];
      vs_start_dec[f] = vs_start && (vs_index == f[FUNC_IDX_W-1:0]);
      vf_err_set[f] = VF_MASK[f] && ((sqfetch_cfs_set && (sqfetch_cfs_func == f[FUNC_W-1:0])) ||
          (cq_cfs_set && (cq_cfs_func == f[FUNC_W-1:0])) ||
          (irq_cfs_set && (irq_cfs_func == f[FUNC_W-1:0])));
      if (vs_func_dec[f]) begin
        vs_qbase_sel  = regs_func_qbase[f*QID_W+:QID_W];
        vs_qcount_sel = regs_func_qcount[f*QID_W+:QID_W];
        vs_vbase_sel  = regs_func_vbase[f*VEC_W+:VEC_W];
        vs_vcount_sel = regs_func_vcount[f*VEC_W+:VEC_W];
        vs_quota_sel  = regs_func_tag_quota[f*TAG_QUOTA_W+:TAG_QUOTA_W];
        vs_online_sel = regs_func_online[f];
      end
    end
    vs_pair_valid = 1'b0;
    for (f = 0; f < NUM_Q; f = f + 1) begin
      vs_pair_valid = vs_pair_valid | (qctx_pair_valid[f] && (vs_qbase_q == f[QID_W-1:0]));
    end
  end

  // checks of the release on the VF's registers, then the VF's own
  wire [CC_CSS_W-1:0] vf_css = regs_vf_cfg_cc[CC_CSS_LSB+:CC_CSS_W];
  wire [CC_MPS_W-1:0] vf_mps = regs_vf_cfg_cc[CC_MPS_LSB+:CC_MPS_W];
  wire [CC_AMS_W-1:0] vf_ams = regs_vf_cfg_cc[CC_AMS_LSB+:CC_AMS_W];
  wire [CC_IOSQES_W-1:0] vf_iosqes = regs_vf_cfg_cc[CC_IOSQES_LSB+:CC_IOSQES_W];
  wire [CC_IOCQES_W-1:0] vf_iocqes = regs_vf_cfg_cc[CC_IOCQES_LSB+:CC_IOCQES_W];
  wire [AQA_QS_W-1:0] vf_asqs = regs_vf_cfg_aqa[AQA_ASQS_LSB+:AQA_QS_W];
  wire [AQA_QS_W-1:0] vf_acqs = regs_vf_cfg_aqa[AQA_ACQS_LSB+:AQA_QS_W];
  wire vf_still_en = regs_vf_cfg_cc[CC_EN_BIT];
  wire vf_regs_ok = (vf_asqs != {AQA_QS_W{1'b0}}) && (vf_acqs != {AQA_QS_W{1'b0}}) &&
      (regs_vf_cfg_asq[ASQ_ALIGN_W-1:0] == {ASQ_ALIGN_W{1'b0}}) &&
      (regs_vf_cfg_acq[ASQ_ALIGN_W-1:0] == {ASQ_ALIGN_W{1'b0}}) &&
      (vf_mps == {CC_MPS_W{1'b0}}) && (vf_css == {CC_CSS_W{1'b0}}) && (vf_ams == CC_AMS_RR) &&
      (vf_iosqes == CC_IOSQES_VAL) && (vf_iocqes == CC_IOCQES_VAL);
  // The pair and vector must lie inside the block, because nd_qctx ignores a
  // load outside the I/O pairs.
  wire vf_table_ok = vs_online_q && (vs_qcount_q != {QID_W{1'b0}}) &&
      (vs_vcount_q != {VEC_W{1'b0}}) && (vs_quota_q > VF_QUOTA_MIN) &&
      (vs_qbase_q != {QID_W{1'b0}}) && ({1'b0, vs_qbase_q} < QID_LIMIT) &&
      ({1'b0, vs_vbase_q} < QID_LIMIT) && !vs_pair_valid;
  wire vs_check = vs_state_q == VS_CHECK;
  wire vs_abort = vs_check && vs_hold;
  wire vs_load = vs_check && !vs_hold && vf_still_en && vf_regs_ok && vf_table_ok;
  wire vs_fail = vs_check && !vs_hold && vf_still_en && !(vf_regs_ok && vf_table_ok);
  wire vs_ready = (vs_state_q == VS_WAIT) && (vs_wait_q == 2'd0) && !ctl_drain_end;

  // Pending bits. A rise of the VF being served up to its register read is
  // taken by that service, and a rise after a load belongs to a live pair,
  // or the VF would be served twice and fail on its own pair. A rise after a
  // read that found CC.EN at 0 stays pending. An aborted check waits for the
  // drain to end.
  wire vs_busy = (vs_state_q == VS_READ) || (vs_state_q == VS_WAIT) || vs_load;
  wire [NUM_FUNC-1:0] vf_pend_d = (((vf_pend_q | (vf_rise & ~vf_live)) &
      ~(vs_func_dec & {NUM_FUNC{vs_busy}})) | (vs_func_dec & {NUM_FUNC{vs_abort}})) &
      ~vs_start_dec & regs_func_cc_en & ~vf_live & VF_MASK;
  // A VF's CFS clears while its CC.EN and RDY are both 0. The end of the
  // PF's drain clears every VF's RDY and fails those still enabled and not
  // waiting to be served.
  wire [NUM_FUNC-1:0] vf_cfs_set = vf_err_set | (vs_func_dec & {NUM_FUNC{vs_fail}}) |
      ({NUM_FUNC{ctl_drain_end}} & regs_func_cc_en & ~vf_pend_d & VF_MASK);
  wire [NUM_FUNC-1:0] vf_disabled = ~regs_func_cc_en & ~vf_rdy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vf_en_q <= {NUM_FUNC{1'b0}};
      vf_pend_q <= {NUM_FUNC{1'b0}};
      vf_rdy_q <= {NUM_FUNC{1'b0}};
      vf_cfs_q <= {NUM_FUNC{1'b0}};
      vs_state_q <= VS_IDLE;
      vs_ptr_q <= {FUNC_IDX_W{1'b0}};
      vs_func_q <= FUNC_PF;
      vs_rd_q <= 1'b0;
      vs_wait_q <= 2'd0;
      vs_load_q <= 1'b0;
    end else begin
      vf_en_q <= regs_func_cc_en;
      vf_pend_q <= vf_pend_d;
      vf_cfs_q <= (((vf_cfs_q | vf_cfs_set) & ~vf_disabled & ~fr_cfs_clear) | fr_cfs_set) & VF_MASK;
      vs_rd_q <= vs_start;
      vs_load_q <= vs_load;
      if (ctl_drain_end) begin
        vf_rdy_q <= {NUM_FUNC{1'b0}};
      end else if (vs_ready) begin
        vf_rdy_q <= (vf_rdy_q | (vs_func_dec & VF_MASK)) & ~fr_end;
      end else begin
        vf_rdy_q <= vf_rdy_q & ~fr_end;
      end
      case (vs_state_q)
        VS_IDLE: begin
          if (vs_start) begin
            vs_state_q <= VS_READ;
            vs_func_q  <= vs_index_func;
            vs_ptr_q   <= vs_index + 1'b1;
          end
        end
        VS_READ: vs_state_q <= VS_CHECK;
        VS_CHECK: begin
          vs_state_q <= vs_load ? VS_WAIT : VS_IDLE;
          vs_wait_q  <= VS_WAIT_CYCLES;
        end
        default: begin
          vs_wait_q <= vs_wait_q - 1'b1;
          if (vs_wait_q == 2'd0 || ctl_drain_end) begin
            vs_state_q <= VS_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (vs_state_q == VS_READ) begin
      vs_qbase_q  <= vs_qbase_sel;
      vs_qcount_q <= vs_qcount_sel;
      vs_vbase_q  <= vs_vbase_sel;
      vs_vcount_q <= vs_vcount_sel;
      vs_quota_q  <= vs_quota_sel;
      vs_online_q <= vs_online_sel;
    end
    if (vs_check) begin
      vs_aqa_q <= regs_vf_cfg_aqa;
      vs_asq_q <= regs_vf_cfg_asq;
      vs_acq_q <= regs_vf_cfg_acq;
    end
  end

  reg [2*NUM_FUNC-1:0] func_shst;
  always @(*) begin
    func_shst = {2 * NUM_FUNC{1'b0}};
    func_shst[1:0] = ctl_shst_q;
  end

  assign ctl_vf_cfg_rd_valid = vs_rd_q;
  assign ctl_vf_cfg_rd_func = vs_func_q;
  assign ctl_vf_load_valid = vs_load_q;
  assign ctl_vf_load_func = vs_func_q;
  assign ctl_vf_load_qid = vs_qbase_q;
  assign ctl_vf_load_vec = vs_vbase_q;
  assign ctl_vf_load_aqa = vs_aqa_q;
  assign ctl_vf_load_asq = vs_asq_q;
  assign ctl_vf_load_acq = vs_acq_q;
  assign ctl_func_rdy = (vf_rdy_q & VF_MASK) | (PF_ONEHOT & {NUM_FUNC{ctl_rdy_q}});
  assign ctl_func_cfs = (vf_cfs_q & VF_MASK) | (PF_ONEHOT & {NUM_FUNC{ctl_cfs_q}});
  assign ctl_func_shst = func_shst;

  // function reset
  generate
    if (NUM_VF > 0) begin : g_func_rst
      nd_ctl_func #(
          .NUM_IOQ (NUM_IOQ),
          .NUM_TAGS(NUM_TAGS),
          .NUM_RD  (NUM_RD),
          .NUM_VF  (NUM_VF)
      ) u_func (
          .clk                   (clk),
          .rst_n                 (rst_n),
          .regs_func_cc_en       (regs_func_cc_en),
          .regs_func_rst_valid   (regs_func_rst_valid),
          .regs_func_rst_func    (regs_func_rst_func),
          .pcie_vf_flr_req       (pcie_vf_flr_req),
          .pcie_vf_flr_done      (pcie_vf_flr_done),
          .tags_func_count       (tags_func_count),
          .sqarb_func_busy       (sqarb_func_busy),
          .ptrwalk_func_busy     (ptrwalk_func_busy),
          .cq_func_busy          (cq_func_busy),
          .irq_func_busy         (irq_func_busy),
          .qctx_sq_owner         (qctx_sq_owner),
          .qctx_cq_owner_vec     (qctx_cq_owner_vec),
          .fr_del_take           (regs_qdel_valid && regs_qdel_ready),
          .fr_del_qid            (regs_qdel_qid),
          .fr_del_busy           (del_state_q != DS_IDLE),
          .fr_vf_rdy             (vf_rdy_q & VF_MASK),
          .fr_en_busy            (vs_func_dec & {NUM_FUNC{vs_state_q != VS_IDLE}} & VF_MASK),
          .fr_hold               (fr_hold),
          .fr_end                (fr_end),
          .fr_cfs_clear          (fr_cfs_clear),
          .fr_cfs_set            (fr_cfs_set),
          .ctl_func_stop         (ctl_func_stop),
          .ctl_func_rst_take     (ctl_func_rst_take),
          .ctl_func_rip          (ctl_func_rip),
          .ctl_func_flr          (ctl_func_flr),
          .ctl_func_clear_valid  (ctl_func_clear_valid),
          .ctl_func_clear_func   (ctl_func_clear_func),
          .ctl_func_clear_flr    (ctl_func_clear_flr),
          .ctl_func_clear_regs   (ctl_func_clear_regs),
          .ctl_func_clear_offline(ctl_func_clear_offline)
      );
    end else begin : g_no_func_rst
      assign pcie_vf_flr_done = {VF_PORT_W{1'b0}};
      assign fr_hold = {NUM_FUNC{1'b0}};
      assign fr_end = {NUM_FUNC{1'b0}};
      assign fr_cfs_clear = {NUM_FUNC{1'b0}};
      assign fr_cfs_set = {NUM_FUNC{1'b0}};
      assign ctl_func_stop = {NUM_FUNC{1'b0}};
      assign ctl_func_rst_take = {NUM_FUNC{1'b0}};
      assign ctl_func_rip = {NUM_FUNC{1'b0}};
      assign ctl_func_flr = {NUM_FUNC{1'b0}};
      assign ctl_func_clear_valid = 1'b0;
      assign ctl_func_clear_func = FUNC_PF;
      assign ctl_func_clear_flr = 1'b0;
      assign ctl_func_clear_regs = 1'b0;
      assign ctl_func_clear_offline = 1'b0;
    end
  endgenerate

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
