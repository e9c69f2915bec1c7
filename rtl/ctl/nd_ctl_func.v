// Function reset of the VFs. Each VF keeps a reset flag, the causes merged
// into the running reset and the causes kept for the next one, all as
// vectors of NUM_FUNC bits. A stopped VF waits until every busy input of it
// has read idle in two cycles running, and then a round-robin pick runs the
// clear steps of one VF at a time, from c1 to its end in c6.

module nd_ctl_func (
    clk,
    rst_n,
    regs_func_cc_en,
    regs_func_rst_valid,
    regs_func_rst_func,
    pcie_vf_flr_req,
    pcie_vf_flr_done,
    tags_func_count,
    sqarb_func_busy,
    ptrwalk_func_busy,
    cq_func_busy,
    irq_func_busy,
    qctx_sq_owner,
    qctx_cq_owner_vec,
    fr_del_take,
    fr_del_qid,
    fr_del_busy,
    fr_vf_rdy,
    fr_en_busy,
    fr_hold,
    fr_end,
    fr_cfs_clear,
    fr_cfs_set,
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

  localparam VF_PORT_W = (NUM_VF > 0) ? NUM_VF : 1;
  localparam FUNC_IDX_W = (NUM_FUNC > 1) ? $clog2(NUM_FUNC) : 1;
  localparam [NUM_FUNC-1:0] PF_ONEHOT = 1;
  localparam [NUM_FUNC-1:0] VF_MASK = ~PF_ONEHOT;
  // the clear steps c1 to c5 each hold one bit, the end shows in c6
  localparam CLEAR_STEPS = 5;

  input wire clk;
  input wire rst_n;
  input wire [NUM_FUNC-1:0] regs_func_cc_en;
  input wire regs_func_rst_valid;
  input wire [FUNC_W-1:0] regs_func_rst_func;
  input wire [VF_PORT_W-1:0] pcie_vf_flr_req;
  output wire [VF_PORT_W-1:0] pcie_vf_flr_done;
  input wire [NUM_FUNC*TAGCNT_W-1:0] tags_func_count;
  input wire [NUM_FUNC-1:0] sqarb_func_busy;
  input wire [NUM_FUNC-1:0] ptrwalk_func_busy;
  input wire [NUM_FUNC-1:0] cq_func_busy;
  input wire [NUM_FUNC-1:0] irq_func_busy;
  input wire [NUM_Q*FUNC_W-1:0] qctx_sq_owner;
  input wire [NUM_Q*FUNC_W-1:0] qctx_cq_owner_vec;
  input wire fr_del_take;
  input wire [QID_W-1:0] fr_del_qid;
  input wire fr_del_busy;
  input wire [NUM_FUNC-1:0] fr_vf_rdy;
  input wire [NUM_FUNC-1:0] fr_en_busy;
  output wire [NUM_FUNC-1:0] fr_hold;
  output wire [NUM_FUNC-1:0] fr_end;
  output wire [NUM_FUNC-1:0] fr_cfs_clear;
  output wire [NUM_FUNC-1:0] fr_cfs_set;
  output wire [NUM_FUNC-1:0] ctl_func_stop;
  output wire [NUM_FUNC-1:0] ctl_func_rst_take;
  output wire [NUM_FUNC-1:0] ctl_func_rip;
  output wire [NUM_FUNC-1:0] ctl_func_flr;
  output wire ctl_func_clear_valid;
  output wire [FUNC_W-1:0] ctl_func_clear_func;
  output wire ctl_func_clear_flr;
  output wire ctl_func_clear_regs;
  output wire ctl_func_clear_offline;

  // FLR request registered, bit f for VF f
  reg [NUM_FUNC-1:0] fr_req_q;
  reg [NUM_FUNC-1:0] fr_req_prev_q;

  reg [NUM_FUNC-1:0] fr_rst_q;
  reg [NUM_FUNC-1:0] fr_take_q;
  reg [NUM_FUNC-1:0] fr_stop_q;
  reg [NUM_FUNC-1:0] fr_taken_flr_q;
  reg [NUM_FUNC-1:0] fr_taken_fw_q;
  reg [NUM_FUNC-1:0] fr_flr_q;
  reg [NUM_FUNC-1:0] fr_fw_q;
  reg [NUM_FUNC-1:0] fr_kept_flr_q;
  reg [NUM_FUNC-1:0] fr_kept_fw_q;
  reg [NUM_FUNC-1:0] fr_flr_level_q;
  reg [NUM_FUNC-1:0] fr_done_q;
  reg [NUM_FUNC-1:0] fr_quiet_q;
  reg [NUM_FUNC-1:0] fr_ready_q;
  reg [NUM_FUNC-1:0] fr_del_func_q;

  reg [CLEAR_STEPS-1:0] clr_step_q;
  reg [FUNC_W-1:0] clr_func_q;
  reg clr_flr_q;
  reg clr_regs_q;
  reg clr_offline_q;
  reg [FUNC_IDX_W-1:0] clr_ptr_q;

  // owners of the pair that a deletion takes
  reg [FUNC_W-1:0] del_sq_owner;
  reg [FUNC_W-1:0] del_cq_owner;
  reg [NUM_FUNC-1:0] del_owner_dec;
  reg [NUM_FUNC-1:0] fw_dec;
  reg [NUM_FUNC-1:0] tag_busy;
  reg [NUM_FUNC-1:0] clr_func_dec;
  integer f;
  integer q;

  always @(*) begin
    del_sq_owner = FUNC_PF;
    del_cq_owner = FUNC_PF;
    for (q = 0; q < NUM_Q; q = q + 1) begin
      if (fr_del_qid == q[QID_W-1:0]) begin
        del_sq_owner = qctx_sq_owner[q*FUNC_W+:FUNC_W];
        del_cq_owner = qctx_cq_owner_vec[q*FUNC_W+:FUNC_W];
      end
    end
    for (f = 0; f < NUM_FUNC; f = f + 1) begin
      del_owner_dec[f] = (del_sq_owner == f[FUNC_W-1:0]) || (del_cq_owner == f[FUNC_W-1:0]);
      fw_dec[f] = regs_func_rst_valid && (regs_func_rst_func == f[FUNC_W-1:0]);
      tag_busy[f] = tags_func_count[f*TAGCNT_W+:TAGCNT_W] != {TAGCNT_W{1'b0}};
      clr_func_dec[f] = clr_func_q == f[FUNC_W-1:0];
    end
  end

  // causes seen in this cycle
  wire [NUM_FUNC-1:0] fr_kept = fr_kept_flr_q | fr_kept_fw_q;
  wire [NUM_FUNC-1:0] fr_taken = fr_taken_flr_q | fr_taken_fw_q;
  wire [NUM_FUNC-1:0] seen_flr = fr_req_q & ~fr_req_prev_q & VF_MASK;
  wire [NUM_FUNC-1:0] seen_fw = fw_dec & VF_MASK;
  wire [NUM_FUNC-1:0] seen_level = ~regs_func_cc_en & fr_vf_rdy & VF_MASK;

  // A cause seen when no reset runs starts one, and the level cause is
  // never taken while one runs. A cause taken in the end cycle c6, or kept
  // from c0 on, starts a new reset taken in the cycle after c6.
  wire [NUM_FUNC-1:0] fr_start = ~fr_rst_q & (seen_flr | seen_fw | seen_level | fr_kept | fr_taken)
      & VF_MASK;

  // wait of every stopped VF
  wire [NUM_FUNC-1:0] del_func = (fr_del_func_q & {NUM_FUNC{fr_del_busy}}) |
      (del_owner_dec & {NUM_FUNC{fr_del_take}});
  wire [NUM_FUNC-1:0] fr_busy = tag_busy | sqarb_func_busy | ptrwalk_func_busy | cq_func_busy |
      irq_func_busy | del_func | fr_en_busy;

  // clear pick, at most one every six cycles
  wire clr_busy = |clr_step_q;
  wire [NUM_FUNC-1:0] clr_own = clr_func_dec & {NUM_FUNC{clr_busy}};
  wire [NUM_FUNC-1:0] clr_end = clr_func_dec & {NUM_FUNC{clr_step_q[CLEAR_STEPS-1]}};
  wire [NUM_FUNC-1:0] pick_req = fr_ready_q & fr_stop_q & {NUM_FUNC{!clr_busy}};
  wire pick_found;
  wire [FUNC_IDX_W-1:0] pick_index;

  nd_rr_pick #(
      .WIDTH(NUM_FUNC)
  ) u_pick (
      .req  (pick_req),
      .ptr  (clr_ptr_q),
      .found(pick_found),
      .index(pick_index)
  );

  reg [NUM_FUNC-1:0] pick_dec;
  reg [  FUNC_W-1:0] pick_func;
  always @(*) begin
    pick_func = FUNC_PF;
    pick_func[FUNC_IDX_W-1:0] = pick_index;
    for (f = 0; f < NUM_FUNC; f = f + 1) begin
      pick_dec[f] = pick_found && (pick_index == f[FUNC_IDX_W-1:0]);
    end
  end

  // A cause taken before the pick joins the running reset. From the pick on
  // it is kept for the next reset.
  wire [NUM_FUNC-1:0] fr_merge = fr_rst_q & ~pick_dec & ~clr_own;
  wire [NUM_FUNC-1:0] fr_keep = fr_rst_q & (pick_dec | clr_own);

  // FLR level and done
  wire [NUM_FUNC-1:0] flr_drop = ~fr_req_q & (fr_done_q | ~(fr_rst_q | fr_kept | fr_taken));
  wire [NUM_FUNC-1:0] fr_done_d = (fr_done_q | (clr_end & fr_flr_q)) & fr_req_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fr_req_q <= {NUM_FUNC{1'b0}};
      fr_req_prev_q <= {NUM_FUNC{1'b0}};
      fr_rst_q <= {NUM_FUNC{1'b0}};
      fr_take_q <= {NUM_FUNC{1'b0}};
      fr_stop_q <= {NUM_FUNC{1'b0}};
      fr_taken_flr_q <= {NUM_FUNC{1'b0}};
      fr_taken_fw_q <= {NUM_FUNC{1'b0}};
      fr_flr_q <= {NUM_FUNC{1'b0}};
      fr_fw_q <= {NUM_FUNC{1'b0}};
      fr_kept_flr_q <= {NUM_FUNC{1'b0}};
      fr_kept_fw_q <= {NUM_FUNC{1'b0}};
      fr_flr_level_q <= {NUM_FUNC{1'b0}};
      fr_done_q <= {NUM_FUNC{1'b0}};
      fr_quiet_q <= {NUM_FUNC{1'b0}};
      fr_ready_q <= {NUM_FUNC{1'b0}};
      fr_del_func_q <= {NUM_FUNC{1'b0}};
      clr_step_q <= {CLEAR_STEPS{1'b0}};
      clr_func_q <= FUNC_PF;
      clr_flr_q <= 1'b0;
      clr_regs_q <= 1'b0;
      clr_offline_q <= 1'b0;
      clr_ptr_q <= {FUNC_IDX_W{1'b0}};
    end else begin
      fr_req_q <= {pcie_vf_flr_req[NUM_FUNC-2:0], 1'b0};
      fr_req_prev_q <= fr_req_q;

      // reset flags
      fr_rst_q <= (fr_rst_q & ~clr_end) | fr_start;
      fr_take_q <= fr_start;
      fr_stop_q <= fr_rst_q & ~clr_end;
      fr_taken_flr_q <= seen_flr;
      fr_taken_fw_q <= seen_fw;
      fr_flr_q <= (fr_start & (fr_kept_flr_q | fr_taken_flr_q)) |
          (~fr_start & ~clr_end & (fr_flr_q | (fr_merge & fr_taken_flr_q)));
      fr_fw_q <= (fr_start & (fr_kept_fw_q | fr_taken_fw_q)) |
          (~fr_start & ~clr_end & (fr_fw_q | (fr_merge & fr_taken_fw_q)));
      fr_kept_flr_q <= ~fr_start & (fr_kept_flr_q | (fr_keep & fr_taken_flr_q));
      fr_kept_fw_q <= ~fr_start & (fr_kept_fw_q | (fr_keep & fr_taken_fw_q));
      fr_flr_level_q <= (fr_taken_flr_q | (fr_flr_level_q & ~flr_drop)) & VF_MASK;
      fr_done_q <= fr_done_d & VF_MASK;

      // idle in two cycles running, counted while stopped
      fr_quiet_q <= fr_stop_q & ~fr_busy;
      fr_ready_q <= fr_quiet_q & fr_stop_q & ~fr_busy;
      if (fr_del_take) begin
        fr_del_func_q <= del_owner_dec;
      end

      // clear steps
      clr_step_q <= {clr_step_q[CLEAR_STEPS-2:0], pick_found};
      if (pick_found) begin
        clr_func_q <= pick_func;
        clr_flr_q <= |(pick_dec & (fr_flr_q | fr_fw_q));
        clr_regs_q <= |(pick_dec & fr_flr_q);
        clr_offline_q <= |(pick_dec & fr_fw_q);
        clr_ptr_q <= pick_index + 1'b1;
      end
    end
  end

  assign ctl_func_stop = fr_stop_q;
  assign ctl_func_rst_take = fr_take_q;
  assign ctl_func_rip = fr_stop_q;
  assign ctl_func_flr = fr_flr_level_q;
  assign ctl_func_clear_valid = clr_step_q[0];
  assign ctl_func_clear_func = clr_func_q;
  assign ctl_func_clear_flr = clr_flr_q;
  assign ctl_func_clear_regs = clr_regs_q;
  assign ctl_func_clear_offline = clr_offline_q;
  assign pcie_vf_flr_done = fr_done_q[NUM_FUNC-1:1];

  // The enable machine serves no VF in reset or with a reset due. RDY and
  // CFS change at the end, c6.
  assign fr_hold = fr_rst_q | fr_kept | fr_taken;
  assign fr_end = clr_end;
  assign fr_cfs_clear = clr_end & fr_flr_q;
  assign fr_cfs_set = clr_end & fr_fw_q & ~fr_flr_q & regs_func_cc_en;

endmodule
