// Creation writes of nd_qctx. Firmware creations are registered, and the
// admin pair load of a VF enable writes its SQ one cycle after the load pulse
// and its CQ the cycle after that. The two load writes win, and firmware
// creations that meet them wait in a two-entry hold, oldest first.

module nd_qctx_create (
    clk,
    rst_n,
    regs_qc_valid,
    regs_qc_cq,
    regs_qc_qid,
    regs_qc_base,
    regs_qc_size,
    regs_qc_cqid,
    regs_qc_class,
    regs_qc_vec,
    regs_qc_ien,
    regs_qc_owner,
    regs_qc_local_qid,
    ctl_vf_load_valid,
    ctl_vf_load_func,
    ctl_vf_load_qid,
    ctl_vf_load_vec,
    ctl_vf_load_aqa,
    ctl_vf_load_asq,
    ctl_vf_load_acq,
    create_valid,
    create_cq,
    create_qid,
    create_page,
    create_size,
    create_cqid,
    create_class,
    create_vec,
    create_ien,
    create_owner,
    create_local_qid,
    create_admin
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_regmap.vh"

  localparam PAGE_BASE_W = ADDR_W - PAGE_SHIFT;
  localparam REQ_W = 1 + QID_W + PAGE_BASE_W + QPTR_W + QID_W + CLS_W + VEC_W + 1 + FUNC_W + QID_W;

  input wire clk;
  input wire rst_n;
  input wire regs_qc_valid;
  input wire regs_qc_cq;
  input wire [QID_W-1:0] regs_qc_qid;
  input wire [ADDR_W-1:0] regs_qc_base;
  input wire [QPTR_W-1:0] regs_qc_size;
  input wire [QID_W-1:0] regs_qc_cqid;
  input wire [CLS_W-1:0] regs_qc_class;
  input wire [VEC_W-1:0] regs_qc_vec;
  input wire regs_qc_ien;
  input wire [FUNC_W-1:0] regs_qc_owner;
  input wire [QID_W-1:0] regs_qc_local_qid;
  input wire ctl_vf_load_valid;
  input wire [FUNC_W-1:0] ctl_vf_load_func;
  input wire [QID_W-1:0] ctl_vf_load_qid;
  input wire [VEC_W-1:0] ctl_vf_load_vec;
  input wire [REG_DATA_W-1:0] ctl_vf_load_aqa;
  input wire [ADDR_W-1:0] ctl_vf_load_asq;
  input wire [ADDR_W-1:0] ctl_vf_load_acq;
  output wire create_valid;
  output wire create_cq;
  output wire [QID_W-1:0] create_qid;
  output wire [PAGE_BASE_W-1:0] create_page;
  output wire [QPTR_W-1:0] create_size;
  output wire [QID_W-1:0] create_cqid;
  output wire [CLS_W-1:0] create_class;
  output wire [VEC_W-1:0] create_vec;
  output wire create_ien;
  output wire [FUNC_W-1:0] create_owner;
  output wire [QID_W-1:0] create_local_qid;
  output wire create_admin;

  // firmware request, the PF's local QID is the global one
  wire [QID_W-1:0] req_local_qid = (regs_qc_owner == FUNC_PF) ? regs_qc_qid : regs_qc_local_qid;
  wire [REQ_W-1:0] req_in = {
    regs_qc_cq,
    regs_qc_qid,
    regs_qc_base[ADDR_W-1:PAGE_SHIFT],
    regs_qc_size,
    regs_qc_cqid,
    regs_qc_class,
    regs_qc_vec,
    regs_qc_ien,
    regs_qc_owner,
    req_local_qid
  };

  reg stage_valid_q;
  reg [REQ_W-1:0] stage_q;
  reg [1:0] hold_valid_q;
  reg [REQ_W-1:0] hold0_q;
  reg [REQ_W-1:0] hold1_q;

  // VF admin pair load
  reg vf_sq_q;
  reg vf_cq_q;
  reg [FUNC_W-1:0] vf_func_q;
  reg [QID_W-1:0] vf_qid_q;
  reg [VEC_W-1:0] vf_vec_q;
  reg [AQA_QS_W-1:0] vf_asqs_q;
  reg [AQA_QS_W-1:0] vf_acqs_q;
  reg [PAGE_BASE_W-1:0] vf_sq_page_q;
  reg [PAGE_BASE_W-1:0] vf_cq_page_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vf_sq_q <= 1'b0;
      vf_cq_q <= 1'b0;
    end else begin
      vf_sq_q <= ctl_vf_load_valid;
      vf_cq_q <= vf_sq_q;
    end
  end

  always @(posedge clk) begin
    if (ctl_vf_load_valid) begin
      vf_func_q <= ctl_vf_load_func;
      vf_qid_q <= ctl_vf_load_qid;
      vf_vec_q <= ctl_vf_load_vec;
      vf_asqs_q <= ctl_vf_load_aqa[AQA_ASQS_LSB+:AQA_QS_W];
      vf_acqs_q <= ctl_vf_load_aqa[AQA_ACQS_LSB+:AQA_QS_W];
      vf_sq_page_q <= ctl_vf_load_asq[ADDR_W-1:PAGE_SHIFT];
      vf_cq_page_q <= ctl_vf_load_acq[ADDR_W-1:PAGE_SHIFT];
    end
  end

  wire vf_busy = vf_sq_q || vf_cq_q;

  // firmware creations, oldest first
  wire head_valid = hold_valid_q[0] || stage_valid_q;
  wire [REQ_W-1:0] head = hold_valid_q[0] ? hold0_q : stage_q;
  wire fw_go = head_valid && !vf_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
      hold_valid_q  <= 2'b00;
    end else begin
      stage_valid_q <= regs_qc_valid;
      if (fw_go) begin
        if (hold_valid_q[0]) begin
          hold_valid_q <= {hold_valid_q[1] && stage_valid_q, hold_valid_q[1] || stage_valid_q};
        end
      end else if (stage_valid_q) begin
        hold_valid_q <= {hold_valid_q[0], 1'b1};
      end
    end
  end

  always @(posedge clk) begin
    if (regs_qc_valid) begin
      stage_q <= req_in;
    end
    if (fw_go) begin
      if (hold_valid_q[0]) begin
        hold0_q <= hold_valid_q[1] ? hold1_q : stage_q;
        hold1_q <= stage_q;
      end
    end else if (stage_valid_q) begin
      if (hold_valid_q[0]) begin
        hold1_q <= stage_q;
      end else begin
        hold0_q <= stage_q;
      end
    end
  end

  // fields of the firmware request at the head
  wire head_cq;
  wire [QID_W-1:0] head_qid;
  wire [PAGE_BASE_W-1:0] head_page;
  wire [QPTR_W-1:0] head_size;
  wire [QID_W-1:0] head_cqid;
  wire [CLS_W-1:0] head_class;
  wire [VEC_W-1:0] head_vec;
  wire head_ien;
  wire [FUNC_W-1:0] head_owner;
  wire [QID_W-1:0] head_local_qid;

  assign {head_cq, head_qid, head_page, head_size, head_cqid, head_class, head_vec, head_ien,
          head_owner, head_local_qid} = head;

  // load writes first
  wire [QPTR_W-1:0] vf_size = {{(QPTR_W - AQA_QS_W) {1'b0}}, vf_cq_q ? vf_acqs_q : vf_asqs_q};

  assign create_valid = vf_busy || fw_go;
  assign create_cq = vf_busy ? vf_cq_q : head_cq;
  assign create_qid = vf_busy ? vf_qid_q : head_qid;
  assign create_page = vf_busy ? (vf_cq_q ? vf_cq_page_q : vf_sq_page_q) : head_page;
  assign create_size = vf_busy ? vf_size : head_size;
  assign create_cqid = vf_busy ? vf_qid_q : head_cqid;
  assign create_class = vf_busy ? QPRIO_URGENT : head_class;
  assign create_vec = vf_busy ? vf_vec_q : head_vec;
  assign create_ien = vf_busy || head_ien;
  assign create_owner = vf_busy ? vf_func_q : head_owner;
  assign create_local_qid = vf_busy ? {QID_W{1'b0}} : head_local_qid;
  assign create_admin = vf_busy;

endmodule
