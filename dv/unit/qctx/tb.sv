// nd_qctx against a context model, all clients colliding on a few hot queues

module tb;

  parameter int NUM_IOQ = 128;
  parameter int NUM_TAGS = 1024;
  parameter int NUM_RD = 48;
  parameter int NUM_VF = 32;
  parameter int CYCLES = 40000;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  localparam int HOT = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // a reset edge before the first clock, also where flops start at 0 or 1
  initial #0.25 rst_n = 1'b0;

  always #1 clk = ~clk;

  // stimulus
  logic ctl_clear;
  logic ctl_load_admin;
  logic [31:0] regs_aqa;
  logic [ADDR_W-1:0] regs_asq;
  logic [ADDR_W-1:0] regs_acq;
  logic ctl_qdis_valid;
  logic ctl_qdis_cq;
  logic [QID_W-1:0] ctl_qdis_qid;
  logic regs_qc_valid;
  logic regs_qc_cq;
  logic [QID_W-1:0] regs_qc_qid;
  logic [ADDR_W-1:0] regs_qc_base;
  logic [QPTR_W-1:0] regs_qc_size;
  logic [QID_W-1:0] regs_qc_cqid;
  logic [CLS_W-1:0] regs_qc_class;
  logic [VEC_W-1:0] regs_qc_vec;
  logic regs_qc_ien;
  logic [FUNC_W-1:0] regs_qc_owner;
  logic [QID_W-1:0] regs_qc_local_qid;
  logic ctl_vf_load_valid;
  logic [FUNC_W-1:0] ctl_vf_load_func;
  logic [QID_W-1:0] ctl_vf_load_qid;
  logic [VEC_W-1:0] ctl_vf_load_vec;
  logic [REG_DATA_W-1:0] ctl_vf_load_aqa;
  logic [ADDR_W-1:0] ctl_vf_load_asq;
  logic [ADDR_W-1:0] ctl_vf_load_acq;
  logic [FUNC_W-1:0] regs_db_lk_func;
  logic regs_db_lk_valid;
  logic regs_db_lk_cq;
  logic [QID_W-1:0] regs_db_lk_qid;
  logic [QPTR_W-1:0] regs_db_lk_value;
  logic regs_db_sq_wr;
  logic regs_db_cq_wr;
  logic [QID_W-1:0] regs_db_wr_qid;
  logic [QPTR_W-1:0] regs_db_wr_value;
  logic sqfetch_ctx_rd_valid;
  logic [QID_W-1:0] sqfetch_ctx_rd_qid;
  logic sqfetch_fhead_wr_valid;
  logic [QID_W-1:0] sqfetch_fhead_wr_qid;
  logic [QPTR_W-1:0] sqfetch_fhead_wr_value;
  logic sqfetch_chead_wr_valid;
  logic [QID_W-1:0] sqfetch_chead_wr_qid;
  logic [QPTR_W-1:0] sqfetch_chead_wr_value;
  logic cq_ctx_rd_valid;
  logic [QID_W-1:0] cq_ctx_rd_cqid;
  logic [QID_W-1:0] cq_ctx_rd_sqid;
  logic cq_tail_wr_valid;
  logic [QID_W-1:0] cq_tail_wr_cqid;
  logic [QPTR_W-1:0] cq_tail_wr_tail;
  logic cq_tail_wr_phase;
  logic ctl_func_clear_valid;
  logic [FUNC_W-1:0] ctl_func_clear_func;

  // answers
  wire qctx_db_exists;
  wire qctx_db_value_ok;
  wire [ADDR_W-1:0] qctx_sf_base;
  wire [QPTR_W-1:0] qctx_sf_size;
  wire [QPTR_W-1:0] qctx_sf_tail;
  wire [QPTR_W-1:0] qctx_sf_fhead;
  wire [QID_W-1:0] qctx_sf_cqid;
  wire qctx_sf_valid;
  wire [FUNC_W-1:0] qctx_sf_owner;
  wire [QID_W-1:0] qctx_sf_local_qid;
  wire [FUNC_W-1:0] qctx_cq_owner;
  wire [FUNC_W*NUM_Q-1:0] qctx_sq_owner;
  wire [NUM_Q-1:0] qctx_sq_admin;
  wire [NUM_Q-1:0] qctx_vec_bound;
  wire [NUM_Q-1:0] qctx_pair_valid;
  wire [ADDR_W-1:0] qctx_cq_base;
  wire [QPTR_W-1:0] qctx_cq_size;
  wire [QPTR_W-1:0] qctx_cq_head;
  wire [QPTR_W-1:0] qctx_cq_tail;
  wire qctx_cq_phase;
  wire [VEC_W-1:0] qctx_cq_vec;
  wire qctx_cq_ien;
  wire [QPTR_W-1:0] qctx_cq_sq_chead;
  wire [NUM_Q-1:0] qctx_sq_work;
  wire [CLS_W*NUM_Q-1:0] qctx_sq_class;
  wire [FUNC_W*NUM_Q-1:0] qctx_cq_owner_vec;

  nd_qctx #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_clear             (ctl_clear),
      .ctl_load_admin        (ctl_load_admin),
      .regs_aqa              (regs_aqa),
      .regs_asq              (regs_asq),
      .regs_acq              (regs_acq),
      .ctl_qdis_valid        (ctl_qdis_valid),
      .ctl_qdis_cq           (ctl_qdis_cq),
      .ctl_qdis_qid          (ctl_qdis_qid),
      .regs_qc_valid         (regs_qc_valid),
      .regs_qc_cq            (regs_qc_cq),
      .regs_qc_qid           (regs_qc_qid),
      .regs_qc_base          (regs_qc_base),
      .regs_qc_size          (regs_qc_size),
      .regs_qc_cqid          (regs_qc_cqid),
      .regs_qc_class         (regs_qc_class),
      .regs_qc_vec           (regs_qc_vec),
      .regs_qc_ien           (regs_qc_ien),
      .regs_qc_owner         (regs_qc_owner),
      .regs_qc_local_qid     (regs_qc_local_qid),
      .ctl_vf_load_valid     (ctl_vf_load_valid),
      .ctl_vf_load_func      (ctl_vf_load_func),
      .ctl_vf_load_qid       (ctl_vf_load_qid),
      .ctl_vf_load_vec       (ctl_vf_load_vec),
      .ctl_vf_load_aqa       (ctl_vf_load_aqa),
      .ctl_vf_load_asq       (ctl_vf_load_asq),
      .ctl_vf_load_acq       (ctl_vf_load_acq),
      .regs_db_lk_func       (regs_db_lk_func),
      .regs_db_lk_valid      (regs_db_lk_valid),
      .regs_db_lk_cq         (regs_db_lk_cq),
      .regs_db_lk_qid        (regs_db_lk_qid),
      .regs_db_lk_value      (regs_db_lk_value),
      .qctx_db_exists        (qctx_db_exists),
      .qctx_db_value_ok      (qctx_db_value_ok),
      .regs_db_sq_wr         (regs_db_sq_wr),
      .regs_db_cq_wr         (regs_db_cq_wr),
      .regs_db_wr_qid        (regs_db_wr_qid),
      .regs_db_wr_value      (regs_db_wr_value),
      .sqfetch_ctx_rd_valid  (sqfetch_ctx_rd_valid),
      .sqfetch_ctx_rd_qid    (sqfetch_ctx_rd_qid),
      .qctx_sf_base          (qctx_sf_base),
      .qctx_sf_size          (qctx_sf_size),
      .qctx_sf_tail          (qctx_sf_tail),
      .qctx_sf_fhead         (qctx_sf_fhead),
      .qctx_sf_cqid          (qctx_sf_cqid),
      .qctx_sf_valid         (qctx_sf_valid),
      .qctx_sf_owner         (qctx_sf_owner),
      .qctx_sf_local_qid     (qctx_sf_local_qid),
      .sqfetch_fhead_wr_valid(sqfetch_fhead_wr_valid),
      .sqfetch_fhead_wr_qid  (sqfetch_fhead_wr_qid),
      .sqfetch_fhead_wr_value(sqfetch_fhead_wr_value),
      .sqfetch_chead_wr_valid(sqfetch_chead_wr_valid),
      .sqfetch_chead_wr_qid  (sqfetch_chead_wr_qid),
      .sqfetch_chead_wr_value(sqfetch_chead_wr_value),
      .cq_ctx_rd_valid       (cq_ctx_rd_valid),
      .cq_ctx_rd_cqid        (cq_ctx_rd_cqid),
      .cq_ctx_rd_sqid        (cq_ctx_rd_sqid),
      .qctx_cq_base          (qctx_cq_base),
      .qctx_cq_size          (qctx_cq_size),
      .qctx_cq_head          (qctx_cq_head),
      .qctx_cq_tail          (qctx_cq_tail),
      .qctx_cq_phase         (qctx_cq_phase),
      .qctx_cq_vec           (qctx_cq_vec),
      .qctx_cq_ien           (qctx_cq_ien),
      .qctx_cq_sq_chead      (qctx_cq_sq_chead),
      .qctx_cq_owner         (qctx_cq_owner),
      .cq_tail_wr_valid      (cq_tail_wr_valid),
      .cq_tail_wr_cqid       (cq_tail_wr_cqid),
      .cq_tail_wr_tail       (cq_tail_wr_tail),
      .cq_tail_wr_phase      (cq_tail_wr_phase),
      .qctx_sq_work          (qctx_sq_work),
      .qctx_sq_class         (qctx_sq_class),
      .qctx_sq_owner         (qctx_sq_owner),
      .qctx_sq_admin         (qctx_sq_admin),
      .qctx_vec_bound        (qctx_vec_bound),
      .qctx_pair_valid       (qctx_pair_valid),
      .ctl_func_clear_valid  (ctl_func_clear_valid),
      .ctl_func_clear_func   (ctl_func_clear_func),
      .ctl_func_clear_flr    (1'b1),
      .ctl_func_clear_regs   (1'b0),
      .ctl_func_clear_offline(1'b0),
      .qctx_cq_owner_vec     (qctx_cq_owner_vec)
  );

  // context model
  typedef struct {
    bit valid;
    bit known;
    logic [ADDR_W-1:0] base;
    logic [QPTR_W-1:0] size;
    logic [QID_W-1:0] cqid;
    logic [CLS_W-1:0] cls;
    logic [QPTR_W-1:0] tail;
    logic [QPTR_W-1:0] fhead;
    logic [QPTR_W-1:0] chead;
    logic [FUNC_W-1:0] owner;
    logic [QID_W-1:0] local_qid;
    bit admin;
  } sq_t;

  typedef struct {
    bit valid;
    bit known;
    logic [ADDR_W-1:0] base;
    logic [QPTR_W-1:0] size;
    logic [VEC_W-1:0] vec;
    bit ien;
    logic [QPTR_W-1:0] head;
    logic [QPTR_W-1:0] tail;
    bit phase;
    logic [FUNC_W-1:0] owner;
  } cq_t;

  // one creation write: a firmware request or half of a VF admin pair load
  typedef struct {
    bit cq;
    logic [QID_W-1:0] qid;
    logic [ADDR_W-1:0] base;
    logic [QPTR_W-1:0] size;
    logic [QID_W-1:0] cqid;
    logic [CLS_W-1:0] cls;
    logic [VEC_W-1:0] vec;
    bit ien;
    logic [FUNC_W-1:0] owner;
    logic [QID_W-1:0] local_qid;
    bit admin;
  } create_t;

  sq_t sq[NUM_Q];
  cq_t cq[NUM_Q];

  // expected answers of the requests of the last cycle
  bit exp_db;
  bit exp_db_known;
  bit exp_db_exists;
  logic [QPTR_W-1:0] exp_db_size;
  logic [QPTR_W-1:0] exp_db_cq_head;
  logic [QPTR_W-1:0] exp_db_cq_tail;
  logic [QPTR_W-1:0] exp_db_value;
  bit exp_sf;
  sq_t exp_sf_sq;
  bit exp_sf_in_range;
  bit exp_cq;
  cq_t exp_cq_cq;
  bit exp_cq_in_range;
  logic [QPTR_W-1:0] exp_cq_chead;
  bit exp_cq_sq_known;
  logic [NUM_Q-1:0] exp_work;
  logic [CLS_W*NUM_Q-1:0] exp_class;
  logic [NUM_Q-1:0] exp_class_known;
  logic [FUNC_W*NUM_Q-1:0] exp_owner;
  logic [NUM_Q-1:0] exp_admin;
  logic [NUM_Q-1:0] exp_bound;
  logic [NUM_Q-1:0] exp_pair;
  logic [FUNC_W*NUM_Q-1:0] exp_cq_owner;
  int owner_drops = 0;
  int func_clears = 0;
  int lone_cq_clears = 0;
  int clear_meets_create = 0;
  always @(posedge clk) if (ctl_func_clear_valid && dut.create_valid) clear_meets_create++;

  // the lookup type is needed to decide which answers are meaningful
  logic regs_db_lk_cq_q;
  always @(posedge clk) if (regs_db_lk_valid) regs_db_lk_cq_q <= regs_db_lk_cq;

  int errors = 0;
  int checks = 0;
  int collisions = 0;
  logic [QID_W-1:0] hot[HOT];

  function automatic bit in_range(logic [QID_W-1:0] qid);
    return qid < NUM_Q;
  endfunction

  logic [REG_DATA_W-1:0] vf_aqa_q;
  logic [ADDR_W-1:0] ctl_vf_load_acq_q;

  // Writes of one cycle in the order the specification implies: engine and
  // doorbell writes, then creation and admin load (which reset pointers),
  // then disable, with creation winning over a disable of the same queue, and
  // clear last. A firmware creation is written a cycle after its request, the
  // SQ of a VF admin pair load a cycle after the load and its CQ a cycle
  // later, and the load writes go first while firmware creations wait in
  // order.
  create_t fw_wait[$];
  bit vf_sq_due = 0;
  bit vf_cq_due = 0;
  create_t vf_sq_req;
  create_t vf_cq_req;
  logic [NUM_Q-1:0] bound = '0;
  // owner of the CQ that bound each vector last
  logic [FUNC_W-1:0] bound_owner[NUM_Q];
  int vf_meets = 0;
  int fw_waits = 0;

  function automatic logic [FUNC_W-1:0] owner_of(bit is_cq, logic [QID_W-1:0] qid);
    if (qid == 0) return FUNC_PF;
    return is_cq ? cq[qid].owner : sq[qid].owner;
  endfunction

  task automatic apply_create(create_t c);
    if (c.qid == 0 || !in_range(c.qid)) return;
    if (c.cq) begin
      cq[c.qid].valid = 1;
      cq[c.qid].known = 1;
      cq[c.qid].base  = {c.base[ADDR_W-1:12], 12'h000};
      cq[c.qid].size  = c.size;
      cq[c.qid].vec   = c.vec;
      cq[c.qid].ien   = c.ien;
      cq[c.qid].head  = 0;
      cq[c.qid].tail  = 0;
      cq[c.qid].phase = 1;
      cq[c.qid].owner = c.owner;
      if (c.vec < NUM_Q) begin
        bound[c.vec] = 1;
        bound_owner[c.vec] = c.owner;
      end
    end else begin
      sq[c.qid].valid = 1;
      sq[c.qid].known = 1;
      sq[c.qid].base = {c.base[ADDR_W-1:12], 12'h000};
      sq[c.qid].size = c.size;
      sq[c.qid].cqid = c.cqid;
      sq[c.qid].cls = c.cls;
      sq[c.qid].tail = 0;
      sq[c.qid].fhead = 0;
      sq[c.qid].chead = 0;
      sq[c.qid].owner = c.owner;
      sq[c.qid].local_qid = c.local_qid;
      sq[c.qid].admin = c.admin;
    end
  endtask

  task automatic model_commit();
    create_t now;
    bit have_create = 0;
    create_t req;
    if (regs_db_sq_wr && in_range(regs_db_wr_qid)) sq[regs_db_wr_qid].tail = regs_db_wr_value;
    if (regs_db_cq_wr && in_range(regs_db_wr_qid)) cq[regs_db_wr_qid].head = regs_db_wr_value;
    if (sqfetch_fhead_wr_valid && in_range(sqfetch_fhead_wr_qid)) begin
      sq[sqfetch_fhead_wr_qid].fhead = sqfetch_fhead_wr_value;
    end
    if (sqfetch_chead_wr_valid && in_range(sqfetch_chead_wr_qid)) begin
      sq[sqfetch_chead_wr_qid].chead = sqfetch_chead_wr_value;
    end
    if (cq_tail_wr_valid && in_range(cq_tail_wr_cqid)) begin
      cq[cq_tail_wr_cqid].tail  = cq_tail_wr_tail;
      cq[cq_tail_wr_cqid].phase = cq_tail_wr_phase;
    end
    if (ctl_qdis_valid && in_range(ctl_qdis_qid)) begin
      if (ctl_qdis_cq) begin
        // the vector of a deleted CQ is no longer bound
        if (ctl_qdis_qid != 0 && cq[ctl_qdis_qid].valid && cq[ctl_qdis_qid].vec < NUM_Q) begin
          bound[cq[ctl_qdis_qid].vec] = 0;
        end
        cq[ctl_qdis_qid].valid = 0;
      end else sq[ctl_qdis_qid].valid = 0;
    end

    // A function clear step deletes every I/O SQ and CQ whose own owner is
    // the function, and unbinds the vectors its CQs bound.
    if (ctl_func_clear_valid) begin
      func_clears++;
      for (int q = 1; q < NUM_Q; q++) begin
        if (cq[q].valid && cq[q].owner == ctl_func_clear_func && !sq[q].valid) lone_cq_clears++;
        if (sq[q].owner == ctl_func_clear_func) sq[q].valid = 0;
        if (cq[q].owner == ctl_func_clear_func) cq[q].valid = 0;
      end
      for (int v = 0; v < NUM_Q; v++) begin
        if (bound_owner[v] == ctl_func_clear_func) bound[v] = 0;
      end
    end

    // the creation write of this cycle
    if (vf_sq_due) begin
      now = vf_sq_req;
      have_create = 1;
    end else if (vf_cq_due) begin
      now = vf_cq_req;
      have_create = 1;
    end else if (fw_wait.size() > 0) begin
      now = fw_wait.pop_front();
      have_create = 1;
    end
    if ((vf_sq_due || vf_cq_due) && fw_wait.size() > 0) fw_waits++;
    if (have_create) apply_create(now);

    if (ctl_load_admin) begin
      sq[0].valid = 1;
      sq[0].known = 1;
      sq[0].base = {regs_asq[ADDR_W-1:12], 12'h000};
      sq[0].size = {4'h0, regs_aqa[11:0]};
      sq[0].cqid = 0;
      sq[0].tail = 0;
      sq[0].fhead = 0;
      sq[0].chead = 0;
      sq[0].owner = FUNC_PF;
      sq[0].local_qid = 0;
      sq[0].admin = 1;
      cq[0].owner = FUNC_PF;
      cq[0].valid = 1;
      cq[0].known = 1;
      cq[0].base = {regs_acq[ADDR_W-1:12], 12'h000};
      cq[0].size = {4'h0, regs_aqa[27:16]};
      cq[0].vec = 0;
      cq[0].ien = 1;
      cq[0].head = 0;
      cq[0].tail = 0;
      cq[0].phase = 1;
      bound[0] = 1;
      bound_owner[0] = FUNC_PF;
    end
    if (ctl_clear) begin
      for (int q = 0; q < NUM_Q; q++) begin
        sq[q].valid = 0;
        cq[q].valid = 0;
      end
      bound = '0;
    end

    // requests of this cycle, written from the next cycle on
    if (regs_qc_valid) begin
      req.cq = regs_qc_cq;
      req.qid = regs_qc_qid;
      req.base = regs_qc_base;
      req.size = regs_qc_size;
      req.cqid = regs_qc_cqid;
      req.cls = regs_qc_class;
      req.vec = regs_qc_vec;
      req.ien = regs_qc_ien;
      req.owner = regs_qc_owner;
      req.local_qid = (regs_qc_owner == FUNC_PF) ? regs_qc_qid : regs_qc_local_qid;
      req.admin = 0;
      fw_wait.push_back(req);
    end
    vf_cq_due = vf_sq_due;
    if (vf_sq_due) begin
      vf_cq_req = vf_sq_req;
      vf_cq_req.cq = 1;
      vf_cq_req.base = ctl_vf_load_acq_q;
      vf_cq_req.size = {4'h0, vf_aqa_q[27:16]};
    end
    vf_sq_due = ctl_vf_load_valid;
    if (ctl_vf_load_valid) begin
      if (regs_qc_valid || fw_wait.size() > 1) vf_meets++;
      vf_aqa_q = ctl_vf_load_aqa;
      ctl_vf_load_acq_q = ctl_vf_load_acq;
      vf_sq_req.cq = 0;
      vf_sq_req.qid = ctl_vf_load_qid;
      vf_sq_req.base = ctl_vf_load_asq;
      vf_sq_req.size = {4'h0, ctl_vf_load_aqa[11:0]};
      vf_sq_req.cqid = ctl_vf_load_qid;
      vf_sq_req.cls = QPRIO_URGENT;
      vf_sq_req.vec = ctl_vf_load_vec;
      vf_sq_req.ien = 1;
      vf_sq_req.owner = ctl_vf_load_func;
      vf_sq_req.local_qid = 0;
      vf_sq_req.admin = 1;
    end
  endtask

  task automatic model_answers();
    exp_db = regs_db_lk_valid;
    if (regs_db_lk_valid) begin
      exp_db_known = in_range(regs_db_lk_qid) &&
          (regs_db_lk_cq ? cq[regs_db_lk_qid].known : sq[regs_db_lk_qid].known);
      exp_db_exists = in_range(regs_db_lk_qid) &&
          (regs_db_lk_cq ? cq[regs_db_lk_qid].valid : sq[regs_db_lk_qid].valid);
      // only the owner's doorbell finds the queue
      if (exp_db_exists && owner_of(regs_db_lk_cq, regs_db_lk_qid) != regs_db_lk_func) begin
        exp_db_exists = 0;
        owner_drops++;
      end
      if (in_range(regs_db_lk_qid)) begin
        exp_db_size = regs_db_lk_cq ? cq[regs_db_lk_qid].size : sq[regs_db_lk_qid].size;
        exp_db_cq_head = cq[regs_db_lk_qid].head;
        exp_db_cq_tail = cq[regs_db_lk_qid].tail;
        exp_db_value = regs_db_lk_value;
      end
    end
    exp_sf = sqfetch_ctx_rd_valid;
    if (sqfetch_ctx_rd_valid) begin
      exp_sf_in_range = in_range(sqfetch_ctx_rd_qid);
      if (exp_sf_in_range) exp_sf_sq = sq[sqfetch_ctx_rd_qid];
    end
    exp_cq = cq_ctx_rd_valid;
    if (cq_ctx_rd_valid) begin
      exp_cq_in_range = in_range(cq_ctx_rd_cqid);
      if (exp_cq_in_range) exp_cq_cq = cq[cq_ctx_rd_cqid];
      exp_cq_sq_known = in_range(cq_ctx_rd_sqid) && sq[cq_ctx_rd_sqid].known;
      if (exp_cq_sq_known) exp_cq_chead = sq[cq_ctx_rd_sqid].chead;
    end
    exp_bound = bound;
    for (int q = 0; q < NUM_Q; q++) begin
      exp_work[q] = sq[q].valid && (sq[q].tail != sq[q].fhead);
      exp_class_known[q] = (q == 0) || sq[q].known;
      exp_class[q*CLS_W+:CLS_W] = (q == 0) ? QPRIO_URGENT : sq[q].cls;
      exp_owner[q*FUNC_W+:FUNC_W] = owner_of(0, QID_W'(q));
      exp_admin[q] = (q == 0) || sq[q].admin;
      exp_pair[q] = sq[q].valid || cq[q].valid;
      exp_cq_owner[q*FUNC_W+:FUNC_W] = (q == 0) ? FUNC_PF : cq[q].owner;
    end
  endtask

  // An SQ tail must lie within the ring, and a CQ head no further along the
  // ring from the old head than the tail.
  function automatic bit db_value_ok(bit is_cq, int value, int size, int head, int tail);
    int entries = size + 1;
    if (value >= entries) return 0;
    if (!is_cq) return 1;
    return ((value - head + entries) % entries) <= ((tail - head + entries) % entries);
  endfunction

  task automatic mismatch(string what, logic [63:0] got, logic [63:0] want);
    $error("cycle %0t: %s is %h, expected %h", $time, what, got, want);
    errors++;
  endtask

  task automatic check_answers();
    if (exp_db) begin
      checks++;
      if (qctx_db_exists !== exp_db_exists) mismatch("db exists", qctx_db_exists, exp_db_exists);
      // Only rings whose pointers lie inside them have a defined answer.
      if (exp_db_known && (!regs_db_lk_cq_q ||
          (exp_db_cq_head <= exp_db_size && exp_db_cq_tail <= exp_db_size))) begin
        bit want = db_value_ok(
            regs_db_lk_cq_q, exp_db_value, exp_db_size, exp_db_cq_head, exp_db_cq_tail
        );
        if (qctx_db_value_ok !== want) mismatch("db value ok", qctx_db_value_ok, want);
      end
    end
    if (exp_sf) begin
      checks++;
      if (!exp_sf_in_range) begin
        if (qctx_sf_valid !== 1'b0) mismatch("sf valid out of range", qctx_sf_valid, 0);
      end else begin
        if (qctx_sf_valid !== exp_sf_sq.valid) mismatch("sf valid", qctx_sf_valid, exp_sf_sq.valid);
        if (exp_sf_sq.known) begin
          if (qctx_sf_base !== exp_sf_sq.base) mismatch("sf base", qctx_sf_base, exp_sf_sq.base);
          if (qctx_sf_size !== exp_sf_sq.size) mismatch("sf size", qctx_sf_size, exp_sf_sq.size);
          if (qctx_sf_cqid !== exp_sf_sq.cqid) mismatch("sf cqid", qctx_sf_cqid, exp_sf_sq.cqid);
          if (qctx_sf_tail !== exp_sf_sq.tail) mismatch("sf tail", qctx_sf_tail, exp_sf_sq.tail);
          if (qctx_sf_fhead !== exp_sf_sq.fhead)
            mismatch("sf fhead", qctx_sf_fhead, exp_sf_sq.fhead);
          if (qctx_sf_owner !== exp_sf_sq.owner)
            mismatch("sf owner", qctx_sf_owner, exp_sf_sq.owner);
          if (qctx_sf_local_qid !== exp_sf_sq.local_qid)
            mismatch("sf local QID", qctx_sf_local_qid, exp_sf_sq.local_qid);
        end
      end
    end
    if (exp_cq) begin
      checks++;
      if (exp_cq_in_range && exp_cq_cq.known) begin
        if (qctx_cq_base !== exp_cq_cq.base) mismatch("cq base", qctx_cq_base, exp_cq_cq.base);
        if (qctx_cq_size !== exp_cq_cq.size) mismatch("cq size", qctx_cq_size, exp_cq_cq.size);
        if (qctx_cq_vec !== exp_cq_cq.vec) mismatch("cq vec", qctx_cq_vec, exp_cq_cq.vec);
        if (qctx_cq_ien !== exp_cq_cq.ien) mismatch("cq ien", qctx_cq_ien, exp_cq_cq.ien);
        if (qctx_cq_head !== exp_cq_cq.head) mismatch("cq head", qctx_cq_head, exp_cq_cq.head);
        if (qctx_cq_tail !== exp_cq_cq.tail) mismatch("cq tail", qctx_cq_tail, exp_cq_cq.tail);
        if (qctx_cq_phase !== exp_cq_cq.phase) mismatch("cq phase", qctx_cq_phase, exp_cq_cq.phase);
        if (qctx_cq_owner !== exp_cq_cq.owner) mismatch("cq owner", qctx_cq_owner, exp_cq_cq.owner);
      end
      if (exp_cq_sq_known && qctx_cq_sq_chead !== exp_cq_chead) begin
        mismatch("cq sq chead", qctx_cq_sq_chead, exp_cq_chead);
      end
    end
    if (qctx_sq_work !== exp_work) begin
      $error("cycle %0t: work %h, expected %h", $time, qctx_sq_work, exp_work);
      errors++;
    end
    for (int q = 0; q < NUM_Q; q++) begin
      if (exp_class_known[q] && qctx_sq_class[q*CLS_W+:CLS_W] !== exp_class[q*CLS_W+:CLS_W]) begin
        mismatch($sformatf("class of SQ %0d", q), qctx_sq_class[q*CLS_W+:CLS_W],
                 exp_class[q*CLS_W+:CLS_W]);
      end
      if (exp_class_known[q] && qctx_sq_owner[q*FUNC_W+:FUNC_W] !== exp_owner[q*FUNC_W+:FUNC_W])
      begin
        mismatch($sformatf("owner of SQ %0d", q), qctx_sq_owner[q*FUNC_W+:FUNC_W],
                 exp_owner[q*FUNC_W+:FUNC_W]);
      end
      if (exp_class_known[q] && qctx_sq_admin[q] !== exp_admin[q]) begin
        mismatch($sformatf("admin bit of SQ %0d", q), qctx_sq_admin[q], exp_admin[q]);
      end
    end
    if (qctx_vec_bound !== exp_bound) begin
      $error("cycle %0t: bound bits %h, expected %h", $time, qctx_vec_bound, exp_bound);
      errors++;
    end
    if (qctx_pair_valid !== exp_pair) begin
      $error("cycle %0t: pair valid bits %h, expected %h", $time, qctx_pair_valid, exp_pair);
      errors++;
    end
    if (qctx_cq_owner_vec !== exp_cq_owner) begin
      $error("cycle %0t: CQ owners %h, expected %h", $time, qctx_cq_owner_vec, exp_cq_owner);
      errors++;
    end
  endtask

  // queue picks: mostly a hot set, so that clients collide, sometimes any
  // queue, and now and then one past the last
  function automatic logic [QID_W-1:0] pick_qid();
    int roll = $urandom_range(99);
    if (roll < 70) return hot[$urandom_range(HOT-1)];
    if (roll < 97) return QID_W'($urandom_range(NUM_Q - 1));
    return QID_W'($urandom_range(NUM_Q + 2, NUM_Q));
  endfunction

  function automatic logic [QID_W-1:0] pick_ioq();
    logic [QID_W-1:0] qid = hot[$urandom_range(HOT-1)];
    if ($urandom_range(99) < 80 && qid != 0) return qid;
    return QID_W'($urandom_range(NUM_IOQ, 1));
  endfunction

  // a function, from 0 to one above the last VF
  function automatic logic [FUNC_W-1:0] pick_func();
    if ($urandom_range(1)) return FUNC_PF;
    return FUNC_W'($urandom_range(NUM_VF + 1));
  endfunction

  // Loads come from nd_ctl at most one per enable, several cycles apart.
  int last_load = -100;
  int now_cycle = 0;

  task automatic drive_vf_load(logic [QID_W-1:0] qid);
    ctl_vf_load_valid = 1;
    ctl_vf_load_func = FUNC_W'($urandom_range(NUM_VF > 0 ? NUM_VF : 1, 1));
    ctl_vf_load_qid = qid;
    ctl_vf_load_vec = VEC_W'($urandom_range(NUM_Q - 1, 1));
    ctl_vf_load_aqa = $urandom();
    ctl_vf_load_asq = {$urandom(), $urandom()};
    ctl_vf_load_acq = {$urandom(), $urandom()};
    last_load = now_cycle;
  endtask

  task automatic drive_idle();
    ctl_clear = 0;
    ctl_load_admin = 0;
    ctl_qdis_valid = 0;
    regs_qc_valid = 0;
    ctl_vf_load_valid = 0;
    regs_db_lk_valid = 0;
    regs_db_sq_wr = 0;
    regs_db_cq_wr = 0;
    sqfetch_ctx_rd_valid = 0;
    sqfetch_fhead_wr_valid = 0;
    sqfetch_chead_wr_valid = 0;
    cq_ctx_rd_valid = 0;
    cq_tail_wr_valid = 0;
    ctl_func_clear_valid = 0;
    ctl_func_clear_func = FUNC_PF;
  endtask

  // lookup values near the size, head and tail of the queue asked about
  function automatic logic [QPTR_W-1:0] lookup_value(bit is_cq, logic [QID_W-1:0] qid);
    int size;
    int base;
    if (!in_range(qid) || !(is_cq ? cq[qid].known : sq[qid].known)) return QPTR_W'($urandom());
    size = is_cq ? cq[qid].size : sq[qid].size;
    case ($urandom_range(
        3
    ))
      0: base = size;
      1: base = cq[qid].head;
      2: base = cq[qid].tail;
      default: return QPTR_W'($urandom_range(size));
    endcase
    return QPTR_W'(base + $urandom_range(2) - 1);
  endfunction

  task automatic drive_random(int create_pct, int clear_permille);
    int db_roll;
    drive_idle();
    if ($urandom_range(999) < 20) begin
      foreach (hot[i]) hot[i] = QID_W'($urandom_range(NUM_Q - 1));
    end

    // pointer writers, one per field
    db_roll = $urandom_range(99);
    regs_db_sq_wr = db_roll < 30;
    regs_db_cq_wr = db_roll >= 30 && db_roll < 50;
    regs_db_wr_qid = pick_qid();
    regs_db_wr_value = QPTR_W'($urandom());
    sqfetch_fhead_wr_valid = $urandom_range(99) < 40;
    sqfetch_fhead_wr_qid = pick_qid();
    sqfetch_fhead_wr_value = $urandom_range(99) < 50 ? regs_db_wr_value : QPTR_W'($urandom());
    sqfetch_chead_wr_valid = $urandom_range(99) < 40;
    sqfetch_chead_wr_qid = pick_qid();
    sqfetch_chead_wr_value = QPTR_W'($urandom());
    cq_tail_wr_valid = $urandom_range(99) < 40;
    cq_tail_wr_cqid = pick_qid();
    cq_tail_wr_tail = QPTR_W'($urandom());
    cq_tail_wr_phase = 1'($urandom());

    // readers
    regs_db_lk_valid = $urandom_range(99) < 60;
    regs_db_lk_cq = 1'($urandom());
    regs_db_lk_qid = pick_qid();
    regs_db_lk_value = lookup_value(regs_db_lk_cq, regs_db_lk_qid);
    regs_db_lk_func = (in_range(regs_db_lk_qid) && $urandom_range(99) < 80) ?
        owner_of(regs_db_lk_cq, regs_db_lk_qid) : pick_func();
    sqfetch_ctx_rd_valid = $urandom_range(99) < 60;
    sqfetch_ctx_rd_qid = pick_qid();
    cq_ctx_rd_valid = $urandom_range(99) < 60;
    cq_ctx_rd_cqid = pick_qid();
    cq_ctx_rd_sqid = pick_qid();

    // queue management
    regs_qc_valid = $urandom_range(99) < create_pct;
    regs_qc_cq = 1'($urandom());
    regs_qc_qid = pick_ioq();
    regs_qc_base = {$urandom(), $urandom()};
    regs_qc_size = QPTR_W'($urandom());
    regs_qc_cqid = QID_W'($urandom_range(NUM_Q - 1));
    regs_qc_class = CLS_W'($urandom());
    regs_qc_vec = VEC_W'($urandom_range(NUM_Q - 1));
    regs_qc_ien = 1'($urandom());
    regs_qc_owner = pick_func();
    regs_qc_local_qid = QID_W'($urandom());
    if (NUM_VF > 0 && now_cycle - last_load > 4 && $urandom_range(999) < 10 * create_pct) begin
      drive_vf_load(pick_ioq());
    end
    ctl_qdis_valid = $urandom_range(99) < 3;
    ctl_qdis_cq = 1'($urandom());
    ctl_qdis_qid = $urandom_range(99) < 50 ? regs_qc_qid : pick_qid();
    ctl_load_admin = $urandom_range(999) < 5;
    regs_aqa = $urandom();
    regs_asq = {$urandom(), $urandom()};
    regs_acq = {$urandom(), $urandom()};
    ctl_clear = $urandom_range(999) < clear_permille;
    if (NUM_VF > 0 && $urandom_range(999) < 4) begin
      ctl_func_clear_valid = 1;
      ctl_func_clear_func  = FUNC_W'($urandom_range(NUM_VF, 1));
    end

    if ((regs_db_sq_wr || regs_db_cq_wr) && (regs_db_wr_qid == sqfetch_ctx_rd_qid ||
        regs_db_wr_qid == regs_db_lk_qid || regs_db_wr_qid == cq_ctx_rd_cqid)) begin
      collisions++;
    end
  endtask

  // one cycle: check the answers to the last cycle, drive, run the model
  task automatic step(int create_pct, int clear_permille);
    @(negedge clk);
    now_cycle++;
    check_answers();
    drive_random(create_pct, clear_permille);
    model_commit();
    model_answers();
  endtask

  task automatic reset_model();
    fw_wait.delete();
    vf_sq_due = 0;
    vf_cq_due = 0;
    bound = '0;
    for (int q = 0; q < NUM_Q; q++) begin
      bound_owner[q] = FUNC_PF;
      sq[q] = '{
          valid: 0,
          known: 0,
          base: 'x,
          size: 'x,
          cqid: 'x,
          cls: 0,
          tail: 0,
          fhead: 0,
          chead: 0,
          owner: 0,
          local_qid: 'x,
          admin: 0
      };
      cq[q] = '{
          valid: 0,
          known: 0,
          base: 'x,
          size: 'x,
          vec: 'x,
          ien: 0,
          head: 0,
          tail: 0,
          phase: 1,
          owner: 0
      };
    end
    exp_db = 0;
    exp_sf = 0;
    exp_cq = 0;
    exp_work = '0;
    exp_class = '0;
    exp_class_known = '0;
    exp_owner = '0;
    exp_admin = 1;
    exp_bound = '0;
    exp_pair = '0;
    exp_cq_owner = '0;
  endtask

  // A VF's CQ without its SQ and one of another VF beside it, on vectors of
  // their own, and then the clear step of the first VF while the second
  // keeps its CQ. The creation for the other VF is written in the cycle of
  // the clear.
  task automatic directed_lone_cq(int rounds);
    logic [ QID_W-1:0] lone;
    logic [ QID_W-1:0] other;
    logic [FUNC_W-1:0] func;
    logic [FUNC_W-1:0] other_func;
    for (int r = 0; r < rounds; r++) begin
      lone = QID_W'($urandom_range(NUM_IOQ, 1));
      other = (lone == NUM_IOQ) ? 1 : lone + 1;
      func = FUNC_W'($urandom_range(NUM_VF, 1));
      other_func = (func == NUM_VF) ? FUNC_W'(1) : func + 1;
      for (int c = 0; c < 10; c++) begin
        @(negedge clk);
        now_cycle++;
        check_answers();
        drive_idle();
        case (c)
          0: begin
            ctl_qdis_valid = 1;
            ctl_qdis_cq = 0;
            ctl_qdis_qid = lone;
          end
          1, 5: begin
            regs_qc_valid = 1;
            regs_qc_cq = 1;
            regs_qc_qid = (c == 1) ? lone : other;
            regs_qc_base = {$urandom(), $urandom()};
            regs_qc_size = QPTR_W'($urandom());
            regs_qc_cqid = 0;
            regs_qc_class = 0;
            regs_qc_vec = VEC_W'((c == 1) ? lone : other);
            regs_qc_ien = 1;
            regs_qc_owner = (c == 1 || lone == other) ? func : other_func;
            regs_qc_local_qid = QID_W'($urandom());
          end
          6: begin
            ctl_func_clear_valid = 1;
            ctl_func_clear_func  = func;
          end
          default: ;
        endcase
        model_commit();
        model_answers();
      end
    end
  endtask

  // A VF admin pair load meets firmware creations in the cycle of the load
  // and the two after it, some to the same pair, while the owner and other
  // functions ring the pair and the engines read it.
  task automatic directed_vf_meet(int rounds);
    logic [QID_W-1:0] pair;
    for (int r = 0; r < rounds; r++) begin
      pair = QID_W'($urandom_range(NUM_IOQ, 1));
      for (int c = 0; c < 8; c++) begin
        @(negedge clk);
        now_cycle++;
        check_answers();
        drive_idle();
        if (c == 0) drive_vf_load(pair);
        if (c <= 2 && (c != 1 || r % 2 == 0)) begin
          regs_qc_valid = 1;
          regs_qc_cq = 1'($urandom());
          regs_qc_qid = (r % 3 == 0) ? pair : pick_ioq();
          regs_qc_base = {$urandom(), $urandom()};
          regs_qc_size = QPTR_W'($urandom());
          regs_qc_cqid = QID_W'($urandom_range(NUM_Q - 1));
          regs_qc_class = CLS_W'($urandom());
          regs_qc_vec = VEC_W'($urandom_range(NUM_Q - 1));
          regs_qc_ien = 1'($urandom());
          regs_qc_owner = pick_func();
          regs_qc_local_qid = QID_W'($urandom());
        end
        regs_db_lk_valid = 1;
        regs_db_lk_cq = 1'($urandom());
        regs_db_lk_qid = pair;
        regs_db_lk_value = lookup_value(regs_db_lk_cq, pair);
        regs_db_lk_func = $urandom_range(1) ? ctl_vf_load_func : pick_func();
        sqfetch_ctx_rd_valid = 1;
        sqfetch_ctx_rd_qid = pair;
        cq_ctx_rd_valid = 1;
        cq_ctx_rd_cqid = pair;
        cq_ctx_rd_sqid = pair;
        model_commit();
        model_answers();
      end
    end
  endtask

  // rst_n in mid-traffic, and traffic again in the first cycle after it
  task automatic reset_in_traffic();
    @(negedge clk);
    check_answers();
    drive_random(10, 0);
    rst_n = 1'b0;
    reset_model();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    drive_random(10, 0);
    model_commit();
    model_answers();
  endtask

  initial begin
    drive_idle();
    reset_model();
    foreach (hot[i]) hot[i] = QID_W'($urandom_range(NUM_Q - 1));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // every queue created first, then traffic with rare management
    for (int q = 1; q < NUM_Q; q++) begin
      for (int kind = 0; kind < 2; kind++) begin
        @(negedge clk);
        check_answers();
        drive_idle();
        regs_qc_valid = 1;
        regs_qc_cq = kind[0];
        regs_qc_qid = QID_W'(q);
        regs_qc_base = {$urandom(), $urandom()};
        regs_qc_size = QPTR_W'($urandom());
        regs_qc_cqid = QID_W'($urandom_range(NUM_Q - 1));
        regs_qc_class = CLS_W'($urandom());
        regs_qc_vec = VEC_W'($urandom());
        regs_qc_ien = 1'($urandom());
        regs_qc_owner = pick_func();
        regs_qc_local_qid = QID_W'($urandom());
        model_commit();
        model_answers();
      end
    end
    @(negedge clk);
    check_answers();
    drive_idle();
    ctl_load_admin = 1;
    regs_aqa = $urandom();
    regs_asq = {$urandom(), $urandom()};
    regs_acq = {$urandom(), $urandom()};
    model_commit();
    model_answers();

    if (NUM_VF > 0) directed_vf_meet(12);
    if (NUM_VF > 0) directed_lone_cq(6);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle == CYCLES / 2) reset_in_traffic();
      else step(cycle < CYCLES / 2 ? 2 : 10, cycle < CYCLES / 2 ? 0 : 2);
    end
    @(negedge clk);
    check_answers();
    drive_idle();

    $display("qctx: %0d answers checked, %0d doorbell collisions", checks, collisions);
    $display("qctx: %0d doorbells of another function, %0d loads meeting a creation, %0d waits",
             owner_drops, vf_meets, fw_waits);
    if (checks < CYCLES || collisions < CYCLES / 50) begin
      $error("too little traffic: %0d checks, %0d collisions", checks, collisions);
      errors++;
    end
    if (owner_drops < CYCLES / 100 || (NUM_VF > 0 && (vf_meets < 4 || fw_waits < 4))) begin
      $error("too few function cases: %0d owner drops, %0d meets, %0d waits", owner_drops,
             vf_meets, fw_waits);
      errors++;
    end
    $display("qctx: %0d function clear steps, %0d CQs cleared without their SQ, %0d met a creation",
             func_clears, lone_cq_clears, clear_meets_create);
    if (NUM_VF > 0 && (func_clears < 20 || lone_cq_clears < 6 || clear_meets_create < 6)) begin
      $error("too few clear steps: %0d, %0d CQs without an SQ", func_clears, lone_cq_clears);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(20 * (CYCLES + 1000));
    $fatal(1, "watchdog: the test did not finish");
  end

endmodule
