// Context of every SQ and CQ. The admin pair sits in flops, I/O static fields
// in one RAM per reading client, and the pointers in flop arrays with a single
// engine writer each. Every read port answers in the next cycle with all
// writes of the request cycle applied, and the SQ work vector is registered
// from the next-state pointers. Each pair also records its owner function and
// local QID, and a doorbell exists only for the function that owns the queue.

module nd_qctx (
    clk,
    rst_n,
    ctl_clear,
    ctl_load_admin,
    regs_aqa,
    regs_asq,
    regs_acq,
    ctl_qdis_valid,
    ctl_qdis_cq,
    ctl_qdis_qid,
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
    sqfetch_ctx_rd_valid,
    sqfetch_ctx_rd_qid,
    qctx_sf_base,
    qctx_sf_size,
    qctx_sf_tail,
    qctx_sf_fhead,
    qctx_sf_cqid,
    qctx_sf_valid,
    qctx_sf_owner,
    qctx_sf_local_qid,
    sqfetch_fhead_wr_valid,
    sqfetch_fhead_wr_qid,
    sqfetch_fhead_wr_value,
    sqfetch_chead_wr_valid,
    sqfetch_chead_wr_qid,
    sqfetch_chead_wr_value,
    cq_ctx_rd_valid,
    cq_ctx_rd_cqid,
    cq_ctx_rd_sqid,
    qctx_cq_base,
    qctx_cq_size,
    qctx_cq_head,
    qctx_cq_tail,
    qctx_cq_phase,
    qctx_cq_vec,
    qctx_cq_ien,
    qctx_cq_sq_chead,
    qctx_cq_owner,
    cq_tail_wr_valid,
    cq_tail_wr_cqid,
    cq_tail_wr_tail,
    cq_tail_wr_phase,
    qctx_sq_work,
    qctx_sq_class,
    qctx_sq_owner,
    qctx_sq_admin,
    qctx_vec_bound,
    qctx_pair_valid,
    ctl_func_clear_valid,
    ctl_func_clear_func,
    ctl_func_clear_flr,
    ctl_func_clear_regs,
    ctl_func_clear_offline,
    qctx_cq_owner_vec
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_regmap.vh"

  localparam IOQ_W = (NUM_IOQ > 1) ? $clog2(NUM_IOQ) : 1;
  localparam [QID_W:0] QID_LIMIT = NUM_Q[QID_W:0];
  localparam PAGE_BASE_W = ADDR_W - PAGE_SHIFT;
  localparam DB_HALF_W = QPTR_W + FUNC_W;
  localparam DB_RAM_W = 2 * DB_HALF_W;
  localparam SF_RAM_W = PAGE_BASE_W + QPTR_W + QID_W + FUNC_W + QID_W;
  localparam CQ_RAM_W = PAGE_BASE_W + QPTR_W + VEC_W + 1 + FUNC_W;
  localparam CQT_W = QPTR_W + 1;
  localparam [CQT_W-1:0] CQT_INIT = {1'b1, {QPTR_W{1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire ctl_load_admin;
  input wire [31:0] regs_aqa;
  input wire [ADDR_W-1:0] regs_asq;
  input wire [ADDR_W-1:0] regs_acq;
  input wire ctl_qdis_valid;
  input wire ctl_qdis_cq;
  input wire [QID_W-1:0] ctl_qdis_qid;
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
  input wire regs_db_lk_valid;
  input wire [FUNC_W-1:0] regs_db_lk_func;
  input wire regs_db_lk_cq;
  input wire [QID_W-1:0] regs_db_lk_qid;
  input wire [QPTR_W-1:0] regs_db_lk_value;
  output wire qctx_db_exists;
  output wire qctx_db_value_ok;
  input wire regs_db_sq_wr;
  input wire regs_db_cq_wr;
  input wire [QID_W-1:0] regs_db_wr_qid;
  input wire [QPTR_W-1:0] regs_db_wr_value;
  input wire sqfetch_ctx_rd_valid;
  input wire [QID_W-1:0] sqfetch_ctx_rd_qid;
  output wire [ADDR_W-1:0] qctx_sf_base;
  output wire [QPTR_W-1:0] qctx_sf_size;
  output wire [QPTR_W-1:0] qctx_sf_tail;
  output wire [QPTR_W-1:0] qctx_sf_fhead;
  output wire [QID_W-1:0] qctx_sf_cqid;
  output wire qctx_sf_valid;
  output wire [FUNC_W-1:0] qctx_sf_owner;
  output wire [QID_W-1:0] qctx_sf_local_qid;
  input wire sqfetch_fhead_wr_valid;
  input wire [QID_W-1:0] sqfetch_fhead_wr_qid;
  input wire [QPTR_W-1:0] sqfetch_fhead_wr_value;
  input wire sqfetch_chead_wr_valid;
  input wire [QID_W-1:0] sqfetch_chead_wr_qid;
  input wire [QPTR_W-1:0] sqfetch_chead_wr_value;
  input wire cq_ctx_rd_valid;
  input wire [QID_W-1:0] cq_ctx_rd_cqid;
  input wire [QID_W-1:0] cq_ctx_rd_sqid;
  output wire [ADDR_W-1:0] qctx_cq_base;
  output wire [QPTR_W-1:0] qctx_cq_size;
  output wire [QPTR_W-1:0] qctx_cq_head;
  output wire [QPTR_W-1:0] qctx_cq_tail;
  output wire qctx_cq_phase;
  output wire [VEC_W-1:0] qctx_cq_vec;
  output wire qctx_cq_ien;
  output wire [QPTR_W-1:0] qctx_cq_sq_chead;
  output wire [FUNC_W-1:0] qctx_cq_owner;
  input wire cq_tail_wr_valid;
  input wire [QID_W-1:0] cq_tail_wr_cqid;
  input wire [QPTR_W-1:0] cq_tail_wr_tail;
  input wire cq_tail_wr_phase;
  output reg [NUM_Q-1:0] qctx_sq_work;
  output wire [CLS_W*NUM_Q-1:0] qctx_sq_class;
  output wire [FUNC_W*NUM_Q-1:0] qctx_sq_owner;
  output wire [NUM_Q-1:0] qctx_sq_admin;
  output reg [NUM_Q-1:0] qctx_vec_bound;
  output wire [NUM_Q-1:0] qctx_pair_valid;
  input wire ctl_func_clear_valid;
  input wire [FUNC_W-1:0] ctl_func_clear_func;
  // The register and ONLINE parts of a clear step are carried out in nd_regs.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire ctl_func_clear_flr;
  input wire ctl_func_clear_regs;
  input wire ctl_func_clear_offline;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [FUNC_W*NUM_Q-1:0] qctx_cq_owner_vec;

  integer q;

  // Creation requests are registered before use, because the queue ID
  // decodes into every pointer entry and read port. A queue exists one
  // cycle later than before, long before the host can learn of it.
  wire create_valid;
  wire create_cq;
  wire [QID_W-1:0] create_qid;
  wire [PAGE_BASE_W-1:0] create_page;
  wire [QPTR_W-1:0] create_size;
  wire [QID_W-1:0] create_cqid;
  wire [CLS_W-1:0] create_class;
  wire [VEC_W-1:0] create_vec;
  wire create_ien;
  wire [FUNC_W-1:0] create_owner;
  wire [QID_W-1:0] create_local_qid;
  wire create_admin;

  nd_qctx_create #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_create (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_qc_valid    (regs_qc_valid),
      .regs_qc_cq       (regs_qc_cq),
      .regs_qc_qid      (regs_qc_qid),
      .regs_qc_base     (regs_qc_base),
      .regs_qc_size     (regs_qc_size),
      .regs_qc_cqid     (regs_qc_cqid),
      .regs_qc_class    (regs_qc_class),
      .regs_qc_vec      (regs_qc_vec),
      .regs_qc_ien      (regs_qc_ien),
      .regs_qc_owner    (regs_qc_owner),
      .regs_qc_local_qid(regs_qc_local_qid),
      .ctl_vf_load_valid(ctl_vf_load_valid),
      .ctl_vf_load_func (ctl_vf_load_func),
      .ctl_vf_load_qid  (ctl_vf_load_qid),
      .ctl_vf_load_vec  (ctl_vf_load_vec),
      .ctl_vf_load_aqa  (ctl_vf_load_aqa),
      .ctl_vf_load_asq  (ctl_vf_load_asq),
      .ctl_vf_load_acq  (ctl_vf_load_acq),
      .create_valid     (create_valid),
      .create_cq        (create_cq),
      .create_qid       (create_qid),
      .create_page      (create_page),
      .create_size      (create_size),
      .create_cqid      (create_cqid),
      .create_class     (create_class),
      .create_vec       (create_vec),
      .create_ien       (create_ien),
      .create_owner     (create_owner),
      .create_local_qid (create_local_qid),
      .create_admin     (create_admin)
  );

  // creation and admin load
  wire create_io = create_valid && (create_qid != 0) && ({1'b0, create_qid} < QID_LIMIT);
  wire create_sq = create_io && !create_cq;
  wire create_cq_io = create_io && create_cq;
  wire [IOQ_W-1:0] create_idx = create_qid[IOQ_W-1:0] - 1'b1;
  wire [QPTR_W-1:0] adm_sq_size_load = {
    {(QPTR_W - AQA_QS_W) {1'b0}}, regs_aqa[AQA_ASQS_LSB+:AQA_QS_W]
  };
  wire [QPTR_W-1:0] adm_cq_size_load = {
    {(QPTR_W - AQA_QS_W) {1'b0}}, regs_aqa[AQA_ACQS_LSB+:AQA_QS_W]
  };

  wire [NUM_Q-1:0] sq_init_vec;
  wire [NUM_Q-1:0] cq_init_vec;
  wire [NUM_Q-1:0] create_dec;
  wire [NUM_Q-1:0] qdis_dec;
  wire [NUM_Q-1:0] db_lk_dec;
  wire [NUM_Q-1:0] sf_rd_dec;

  genvar g;
  generate
    for (g = 0; g < NUM_Q; g = g + 1) begin : g_dec
      localparam [QID_W-1:0] ID = g;
      assign create_dec[g] = (g != 0) && (create_qid == ID);
      assign qdis_dec[g]   = ctl_qdis_valid && (ctl_qdis_qid == ID);
      assign db_lk_dec[g]  = regs_db_lk_qid == ID;
      assign sf_rd_dec[g]  = sqfetch_ctx_rd_qid == ID;
    end
  endgenerate

  assign sq_init_vec = (create_dec & {NUM_Q{create_sq}}) | {{NUM_IOQ{1'b0}}, ctl_load_admin};
  assign cq_init_vec = (create_dec & {NUM_Q{create_cq_io}}) | {{NUM_IOQ{1'b0}}, ctl_load_admin};

  // admin static fields
  reg [PAGE_BASE_W-1:0] adm_sq_base_q;
  reg [PAGE_BASE_W-1:0] adm_cq_base_q;
  reg [QPTR_W-1:0] adm_sq_size_q;
  reg [QPTR_W-1:0] adm_cq_size_q;
  wire [PAGE_BASE_W-1:0] adm_sq_base_d = ctl_load_admin ? regs_asq[ADDR_W-1:PAGE_SHIFT] : adm_sq_base_q;
  wire [PAGE_BASE_W-1:0] adm_cq_base_d = ctl_load_admin ? regs_acq[ADDR_W-1:PAGE_SHIFT] : adm_cq_base_q;
  wire [QPTR_W-1:0] adm_sq_size_d = ctl_load_admin ? adm_sq_size_load : adm_sq_size_q;
  wire [QPTR_W-1:0] adm_cq_size_d = ctl_load_admin ? adm_cq_size_load : adm_cq_size_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adm_sq_base_q <= {PAGE_BASE_W{1'b0}};
      adm_cq_base_q <= {PAGE_BASE_W{1'b0}};
      adm_sq_size_q <= {QPTR_W{1'b0}};
      adm_cq_size_q <= {QPTR_W{1'b0}};
    end else begin
      adm_sq_base_q <= adm_sq_base_d;
      adm_cq_base_q <= adm_cq_base_d;
      adm_sq_size_q <= adm_sq_size_d;
      adm_cq_size_q <= adm_cq_size_d;
    end
  end

  // valid bits, SQ classes and owners, CQ vectors
  reg [NUM_Q-1:0] sq_valid_q;
  reg [NUM_Q-1:0] cq_valid_q;
  reg [NUM_Q-1:0] sq_valid_d;
  reg [NUM_Q-1:0] cq_valid_d;
  reg [CLS_W-1:0] sq_class_q[1:NUM_Q-1];
  reg [FUNC_W-1:0] sq_owner_q[1:NUM_Q-1];
  reg [NUM_Q-1:1] sq_admin_q;
  reg [VEC_W-1:0] cq_vec_q[1:NUM_Q-1];
  reg [FUNC_W-1:0] cq_owner_q[1:NUM_Q-1];

  // Function clear step: every SQ and CQ compares its own owner flops with
  // the function, so a CQ created without its SQ goes too.
  reg [NUM_Q-1:0] sq_func_hit;
  reg [NUM_Q-1:0] cq_func_hit;

  always @(*) begin
    sq_func_hit = {NUM_Q{1'b0}};
    cq_func_hit = {NUM_Q{1'b0}};
    for (q = 1; q < NUM_Q; q = q + 1) begin
      sq_func_hit[q] = ctl_func_clear_valid && (sq_owner_q[q] == ctl_func_clear_func);
      cq_func_hit[q] = ctl_func_clear_valid && (cq_owner_q[q] == ctl_func_clear_func);
    end
  end

  always @(*) begin
    if (ctl_clear) begin
      sq_valid_d = {NUM_Q{1'b0}};
      cq_valid_d = {NUM_Q{1'b0}};
    end else begin
      sq_valid_d = (sq_valid_q & ~(qdis_dec &{NUM_Q{!ctl_qdis_cq}}) & ~sq_func_hit) | sq_init_vec;
      cq_valid_d = (cq_valid_q & ~(qdis_dec &{NUM_Q{ctl_qdis_cq}}) & ~cq_func_hit) | cq_init_vec;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_valid_q <= {NUM_Q{1'b0}};
      cq_valid_q <= {NUM_Q{1'b0}};
      sq_admin_q <= {NUM_IOQ{1'b0}};
      for (q = 1; q < NUM_Q; q = q + 1) begin
        sq_class_q[q] <= {CLS_W{1'b0}};
        sq_owner_q[q] <= FUNC_PF;
        cq_vec_q[q]   <= {VEC_W{1'b0}};
        cq_owner_q[q] <= FUNC_PF;
      end
    end else begin
      sq_valid_q <= sq_valid_d;
      cq_valid_q <= cq_valid_d;
      for (q = 1; q < NUM_Q; q = q + 1) begin
        if (sq_init_vec[q]) begin
          sq_class_q[q] <= create_class;
          sq_owner_q[q] <= create_owner;
          sq_admin_q[q] <= create_admin;
        end
        if (cq_init_vec[q]) begin
          cq_vec_q[q]   <= create_vec;
          cq_owner_q[q] <= create_owner;
        end
      end
    end
  end

  generate
    for (g = 1; g < NUM_Q; g = g + 1) begin : g_class
      assign qctx_sq_class[g*CLS_W+:CLS_W] = sq_class_q[g];
      assign qctx_sq_owner[g*FUNC_W+:FUNC_W] = sq_owner_q[g];
      assign qctx_cq_owner_vec[g*FUNC_W+:FUNC_W] = cq_owner_q[g];
    end
  endgenerate
  assign qctx_sq_class[CLS_W-1:0] = QPRIO_URGENT;
  assign qctx_sq_owner[FUNC_W-1:0] = FUNC_PF;
  assign qctx_cq_owner_vec[FUNC_W-1:0] = FUNC_PF;
  assign qctx_sq_admin = {sq_admin_q, 1'b1};
  assign qctx_pair_valid = sq_valid_q | cq_valid_q;

  // Bound bit of every vector. A creation sets the bit of its vector and the
  // deletion of a valid CQ clears the bit of the vector it was created on.
  // With two CQs on one vector the first deletion clears it, which the
  // firmware's own range rule covers. Each vector also keeps the owner of the
  // CQ that set its bit last, and a function clear step clears the bits its
  // CQs set, which saves comparing every CQ's vector with every vector.
  reg [VEC_W-1:0] qdis_vec;
  reg [FUNC_W-1:0] bound_owner_q[0:NUM_Q-1];
  reg [NUM_Q-1:0] bound_set;
  reg [NUM_Q-1:0] bound_clr;
  wire qdis_cq_io = ctl_qdis_valid && ctl_qdis_cq && (ctl_qdis_qid != 0) &&
      ({1'b0, ctl_qdis_qid} < QID_LIMIT) && |(qdis_dec & cq_valid_q);

  always @(*) begin
    qdis_vec = {VEC_W{1'b0}};
    for (q = 1; q < NUM_Q; q = q + 1) begin
      qdis_vec = qdis_vec | (cq_vec_q[q] & {VEC_W{qdis_dec[q]}});
    end
    for (q = 0; q < NUM_Q; q = q + 1) begin
      bound_set[q] = (create_cq_io && (create_vec == q[VEC_W-1:0])) || (ctl_load_admin && q == 0);
      bound_clr[q] = (qdis_cq_io && (qdis_vec == q[VEC_W-1:0])) ||
          (ctl_func_clear_valid && (bound_owner_q[q] == ctl_func_clear_func));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (q = 0; q < NUM_Q; q = q + 1) begin
        bound_owner_q[q] <= FUNC_PF;
      end
    end else begin
      for (q = 0; q < NUM_Q; q = q + 1) begin
        if (bound_set[q]) begin
          bound_owner_q[q] <= (create_cq_io && (create_vec == q[VEC_W-1:0])) ? create_owner :
              FUNC_PF;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qctx_vec_bound <= {NUM_Q{1'b0}};
    end else if (ctl_clear) begin
      qctx_vec_bound <= {NUM_Q{1'b0}};
    end else begin
      qctx_vec_bound <= (qctx_vec_bound & ~bound_clr) | bound_set;
    end
  end

  // pointer arrays
  wire [QPTR_W-1:0] sf_tail;
  wire [NUM_Q*QPTR_W-1:0] sq_tail_next;
  wire [QPTR_W-1:0] sf_fhead;
  wire [NUM_Q*QPTR_W-1:0] sq_fhead_next;
  wire [QPTR_W-1:0] cq_sq_chead;
  wire [2*QPTR_W-1:0] cq_head_rd;
  wire [2*CQT_W-1:0] cq_tailph_rd;

  nd_qctx_ptrs #(
      .WIDTH   (QPTR_W),
      .ENTRIES (NUM_Q),
      .IDX_W   (QID_W),
      .RD_PORTS(1)
  ) u_sq_tail (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_valid (regs_db_sq_wr),
      .wr_idx   (regs_db_wr_qid),
      .wr_value (regs_db_wr_value),
      .init_vec (sq_init_vec),
      .rd_valid (sqfetch_ctx_rd_valid),
      .rd_idx   (sqfetch_ctx_rd_qid),
      .rd_data  (sf_tail),
      .next_flat(sq_tail_next)
  );

  nd_qctx_ptrs #(
      .WIDTH   (QPTR_W),
      .ENTRIES (NUM_Q),
      .IDX_W   (QID_W),
      .RD_PORTS(1)
  ) u_sq_fhead (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_valid (sqfetch_fhead_wr_valid),
      .wr_idx   (sqfetch_fhead_wr_qid),
      .wr_value (sqfetch_fhead_wr_value),
      .init_vec (sq_init_vec),
      .rd_valid (sqfetch_ctx_rd_valid),
      .rd_idx   (sqfetch_ctx_rd_qid),
      .rd_data  (sf_fhead),
      .next_flat(sq_fhead_next)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // Only the work vector needs next-state pointers, so the other arrays leave
  // next_flat open.
  nd_qctx_ptrs #(
      .WIDTH   (QPTR_W),
      .ENTRIES (NUM_Q),
      .IDX_W   (QID_W),
      .RD_PORTS(1)
  ) u_sq_chead (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_valid (sqfetch_chead_wr_valid),
      .wr_idx   (sqfetch_chead_wr_qid),
      .wr_value (sqfetch_chead_wr_value),
      .init_vec (sq_init_vec),
      .rd_valid (cq_ctx_rd_valid),
      .rd_idx   (cq_ctx_rd_sqid),
      .rd_data  (cq_sq_chead),
      .next_flat()
  );

  nd_qctx_ptrs #(
      .WIDTH   (QPTR_W),
      .ENTRIES (NUM_Q),
      .IDX_W   (QID_W),
      .RD_PORTS(2)
  ) u_cq_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_valid (regs_db_cq_wr),
      .wr_idx   (regs_db_wr_qid),
      .wr_value (regs_db_wr_value),
      .init_vec (cq_init_vec),
      .rd_valid ({cq_ctx_rd_valid, regs_db_lk_valid}),
      .rd_idx   ({cq_ctx_rd_cqid, regs_db_lk_qid}),
      .rd_data  (cq_head_rd),
      .next_flat()
  );

  nd_qctx_ptrs #(
      .WIDTH   (CQT_W),
      .ENTRIES (NUM_Q),
      .IDX_W   (QID_W),
      .RD_PORTS(2),
      .INIT    (CQT_INIT)
  ) u_cq_tail (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_valid (cq_tail_wr_valid),
      .wr_idx   (cq_tail_wr_cqid),
      .wr_value ({cq_tail_wr_phase, cq_tail_wr_tail}),
      .init_vec (cq_init_vec),
      .rd_valid ({cq_ctx_rd_valid, regs_db_lk_valid}),
      .rd_idx   ({cq_ctx_rd_cqid, regs_db_lk_qid}),
      .rd_data  (cq_tailph_rd),
      .next_flat()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // work vector
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qctx_sq_work <= {NUM_Q{1'b0}};
    end else begin
      for (q = 0; q < NUM_Q; q = q + 1) begin
        qctx_sq_work[q] <= sq_valid_d[q] &&
            (sq_tail_next[q*QPTR_W+:QPTR_W] != sq_fhead_next[q*QPTR_W+:QPTR_W]);
      end
    end
  end

  // static field RAMs, one per client
  wire db_lk_io = (regs_db_lk_qid != 0) && ({1'b0, regs_db_lk_qid} < QID_LIMIT);
  wire sf_io = (sqfetch_ctx_rd_qid != 0) && ({1'b0, sqfetch_ctx_rd_qid} < QID_LIMIT);
  wire cq_io = (cq_ctx_rd_cqid != 0) && ({1'b0, cq_ctx_rd_cqid} < QID_LIMIT);
  // The RAM index is qid - 1 taken modulo the index width.
  wire [IOQ_W-1:0] db_ram_idx = db_lk_io ? regs_db_lk_qid[IOQ_W-1:0] - 1'b1 : {IOQ_W{1'b0}};
  wire [IOQ_W-1:0] sf_ram_idx = sf_io ? sqfetch_ctx_rd_qid[IOQ_W-1:0] - 1'b1 : {IOQ_W{1'b0}};
  wire [IOQ_W-1:0] cq_ram_idx = cq_io ? cq_ctx_rd_cqid[IOQ_W-1:0] - 1'b1 : {IOQ_W{1'b0}};
  wire [DB_RAM_W-1:0] db_ram_rd;
  wire [SF_RAM_W-1:0] sf_ram_rd;
  wire [CQ_RAM_W-1:0] cq_ram_rd;
  wire [DB_RAM_W-1:0] db_ram_mask = create_cq ? {{DB_HALF_W{1'b1}}, {DB_HALF_W{1'b0}}} :
                                                {{DB_HALF_W{1'b0}}, {DB_HALF_W{1'b1}}};
  wire [DB_HALF_W-1:0] db_ram_half = {create_owner, create_size};
  wire [SF_RAM_W-1:0] sf_ram_wdata = {
    create_page, create_size, create_cqid, create_owner, create_local_qid
  };
  wire [CQ_RAM_W-1:0] cq_ram_wdata = {
    create_page, create_size, create_vec, create_ien, create_owner
  };

  nd_ram_1r1w #(
      .WIDTH(DB_RAM_W),
      .DEPTH(NUM_IOQ)
  ) u_db_ram (
      .clk    (clk),
      .wr_en  (create_io),
      .wr_addr(create_idx),
      .wr_data({db_ram_half, db_ram_half}),
      .wr_mask(db_ram_mask),
      .rd_en  (regs_db_lk_valid && db_lk_io),
      .rd_addr(db_ram_idx),
      .rd_data(db_ram_rd)
  );

  nd_ram_1r1w #(
      .WIDTH(SF_RAM_W),
      .DEPTH(NUM_IOQ)
  ) u_sf_ram (
      .clk    (clk),
      .wr_en  (create_sq),
      .wr_addr(create_idx),
      .wr_data(sf_ram_wdata),
      .wr_mask({SF_RAM_W{1'b1}}),
      .rd_en  (sqfetch_ctx_rd_valid && sf_io),
      .rd_addr(sf_ram_idx),
      .rd_data(sf_ram_rd)
  );

  nd_ram_1r1w #(
      .WIDTH(CQ_RAM_W),
      .DEPTH(NUM_IOQ)
  ) u_cq_ram (
      .clk    (clk),
      .wr_en  (create_cq_io),
      .wr_addr(create_idx),
      .wr_data(cq_ram_wdata),
      .wr_mask({CQ_RAM_W{1'b1}}),
      .rd_en  (cq_ctx_rd_valid && cq_io),
      .rd_addr(cq_ram_idx),
      .rd_data(cq_ram_rd)
  );

  // Static answers come from the RAM unless the request named the admin pair
  // or a queue created in the same cycle. Those cases are registered here as
  // an override, because the RAM returns old data on a same-address write.
  wire db_lk_admin = regs_db_lk_qid == 0;
  wire sf_admin = sqfetch_ctx_rd_qid == 0;
  wire cq_admin = cq_ctx_rd_cqid == 0;
  wire db_sq_ovr_d = db_lk_admin || (create_sq && (create_qid == regs_db_lk_qid));
  wire db_cq_ovr_d = db_lk_admin || (create_cq_io && (create_qid == regs_db_lk_qid));
  wire sf_ovr_d = sf_admin || (create_sq && (create_qid == sqfetch_ctx_rd_qid));
  wire cq_ovr_d = cq_admin || (create_cq_io && (create_qid == cq_ctx_rd_cqid));
  wire [DB_RAM_W-1:0] db_ovr_data_d = db_lk_admin ?
      {FUNC_PF, adm_cq_size_d, FUNC_PF, adm_sq_size_d} : {db_ram_half, db_ram_half};
  wire [SF_RAM_W-1:0] sf_ovr_data_d = sf_admin ?
      {adm_sq_base_d, adm_sq_size_d, {QID_W{1'b0}}, FUNC_PF, {QID_W{1'b0}}} : sf_ram_wdata;
  wire [CQ_RAM_W-1:0] cq_ovr_data_d = cq_admin ?
      {adm_cq_base_d, adm_cq_size_d, {VEC_W{1'b0}}, 1'b1, FUNC_PF} : cq_ram_wdata;

  reg db_sq_ovr_q;
  reg db_cq_ovr_q;
  reg sf_ovr_q;
  reg cq_ovr_q;
  reg db_lk_cq_q;
  reg db_exists_q;
  reg [FUNC_W-1:0] db_func_q;
  reg sf_valid_q;
  reg [DB_RAM_W-1:0] db_ovr_data_q;
  reg [QPTR_W-1:0] db_value_q;
  reg [SF_RAM_W-1:0] sf_ovr_data_q;
  reg [CQ_RAM_W-1:0] cq_ovr_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      db_sq_ovr_q <= 1'b0;
      db_cq_ovr_q <= 1'b0;
      sf_ovr_q <= 1'b0;
      cq_ovr_q <= 1'b0;
      db_lk_cq_q <= 1'b0;
      db_exists_q <= 1'b0;
      db_func_q <= FUNC_PF;
      sf_valid_q <= 1'b0;
    end else begin
      if (regs_db_lk_valid) begin
        db_sq_ovr_q <= db_sq_ovr_d;
        db_cq_ovr_q <= db_cq_ovr_d;
        db_lk_cq_q  <= regs_db_lk_cq;
        db_exists_q <= |(db_lk_dec & (regs_db_lk_cq ? cq_valid_d : sq_valid_d));
        db_func_q   <= regs_db_lk_func;
      end
      if (sqfetch_ctx_rd_valid) begin
        sf_ovr_q   <= sf_ovr_d;
        sf_valid_q <= |(sf_rd_dec & sq_valid_d);
      end
      if (cq_ctx_rd_valid) begin
        cq_ovr_q <= cq_ovr_d;
      end
    end
  end

  always @(posedge clk) begin
    if (regs_db_lk_valid) begin
      db_ovr_data_q <= db_ovr_data_d;
      db_value_q <= regs_db_lk_value;
    end
    if (sqfetch_ctx_rd_valid) begin
      sf_ovr_data_q <= sf_ovr_data_d;
    end
    if (cq_ctx_rd_valid) begin
      cq_ovr_data_q <= cq_ovr_data_d;
    end
  end

  // doorbell answer
  wire [DB_HALF_W-1:0] db_sq_half = db_sq_ovr_q ? db_ovr_data_q[DB_HALF_W-1:0] :
                                                  db_ram_rd[DB_HALF_W-1:0];
  wire [DB_HALF_W-1:0] db_cq_half = db_cq_ovr_q ? db_ovr_data_q[DB_RAM_W-1:DB_HALF_W] :
                                                  db_ram_rd[DB_RAM_W-1:DB_HALF_W];
  wire [DB_HALF_W-1:0] db_half = db_lk_cq_q ? db_cq_half : db_sq_half;
  wire [QPTR_W-1:0] db_size = db_half[QPTR_W-1:0];
  wire [FUNC_W-1:0] db_owner = db_half[DB_HALF_W-1:QPTR_W];
  wire [QPTR_W-1:0] db_cq_head = cq_head_rd[QPTR_W-1:0];
  wire [QPTR_W-1:0] db_cq_tail = cq_tailph_rd[QPTR_W-1:0];

  // The value checks of the doorbell are made here, on registered answers,
  // so that nd_regs only combines one bit with its own checks before it
  // commits. A CQ head must lie from the head to the tail along the ring.
  wire db_tail_ge_head = db_cq_tail >= db_cq_head;
  wire db_value_ge_head = db_value_q >= db_cq_head;
  wire db_value_le_tail = db_value_q <= db_cq_tail;
  wire db_posted = db_tail_ge_head ? (db_value_ge_head && db_value_le_tail) :
      (db_value_ge_head || db_value_le_tail);

  assign qctx_db_exists   = db_exists_q && (db_owner == db_func_q);
  assign qctx_db_value_ok = (db_value_q <= db_size) && (!db_lk_cq_q || db_posted);

  // sqfetch answer
  wire [SF_RAM_W-1:0] sf_static = sf_ovr_q ? sf_ovr_data_q : sf_ram_rd;

  assign qctx_sf_base = {sf_static[SF_RAM_W-1-:PAGE_BASE_W], {PAGE_SHIFT{1'b0}}};
  assign qctx_sf_size = sf_static[2*QID_W+FUNC_W+:QPTR_W];
  assign qctx_sf_cqid = sf_static[QID_W+FUNC_W+:QID_W];
  assign qctx_sf_owner = sf_static[QID_W+:FUNC_W];
  assign qctx_sf_local_qid = sf_static[QID_W-1:0];
  assign qctx_sf_tail = sf_tail;
  assign qctx_sf_fhead = sf_fhead;
  assign qctx_sf_valid = sf_valid_q;

  // cq answer
  wire [CQ_RAM_W-1:0] cq_static = cq_ovr_q ? cq_ovr_data_q : cq_ram_rd;

  assign qctx_cq_base = {cq_static[CQ_RAM_W-1-:PAGE_BASE_W], {PAGE_SHIFT{1'b0}}};
  assign qctx_cq_size = cq_static[FUNC_W+VEC_W+1+:QPTR_W];
  assign qctx_cq_vec = cq_static[FUNC_W+1+:VEC_W];
  assign qctx_cq_ien = cq_static[FUNC_W];
  assign qctx_cq_owner = cq_static[FUNC_W-1:0];
  assign qctx_cq_head = cq_head_rd[2*QPTR_W-1:QPTR_W];
  assign qctx_cq_tail = cq_tailph_rd[CQT_W+:QPTR_W];
  assign qctx_cq_phase = cq_tailph_rd[2*CQT_W-1];
  assign qctx_cq_sq_chead = cq_sq_chead;

endmodule
