// Firmware control, status and configuration registers. The slave's write
// strobe updates them, handshakes with nd_ctl, nd_tags and the movers set
// and clear the sticky status, and the read-back word is formed from the
// register address the slave holds.

module nd_regs_fw_file (
    clk,
    rst_n,
    fw_wr_w1,
    fw_wr_reg,
    fw_wr_data,
    fw_rd_reg,
    fw_reg_rdata,
    regs_cc,
    ctl_csts_rdy,
    ctl_csts_cfs,
    ctl_csts_shst,
    ctl_fw_shn_req,
    ctl_fw_rst_req,
    ctl_qdel_done_valid,
    ctl_qdel_done_cq,
    ctl_qdel_done_qid,
    fw_irq,
    regs_shn_ack,
    regs_qc_valid,
    regs_qc_cq,
    regs_qc_qid,
    regs_qc_base,
    regs_qc_size,
    regs_qc_cqid,
    regs_qc_class,
    regs_qc_vec,
    regs_qc_ien,
    regs_qdel_valid,
    regs_qdel_ready,
    regs_qdel_cq,
    regs_qdel_qid,
    regs_arb_ab,
    regs_arb_hpw,
    regs_arb_mpw,
    regs_arb_lpw,
    regs_ns_active,
    regs_coal_wr_valid,
    regs_coal_vec,
    regs_coal_thr,
    regs_coal_time,
    regs_coal_cd,
    regs_abort_valid,
    regs_abort_ready,
    regs_abort_by_cid,
    regs_abort_sqid,
    regs_abort_cid,
    regs_post_valid,
    regs_post_ready,
    regs_post_tag,
    regs_post_dw0,
    regs_post_dw1,
    regs_post_status,
    fw_xfer_tag,
    fw_xfer_d2h,
    fw_xfer_sgl,
    fw_xfer_len,
    fw_xfer_word,
    fw_xfer_dptr,
    fw_xfer_busy,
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
    fw_mb_valid,
    fw_mb_data,
    func_rej,
    func_bar_irq,
    func_rst_irq,
    fw_mb_count,
    fw_ev_count,
    fw_ev_head,
    fw_ev_ovf
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_regmap.vh"

  localparam MB_W = 2 * QID_W + FUNC_W + TAG_W + SQE_W;
  localparam MB_CNT_W = $clog2(FW_MB_DEPTH + 1);
  localparam EV_CNT_W = $clog2(FW_EV_DEPTH + 1);
  localparam SQE_DW_W = 4;
  localparam FW_WIN_LSB = 8;
  localparam [7:0] FW_WIN_MB = 8'h01;
  localparam [5:0] MB_SQE_OFF = FW_MB_SQE[7:2];

  input wire clk;
  input wire rst_n;
  input wire fw_wr_w1;
  input wire [FW_ADDR_W-1:0] fw_wr_reg;
  input wire [REG_DATA_W-1:0] fw_wr_data;
  input wire [FW_ADDR_W-1:0] fw_rd_reg;
  output reg [REG_DATA_W-1:0] fw_reg_rdata;
  input wire [31:0] regs_cc;
  input wire ctl_csts_rdy;
  input wire ctl_csts_cfs;
  input wire [1:0] ctl_csts_shst;
  input wire ctl_fw_shn_req;
  input wire ctl_fw_rst_req;
  input wire ctl_qdel_done_valid;
  input wire ctl_qdel_done_cq;
  input wire [QID_W-1:0] ctl_qdel_done_qid;
  output wire fw_irq;
  output wire regs_shn_ack;
  output wire regs_qc_valid;
  output wire regs_qc_cq;
  output wire [QID_W-1:0] regs_qc_qid;
  output wire [ADDR_W-1:0] regs_qc_base;
  output wire [QPTR_W-1:0] regs_qc_size;
  output wire [QID_W-1:0] regs_qc_cqid;
  output wire [CLS_W-1:0] regs_qc_class;
  output wire [VEC_W-1:0] regs_qc_vec;
  output wire regs_qc_ien;
  output wire regs_qdel_valid;
  input wire regs_qdel_ready;
  output wire regs_qdel_cq;
  output wire [QID_W-1:0] regs_qdel_qid;
  output wire [2:0] regs_arb_ab;
  output wire [7:0] regs_arb_hpw;
  output wire [7:0] regs_arb_mpw;
  output wire [7:0] regs_arb_lpw;
  output wire [NS_MAX-1:0] regs_ns_active;
  output wire regs_coal_wr_valid;
  output wire [VEC_W-1:0] regs_coal_vec;
  output wire [7:0] regs_coal_thr;
  output wire [7:0] regs_coal_time;
  output wire regs_coal_cd;
  output wire regs_abort_valid;
  input wire regs_abort_ready;
  output wire regs_abort_by_cid;
  output wire [QID_W-1:0] regs_abort_sqid;
  output wire [15:0] regs_abort_cid;
  output wire regs_post_valid;
  input wire regs_post_ready;
  output wire [TAG_W-1:0] regs_post_tag;
  output wire [31:0] regs_post_dw0;
  output wire [31:0] regs_post_dw1;
  output wire [STATUS_W-1:0] regs_post_status;
  output wire [TAG_W-1:0] fw_xfer_tag;
  output wire fw_xfer_d2h;
  output wire fw_xfer_sgl;
  output wire [FW_XFER_LEN_W-1:0] fw_xfer_len;
  output wire [FWB_ADDR_W-1:0] fw_xfer_word;
  output wire [DPTR_W-1:0] fw_xfer_dptr;
  input wire fw_xfer_busy;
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
  input wire fw_mb_valid;
  input wire [MB_W-1:0] fw_mb_data;
  input wire func_rej;
  input wire func_bar_irq;
  input wire func_rst_irq;
  input wire [MB_CNT_W-1:0] fw_mb_count;
  input wire [EV_CNT_W-1:0] fw_ev_count;
  input wire [EV_W-1:0] fw_ev_head;
  input wire fw_ev_ovf;

  // interrupt, control and status
  reg [FW_IRQ_W-1:0] fw_irq_en_q;
  reg fw_xfer_done_q;
  reg fw_qdel_done_q;
  reg fw_shn_req_q;
  reg fw_rst_req_q;
  reg fw_irq_q;
  reg fw_shn_ack_q;

  // completion post
  reg [TAG_W-1:0] fw_post_tag_q;
  reg [31:0] fw_post_dw0_q;
  reg [31:0] fw_post_dw1_q;
  reg [STATUS_W-1:0] fw_post_status_q;
  reg fw_post_valid_q;

  // transfers
  reg [TAG_W-1:0] fw_xfer_tag_q;
  reg fw_xfer_d2h_q;
  reg [1:0] fw_xfer_psdt_q;
  reg [FW_XFER_LEN_W-1:0] fw_xfer_len_q;
  reg [FWB_ADDR_W-1:0] fw_xfer_word_q;
  reg [DPTR_W-1:0] fw_xfer_dptr_q;
  reg [FW_XFER_DONE_W-1:0] fw_xfer_done_cnt_q;
  reg [SC_W-1:0] fw_xfer_sc_q;
  reg fw_xfer_err_q;
  reg [TAG_W-1:0] fw_xfer_last_tag_q;
  reg fw_xfer_last_err_q;
  reg fw_xfer_last_d2h_q;

  // queue create, delete and abort
  reg [QID_W-1:0] fw_qc_qid_q;
  reg [ADDR_W-1:0] fw_qc_base_q;
  reg [QPTR_W-1:0] fw_qc_size_q;
  reg [QID_W-1:0] fw_qc_cqid_q;
  reg [CLS_W-1:0] fw_qc_class_q;
  reg [VEC_W-1:0] fw_qc_vec_q;
  reg fw_qc_ien_q;
  reg fw_qc_cq_q;
  reg fw_qc_valid_q;
  reg fw_qdel_valid_q;
  reg fw_qdel_active_q;
  reg fw_qdel_cq_q;
  reg [QID_W-1:0] fw_qdel_qid_q;
  reg fw_qdel_done_cq_q;
  reg [QID_W-1:0] fw_qdel_done_qid_q;
  reg fw_rdy_q;
  reg [15:0] fw_abort_cid_q;
  reg [15:0] fw_abort_req_cid_q;
  reg fw_abort_valid_q;
  reg fw_abort_by_cid_q;
  reg [QID_W-1:0] fw_abort_sqid_q;

  // configuration
  reg [NS_MAX-1:0] fw_ns_active_q;
  reg [31:0] fw_arb_q;
  reg [7:0] fw_coal_thr_q;
  reg [7:0] fw_coal_time_q;
  reg [VEC_W-1:0] fw_coal_vec_q;
  reg fw_coal_cd_q;
  reg fw_coal_valid_q;

  // write actions
  wire fw_status_clr = fw_wr_w1 && (fw_wr_reg == FW_IRQ_STATUS);
  wire fw_qdel_clr = (fw_status_clr && fw_wr_data[FW_IRQ_QDEL_BIT]) ||
      (fw_wr_w1 && (fw_wr_reg == FW_QDEL_STATUS) && fw_wr_data[FW_QDEL_DONE_BIT]);
  wire fw_xfer_err_clr = fw_wr_w1 && (fw_wr_reg == FW_XFER_STATUS) && fw_wr_data[FW_XFER_ERR_BIT];
  wire fw_qdel_busy = fw_qdel_valid_q || fw_qdel_active_q;
  wire fw_qdel_req = fw_wr_w1 && (fw_wr_reg == FW_QDEL_REQ) && !fw_qdel_busy;

  // RDY falls in exactly the cycle nd_ctl clears the controller contexts
  wire fw_ctl_clear = fw_rdy_q && !ctl_csts_rdy;
  // A deletion left over from before a controller reset can still finish
  // after it, so its DONE is dropped at the reset and again at the next
  // request, to avoid crediting it to a later deletion.
  wire fw_qdel_forget = fw_qdel_req || fw_ctl_clear;
  wire fw_abort_req = fw_wr_w1 && (fw_wr_reg == FW_ABORT_REQ) && !fw_abort_valid_q;

  // register writes and sticky status
  // interrupt status
  wire [FW_IRQ_W-1:0] fw_irq_status = {
    func_rst_irq,
    func_bar_irq,
    func_rej,
    fw_rst_req_q,
    fw_shn_req_q,
    fw_qdel_done_q,
    fw_xfer_done_q,
    fw_ev_count != {EV_CNT_W{1'b0}},
    fw_mb_valid
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fw_irq_en_q <= {FW_IRQ_W{1'b0}};
      fw_xfer_done_q <= 1'b0;
      fw_qdel_done_q <= 1'b0;
      fw_shn_req_q <= 1'b0;
      fw_rst_req_q <= 1'b0;
      fw_irq_q <= 1'b0;
      fw_shn_ack_q <= 1'b0;
      fw_post_tag_q <= {TAG_W{1'b0}};
      fw_post_dw0_q <= 32'd0;
      fw_post_dw1_q <= 32'd0;
      fw_post_status_q <= {STATUS_W{1'b0}};
      fw_post_valid_q <= 1'b0;
      fw_xfer_tag_q <= {TAG_W{1'b0}};
      fw_xfer_d2h_q <= 1'b0;
      fw_xfer_psdt_q <= 2'd0;
      fw_xfer_len_q <= {FW_XFER_LEN_W{1'b0}};
      fw_xfer_word_q <= {FWB_ADDR_W{1'b0}};
      fw_xfer_dptr_q <= {DPTR_W{1'b0}};
      fw_xfer_done_cnt_q <= {FW_XFER_DONE_W{1'b0}};
      fw_xfer_sc_q <= {SC_W{1'b0}};
      fw_xfer_err_q <= 1'b0;
      fw_xfer_last_tag_q <= {TAG_W{1'b0}};
      fw_xfer_last_err_q <= 1'b0;
      fw_xfer_last_d2h_q <= 1'b0;
      fw_qc_qid_q <= {QID_W{1'b0}};
      fw_qc_base_q <= {ADDR_W{1'b0}};
      fw_qc_size_q <= {QPTR_W{1'b0}};
      fw_qc_cqid_q <= {QID_W{1'b0}};
      fw_qc_class_q <= {CLS_W{1'b0}};
      fw_qc_vec_q <= {VEC_W{1'b0}};
      fw_qc_ien_q <= 1'b0;
      fw_qc_cq_q <= 1'b0;
      fw_qc_valid_q <= 1'b0;
      fw_qdel_valid_q <= 1'b0;
      fw_qdel_active_q <= 1'b0;
      fw_qdel_cq_q <= 1'b0;
      fw_qdel_qid_q <= {QID_W{1'b0}};
      fw_qdel_done_cq_q <= 1'b0;
      fw_qdel_done_qid_q <= {QID_W{1'b0}};
      fw_rdy_q <= 1'b0;
      fw_abort_cid_q <= 16'd0;
      fw_abort_req_cid_q <= 16'd0;
      fw_abort_valid_q <= 1'b0;
      fw_abort_by_cid_q <= 1'b0;
      fw_abort_sqid_q <= {QID_W{1'b0}};
      fw_ns_active_q <= {NS_MAX{1'b0}};
      fw_arb_q <= FW_ARB_RESET;
      fw_coal_thr_q <= 8'd0;
      fw_coal_time_q <= 8'd0;
      fw_coal_vec_q <= {VEC_W{1'b0}};
      fw_coal_cd_q <= 1'b0;
      fw_coal_valid_q <= 1'b0;
    end else begin
      // pulses
      fw_shn_ack_q <= fw_wr_w1 && (fw_wr_reg == FW_SHN_ACK);
      fw_qc_valid_q <= fw_wr_w1 && (fw_wr_reg == FW_QC_CREATE);
      fw_coal_valid_q <= fw_wr_w1 && (fw_wr_reg == FW_COAL_VEC);

      // sticky causes, a set wins over a clear in the same cycle
      fw_shn_req_q <= ctl_fw_shn_req ||
          (fw_shn_req_q && !(fw_status_clr && fw_wr_data[FW_IRQ_SHN_BIT]));
      fw_rst_req_q <= ctl_fw_rst_req ||
          (fw_rst_req_q && !(fw_status_clr && fw_wr_data[FW_IRQ_RST_BIT]));
      fw_rdy_q <= ctl_csts_rdy;
      fw_qdel_done_q <= !fw_ctl_clear &&
          (ctl_qdel_done_valid || (fw_qdel_done_q && !fw_qdel_clr && !fw_qdel_req));

      // completion post held until nd_tags takes it
      if (fw_post_valid_q && regs_post_ready) begin
        fw_post_valid_q <= 1'b0;
      end else if (fw_wr_w1 && (fw_wr_reg == FW_POST_STATUS)) begin
        fw_post_valid_q <= 1'b1;
      end

      // transfer ends
      if ((rdma_fin_valid && rdma_fin_fw) || (wdma_fin_valid && wdma_fin_fw)) begin
        fw_xfer_done_q <= 1'b1;
      end else if (fw_status_clr && fw_wr_data[FW_IRQ_XFER_BIT]) begin
        fw_xfer_done_q <= 1'b0;
      end
      fw_xfer_done_cnt_q <= fw_xfer_done_cnt_q +
          {{(FW_XFER_DONE_W - 1) {1'b0}}, rdma_fin_valid && rdma_fin_fw} +
          {{(FW_XFER_DONE_W - 1) {1'b0}}, wdma_fin_valid && wdma_fin_fw};
      if (wdma_fin_valid && wdma_fin_fw) begin
        fw_xfer_last_tag_q <= wdma_fin_tag;
        fw_xfer_last_err_q <= wdma_fin_err;
        fw_xfer_last_d2h_q <= 1'b1;
      end else if (rdma_fin_valid && rdma_fin_fw) begin
        fw_xfer_last_tag_q <= rdma_fin_tag;
        fw_xfer_last_err_q <= rdma_fin_err;
        fw_xfer_last_d2h_q <= 1'b0;
      end
      if (wdma_fin_valid && wdma_fin_fw && wdma_fin_err) begin
        fw_xfer_err_q <= 1'b1;
        fw_xfer_sc_q  <= wdma_fin_sc;
      end else if (rdma_fin_valid && rdma_fin_fw && rdma_fin_err) begin
        fw_xfer_err_q <= 1'b1;
        fw_xfer_sc_q  <= rdma_fin_sc;
      end else if (fw_xfer_err_clr) begin
        fw_xfer_err_q <= 1'b0;
      end

      // queue deletion handshake and status
      if (fw_qdel_req) begin
        fw_qdel_valid_q <= 1'b1;
        fw_qdel_active_q <= 1'b1;
        fw_qdel_qid_q <= fw_wr_data[FW_QDEL_QID_LSB+:QID_W];
        fw_qdel_cq_q <= fw_wr_data[FW_QDEL_CQ_BIT];
      end else if (regs_qdel_ready) begin
        fw_qdel_valid_q <= 1'b0;
      end
      if (ctl_qdel_done_valid) begin
        fw_qdel_active_q <= 1'b0;
      end
      if (fw_qdel_forget) begin
        fw_qdel_done_cq_q  <= 1'b0;
        fw_qdel_done_qid_q <= {QID_W{1'b0}};
      end else if (ctl_qdel_done_valid) begin
        fw_qdel_done_cq_q  <= ctl_qdel_done_cq;
        fw_qdel_done_qid_q <= ctl_qdel_done_qid;
      end

      // Abort handshake. The request takes its own copy of FW_ABORT_CID, so
      // a CID written while BUSY is set waits for the next request.
      if (fw_abort_req) begin
        fw_abort_valid_q   <= 1'b1;
        fw_abort_sqid_q    <= fw_wr_data[FW_ABORT_SQID_LSB+:QID_W];
        fw_abort_by_cid_q  <= fw_wr_data[FW_ABORT_BY_CID_BIT];
        fw_abort_req_cid_q <= fw_abort_cid_q;
      end else if (regs_abort_ready) begin
        fw_abort_valid_q <= 1'b0;
      end

      fw_irq_q <= |(fw_irq_status & fw_irq_en_q);

      // plain registers, written as whole dwords
      if (fw_wr_w1) begin
        case (fw_wr_reg)
          FW_IRQ_ENABLE: fw_irq_en_q <= fw_wr_data[FW_IRQ_W-1:0];
          FW_POST_TAG: fw_post_tag_q <= fw_wr_data[TAG_W-1:0];
          FW_POST_DW0: fw_post_dw0_q <= fw_wr_data;
          FW_POST_DW1: fw_post_dw1_q <= fw_wr_data;
          FW_POST_STATUS: fw_post_status_q <= fw_wr_data[STATUS_W-1:0];
          FW_XFER_TAG: fw_xfer_tag_q <= fw_wr_data[TAG_W-1:0];
          FW_XFER_CTRL: begin
            fw_xfer_d2h_q  <= fw_wr_data[FW_XFER_D2H_BIT];
            fw_xfer_psdt_q <= fw_wr_data[FW_XFER_PSDT_LSB+:2];
          end
          FW_XFER_LEN: fw_xfer_len_q <= fw_wr_data[FW_XFER_LEN_W-1:0];
          FW_XFER_OFF: fw_xfer_word_q <= fw_wr_data[FW_XFER_OFF_LSB+:FWB_ADDR_W];
          FW_XFER_DPTR0: fw_xfer_dptr_q[31:0] <= fw_wr_data;
          FW_XFER_DPTR1: fw_xfer_dptr_q[63:32] <= fw_wr_data;
          FW_XFER_DPTR2: fw_xfer_dptr_q[95:64] <= fw_wr_data;
          FW_XFER_DPTR3: fw_xfer_dptr_q[127:96] <= fw_wr_data;
          FW_QC_QID: fw_qc_qid_q <= fw_wr_data[QID_W-1:0];
          FW_QC_BASE_LO: fw_qc_base_q[31:0] <= fw_wr_data;
          FW_QC_BASE_HI: fw_qc_base_q[63:32] <= fw_wr_data;
          FW_QC_SIZE: fw_qc_size_q <= fw_wr_data[QPTR_W-1:0];
          FW_QC_SQ_ATTR: begin
            fw_qc_cqid_q  <= fw_wr_data[FW_QC_CQID_LSB+:QID_W];
            fw_qc_class_q <= fw_wr_data[FW_QC_QPRIO_LSB+:CLS_W];
          end
          FW_QC_CQ_ATTR: begin
            fw_qc_vec_q <= fw_wr_data[FW_QC_VEC_LSB+:VEC_W];
            fw_qc_ien_q <= fw_wr_data[FW_QC_IEN_BIT];
          end
          FW_QC_CREATE: fw_qc_cq_q <= fw_wr_data[FW_QC_CQ_BIT];
          FW_ABORT_CID: fw_abort_cid_q <= fw_wr_data[15:0];
          FW_NS_ACTIVE: fw_ns_active_q <= fw_wr_data[NS_MAX-1:0];
          FW_ARB: fw_arb_q <= fw_wr_data & FW_ARB_WR_MASK;
          FW_COAL_CFG: begin
            fw_coal_thr_q  <= fw_wr_data[FW_COAL_THR_LSB+:8];
            fw_coal_time_q <= fw_wr_data[FW_COAL_TIME_LSB+:8];
          end
          FW_COAL_VEC: begin
            fw_coal_vec_q <= fw_wr_data[FW_COAL_VEC_LSB+:VEC_W];
            fw_coal_cd_q  <= fw_wr_data[FW_COAL_CD_BIT];
          end
          default: ;
        endcase
      end
    end
  end

  // read-back
  wire [7:0] fw_rd_win = fw_rd_reg[FW_ADDR_W-1:FW_WIN_LSB];
  wire [5:0] fw_rd_dword = fw_rd_reg[7:2];
  wire [SQE_DW_W-1:0] fw_rd_sqe_dw = fw_rd_dword[SQE_DW_W-1:0];
  wire fw_rd_sqe = (fw_rd_win == FW_WIN_MB) && (fw_rd_dword[5:SQE_DW_W] == MB_SQE_OFF[5:SQE_DW_W]);
  wire [SQE_W-1:0] fw_mb_sqe = fw_mb_valid ? fw_mb_data[SQE_W-1:0] : {SQE_W{1'b0}};
  wire [TAG_W-1:0] fw_mb_tag = fw_mb_valid ? fw_mb_data[SQE_W+:TAG_W] : {TAG_W{1'b0}};
  wire [QID_W-1:0] fw_mb_sqid = fw_mb_valid ? fw_mb_data[SQE_W+TAG_W+:QID_W] : {QID_W{1'b0}};
  wire [FUNC_W-1:0] fw_mb_func = fw_mb_valid ? fw_mb_data[SQE_W+TAG_W+QID_W+:FUNC_W] :
      {FUNC_W{1'b0}};
  wire [QID_W-1:0] fw_mb_local = fw_mb_valid ? fw_mb_data[SQE_W+TAG_W+QID_W+FUNC_W+:QID_W] :
      {QID_W{1'b0}};

  always @(*) begin
    fw_reg_rdata = {REG_DATA_W{1'b0}};
    if (fw_rd_sqe) begin
      fw_reg_rdata = fw_mb_sqe[fw_rd_sqe_dw*REG_DATA_W+:REG_DATA_W];
    end else begin
      case (fw_rd_reg)
        FW_IRQ_STATUS: fw_reg_rdata[FW_IRQ_W-1:0] = fw_irq_status;
        FW_IRQ_ENABLE: fw_reg_rdata[FW_IRQ_W-1:0] = fw_irq_en_q;
        FW_CTL_STATUS: begin
          fw_reg_rdata[FW_CTL_RDY_BIT] = ctl_csts_rdy;
          fw_reg_rdata[FW_CTL_CFS_BIT] = ctl_csts_cfs;
          fw_reg_rdata[FW_CTL_SHST_LSB+:2] = ctl_csts_shst;
          fw_reg_rdata[FW_CTL_EN_BIT] = regs_cc[CC_EN_BIT];
          fw_reg_rdata[FW_CTL_SHN_LSB+:CC_SHN_W] = regs_cc[CC_SHN_LSB+:CC_SHN_W];
        end
        FW_MB_STATUS: fw_reg_rdata[FW_MB_COUNT_LSB+:MB_CNT_W] = fw_mb_count;
        FW_MB_ENTRY: begin
          fw_reg_rdata[FW_MB_TAG_LSB+:TAG_W] = fw_mb_tag;
          fw_reg_rdata[FW_MB_SQID_LSB+:QID_W] = fw_mb_sqid;
          fw_reg_rdata[FW_MB_FUNC_LSB+:FUNC_W] = fw_mb_func;
          fw_reg_rdata[FW_MB_LOCAL_SQID_LSB+:QID_W] = fw_mb_local;
        end
        FW_POST_TAG: fw_reg_rdata[TAG_W-1:0] = fw_post_tag_q;
        FW_POST_DW0: fw_reg_rdata = fw_post_dw0_q;
        FW_POST_DW1: fw_reg_rdata = fw_post_dw1_q;
        FW_POST_STATUS: fw_reg_rdata[STATUS_W-1:0] = fw_post_status_q;
        FW_XFER_TAG: fw_reg_rdata[TAG_W-1:0] = fw_xfer_tag_q;
        FW_XFER_CTRL: begin
          fw_reg_rdata[FW_XFER_D2H_BIT] = fw_xfer_d2h_q;
          fw_reg_rdata[FW_XFER_PSDT_LSB+:2] = fw_xfer_psdt_q;
        end
        FW_XFER_LEN: fw_reg_rdata[FW_XFER_LEN_W-1:0] = fw_xfer_len_q;
        FW_XFER_OFF: fw_reg_rdata[FW_XFER_OFF_LSB+:FWB_ADDR_W] = fw_xfer_word_q;
        FW_XFER_DPTR0: fw_reg_rdata = fw_xfer_dptr_q[31:0];
        FW_XFER_DPTR1: fw_reg_rdata = fw_xfer_dptr_q[63:32];
        FW_XFER_DPTR2: fw_reg_rdata = fw_xfer_dptr_q[95:64];
        FW_XFER_DPTR3: fw_reg_rdata = fw_xfer_dptr_q[127:96];
        FW_XFER_STATUS: begin
          fw_reg_rdata[FW_XFER_DONE_LSB+:FW_XFER_DONE_W] = fw_xfer_done_cnt_q;
          fw_reg_rdata[FW_XFER_SC_LSB+:SC_W] = fw_xfer_sc_q;
          fw_reg_rdata[FW_XFER_ERR_BIT] = fw_xfer_err_q;
          fw_reg_rdata[FW_XFER_BUSY_BIT] = fw_xfer_busy;
        end
        FW_XFER_LAST: begin
          fw_reg_rdata[FW_XFER_LAST_TAG_LSB+:TAG_W] = fw_xfer_last_tag_q;
          fw_reg_rdata[FW_XFER_LAST_ERR_BIT] = fw_xfer_last_err_q;
          fw_reg_rdata[FW_XFER_LAST_D2H_BIT] = fw_xfer_last_d2h_q;
        end
        FW_EV_STATUS: begin
          fw_reg_rdata[FW_EV_COUNT_LSB+:EV_CNT_W] = fw_ev_count;
          fw_reg_rdata[FW_EV_OVF_BIT] = fw_ev_ovf;
        end
        FW_EV_LO: fw_reg_rdata = fw_ev_head[31:0];
        FW_EV_HI: fw_reg_rdata = fw_ev_head[63:32];
        FW_QC_QID: fw_reg_rdata[QID_W-1:0] = fw_qc_qid_q;
        FW_QC_BASE_LO: fw_reg_rdata = fw_qc_base_q[31:0];
        FW_QC_BASE_HI: fw_reg_rdata = fw_qc_base_q[63:32];
        FW_QC_SIZE: fw_reg_rdata[QPTR_W-1:0] = fw_qc_size_q;
        FW_QC_SQ_ATTR: begin
          fw_reg_rdata[FW_QC_CQID_LSB+:QID_W]  = fw_qc_cqid_q;
          fw_reg_rdata[FW_QC_QPRIO_LSB+:CLS_W] = fw_qc_class_q;
        end
        FW_QC_CQ_ATTR: begin
          fw_reg_rdata[FW_QC_VEC_LSB+:VEC_W] = fw_qc_vec_q;
          fw_reg_rdata[FW_QC_IEN_BIT] = fw_qc_ien_q;
        end
        FW_QDEL_STATUS: begin
          fw_reg_rdata[FW_QDEL_DONE_BIT] = fw_qdel_done_q;
          fw_reg_rdata[FW_QDEL_BUSY_BIT] = fw_qdel_busy;
          fw_reg_rdata[FW_QDEL_DONE_QID_LSB+:QID_W] = fw_qdel_done_qid_q;
          fw_reg_rdata[FW_QDEL_DONE_CQ_BIT] = fw_qdel_done_cq_q;
        end
        FW_ABORT_CID: fw_reg_rdata[15:0] = fw_abort_cid_q;
        FW_ABORT_STATUS: fw_reg_rdata[FW_ABORT_BUSY_BIT] = fw_abort_valid_q;
        FW_NS_ACTIVE: fw_reg_rdata[NS_MAX-1:0] = fw_ns_active_q;
        FW_ARB: fw_reg_rdata = fw_arb_q;
        FW_COAL_CFG: begin
          fw_reg_rdata[FW_COAL_THR_LSB+:8]  = fw_coal_thr_q;
          fw_reg_rdata[FW_COAL_TIME_LSB+:8] = fw_coal_time_q;
        end
        FW_COAL_VEC: begin
          fw_reg_rdata[FW_COAL_VEC_LSB+:VEC_W] = fw_coal_vec_q;
          fw_reg_rdata[FW_COAL_CD_BIT] = fw_coal_cd_q;
        end
        default: ;
      endcase
    end
  end

  // outputs to the units
  assign regs_qc_valid = fw_qc_valid_q;
  assign regs_qc_cq = fw_qc_cq_q;
  assign regs_qc_qid = fw_qc_qid_q;
  assign regs_qc_base = fw_qc_base_q;
  assign regs_qc_size = fw_qc_size_q;
  assign regs_qc_cqid = fw_qc_cqid_q;
  assign regs_qc_class = fw_qc_class_q;
  assign regs_qc_vec = fw_qc_vec_q;
  assign regs_qc_ien = fw_qc_ien_q;
  assign regs_qdel_valid = fw_qdel_valid_q;
  assign regs_qdel_cq = fw_qdel_cq_q;
  assign regs_qdel_qid = fw_qdel_qid_q;
  assign regs_arb_ab = fw_arb_q[FW_ARB_AB_LSB+:3];
  assign regs_arb_lpw = fw_arb_q[FW_ARB_LPW_LSB+:8];
  assign regs_arb_mpw = fw_arb_q[FW_ARB_MPW_LSB+:8];
  assign regs_arb_hpw = fw_arb_q[FW_ARB_HPW_LSB+:8];
  assign regs_ns_active = fw_ns_active_q;
  assign regs_coal_wr_valid = fw_coal_valid_q;
  assign regs_coal_vec = fw_coal_vec_q;
  assign regs_coal_thr = fw_coal_thr_q;
  assign regs_coal_time = fw_coal_time_q;
  assign regs_coal_cd = fw_coal_cd_q;
  assign regs_abort_valid = fw_abort_valid_q;
  assign regs_abort_by_cid = fw_abort_by_cid_q;
  assign regs_abort_sqid = fw_abort_sqid_q;
  assign regs_abort_cid = fw_abort_req_cid_q;
  assign regs_post_valid = fw_post_valid_q;
  assign regs_post_tag = fw_post_tag_q;
  assign regs_post_dw0 = fw_post_dw0_q;
  assign regs_post_dw1 = fw_post_dw1_q;
  assign regs_post_status = fw_post_status_q;

  assign regs_shn_ack = fw_shn_ack_q;
  assign fw_irq = fw_irq_q;
  assign fw_xfer_tag = fw_xfer_tag_q;
  assign fw_xfer_d2h = fw_xfer_d2h_q;
  assign fw_xfer_sgl = (fw_xfer_psdt_q == PSDT_SGL_BUF) || (fw_xfer_psdt_q == PSDT_SGL_SEG);
  assign fw_xfer_len = fw_xfer_len_q;
  assign fw_xfer_word = fw_xfer_word_q;
  assign fw_xfer_dptr = fw_xfer_dptr_q;

endmodule
