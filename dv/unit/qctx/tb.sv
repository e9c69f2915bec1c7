// nd_qctx against a context model, all clients colliding on a few hot queues

module tb;

  parameter int NUM_IOQ = 128;
  parameter int NUM_TAGS = 1024;
  parameter int NUM_RD = 48;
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

  // answers
  wire qctx_db_exists;
  wire qctx_db_value_ok;
  wire [ADDR_W-1:0] qctx_sf_base;
  wire [QPTR_W-1:0] qctx_sf_size;
  wire [QPTR_W-1:0] qctx_sf_tail;
  wire [QPTR_W-1:0] qctx_sf_fhead;
  wire [QID_W-1:0] qctx_sf_cqid;
  wire qctx_sf_valid;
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

  nd_qctx #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD)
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
      .cq_tail_wr_valid      (cq_tail_wr_valid),
      .cq_tail_wr_cqid       (cq_tail_wr_cqid),
      .cq_tail_wr_tail       (cq_tail_wr_tail),
      .cq_tail_wr_phase      (cq_tail_wr_phase),
      .qctx_sq_work          (qctx_sq_work),
      .qctx_sq_class         (qctx_sq_class)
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
  } cq_t;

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

  // Writes of one cycle in the order the specification implies: engine and
  // doorbell writes, then creation and admin load (which reset pointers),
  // then disable, with creation winning over a disable of the same queue, and
  // clear last.
  // creation request of the last cycle
  logic qcd_valid = 1'b0;
  logic qcd_cq;
  logic [QID_W-1:0] qcd_qid;
  logic [ADDR_W-1:0] qcd_base;
  logic [QPTR_W-1:0] qcd_size;
  logic [QID_W-1:0] qcd_cqid;
  logic [CLS_W-1:0] qcd_class;
  logic [VEC_W-1:0] qcd_vec;
  logic qcd_ien;

  task automatic model_commit();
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
      if (ctl_qdis_cq) cq[ctl_qdis_qid].valid = 0;
      else sq[ctl_qdis_qid].valid = 0;
    end
    if (qcd_valid && qcd_qid != 0 && in_range(qcd_qid)) begin
      if (qcd_cq) begin
        cq[qcd_qid].valid = 1;
        cq[qcd_qid].known = 1;
        cq[qcd_qid].base  = {qcd_base[ADDR_W-1:12], 12'h000};
        cq[qcd_qid].size  = qcd_size;
        cq[qcd_qid].vec   = qcd_vec;
        cq[qcd_qid].ien   = qcd_ien;
        cq[qcd_qid].head  = 0;
        cq[qcd_qid].tail  = 0;
        cq[qcd_qid].phase = 1;
      end else begin
        sq[qcd_qid].valid = 1;
        sq[qcd_qid].known = 1;
        sq[qcd_qid].base  = {qcd_base[ADDR_W-1:12], 12'h000};
        sq[qcd_qid].size  = qcd_size;
        sq[qcd_qid].cqid  = qcd_cqid;
        sq[qcd_qid].cls   = qcd_class;
        sq[qcd_qid].tail  = 0;
        sq[qcd_qid].fhead = 0;
        sq[qcd_qid].chead = 0;
      end
    end
    if (ctl_load_admin) begin
      sq[0].valid = 1;
      sq[0].known = 1;
      sq[0].base  = {regs_asq[ADDR_W-1:12], 12'h000};
      sq[0].size  = {4'h0, regs_aqa[11:0]};
      sq[0].cqid  = 0;
      sq[0].tail  = 0;
      sq[0].fhead = 0;
      sq[0].chead = 0;
      cq[0].valid = 1;
      cq[0].known = 1;
      cq[0].base  = {regs_acq[ADDR_W-1:12], 12'h000};
      cq[0].size  = {4'h0, regs_aqa[27:16]};
      cq[0].vec   = 0;
      cq[0].ien   = 1;
      cq[0].head  = 0;
      cq[0].tail  = 0;
      cq[0].phase = 1;
    end
    if (ctl_clear) begin
      for (int q = 0; q < NUM_Q; q++) begin
        sq[q].valid = 0;
        cq[q].valid = 0;
      end
    end

    // creation requests take effect a cycle after they are made
    qcd_valid = regs_qc_valid;
    qcd_cq = regs_qc_cq;
    qcd_qid = regs_qc_qid;
    qcd_base = regs_qc_base;
    qcd_size = regs_qc_size;
    qcd_cqid = regs_qc_cqid;
    qcd_class = regs_qc_class;
    qcd_vec = regs_qc_vec;
    qcd_ien = regs_qc_ien;

  endtask

  task automatic model_answers();
    exp_db = regs_db_lk_valid;
    if (regs_db_lk_valid) begin
      exp_db_known = in_range(regs_db_lk_qid) &&
          (regs_db_lk_cq ? cq[regs_db_lk_qid].known : sq[regs_db_lk_qid].known);
      exp_db_exists = in_range(regs_db_lk_qid) &&
          (regs_db_lk_cq ? cq[regs_db_lk_qid].valid : sq[regs_db_lk_qid].valid);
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
    for (int q = 0; q < NUM_Q; q++) begin
      exp_work[q] = sq[q].valid && (sq[q].tail != sq[q].fhead);
      exp_class_known[q] = (q == 0) || sq[q].known;
      exp_class[q*CLS_W+:CLS_W] = (q == 0) ? QPRIO_URGENT : sq[q].cls;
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

  task automatic drive_idle();
    ctl_clear = 0;
    ctl_load_admin = 0;
    ctl_qdis_valid = 0;
    regs_qc_valid = 0;
    regs_db_lk_valid = 0;
    regs_db_sq_wr = 0;
    regs_db_cq_wr = 0;
    sqfetch_ctx_rd_valid = 0;
    sqfetch_fhead_wr_valid = 0;
    sqfetch_chead_wr_valid = 0;
    cq_ctx_rd_valid = 0;
    cq_tail_wr_valid = 0;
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
    ctl_qdis_valid = $urandom_range(99) < 3;
    ctl_qdis_cq = 1'($urandom());
    ctl_qdis_qid = $urandom_range(99) < 50 ? regs_qc_qid : pick_qid();
    ctl_load_admin = $urandom_range(999) < 5;
    regs_aqa = $urandom();
    regs_asq = {$urandom(), $urandom()};
    regs_acq = {$urandom(), $urandom()};
    ctl_clear = $urandom_range(999) < clear_permille;

    if ((regs_db_sq_wr || regs_db_cq_wr) && (regs_db_wr_qid == sqfetch_ctx_rd_qid ||
        regs_db_wr_qid == regs_db_lk_qid || regs_db_wr_qid == cq_ctx_rd_cqid)) begin
      collisions++;
    end
  endtask

  // one cycle: check the answers to the last cycle, drive, run the model
  task automatic step(int create_pct, int clear_permille);
    @(negedge clk);
    check_answers();
    drive_random(create_pct, clear_permille);
    model_commit();
    model_answers();
  endtask

  task automatic reset_model();
    qcd_valid = 1'b0;
    for (int q = 0; q < NUM_Q; q++) begin
      sq[q] = '{
          valid: 0,
          known: 0,
          base: 'x,
          size: 'x,
          cqid: 'x,
          cls: 0,
          tail: 0,
          fhead: 0,
          chead: 0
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
          phase: 1
      };
    end
    exp_db = 0;
    exp_sf = 0;
    exp_cq = 0;
    exp_work = '0;
    exp_class = '0;
    exp_class_known = '0;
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

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle == CYCLES / 2) reset_in_traffic();
      else step(cycle < CYCLES / 2 ? 2 : 10, cycle < CYCLES / 2 ? 0 : 2);
    end
    @(negedge clk);
    check_answers();
    drive_idle();

    $display("qctx: %0d answers checked, %0d doorbell collisions", checks, collisions);
    if (checks < CYCLES || collisions < CYCLES / 50) begin
      $error("too little traffic: %0d checks, %0d collisions", checks, collisions);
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
