// Doorbell check. A decoded doorbell is registered with the QBASE, QCOUNT and
// RDY of its function and looked up in nd_qctx at global pair QBASE + y (L),
// and in the next cycle the answer, with the value and owner checks made in
// nd_qctx, commits the write or drops it with an event (C). The commit of one
// doorbell falls in the lookup cycle of the next, which nd_qctx includes in
// its answer, so doorbells to one queue in consecutive cycles see each other.

module nd_regs_db (
    clk,
    rst_n,
    bar_db_valid,
    bar_db_func,
    bar_db_cq,
    bar_db_qid,
    bar_db_value,
    ctl_csts_rdy,
    func_rdy,
    ctl_func_stop,
    regs_func_qbase,
    regs_func_qcount,
    regs_db_lk_valid,
    regs_db_lk_func,
    regs_db_lk_cq,
    regs_db_lk_qid,
    regs_db_lk_value,
    qctx_db_exists,
    qctx_db_value_ok,
    regs_db_sq_wr,
    regs_db_cq_wr,
    regs_db_wr_qid,
    regs_db_wr_value,
    db_ev_valid,
    db_ev_data
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_regmap.vh"

  localparam EV_CQ_BIT = 8;
  localparam EV_VALUE_LSB = 16;

  input wire clk;
  input wire rst_n;
  input wire bar_db_valid;
  input wire [FUNC_W-1:0] bar_db_func;
  input wire bar_db_cq;
  input wire [BAR_DB_QID_W-1:0] bar_db_qid;
  input wire [QPTR_W-1:0] bar_db_value;
  input wire ctl_csts_rdy;
  input wire [NUM_FUNC-1:0] func_rdy;
  input wire [NUM_FUNC-1:0] ctl_func_stop;
  input wire [NUM_FUNC*QID_W-1:0] regs_func_qbase;
  input wire [NUM_FUNC*QID_W-1:0] regs_func_qcount;
  output wire regs_db_lk_valid;
  output wire [FUNC_W-1:0] regs_db_lk_func;
  output wire regs_db_lk_cq;
  output wire [QID_W-1:0] regs_db_lk_qid;
  output wire [QPTR_W-1:0] regs_db_lk_value;
  input wire qctx_db_exists;
  input wire qctx_db_value_ok;
  output wire regs_db_sq_wr;
  output wire regs_db_cq_wr;
  output wire [QID_W-1:0] regs_db_wr_qid;
  output wire [QPTR_W-1:0] regs_db_wr_value;
  output wire db_ev_valid;
  output wire [EV_W-1:0] db_ev_data;

  // range of the writing function
  integer f;
  reg [QID_W-1:0] db_qbase_sel;
  reg [QID_W-1:0] db_qcount_sel;
  reg db_rdy_sel;
  reg db_stop_sel;
  always @(*) begin
    db_qbase_sel  = {QID_W{1'b0}};
    db_qcount_sel = {QID_W{1'b0}};
    db_rdy_sel    = 1'b0;
    db_stop_sel   = 1'b0;
    for (f = 0; f < NUM_FUNC; f = f + 1) begin
      if (bar_db_func == f[FUNC_W-1:0]) begin
        db_qbase_sel  = regs_func_qbase[QID_W*f+:QID_W];
        db_qcount_sel = regs_func_qcount[QID_W*f+:QID_W];
        db_rdy_sel    = func_rdy[f];
        db_stop_sel   = ctl_func_stop[f];
      end
    end
  end

  // lookup stage
  reg db_valid_l;
  reg db_cq_l;
  reg [FUNC_W-1:0] db_func_l;
  reg [QID_W-1:0] db_qbase_l;
  reg [QID_W-1:0] db_qcount_l;
  reg db_rdy_l;
  reg db_stop_l;
  reg [BAR_DB_QID_W-1:0] db_qid_l;
  reg [QPTR_W-1:0] db_value_l;

  // check stage
  reg db_valid_c;
  reg db_cq_c;
  reg db_in_range_c;
  reg db_rdy_c;
  reg db_stop_c;
  reg db_pf_c;
  reg [FUNC_W-1:0] db_func_c;
  reg [QID_W-1:0] db_local_c;
  reg [QID_W-1:0] db_qid_c;
  reg [QPTR_W-1:0] db_value_c;

  // event register
  reg db_ev_valid_q;
  reg [EV_W-1:0] db_ev_data_q;

  // stop bit of the function in the lookup cycle
  reg db_stop_now_l;
  always @(*) begin
    db_stop_now_l = 1'b0;
    for (f = 0; f < NUM_FUNC; f = f + 1) begin
      if (db_func_l == f[FUNC_W-1:0]) begin
        db_stop_now_l = ctl_func_stop[f];
      end
    end
  end

  wire [BAR_DB_QID_W:0] db_gqid_l = {{(BAR_DB_QID_W + 1 - QID_W) {1'b0}}, db_qbase_l} +
      {1'b0, db_qid_l};
  wire db_in_range_l = (db_qid_l <= NUM_IOQ[BAR_DB_QID_W-1:0]) &&
      (db_qid_l < {{(BAR_DB_QID_W - QID_W) {1'b0}}, db_qcount_l}) &&
      (db_gqid_l <= NUM_IOQ[BAR_DB_QID_W:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_valid_l <= 1'b0;
      db_valid_c <= 1'b0;
    end else begin
      db_valid_l <= bar_db_valid;
      db_valid_c <= db_valid_l;
    end
  end

  always @(posedge clk) begin
    if (bar_db_valid) begin
      db_cq_l <= bar_db_cq;
      db_func_l <= bar_db_func;
      db_qbase_l <= db_qbase_sel;
      db_qcount_l <= db_qcount_sel;
      db_rdy_l <= db_rdy_sel;
      db_stop_l <= db_stop_sel;
      db_qid_l <= bar_db_qid;
      db_value_l <= bar_db_value;
    end
    if (db_valid_l) begin
      db_cq_c <= db_cq_l;
      db_in_range_c <= db_in_range_l;
      db_rdy_c <= db_rdy_l;
      db_stop_c <= db_stop_l || db_stop_now_l;
      db_pf_c <= db_func_l == FUNC_PF;
      db_func_c <= db_func_l;
      db_local_c <= db_qid_l[QID_W-1:0];
      db_qid_c <= db_gqid_l[QID_W-1:0];
      db_value_c <= db_value_l;
    end
  end

  // Queues past NUM_IOQ are not looked up, nd_qctx has no entry for them.
  assign regs_db_lk_valid = db_valid_l && db_in_range_l;
  assign regs_db_lk_cq = db_cq_l;
  assign regs_db_lk_func = db_func_l;
  assign regs_db_lk_qid = db_gqid_l[QID_W-1:0];
  assign regs_db_lk_value = db_value_l;

  // Check, with the value against the queue's size and posted range and the
  // owner decided in nd_qctx. RDY of a VF is taken at the handshake, while
  // the PF keeps the live CSTS.RDY of the release.
  wire db_rdy_now = db_pf_c ? ctl_csts_rdy : db_rdy_c;
  wire db_bad_reg = !db_rdy_now || !db_in_range_c || !qctx_db_exists;
  wire db_bad_value = !qctx_db_value_ok;
  // A doorbell of a function whose stop bit was set in its handshake or
  // lookup cycle is dropped without an event.
  wire db_commit = db_valid_c && !db_stop_c && !db_bad_reg && !db_bad_value;
  wire db_drop = db_valid_c && !db_stop_c && !db_commit;

  assign regs_db_sq_wr = db_commit && !db_cq_c;
  assign regs_db_cq_wr = db_commit && db_cq_c;
  assign regs_db_wr_qid = db_qid_c;
  assign regs_db_wr_value = db_value_c;

  // event of a dropped doorbell
  wire [EV_CODE_W-1:0] db_ev_code = db_bad_reg ? EV_DB_REG : EV_DB_VALUE;
  wire [EV_W-1:0] db_ev_word;
  assign db_ev_word[EV_CODE_LSB+:EV_CODE_W] = db_ev_code;
  assign db_ev_word[EV_CODE_LSB-1:EV_VALUE_LSB+QPTR_W] = {(EV_CODE_LSB - EV_VALUE_LSB - QPTR_W) {1'b0}};
  assign db_ev_word[EV_VALUE_LSB+:QPTR_W] = db_bad_reg ? {QPTR_W{1'b0}} : db_value_c;
  assign db_ev_word[EV_VALUE_LSB-1:EV_FUNC_LSB] = db_func_c;
  assign db_ev_word[EV_FUNC_LSB-1:EV_CQ_BIT+1] = {(EV_FUNC_LSB - EV_CQ_BIT - 1) {1'b0}};
  assign db_ev_word[EV_CQ_BIT] = db_cq_c;
  assign db_ev_word[QID_W-1:0] = db_local_c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_ev_valid_q <= 1'b0;
    end else begin
      db_ev_valid_q <= db_drop;
    end
  end

  always @(posedge clk) begin
    if (db_drop) begin
      db_ev_data_q <= db_ev_word;
    end
  end

  assign db_ev_valid = db_ev_valid_q;
  assign db_ev_data  = db_ev_data_q;

endmodule
