// Function table, vector owners and barrier status. Firmware writes the
// entry selected by FW_FUNC_SEL; range and ONLINE writes are taken only while
// the function is disabled, and a rejected write sets the sticky REJ flag. A
// vector range write is registered and compared with every vector in the next
// cycle, where it is refused if it would move a vector that a CQ is bound to.

module nd_regs_func (
    clk,
    rst_n,
    func_wr_valid,
    func_wr_reg,
    func_wr_data,
    func_rd_reg,
    func_rdata,
    regs_func_cc_en,
    bar_func_shn,
    ctl_func_rdy,
    ctl_func_cfs,
    ctl_func_shst,
    ctl_drain_busy,
    ctl_func_rip,
    ctl_func_rst_take,
    ctl_func_clear_valid,
    ctl_func_clear_func,
    ctl_func_clear_flr,
    ctl_func_clear_offline,
    regs_func_rst_valid,
    regs_func_rst_func,
    qctx_vec_bound,
    tags_func_barrier,
    regs_qc_qid,
    regs_qc_owner,
    regs_qc_local_qid,
    regs_func_qbase,
    regs_func_qcount,
    regs_func_vbase,
    regs_func_vcount,
    regs_func_tag_quota,
    regs_func_ns_attach,
    regs_func_online,
    regs_func_barrier_valid,
    regs_func_barrier_func,
    func_rej,
    func_bar_irq,
    func_rst_irq,
    func_vec_owner,
    func_vec_move,
    regs_vec_clear
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_regmap.vh"

  localparam RANGE_W = FW_FUNC_RANGE_W;
  localparam [RANGE_W-1:0] FULL_RANGE = NUM_Q[RANGE_W-1:0];
  localparam [TAG_QUOTA_W-1:0] FULL_QUOTA = NUM_TAGS[TAG_QUOTA_W-1:0];
  localparam [FUNC_W:0] FUNC_LIMIT = NUM_FUNC[FUNC_W:0];

  input wire clk;
  input wire rst_n;
  input wire func_wr_valid;
  input wire [FW_ADDR_W-1:0] func_wr_reg;
  input wire [REG_DATA_W-1:0] func_wr_data;
  input wire [FW_ADDR_W-1:0] func_rd_reg;
  output reg [REG_DATA_W-1:0] func_rdata;
  input wire [NUM_FUNC-1:0] regs_func_cc_en;
  input wire [NUM_FUNC*CC_SHN_W-1:0] bar_func_shn;
  input wire [NUM_FUNC-1:0] ctl_func_rdy;
  input wire [NUM_FUNC-1:0] ctl_func_cfs;
  input wire [NUM_FUNC*2-1:0] ctl_func_shst;
  input wire ctl_drain_busy;
  input wire [NUM_FUNC-1:0] ctl_func_rip;
  input wire [NUM_FUNC-1:0] ctl_func_rst_take;
  input wire ctl_func_clear_valid;
  input wire [FUNC_W-1:0] ctl_func_clear_func;
  input wire ctl_func_clear_flr;
  input wire ctl_func_clear_offline;
  output wire regs_func_rst_valid;
  output wire [FUNC_W-1:0] regs_func_rst_func;
  input wire [NUM_Q-1:0] qctx_vec_bound;
  input wire [NUM_FUNC-1:0] tags_func_barrier;
  input wire [QID_W-1:0] regs_qc_qid;
  output wire [FUNC_W-1:0] regs_qc_owner;
  output wire [QID_W-1:0] regs_qc_local_qid;
  output wire [NUM_FUNC*QID_W-1:0] regs_func_qbase;
  output wire [NUM_FUNC*QID_W-1:0] regs_func_qcount;
  output wire [NUM_FUNC*VEC_W-1:0] regs_func_vbase;
  output wire [NUM_FUNC*VEC_W-1:0] regs_func_vcount;
  output wire [NUM_FUNC*TAG_QUOTA_W-1:0] regs_func_tag_quota;
  output wire [NUM_FUNC*NS_ATTACH_W-1:0] regs_func_ns_attach;
  output wire [NUM_FUNC-1:0] regs_func_online;
  output wire regs_func_barrier_valid;
  output wire [FUNC_W-1:0] regs_func_barrier_func;
  output wire func_rej;
  output wire func_bar_irq;
  output wire func_rst_irq;
  output wire [NUM_Q*FUNC_W-1:0] func_vec_owner;
  output wire [NUM_Q-1:0] func_vec_move;
  output wire [NUM_Q-1:0] regs_vec_clear;

  // table entries
  reg [QID_W-1:0] func_qbase_q[0:NUM_FUNC-1];
  reg [QID_W-1:0] func_qcount_q[0:NUM_FUNC-1];
  reg [VEC_W-1:0] func_vbase_q[0:NUM_FUNC-1];
  reg [VEC_W-1:0] func_vcount_q[0:NUM_FUNC-1];
  reg [TAG_QUOTA_W-1:0] func_quota_q[0:NUM_FUNC-1];
  reg [NS_ATTACH_W-1:0] func_ns_q[0:NUM_FUNC-1];
  reg [NUM_FUNC-1:0] func_online_q;
  reg [FUNC_W-1:0] func_sel_q;

  // reject flag and barrier status
  reg func_rej_q;
  reg [FUNC_W-1:0] func_rej_func_q;
  reg [7:0] func_rej_reg_q;
  reg func_bar_irq_q;
  reg [NUM_FUNC-1:0] func_bar_seen_q;
  reg func_bar_valid_q1;
  reg [FUNC_W-1:0] func_bar_func_q1;
  reg func_bar_valid_q2;
  reg [FUNC_W-1:0] func_bar_func_q2;

  // vector range write in flight
  reg func_vw_valid_q;
  reg [FUNC_W-1:0] func_vw_func_q;
  reg [VEC_W-1:0] func_vw_base_q;
  reg [VEC_W-1:0] func_vw_count_q;
  reg [FUNC_W-1:0] func_owner_q[0:NUM_Q-1];
  reg [NUM_Q-1:0] func_move_q1;
  reg [NUM_Q-1:0] func_move_q2;

  // function reset requests and FW_FUNC_RST
  reg func_rst_valid_q;
  reg [FUNC_W-1:0] func_rst_func_q;
  reg [NUM_FUNC-1:0] func_rst_q;

  reg [FUNC_W-1:0] func_qc_owner_q;
  reg [QID_W-1:0] func_qc_local_q;

  integer f;
  integer v;

  // selected entry
  wire func_sel_ok = {1'b0, func_sel_q} < FUNC_LIMIT;
  wire func_sel_vf = func_sel_q != FUNC_PF;
  reg func_sel_en;
  reg func_sel_rdy;
  reg func_sel_cfs;
  reg [1:0] func_sel_shst;
  reg [CC_SHN_W-1:0] func_sel_shn;
  reg [QID_W-1:0] func_sel_qbase;
  reg [QID_W-1:0] func_sel_qcount;
  reg [VEC_W-1:0] func_sel_vbase;
  reg [VEC_W-1:0] func_sel_vcount;
  reg [TAG_QUOTA_W-1:0] func_sel_quota;
  reg [NS_ATTACH_W-1:0] func_sel_ns;
  reg func_sel_online;
  reg func_sel_rip;
  always @(*) begin
    func_sel_en = 1'b0;
    func_sel_rdy = 1'b0;
    func_sel_cfs = 1'b0;
    func_sel_shst = 2'b00;
    func_sel_shn = {CC_SHN_W{1'b0}};
    func_sel_qbase = {QID_W{1'b0}};
    func_sel_qcount = {QID_W{1'b0}};
    func_sel_vbase = {VEC_W{1'b0}};
    func_sel_vcount = {VEC_W{1'b0}};
    func_sel_quota = {TAG_QUOTA_W{1'b0}};
    func_sel_ns = {NS_ATTACH_W{1'b0}};
    func_sel_online = 1'b0;
    func_sel_rip = 1'b0;
    for (f = 0; f < NUM_FUNC; f = f + 1) begin
      if (func_sel_q == f[FUNC_W-1:0]) begin
        func_sel_en = regs_func_cc_en[f];
        func_sel_rdy = ctl_func_rdy[f];
        func_sel_cfs = ctl_func_cfs[f];
        func_sel_shst = ctl_func_shst[2*f+:2];
        func_sel_shn = bar_func_shn[CC_SHN_W*f+:CC_SHN_W];
        func_sel_qbase = func_qbase_q[f];
        func_sel_qcount = func_qcount_q[f];
        func_sel_vbase = func_vbase_q[f];
        func_sel_vcount = func_vcount_q[f];
        func_sel_quota = func_quota_q[f];
        func_sel_ns = func_ns_q[f];
        func_sel_online = func_online_q[f];
        func_sel_rip = ctl_func_rip[f];
      end
    end
  end

  // write rules
  wire func_wr_queues = func_wr_valid && (func_wr_reg == FW_FUNC_QUEUES);
  wire func_wr_vectors = func_wr_valid && (func_wr_reg == FW_FUNC_VECTORS);
  wire func_wr_online = func_wr_valid && (func_wr_reg == FW_FUNC_ONLINE);
  wire func_wr_quota = func_wr_valid && (func_wr_reg == FW_FUNC_TAG_QUOTA);
  wire func_wr_ns = func_wr_valid && (func_wr_reg == FW_FUNC_NS_ATTACH);
  wire func_wr_range = func_wr_queues || func_wr_vectors || func_wr_online;
  wire func_disabled = !func_sel_en && !func_sel_rdy && !ctl_drain_busy;
  wire [RANGE_W-1:0] func_wr_base = func_wr_data[FW_FUNC_BASE_LSB+:RANGE_W];
  wire [RANGE_W-1:0] func_wr_count = func_wr_data[FW_FUNC_COUNT_LSB+:RANGE_W];
  wire func_zero_base = func_sel_vf && (func_wr_queues || func_wr_vectors) &&
      (func_wr_base == {RANGE_W{1'b0}});
  wire func_wr_bad = (func_wr_range || func_wr_quota || func_wr_ns) &&
      (!func_sel_ok || (func_wr_range && (!func_disabled || func_zero_base)));
  wire func_take_range = func_wr_range && !func_wr_bad;
  wire func_take_barrier = (func_wr_quota || func_wr_ns) && !func_wr_bad;

  // function reset request, for a VF only
  wire func_wr_reset = func_wr_valid && (func_wr_reg == FW_FUNC_RESET);
  wire [FUNC_W-1:0] func_wr_reset_func = func_wr_data[FW_FUNC_RESET_LSB+:FUNC_W];
  wire func_reset_vf = (func_wr_reset_func != FUNC_PF) && ({1'b0, func_wr_reset_func} < FUNC_LIMIT);
  wire func_reset_bad = func_wr_reset && !func_reset_vf;

  // clear step of a VF reset
  wire func_clear = ctl_func_clear_valid && (ctl_func_clear_func != FUNC_PF) &&
      ({1'b0, ctl_func_clear_func} < FUNC_LIMIT);
  reg [NUM_Q-1:0] func_clear_vec;
  always @(*) begin
    for (v = 0; v < NUM_Q; v = v + 1) begin
      func_clear_vec[v] = func_clear && (func_owner_q[v] == ctl_func_clear_func);
    end
  end

  // vector range compare, one cycle after the write
  reg [FUNC_W-1:0] func_new_owner[0:NUM_Q-1];
  reg [NUM_Q-1:0] func_change;
  reg [VEC_W:0] func_vw_end;
  always @(*) begin
    func_vw_end = {1'b0, func_vw_base_q} + {1'b0, func_vw_count_q};
    for (v = 0; v < NUM_Q; v = v + 1) begin
      if ((v >= func_vw_base_q) && (v < func_vw_end)) begin
        func_new_owner[v] = func_vw_func_q;
      end else if (func_owner_q[v] == func_vw_func_q) begin
        func_new_owner[v] = FUNC_PF;
      end else begin
        func_new_owner[v] = func_owner_q[v];
      end
      func_change[v] = func_vw_valid_q && (func_new_owner[v] != func_owner_q[v]);
    end
  end
  wire func_vw_bound = |(func_change & qctx_vec_bound);
  wire func_vw_take = func_vw_valid_q && !func_vw_bound;

  // reject flag
  wire func_rej_set = func_wr_bad || func_reset_bad || (func_vw_valid_q && func_vw_bound);
  wire func_rej_clr = func_wr_valid &&
      (((func_wr_reg == FW_FUNC_REJECT) && func_wr_data[FW_FUNC_REJ_BIT]) ||
       ((func_wr_reg == FW_IRQ_STATUS) && func_wr_data[FW_IRQ_FUNC_BIT]));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_rej_q <= 1'b0;
      func_rej_func_q <= {FUNC_W{1'b0}};
      func_rej_reg_q <= 8'd0;
    end else begin
      if (func_rej_set) begin
        func_rej_q <= 1'b1;
      end else if (func_rej_clr) begin
        func_rej_q <= 1'b0;
      end
      if (func_wr_bad) begin
        func_rej_func_q <= func_sel_q;
        func_rej_reg_q  <= func_wr_reg[7:0];
      end else if (func_reset_bad) begin
        func_rej_func_q <= func_wr_reset_func;
        func_rej_reg_q  <= FW_FUNC_RESET[7:0];
      end else if (func_vw_valid_q && func_vw_bound) begin
        func_rej_func_q <= func_vw_func_q;
        func_rej_reg_q  <= FW_FUNC_VECTORS[7:0];
      end
    end
  end

  // table writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_sel_q <= FUNC_PF;
      func_vw_valid_q <= 1'b0;
      func_vw_func_q <= FUNC_PF;
      func_vw_base_q <= {VEC_W{1'b0}};
      func_vw_count_q <= {VEC_W{1'b0}};
      func_online_q <= {{(NUM_FUNC - 1) {1'b0}}, 1'b1};
      func_qc_owner_q <= FUNC_PF;
      func_qc_local_q <= {QID_W{1'b0}};
      for (f = 0; f < NUM_FUNC; f = f + 1) begin
        func_qbase_q[f] <= {QID_W{1'b0}};
        func_qcount_q[f] <= (f == 0) ? FULL_RANGE : {QID_W{1'b0}};
        func_vbase_q[f] <= {VEC_W{1'b0}};
        func_vcount_q[f] <= (f == 0) ? FULL_RANGE : {VEC_W{1'b0}};
        func_quota_q[f] <= (f == 0) ? FULL_QUOTA : {TAG_QUOTA_W{1'b0}};
        func_ns_q[f] <= (f == 0) ? {NS_ATTACH_W{1'b1}} : {NS_ATTACH_W{1'b0}};
      end
    end else begin
      func_vw_valid_q <= func_take_range && func_wr_vectors;
      if (func_take_range && func_wr_vectors) begin
        func_vw_func_q  <= func_sel_q;
        func_vw_base_q  <= func_wr_base;
        func_vw_count_q <= func_wr_count;
      end
      if (func_wr_valid && (func_wr_reg == FW_FUNC_SEL)) begin
        func_sel_q <= func_wr_data[FW_FUNC_SEL_LSB+:FUNC_W];
      end
      if (func_wr_valid && (func_wr_reg == FW_QC_OWNER)) begin
        func_qc_owner_q <= func_wr_data[FW_QC_OWNER_FUNC_LSB+:FUNC_W];
        func_qc_local_q <= func_wr_data[FW_QC_OWNER_LOCAL_LSB+:QID_W];
      end
      for (f = 0; f < NUM_FUNC; f = f + 1) begin
        if (func_sel_q == f[FUNC_W-1:0]) begin
          if (func_take_range && func_wr_queues) begin
            if (f != 0) begin
              func_qbase_q[f] <= func_wr_base;
            end
            func_qcount_q[f] <= func_wr_count;
          end
          if (func_take_range && func_wr_online && (f != 0)) begin
            func_online_q[f] <= func_wr_data[FW_FUNC_ONLINE_BIT];
          end
          if (func_take_barrier && func_wr_quota) begin
            func_quota_q[f] <= func_wr_data[TAG_QUOTA_W-1:0];
          end
          if (func_take_barrier && func_wr_ns) begin
            func_ns_q[f] <= func_wr_data[NS_ATTACH_W-1:0];
          end
        end
        if (func_vw_take && (func_vw_func_q == f[FUNC_W-1:0])) begin
          func_vbase_q[f]  <= func_vw_base_q;
          func_vcount_q[f] <= func_vw_count_q;
        end
        // the clear step of a FW_FUNC_RESET wins over an ONLINE write
        if (func_clear && ctl_func_clear_offline && (ctl_func_clear_func == f[FUNC_W-1:0])) begin
          func_online_q[f] <= 1'b0;
        end
      end
    end
  end

  // Reset requests and FW_FUNC_RST. A bit set by nd_ctl wins over a W1C
  // clear of the same cycle, so firmware never misses a reset.
  wire func_rst_wr_lo = func_wr_valid && (func_wr_reg == FW_FUNC_RST_LO);
  wire func_rst_wr_hi = func_wr_valid && (func_wr_reg == FW_FUNC_RST_HI);
  reg [NUM_FUNC-1:0] func_rst_clr;
  always @(*) begin
    for (f = 0; f < NUM_FUNC; f = f + 1) begin
      func_rst_clr[f] = func_wr_data[f%REG_DATA_W] &&
          ((f < REG_DATA_W) ? func_rst_wr_lo : func_rst_wr_hi);
    end
  end
  wire [NUM_FUNC-1:0] func_rst_take = ctl_func_rst_take & ~{{(NUM_FUNC - 1) {1'b0}}, 1'b1};
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_rst_valid_q <= 1'b0;
      func_rst_func_q <= FUNC_PF;
      func_rst_q <= {NUM_FUNC{1'b0}};
    end else begin
      func_rst_valid_q <= func_wr_reset && func_reset_vf;
      if (func_wr_reset) begin
        func_rst_func_q <= func_wr_reset_func;
      end
      func_rst_q <= func_rst_take | (func_rst_q & ~func_rst_clr);
    end
  end

  // vector owners, kept across a controller reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_move_q1 <= {NUM_Q{1'b0}};
      func_move_q2 <= {NUM_Q{1'b0}};
      for (v = 0; v < NUM_Q; v = v + 1) begin
        func_owner_q[v] <= FUNC_PF;
      end
    end else begin
      func_move_q1 <= (func_vw_take ? func_change : {NUM_Q{1'b0}}) | func_clear_vec;
      func_move_q2 <= func_move_q1;
      if (func_vw_take) begin
        for (v = 0; v < NUM_Q; v = v + 1) begin
          func_owner_q[v] <= func_new_owner[v];
        end
      end
    end
  end

  // Barrier bits of nd_tags show a write three cycles after it fires, so
  // the bit of the written function is held low for those cycles to keep
  // an old set bit from reading as the new barrier.
  reg [NUM_FUNC-1:0] func_bar_hold;
  always @(*) begin
    for (f = 0; f < NUM_FUNC; f = f + 1) begin
      func_bar_hold[f] = (func_take_barrier && (func_sel_q == f[FUNC_W-1:0])) ||
          (func_bar_valid_q1 && (func_bar_func_q1 == f[FUNC_W-1:0])) ||
          (func_bar_valid_q2 && (func_bar_func_q2 == f[FUNC_W-1:0]));
    end
  end
  wire [NUM_FUNC-1:0] func_bar_status = tags_func_barrier & ~func_bar_hold;
  wire func_bar_rise = |(func_bar_status & ~func_bar_seen_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      func_bar_valid_q1 <= 1'b0;
      func_bar_func_q1 <= FUNC_PF;
      func_bar_valid_q2 <= 1'b0;
      func_bar_func_q2 <= FUNC_PF;
      func_bar_seen_q <= {NUM_FUNC{1'b1}};
      func_bar_irq_q <= 1'b0;
    end else begin
      func_bar_valid_q1 <= func_take_barrier;
      func_bar_func_q1  <= func_sel_q;
      func_bar_valid_q2 <= func_bar_valid_q1;
      func_bar_func_q2  <= func_bar_func_q1;
      func_bar_seen_q   <= func_bar_status;
      if (func_bar_rise) begin
        func_bar_irq_q <= 1'b1;
      end else if (func_wr_valid && (func_wr_reg == FW_IRQ_STATUS) &&
                   func_wr_data[FW_IRQ_BARRIER_BIT]) begin
        func_bar_irq_q <= 1'b0;
      end
    end
  end

  // read-back
  wire [2*REG_DATA_W-1:0] func_bar_wide = {{(2 * REG_DATA_W - NUM_FUNC) {1'b0}}, func_bar_status};
  wire [2*REG_DATA_W-1:0] func_rst_wide = {{(2 * REG_DATA_W - NUM_FUNC) {1'b0}}, func_rst_q};
  always @(*) begin
    func_rdata = {REG_DATA_W{1'b0}};
    case (func_rd_reg)
      FW_FUNC_SEL: func_rdata[FW_FUNC_SEL_LSB+:FUNC_W] = func_sel_q;
      FW_FUNC_QUEUES: begin
        func_rdata[FW_FUNC_BASE_LSB+:RANGE_W]  = func_sel_qbase;
        func_rdata[FW_FUNC_COUNT_LSB+:RANGE_W] = func_sel_qcount;
      end
      FW_FUNC_VECTORS: begin
        func_rdata[FW_FUNC_BASE_LSB+:RANGE_W]  = func_sel_vbase;
        func_rdata[FW_FUNC_COUNT_LSB+:RANGE_W] = func_sel_vcount;
      end
      FW_FUNC_TAG_QUOTA: func_rdata[TAG_QUOTA_W-1:0] = func_sel_quota;
      FW_FUNC_NS_ATTACH: func_rdata[NS_ATTACH_W-1:0] = func_sel_ns;
      FW_FUNC_ONLINE: func_rdata[FW_FUNC_ONLINE_BIT] = func_sel_online;
      FW_FUNC_CTL_STATUS: begin
        func_rdata[FW_CTL_RDY_BIT] = func_sel_rdy;
        func_rdata[FW_CTL_CFS_BIT] = func_sel_cfs;
        func_rdata[FW_CTL_SHST_LSB+:2] = func_sel_shst;
        func_rdata[FW_CTL_RIP_BIT] = func_sel_rip;
        func_rdata[FW_CTL_EN_BIT] = func_sel_en;
        func_rdata[FW_CTL_SHN_LSB+:CC_SHN_W] = func_sel_shn;
      end
      FW_FUNC_REJECT: begin
        func_rdata[FW_FUNC_REJ_BIT] = func_rej_q;
        func_rdata[FW_FUNC_REJ_FUNC_LSB+:FUNC_W] = func_rej_func_q;
        func_rdata[FW_FUNC_REJ_REG_LSB+:FW_FUNC_REJ_REG_W] = func_rej_reg_q;
      end
      FW_FUNC_BARRIER_LO: func_rdata = func_bar_wide[0+:REG_DATA_W];
      FW_FUNC_BARRIER_HI: func_rdata = func_bar_wide[REG_DATA_W+:REG_DATA_W];
      FW_FUNC_RST_LO: func_rdata = func_rst_wide[0+:REG_DATA_W];
      FW_FUNC_RST_HI: func_rdata = func_rst_wide[REG_DATA_W+:REG_DATA_W];
      FW_QC_OWNER: begin
        func_rdata[FW_QC_OWNER_FUNC_LSB+:FUNC_W] = func_qc_owner_q;
        func_rdata[FW_QC_OWNER_LOCAL_LSB+:QID_W] = func_qc_local_q;
      end
      default: ;
    endcase
  end

  // outputs
  genvar g;
  generate
    for (g = 0; g < NUM_FUNC; g = g + 1) begin : g_func_out
      assign regs_func_qbase[QID_W*g+:QID_W] = func_qbase_q[g];
      assign regs_func_qcount[QID_W*g+:QID_W] = func_qcount_q[g];
      assign regs_func_vbase[VEC_W*g+:VEC_W] = func_vbase_q[g];
      assign regs_func_vcount[VEC_W*g+:VEC_W] = func_vcount_q[g];
      assign regs_func_tag_quota[TAG_QUOTA_W*g+:TAG_QUOTA_W] = func_quota_q[g];
      assign regs_func_ns_attach[NS_ATTACH_W*g+:NS_ATTACH_W] = func_ns_q[g];
    end
    for (g = 0; g < NUM_Q; g = g + 1) begin : g_vec_out
      assign func_vec_owner[FUNC_W*g+:FUNC_W] = func_owner_q[g];
    end
  endgenerate

  assign regs_func_online = func_online_q;
  assign regs_func_barrier_valid = func_bar_valid_q1;
  assign regs_func_barrier_func = func_bar_func_q1;
  assign regs_qc_owner = func_qc_owner_q;
  assign regs_qc_local_qid = (func_qc_owner_q == FUNC_PF) ? regs_qc_qid : func_qc_local_q;
  assign func_rej = func_rej_q;
  assign func_bar_irq = func_bar_irq_q;
  assign func_rst_irq = |func_rst_q;
  assign regs_func_rst_valid = func_rst_valid_q;
  assign regs_func_rst_func = func_rst_func_q;
  assign func_vec_move = (func_vw_take ? func_change : {NUM_Q{1'b0}}) |
      (ctl_func_clear_flr ? func_clear_vec : {NUM_Q{1'b0}});
  assign regs_vec_clear = func_move_q1 | func_move_q2;

endmodule
