// Context of every SQ and CQ. The admin pair sits in flops, I/O static fields
// in one RAM per reading client, and the pointers in flop arrays with a single
// engine writer each. Every read port answers in the next cycle with all
// writes of the request cycle applied, and the SQ work vector is registered
// from the next-state pointers.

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
    regs_db_lk_valid,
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
    cq_tail_wr_valid,
    cq_tail_wr_cqid,
    cq_tail_wr_tail,
    cq_tail_wr_phase,
    qctx_sq_work,
    qctx_sq_class
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_regmap.vh"

  localparam IOQ_W = (NUM_IOQ > 1) ? $clog2(NUM_IOQ) : 1;
  localparam [QID_W:0] QID_LIMIT = NUM_Q[QID_W:0];
  localparam PAGE_BASE_W = ADDR_W - PAGE_SHIFT;
  localparam DB_RAM_W = 2 * QPTR_W;
  localparam SF_RAM_W = PAGE_BASE_W + QPTR_W + QID_W;
  localparam CQ_RAM_W = PAGE_BASE_W + QPTR_W + VEC_W + 1;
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
  input wire regs_db_lk_valid;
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
  input wire cq_tail_wr_valid;
  input wire [QID_W-1:0] cq_tail_wr_cqid;
  input wire [QPTR_W-1:0] cq_tail_wr_tail;
  input wire cq_tail_wr_phase;
  output reg [NUM_Q-1:0] qctx_sq_work;
  output wire [CLS_W*NUM_Q-1:0] qctx_sq_class;

  integer q;

  // Creation requests are registered before use, because the queue ID
  // decodes into every pointer entry and read port. A queue exists one
  // cycle later than before, long before the host can learn of it.
  reg qc_valid_q;
  reg qc_cq_q;
  reg [QID_W-1:0] qc_qid_q;
  reg [PAGE_BASE_W-1:0] qc_page_q;
  reg [QPTR_W-1:0] qc_size_q;
  reg [QID_W-1:0] qc_cqid_q;
  reg [CLS_W-1:0] qc_class_q;
  reg [VEC_W-1:0] qc_vec_q;
  reg qc_ien_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qc_valid_q <= 1'b0;
    end else begin
      qc_valid_q <= regs_qc_valid;
    end
  end

  always @(posedge clk) begin
    if (regs_qc_valid) begin
      qc_cq_q <= regs_qc_cq;
      qc_qid_q <= regs_qc_qid;
      qc_page_q <= regs_qc_base[ADDR_W-1:PAGE_SHIFT];
      qc_size_q <= regs_qc_size;
      qc_cqid_q <= regs_qc_cqid;
      qc_class_q <= regs_qc_class;
      qc_vec_q <= regs_qc_vec;
      qc_ien_q <= regs_qc_ien;
    end
  end

  // creation and admin load
  wire create_sq = qc_valid_q && !qc_cq_q && (qc_qid_q != 0) && ({1'b0, qc_qid_q} < QID_LIMIT);
  wire create_cq = qc_valid_q && qc_cq_q && (qc_qid_q != 0) && ({1'b0, qc_qid_q} < QID_LIMIT);
  wire [IOQ_W-1:0] create_idx = qc_qid_q[IOQ_W-1:0] - 1'b1;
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
      assign create_dec[g] = (g != 0) && (qc_qid_q == ID);
      assign qdis_dec[g]   = ctl_qdis_valid && (ctl_qdis_qid == ID);
      assign db_lk_dec[g]  = regs_db_lk_qid == ID;
      assign sf_rd_dec[g]  = sqfetch_ctx_rd_qid == ID;
    end
  endgenerate

  assign sq_init_vec = (create_dec & {NUM_Q{create_sq}}) | {{NUM_IOQ{1'b0}}, ctl_load_admin};
  assign cq_init_vec = (create_dec & {NUM_Q{create_cq}}) | {{NUM_IOQ{1'b0}}, ctl_load_admin};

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

  // valid bits and SQ classes
  reg [NUM_Q-1:0] sq_valid_q;
  reg [NUM_Q-1:0] cq_valid_q;
  reg [NUM_Q-1:0] sq_valid_d;
  reg [NUM_Q-1:0] cq_valid_d;
  reg [CLS_W-1:0] sq_class_q [1:NUM_Q-1];

  always @(*) begin
    if (ctl_clear) begin
      sq_valid_d = {NUM_Q{1'b0}};
      cq_valid_d = {NUM_Q{1'b0}};
    end else begin
      sq_valid_d = (sq_valid_q & ~(qdis_dec &{NUM_Q{!ctl_qdis_cq}})) | sq_init_vec;
      cq_valid_d = (cq_valid_q & ~(qdis_dec &{NUM_Q{ctl_qdis_cq}})) | cq_init_vec;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_valid_q <= {NUM_Q{1'b0}};
      cq_valid_q <= {NUM_Q{1'b0}};
      for (q = 1; q < NUM_Q; q = q + 1) begin
        sq_class_q[q] <= {CLS_W{1'b0}};
      end
    end else begin
      sq_valid_q <= sq_valid_d;
      cq_valid_q <= cq_valid_d;
      for (q = 1; q < NUM_Q; q = q + 1) begin
        if (sq_init_vec[q]) begin
          sq_class_q[q] <= qc_class_q;
        end
      end
    end
  end

  generate
    for (g = 1; g < NUM_Q; g = g + 1) begin : g_class
      assign qctx_sq_class[g*CLS_W+:CLS_W] = sq_class_q[g];
    end
  endgenerate
  assign qctx_sq_class[CLS_W-1:0] = QPRIO_URGENT;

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
  wire [DB_RAM_W-1:0] db_ram_mask = create_cq ? {{QPTR_W{1'b1}}, {QPTR_W{1'b0}}} :
                                                {{QPTR_W{1'b0}}, {QPTR_W{1'b1}}};
  wire [SF_RAM_W-1:0] sf_ram_wdata = {qc_page_q, qc_size_q, qc_cqid_q};
  wire [CQ_RAM_W-1:0] cq_ram_wdata = {qc_page_q, qc_size_q, qc_vec_q, qc_ien_q};

  nd_ram_1r1w #(
      .WIDTH(DB_RAM_W),
      .DEPTH(NUM_IOQ)
  ) u_db_ram (
      .clk    (clk),
      .wr_en  (create_sq || create_cq),
      .wr_addr(create_idx),
      .wr_data({qc_size_q, qc_size_q}),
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
      .wr_en  (create_cq),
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
  wire db_sq_ovr_d = db_lk_admin || (create_sq && (qc_qid_q == regs_db_lk_qid));
  wire db_cq_ovr_d = db_lk_admin || (create_cq && (qc_qid_q == regs_db_lk_qid));
  wire sf_ovr_d = sf_admin || (create_sq && (qc_qid_q == sqfetch_ctx_rd_qid));
  wire cq_ovr_d = cq_admin || (create_cq && (qc_qid_q == cq_ctx_rd_cqid));
  wire [DB_RAM_W-1:0] db_ovr_data_d = db_lk_admin ? {adm_cq_size_d, adm_sq_size_d} :
                                                    {qc_size_q, qc_size_q};
  wire [SF_RAM_W-1:0] sf_ovr_data_d = sf_admin ? {adm_sq_base_d, adm_sq_size_d, {QID_W{1'b0}}} :
                                                 sf_ram_wdata;
  wire [CQ_RAM_W-1:0] cq_ovr_data_d = cq_admin ? {adm_cq_base_d, adm_cq_size_d, {VEC_W{1'b0}}, 1'b1} :
                                                 cq_ram_wdata;

  reg db_sq_ovr_q;
  reg db_cq_ovr_q;
  reg sf_ovr_q;
  reg cq_ovr_q;
  reg db_lk_cq_q;
  reg db_exists_q;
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
      sf_valid_q <= 1'b0;
    end else begin
      if (regs_db_lk_valid) begin
        db_sq_ovr_q <= db_sq_ovr_d;
        db_cq_ovr_q <= db_cq_ovr_d;
        db_lk_cq_q  <= regs_db_lk_cq;
        db_exists_q <= |(db_lk_dec & (regs_db_lk_cq ? cq_valid_d : sq_valid_d));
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
  wire [QPTR_W-1:0] db_sq_size = db_sq_ovr_q ? db_ovr_data_q[QPTR_W-1:0] : db_ram_rd[QPTR_W-1:0];
  wire [QPTR_W-1:0] db_cq_size = db_cq_ovr_q ? db_ovr_data_q[DB_RAM_W-1:QPTR_W] :
                                               db_ram_rd[DB_RAM_W-1:QPTR_W];

  wire [QPTR_W-1:0] db_size = db_lk_cq_q ? db_cq_size : db_sq_size;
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

  assign qctx_db_exists   = db_exists_q;
  assign qctx_db_value_ok = (db_value_q <= db_size) && (!db_lk_cq_q || db_posted);

  // sqfetch answer
  wire [SF_RAM_W-1:0] sf_static = sf_ovr_q ? sf_ovr_data_q : sf_ram_rd;

  assign qctx_sf_base  = {sf_static[SF_RAM_W-1-:PAGE_BASE_W], {PAGE_SHIFT{1'b0}}};
  assign qctx_sf_size  = sf_static[QID_W+:QPTR_W];
  assign qctx_sf_cqid  = sf_static[QID_W-1:0];
  assign qctx_sf_tail  = sf_tail;
  assign qctx_sf_fhead = sf_fhead;
  assign qctx_sf_valid = sf_valid_q;

  // cq answer
  wire [CQ_RAM_W-1:0] cq_static = cq_ovr_q ? cq_ovr_data_q : cq_ram_rd;

  assign qctx_cq_base = {cq_static[CQ_RAM_W-1-:PAGE_BASE_W], {PAGE_SHIFT{1'b0}}};
  assign qctx_cq_size = cq_static[VEC_W+1+:QPTR_W];
  assign qctx_cq_vec = cq_static[1+:VEC_W];
  assign qctx_cq_ien = cq_static[0];
  assign qctx_cq_head = cq_head_rd[2*QPTR_W-1:QPTR_W];
  assign qctx_cq_tail = cq_tailph_rd[CQT_W+:QPTR_W];
  assign qctx_cq_phase = cq_tailph_rd[2*CQT_W-1];
  assign qctx_cq_sq_chead = cq_sq_chead;

endmodule
