// BAR0 AXI4-Lite slave for every function. AW and W each have a holding
// register, so both are ready outside reset whatever the other channel does,
// and a write fires as soon as both halves are present and the B register is
// free. Reads run one at a time. An MSI-X table or PBA access is first mapped
// through the function's VBASE and checked against the vector owner. While a
// VF is under FLR its writes are dropped and its reads return 0.

module nd_regs_bar (
    clk,
    rst_n,
    bar_awvalid,
    bar_awready,
    bar_awaddr,
    bar_awuser,
    bar_wvalid,
    bar_wready,
    bar_wdata,
    bar_wstrb,
    bar_bvalid,
    bar_bready,
    bar_bresp,
    bar_arvalid,
    bar_arready,
    bar_araddr,
    bar_aruser,
    bar_rvalid,
    bar_rready,
    bar_rdata,
    bar_rresp,
    regs_cc,
    regs_aqa,
    regs_asq,
    regs_acq,
    ctl_csts_rdy,
    ctl_csts_cfs,
    ctl_csts_shst,
    ctl_func_rdy,
    ctl_func_cfs,
    ctl_func_shst,
    ctl_func_flr,
    ctl_func_clear_valid,
    ctl_func_clear_func,
    ctl_func_clear_regs,
    regs_func_cc_en,
    bar_func_shn,
    regs_func_vbase,
    regs_func_vcount,
    func_vec_owner,
    ctl_vf_cfg_rd_valid,
    ctl_vf_cfg_rd_func,
    regs_vf_cfg_cc,
    regs_vf_cfg_aqa,
    regs_vf_cfg_asq,
    regs_vf_cfg_acq,
    irq_pba,
    bar_db_valid,
    bar_db_func,
    bar_db_cq,
    bar_db_qid,
    bar_db_value,
    bar_msix_wr_valid,
    bar_msix_wr_vec,
    bar_msix_wr_dw,
    bar_msix_wr_data,
    bar_msix_wr_strb,
    bar_msix_rd_valid,
    bar_msix_rd_ready,
    bar_msix_rd_vec,
    bar_msix_rd_dw,
    msix_bar_rd_data,
    msix_bar_mask
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_regmap.vh"

  localparam MSIX_VEC_W = 8;
  localparam PBA_IDX_W = 10;
  localparam PBA_PAD_W = 512;
  localparam [REG_DATA_W-1:0] CAP_LO_VALUE = CAP_VALUE[31:0];
  localparam [REG_DATA_W-1:0] CAP_HI_VALUE = CAP_VALUE[63:32];
  localparam [REG_DATA_W-1:0] CAP_VF_HI_VALUE = CAP_VF_VALUE[63:32];
  localparam [REG_DATA_W-1:0] CAP_VF_LO_VALUE = CAP_VF_VALUE[31:0];
  localparam [FUNC_W:0] FUNC_LIMIT = NUM_FUNC[FUNC_W:0];
  localparam [MSIX_VEC_W:0] VEC_LIMIT = NUM_Q[MSIX_VEC_W:0];
  localparam RD_LATE_DATA = 2'd0;
  localparam RD_LATE_MSIX = 2'd1;
  localparam RD_LATE_VF = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire bar_awvalid;
  output wire bar_awready;
  input wire [REG_ADDR_W-1:0] bar_awaddr;
  input wire [AXI_USER_W-1:0] bar_awuser;
  input wire bar_wvalid;
  output wire bar_wready;
  input wire [REG_DATA_W-1:0] bar_wdata;
  input wire [3:0] bar_wstrb;
  output wire bar_bvalid;
  input wire bar_bready;
  output wire [1:0] bar_bresp;
  input wire bar_arvalid;
  output wire bar_arready;
  input wire [REG_ADDR_W-1:0] bar_araddr;
  input wire [AXI_USER_W-1:0] bar_aruser;
  output wire bar_rvalid;
  input wire bar_rready;
  output wire [REG_DATA_W-1:0] bar_rdata;
  output wire [1:0] bar_rresp;
  output wire [31:0] regs_cc;
  output wire [31:0] regs_aqa;
  output wire [ADDR_W-1:0] regs_asq;
  output wire [ADDR_W-1:0] regs_acq;
  input wire ctl_csts_rdy;
  input wire ctl_csts_cfs;
  input wire [1:0] ctl_csts_shst;
  input wire [NUM_FUNC-1:0] ctl_func_rdy;
  input wire [NUM_FUNC-1:0] ctl_func_cfs;
  input wire [NUM_FUNC*2-1:0] ctl_func_shst;
  input wire [NUM_FUNC-1:0] ctl_func_flr;
  input wire ctl_func_clear_valid;
  input wire [FUNC_W-1:0] ctl_func_clear_func;
  input wire ctl_func_clear_regs;
  output wire [NUM_FUNC-1:0] regs_func_cc_en;
  output wire [NUM_FUNC*CC_SHN_W-1:0] bar_func_shn;
  input wire [NUM_FUNC*VEC_W-1:0] regs_func_vbase;
  input wire [NUM_FUNC*VEC_W-1:0] regs_func_vcount;
  input wire [NUM_Q*FUNC_W-1:0] func_vec_owner;
  input wire ctl_vf_cfg_rd_valid;
  input wire [FUNC_W-1:0] ctl_vf_cfg_rd_func;
  output wire [REG_DATA_W-1:0] regs_vf_cfg_cc;
  output wire [REG_DATA_W-1:0] regs_vf_cfg_aqa;
  output wire [ADDR_W-1:0] regs_vf_cfg_asq;
  output wire [ADDR_W-1:0] regs_vf_cfg_acq;
  input wire [NUM_Q-1:0] irq_pba;
  output wire bar_db_valid;
  output wire [FUNC_W-1:0] bar_db_func;
  output wire bar_db_cq;
  output wire [BAR_DB_QID_W-1:0] bar_db_qid;
  output wire [QPTR_W-1:0] bar_db_value;
  output wire bar_msix_wr_valid;
  output wire [MSIX_VEC_W-1:0] bar_msix_wr_vec;
  output wire [1:0] bar_msix_wr_dw;
  output wire [REG_DATA_W-1:0] bar_msix_wr_data;
  output wire [3:0] bar_msix_wr_strb;
  output wire bar_msix_rd_valid;
  input wire bar_msix_rd_ready;
  output wire [MSIX_VEC_W-1:0] bar_msix_rd_vec;
  output wire [1:0] bar_msix_rd_dw;
  input wire [REG_DATA_W-1:0] msix_bar_rd_data;
  input wire msix_bar_mask;

  // write channel holding registers
  reg bar_aw_held_q;
  reg [REG_ADDR_W-1:0] bar_aw_addr_q;
  reg [FUNC_W-1:0] bar_aw_func_q;
  reg bar_w_held_q;
  reg [REG_DATA_W-1:0] bar_w_data_q;
  reg [3:0] bar_w_strb_q;
  reg bar_bvalid_q;

  // controller registers, AQA to ACQ of the PF here and of the VFs in RAM
  reg [31:0] bar_cc_q[0:NUM_FUNC-1];
  reg [31:0] bar_aqa_q;
  reg [ADDR_W-1:0] bar_asq_q;
  reg [ADDR_W-1:0] bar_acq_q;
  reg [31:0] bar_ivm_q;
  reg [REG_DATA_W-1:0] bar_vf_cfg_cc_q;

  // MSI-X write after the owner check
  reg bar_mw_valid_q;
  reg bar_mw_ok_q;
  reg [FUNC_W-1:0] bar_mw_func_q;
  reg [MSIX_VEC_W-1:0] bar_mw_vec_q;
  reg [1:0] bar_mw_dw_q;
  reg [REG_DATA_W-1:0] bar_mw_data_q;
  reg [3:0] bar_mw_strb_q;

  // read side
  reg bar_ar_held_q;
  reg [REG_ADDR_W-1:0] bar_ar_addr_q;
  reg [FUNC_W-1:0] bar_ar_func_q;
  reg bar_map_q;
  reg bar_map_ok_q;
  reg [MSIX_VEC_W-1:0] bar_map_vec_q;
  reg [MSIX_VEC_W:0] bar_map_pba_base_q;
  reg [5:0] bar_map_pba_lim_q;
  reg [NUM_Q-1:0] bar_map_own_q;
  reg bar_late_q;
  reg [1:0] bar_late_sel_q;
  reg [REG_DATA_W-1:0] bar_late_data_q;
  reg bar_rvalid_q;
  reg [REG_DATA_W-1:0] bar_rdata_q;

  // FLR seen a cycle ago, so the drop starts the cycle after the rise
  reg [NUM_FUNC-1:0] bar_flr_q;

  wire bar_vf_rd_ready;
  wire [REG_DATA_W-1:0] bar_vf_rd_data;
  integer f;
  integer v;

  // The PF's status comes from the release ports, which equal bit 0.
  reg [NUM_FUNC-1:0] bar_rdy;
  reg [NUM_FUNC-1:0] bar_cfs;
  reg [NUM_FUNC*2-1:0] bar_shst;
  always @(*) begin
    bar_rdy = ctl_func_rdy;
    bar_cfs = ctl_func_cfs;
    bar_shst = ctl_func_shst;
    bar_rdy[0] = ctl_csts_rdy;
    bar_cfs[0] = ctl_csts_cfs;
    bar_shst[1:0] = ctl_csts_shst;
  end

  // The ready outputs are gated by the synchronized reset itself so that no
  // transfer is taken while it is asserted, yet they are high in the first
  // cycle after it is released.
  assign bar_awready = rst_n && !bar_aw_held_q;
  assign bar_wready  = rst_n && !bar_w_held_q;
  assign bar_arready = rst_n && !bar_ar_held_q && !bar_map_q && !bar_late_q && !bar_rvalid_q;

  // write fire
  wire bar_aw_avail = bar_aw_held_q || (bar_awvalid && bar_awready);
  wire bar_w_avail = bar_w_held_q || (bar_wvalid && bar_wready);
  wire bar_b_free = !bar_bvalid_q || bar_bready;
  wire bar_wr_fire = bar_aw_avail && bar_w_avail && bar_b_free;
  wire [REG_ADDR_W-1:0] bar_wr_addr = bar_aw_held_q ? bar_aw_addr_q : bar_awaddr;
  wire [FUNC_W-1:0] bar_wr_func = bar_aw_held_q ? bar_aw_func_q : bar_awuser;
  wire [REG_DATA_W-1:0] bar_wr_data = bar_w_held_q ? bar_w_data_q : bar_wdata;
  wire [3:0] bar_wr_strb = bar_w_held_q ? bar_w_strb_q : bar_wstrb;
  wire [REG_DATA_W-1:0] bar_wr_bits = {
    {8{bar_wr_strb[3]}}, {8{bar_wr_strb[2]}}, {8{bar_wr_strb[1]}}, {8{bar_wr_strb[0]}}
  };

  // FLR drop of every function, selected by the writer and by the reader
  wire [NUM_FUNC-1:0] bar_flr_drop = ctl_func_flr & bar_flr_q;
  reg bar_wr_flr;
  reg bar_rd_flr;
  always @(*) begin
    bar_wr_flr = 1'b0;
    bar_rd_flr = 1'b0;
    for (f = 0; f < NUM_FUNC; f = f + 1) begin
      if (bar_wr_func == f[FUNC_W-1:0]) begin
        bar_wr_flr = bar_flr_drop[f];
      end
      if (bar_ar_func_q == f[FUNC_W-1:0]) begin
        bar_rd_flr = bar_flr_drop[f];
      end
    end
  end

  // write decode, nothing for a function past NUM_VF or under FLR
  wire bar_wr_func_ok = {1'b0, bar_wr_func} < FUNC_LIMIT;
  wire bar_wr_pf = bar_wr_func == FUNC_PF;
  wire bar_wr_go = bar_wr_fire && bar_wr_func_ok && !bar_wr_flr;
  wire [BAR_WIN_W-1:0] bar_wr_win = bar_wr_addr[BAR_WIN_LSB+:BAR_WIN_W];
  wire [REG_ADDR_W-1:0] bar_wr_reg = {bar_wr_addr[REG_ADDR_W-1:2], 2'b00};
  wire [MSIX_VEC_W-1:0] bar_wr_entry = bar_wr_addr[MSIX_ENTRY_SHIFT+:MSIX_VEC_W];
  // The flop writes of CC and the PF's registers check the FLR bit of their
  // own function, which keeps the selection by the writer off their path.
  wire bar_wr_ctrl_any = bar_wr_fire && bar_wr_func_ok && (bar_wr_win == BAR_WIN_CTRL);
  wire bar_wr_ctrl = bar_wr_ctrl_any && !bar_wr_flr;
  wire bar_wr_pf_ctrl = bar_wr_ctrl_any && bar_wr_pf && !bar_flr_drop[0];
  wire [ADDR_W-1:0] bar_wr_bits64 = {bar_wr_bits, bar_wr_bits};
  wire [ADDR_W-1:0] bar_wr_data64 = {bar_wr_data, bar_wr_data};
  wire [ADDR_W-1:0] bar_lo_bits = {{REG_DATA_W{1'b0}}, {REG_DATA_W{1'b1}}};
  wire [ADDR_W-1:0] bar_asq_mask = bar_wr_bits64 &
      ((bar_wr_reg == BAR_ASQ_LO) ? bar_lo_bits : ~bar_lo_bits);
  wire [ADDR_W-1:0] bar_acq_mask = bar_wr_bits64 &
      ((bar_wr_reg == BAR_ACQ_LO) ? bar_lo_bits : ~bar_lo_bits);

  assign bar_db_valid = bar_wr_go && (bar_wr_win == BAR_WIN_DB);
  assign bar_db_func = bar_wr_func;
  assign bar_db_cq = bar_wr_addr[BAR_DB_CQ_BIT];
  assign bar_db_qid = bar_wr_addr[BAR_DB_QID_LSB+:BAR_DB_QID_W];
  assign bar_db_value = bar_wr_data[QPTR_W-1:0];

  // vector range of the writing function
  reg [VEC_W-1:0] bar_wr_vbase;
  reg [VEC_W-1:0] bar_wr_vcount;
  always @(*) begin
    bar_wr_vbase  = {VEC_W{1'b0}};
    bar_wr_vcount = {VEC_W{1'b0}};
    for (f = 0; f < NUM_FUNC; f = f + 1) begin
      if (bar_wr_func == f[FUNC_W-1:0]) begin
        bar_wr_vbase  = regs_func_vbase[VEC_W*f+:VEC_W];
        bar_wr_vcount = regs_func_vcount[VEC_W*f+:VEC_W];
      end
    end
  end
  wire [MSIX_VEC_W:0] bar_wr_gvec = {1'b0, bar_wr_vbase} + {1'b0, bar_wr_entry};
  wire bar_wr_entry_ok = (bar_wr_entry < bar_wr_vcount) && (bar_wr_gvec < VEC_LIMIT);

  // write channel state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_flr_q      <= {NUM_FUNC{1'b0}};
      bar_aw_held_q  <= 1'b0;
      bar_w_held_q   <= 1'b0;
      bar_bvalid_q   <= 1'b0;
      bar_mw_valid_q <= 1'b0;
    end else begin
      bar_flr_q      <= ctl_func_flr;
      bar_aw_held_q  <= bar_aw_avail && !bar_wr_fire;
      bar_w_held_q   <= bar_w_avail && !bar_wr_fire;
      bar_bvalid_q   <= bar_wr_fire || (bar_bvalid_q && !bar_bready);
      bar_mw_valid_q <= bar_wr_go && (bar_wr_win == BAR_WIN_MSIX);
    end
  end

  always @(posedge clk) begin
    if (bar_awvalid && bar_awready) begin
      bar_aw_addr_q <= bar_awaddr;
      bar_aw_func_q <= bar_awuser;
    end
    if (bar_wvalid && bar_wready) begin
      bar_w_data_q <= bar_wdata;
      bar_w_strb_q <= bar_wstrb;
    end
    if (bar_wr_go && (bar_wr_win == BAR_WIN_MSIX)) begin
      bar_mw_ok_q   <= bar_wr_entry_ok;
      bar_mw_func_q <= bar_wr_func;
      bar_mw_vec_q  <= bar_wr_gvec[MSIX_VEC_W-1:0];
      bar_mw_dw_q   <= bar_wr_addr[3:2];
      bar_mw_data_q <= bar_wr_data;
      bar_mw_strb_q <= bar_wr_strb;
    end
  end

  // owner check of a table write
  reg [FUNC_W-1:0] bar_mw_owner;
  always @(*) begin
    bar_mw_owner = {FUNC_W{1'b1}};
    for (v = 0; v < NUM_Q; v = v + 1) begin
      if (bar_mw_vec_q == v[MSIX_VEC_W-1:0]) begin
        bar_mw_owner = func_vec_owner[FUNC_W*v+:FUNC_W];
      end
    end
  end

  assign bar_msix_wr_valid = bar_mw_valid_q && bar_mw_ok_q && (bar_mw_owner == bar_mw_func_q);
  assign bar_msix_wr_vec = bar_mw_vec_q;
  assign bar_msix_wr_dw = bar_mw_dw_q;
  assign bar_msix_wr_data = bar_mw_data_q;
  assign bar_msix_wr_strb = bar_mw_strb_q;

  // The clear step of an FLR returns CC of the VF to 0, over any write.
  wire bar_clear_regs = ctl_func_clear_valid && ctl_func_clear_regs &&
      (ctl_func_clear_func != FUNC_PF) && ({1'b0, ctl_func_clear_func} < FUNC_LIMIT);

  // controller register writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (f = 0; f < NUM_FUNC; f = f + 1) begin
        bar_cc_q[f] <= 32'd0;
      end
      bar_aqa_q <= 32'd0;
      bar_asq_q <= {ADDR_W{1'b0}};
      bar_acq_q <= {ADDR_W{1'b0}};
      bar_ivm_q <= 32'd0;
    end else begin
      for (f = 0; f < NUM_FUNC; f = f + 1) begin
        if (bar_clear_regs && (ctl_func_clear_func == f[FUNC_W-1:0])) begin
          bar_cc_q[f] <= 32'd0;
        end else if (bar_wr_ctrl_any && !bar_flr_drop[f] && (bar_wr_reg == BAR_CC) &&
                     (bar_wr_func == f[FUNC_W-1:0])) begin
          bar_cc_q[f] <= ((bar_cc_q[f] & ~bar_wr_bits) | (bar_wr_data & bar_wr_bits)) & CC_WR_MASK;
        end
      end
      if (bar_wr_pf_ctrl) begin
        case (bar_wr_reg)
          BAR_AQA:
          bar_aqa_q <= ((bar_aqa_q & ~bar_wr_bits) | (bar_wr_data & bar_wr_bits)) & AQA_WR_MASK;
          BAR_INTMS: bar_ivm_q <= bar_ivm_q | (bar_wr_data & bar_wr_bits);
          BAR_INTMC: bar_ivm_q <= bar_ivm_q & ~(bar_wr_data & bar_wr_bits);
          BAR_ASQ_LO, BAR_ASQ_HI:
          bar_asq_q <= (bar_asq_q & ~bar_asq_mask) | (bar_wr_data64 & bar_asq_mask);
          BAR_ACQ_LO, BAR_ACQ_HI:
          bar_acq_q <= (bar_acq_q & ~bar_acq_mask) | (bar_wr_data64 & bar_acq_mask);
          default: ;
        endcase
      end
    end
  end

  assign regs_cc  = bar_cc_q[0];
  assign regs_aqa = bar_aqa_q;
  assign regs_asq = bar_asq_q;
  assign regs_acq = bar_acq_q;

  genvar g;
  generate
    for (g = 0; g < NUM_FUNC; g = g + 1) begin : g_cc_out
      assign regs_func_cc_en[g] = bar_cc_q[g][CC_EN_BIT];
      assign bar_func_shn[CC_SHN_W*g+:CC_SHN_W] = bar_cc_q[g][CC_SHN_LSB+:CC_SHN_W];
    end
  endgenerate

  // CC of the VF that nd_ctl reads, beside the RAM answer
  reg [REG_DATA_W-1:0] bar_vf_cc_sel;
  always @(*) begin
    bar_vf_cc_sel = {REG_DATA_W{1'b0}};
    for (f = 0; f < NUM_FUNC; f = f + 1) begin
      if (ctl_vf_cfg_rd_func == f[FUNC_W-1:0]) begin
        bar_vf_cc_sel = bar_cc_q[f];
      end
    end
  end

  always @(posedge clk) begin
    if (ctl_vf_cfg_rd_valid) begin
      bar_vf_cfg_cc_q <= bar_vf_cc_sel;
    end
  end

  assign regs_vf_cfg_cc = bar_vf_cfg_cc_q;

  // read decode
  wire bar_rd_func_ok = {1'b0, bar_ar_func_q} < FUNC_LIMIT;
  wire bar_rd_pf = bar_ar_func_q == FUNC_PF;
  wire [BAR_WIN_W-1:0] bar_rd_win = bar_ar_addr_q[BAR_WIN_LSB+:BAR_WIN_W];
  wire [REG_ADDR_W-1:0] bar_rd_reg = {bar_ar_addr_q[REG_ADDR_W-1:2], 2'b00};
  wire [MSIX_VEC_W-1:0] bar_rd_entry = bar_ar_addr_q[MSIX_ENTRY_SHIFT+:MSIX_VEC_W];
  wire [1:0] bar_rd_dw = bar_ar_addr_q[3:2];
  wire [PBA_IDX_W-1:0] bar_rd_pba_idx = bar_ar_addr_q[2+:PBA_IDX_W];
  wire bar_rd_vec_win = bar_rd_func_ok &&
      ((bar_rd_win == BAR_WIN_MSIX) || (bar_rd_win == BAR_WIN_PBA));
  wire bar_rd_vf_cfg = bar_rd_func_ok && !bar_rd_pf && (bar_rd_win == BAR_WIN_CTRL) &&
      ((bar_rd_reg == BAR_AQA) || (bar_rd_reg == BAR_ASQ_LO) || (bar_rd_reg == BAR_ASQ_HI) ||
       (bar_rd_reg == BAR_ACQ_LO) || (bar_rd_reg == BAR_ACQ_HI));
  wire bar_rd_now = !bar_rd_vec_win && !bar_rd_vf_cfg;

  reg [REG_DATA_W-1:0] bar_rd_cc;
  reg [3:0] bar_rd_csts;
  reg [VEC_W-1:0] bar_rd_vbase;
  reg [VEC_W-1:0] bar_rd_vcount;
  always @(*) begin
    bar_rd_cc = {REG_DATA_W{1'b0}};
    bar_rd_csts = 4'd0;
    bar_rd_vbase = {VEC_W{1'b0}};
    bar_rd_vcount = {VEC_W{1'b0}};
    for (f = 0; f < NUM_FUNC; f = f + 1) begin
      if (bar_ar_func_q == f[FUNC_W-1:0]) begin
        bar_rd_cc = bar_cc_q[f];
        bar_rd_csts = {bar_shst[2*f+:2], bar_cfs[f], bar_rdy[f]};
        bar_rd_vbase = regs_func_vbase[VEC_W*f+:VEC_W];
        bar_rd_vcount = regs_func_vcount[VEC_W*f+:VEC_W];
      end
    end
  end

  reg [REG_DATA_W-1:0] bar_ctrl_rdata;
  always @(*) begin
    case (bar_rd_reg)
      BAR_CAP_LO: bar_ctrl_rdata = bar_rd_pf ? CAP_LO_VALUE : CAP_VF_LO_VALUE;
      BAR_CAP_HI: bar_ctrl_rdata = bar_rd_pf ? CAP_HI_VALUE : CAP_VF_HI_VALUE;
      BAR_VS: bar_ctrl_rdata = VS_VALUE;
      BAR_INTMS, BAR_INTMC: bar_ctrl_rdata = bar_rd_pf ? bar_ivm_q : {REG_DATA_W{1'b0}};
      BAR_CC: bar_ctrl_rdata = bar_rd_cc;
      BAR_CSTS: bar_ctrl_rdata = {28'd0, bar_rd_csts};
      BAR_AQA: bar_ctrl_rdata = bar_aqa_q;
      BAR_ASQ_LO: bar_ctrl_rdata = bar_asq_q[31:0];
      BAR_ASQ_HI: bar_ctrl_rdata = bar_asq_q[63:32];
      BAR_ACQ_LO: bar_ctrl_rdata = bar_acq_q[31:0];
      BAR_ACQ_HI: bar_ctrl_rdata = bar_acq_q[63:32];
      default: bar_ctrl_rdata = {REG_DATA_W{1'b0}};
    endcase
  end

  wire [REG_DATA_W-1:0] bar_now_rdata = (bar_rd_func_ok && (bar_rd_win == BAR_WIN_CTRL)) ?
      bar_ctrl_rdata : {REG_DATA_W{1'b0}};

  // map of a table or PBA read: global vector, PBA window and owned vectors
  wire [MSIX_VEC_W:0] bar_rd_gvec = {1'b0, bar_rd_vbase} + {1'b0, bar_rd_entry};
  wire bar_rd_pba_near = bar_rd_pba_idx < 10'd8;
  wire [MSIX_VEC_W:0] bar_rd_pba_first = {1'b0, bar_rd_pba_idx[2:0], 5'd0};
  wire [MSIX_VEC_W:0] bar_rd_pba_left = {1'b0, bar_rd_vcount} - bar_rd_pba_first;
  wire bar_rd_pba_none = !bar_rd_pba_near || ({1'b0, bar_rd_vcount} <= bar_rd_pba_first);
  wire [5:0] bar_rd_pba_lim = bar_rd_pba_none ? 6'd0 :
      (bar_rd_pba_left > 9'd32) ? 6'd32 : bar_rd_pba_left[5:0];
  reg [NUM_Q-1:0] bar_rd_own;
  always @(*) begin
    for (v = 0; v < NUM_Q; v = v + 1) begin
      bar_rd_own[v] = func_vec_owner[FUNC_W*v+:FUNC_W] == bar_ar_func_q;
    end
  end

  // owner check and PBA window in the map cycle
  reg bar_map_owned;
  always @(*) begin
    bar_map_owned = 1'b0;
    for (v = 0; v < NUM_Q; v = v + 1) begin
      if (bar_map_vec_q == v[MSIX_VEC_W-1:0]) begin
        bar_map_owned = bar_map_own_q[v];
      end
    end
  end
  wire bar_map_pba = bar_ar_addr_q[BAR_WIN_LSB];
  wire bar_map_hit = bar_map_ok_q && bar_map_owned;
  wire bar_map_ram = !bar_map_pba && bar_map_hit && (bar_rd_dw != MSIX_DW_CTRL);
  wire [PBA_PAD_W-1:0] bar_pba_pad = {{(PBA_PAD_W - NUM_Q) {1'b0}}, irq_pba & bar_map_own_q};
  wire [PBA_PAD_W-1:0] bar_pba_shift = bar_pba_pad >> bar_map_pba_base_q;
  reg [REG_DATA_W-1:0] bar_pba_rdata;
  integer b;
  always @(*) begin
    for (b = 0; b < REG_DATA_W; b = b + 1) begin
      bar_pba_rdata[b] = bar_pba_shift[b] && (b < bar_map_pba_lim_q);
    end
  end
  wire [REG_DATA_W-1:0] bar_map_rdata = bar_map_pba ? bar_pba_rdata :
      {{(REG_DATA_W - 1) {1'b0}}, bar_map_hit && msix_bar_mask};

  assign bar_msix_rd_valid = bar_map_q && bar_map_ram;
  assign bar_msix_rd_vec = bar_map_vec_q;
  assign bar_msix_rd_dw = bar_rd_dw;

  // read sequence
  wire bar_vf_rd_go = bar_ar_held_q && bar_rd_vf_cfg && bar_vf_rd_ready;
  wire bar_map_go = bar_map_q && (!bar_map_ram || bar_msix_rd_ready);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bar_ar_held_q <= 1'b0;
      bar_map_q <= 1'b0;
      bar_late_q <= 1'b0;
      bar_rvalid_q <= 1'b0;
    end else begin
      if (bar_arvalid && bar_arready) begin
        bar_ar_held_q <= 1'b1;
      end else if (bar_ar_held_q && (!bar_rd_vf_cfg || bar_vf_rd_ready)) begin
        bar_ar_held_q <= 1'b0;
      end
      if (bar_ar_held_q && bar_rd_vec_win) begin
        bar_map_q <= 1'b1;
      end else if (bar_map_go) begin
        bar_map_q <= 1'b0;
      end
      bar_late_q <= bar_map_go || bar_vf_rd_go;
      if (bar_late_q || (bar_ar_held_q && bar_rd_now)) begin
        bar_rvalid_q <= 1'b1;
      end else if (bar_rready) begin
        bar_rvalid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (bar_arvalid && bar_arready) begin
      bar_ar_addr_q <= bar_araddr;
      bar_ar_func_q <= bar_aruser;
    end
    if (bar_ar_held_q && bar_rd_vec_win) begin
      bar_map_ok_q <= bar_ar_addr_q[BAR_WIN_LSB] ? !bar_rd_pba_none :
          ((bar_rd_entry < bar_rd_vcount) && (bar_rd_gvec < VEC_LIMIT));
      bar_map_vec_q <= bar_rd_gvec[MSIX_VEC_W-1:0];
      bar_map_pba_base_q <= {1'b0, bar_rd_vbase} + bar_rd_pba_first;
      bar_map_pba_lim_q <= bar_rd_pba_lim;
      bar_map_own_q <= bar_rd_own;
    end
    if (bar_map_go || bar_vf_rd_go) begin
      bar_late_sel_q  <= bar_vf_rd_go ? RD_LATE_VF : bar_map_ram ? RD_LATE_MSIX : RD_LATE_DATA;
      bar_late_data_q <= bar_map_rdata;
    end
    if ((bar_late_q || (bar_ar_held_q && bar_rd_now)) && bar_rd_flr) begin
      bar_rdata_q <= {REG_DATA_W{1'b0}};
    end else if (bar_late_q) begin
      case (bar_late_sel_q)
        RD_LATE_MSIX: bar_rdata_q <= msix_bar_rd_data;
        RD_LATE_VF: bar_rdata_q <= bar_vf_rd_data;
        default: bar_rdata_q <= bar_late_data_q;
      endcase
    end else if (bar_ar_held_q && bar_rd_now) begin
      bar_rdata_q <= bar_now_rdata;
    end
  end

  // AQA, ASQ and ACQ of the VFs
  nd_regs_vfcfg #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_vfcfg (
      .clk                (clk),
      .rst_n              (rst_n),
      .vf_wr_valid        (bar_wr_ctrl && !bar_wr_pf),
      .vf_wr_func         (bar_wr_func),
      .vf_wr_reg          (bar_wr_reg),
      .vf_wr_data         (bar_wr_data),
      .vf_wr_strb         (bar_wr_strb),
      .vf_clr_valid       (bar_clear_regs),
      .vf_clr_func        (ctl_func_clear_func),
      .vf_rd_valid        (bar_ar_held_q && bar_rd_vf_cfg),
      .vf_rd_ready        (bar_vf_rd_ready),
      .vf_rd_func         (bar_ar_func_q),
      .vf_rd_reg          (bar_rd_reg),
      .vf_rd_data         (bar_vf_rd_data),
      .ctl_vf_cfg_rd_valid(ctl_vf_cfg_rd_valid),
      .ctl_vf_cfg_rd_func (ctl_vf_cfg_rd_func),
      .regs_vf_cfg_aqa    (regs_vf_cfg_aqa),
      .regs_vf_cfg_asq    (regs_vf_cfg_asq),
      .regs_vf_cfg_acq    (regs_vf_cfg_acq)
  );

  assign bar_bvalid = bar_bvalid_q;
  assign bar_bresp  = AXI_RESP_OKAY;
  assign bar_rvalid = bar_rvalid_q;
  assign bar_rdata  = bar_rdata_q;
  assign bar_rresp  = AXI_RESP_OKAY;

endmodule
