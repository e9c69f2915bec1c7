// nd_cq between models of nd_tags, nd_qctx, the host memory and the host
// consumer, checked against a completion ring model written from the
// specification

module tb;

  parameter int NUM_IOQ = 3;
  parameter int NUM_TAGS = 64;
  parameter int NUM_RD = 4;
  parameter int NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  localparam int MAXE = 8;  // largest CQ the testbench builds
  localparam int NSQ = NUM_Q;
  localparam logic [ADDR_W-1:0] BASE0 = 64'h0000_7ff3_ab40_0000;

  typedef enum int {
    T_FREE,
    T_WAIT,
    T_IN,
    T_RPL,
    T_POSTED,
    T_BDONE
  } tag_state_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  logic ctl_clear;
  logic ctl_discard;
  logic tags_rec_valid;
  logic tags_rec_ready;
  logic tags_rec_replay;
  logic tags_rec_due;
  logic tags_rec_late;
  logic [TAG_W-1:0] tags_rec_tag;
  logic [QID_W-1:0] tags_rec_sqid;
  logic [QID_W-1:0] tags_rec_cqid;
  logic [15:0] tags_rec_cid;
  logic [STATUS_W-1:0] tags_rec_status;
  logic [31:0] tags_rec_dw0;
  logic [31:0] tags_rec_dw1;
  logic [QID_W-1:0] tags_rec_local_sqid;
  logic cq_rpl_valid;
  logic cq_rpl_ready;
  logic [TAG_W-1:0] cq_rpl_tag;
  logic cq_free_valid;
  logic [TAG_W-1:0] cq_free_tag;
  logic cq_ctx_rd_valid;
  logic [QID_W-1:0] cq_ctx_rd_cqid;
  logic [QID_W-1:0] cq_ctx_rd_sqid;
  logic [ADDR_W-1:0] qctx_cq_base;
  logic [QPTR_W-1:0] qctx_cq_size;
  logic [QPTR_W-1:0] qctx_cq_head;
  logic [QPTR_W-1:0] qctx_cq_tail;
  logic qctx_cq_phase;
  logic [VEC_W-1:0] qctx_cq_vec;
  logic qctx_cq_ien;
  logic [QPTR_W-1:0] qctx_cq_sq_chead;
  logic [FUNC_W-1:0] qctx_cq_owner;
  logic cq_tail_wr_valid;
  logic [QID_W-1:0] cq_tail_wr_cqid;
  logic [QPTR_W-1:0] cq_tail_wr_tail;
  logic cq_tail_wr_phase;
  logic regs_db_cq_wr;
  logic [QID_W-1:0] regs_db_wr_qid;
  logic [QPTR_W-1:0] regs_db_wr_value;
  logic cq_awvalid;
  logic cq_awready;
  logic [ADDR_W-1:0] cq_awaddr;
  logic [AXI_LEN_W-1:0] cq_awlen;
  logic [AXI_USER_W-1:0] cq_awuser;
  logic cq_aw_due;
  logic cq_aw_late;
  logic cq_wvalid;
  logic cq_wready;
  logic [DATA_W-1:0] cq_wdata;
  logic [STRB_W-1:0] cq_wstrb;
  logic cq_wlast;
  logic cq_bvalid;
  logic [1:0] cq_bresp;
  logic cq_irq_valid;
  logic [VEC_W-1:0] cq_irq_vec;
  logic cq_cfs_set;
  logic [FUNC_W-1:0] cq_cfs_func;
  logic cq_ev_valid;
  logic [EV_W-1:0] cq_ev_data;
  logic [NUM_Q-1:0] cq_busy;
  logic cq_idle;
  logic [NUM_FUNC-1:0] ctl_func_stop;
  logic [FUNC_W*NUM_Q-1:0] qctx_cq_owner_vec;
  logic [NUM_FUNC-1:0] cq_func_busy;

  nd_cq #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) u_dut (
      .*
  );

  // -------------------------------------------------------------------------
  // testbench state

  int cycle;
  int errors;

  // queue configuration
  logic [QPTR_W-1:0] cfg_size[NUM_Q];
  logic cfg_ien[NUM_Q];
  logic [VEC_W-1:0] cfg_vec[NUM_Q];
  logic [FUNC_W-1:0] cfg_owner[NUM_Q];

  // owner flops of nd_qctx
  always_comb begin
    for (int q = 0; q < NUM_Q; q++) qctx_cq_owner_vec[q*FUNC_W+:FUNC_W] = cfg_owner[q];
  end
  int sq_cq[NSQ];
  logic [QPTR_W-1:0] sq_chead[NSQ];

  // nd_qctx model
  logic [QPTR_W-1:0] ctx_head[NUM_Q];
  logic [QPTR_W-1:0] ctx_tail[NUM_Q];
  logic ctx_phase[NUM_Q];

  // ring model: producer expectations and host state
  int exp_tail[NUM_Q];
  logic exp_phase[NUM_Q];
  int tw_tail[NUM_Q];
  logic tw_phase[NUM_Q];
  int host_head[NUM_Q];
  logic host_phase[NUM_Q];
  int rel_head[NUM_Q];
  logic mem_phase[NUM_Q][MAXE];
  logic [15:0] mem_cid[NUM_Q][MAXE];
  logic owned[NUM_Q][MAXE];
  int arrival[NUM_Q][$];

  // records
  tag_state_t t_state[NUM_TAGS];
  int t_sqid[NUM_TAGS];
  logic [QID_W-1:0] t_lsqid[NUM_TAGS];
  int t_cqid[NUM_TAGS];
  logic [15:0] t_cid[NUM_TAGS];
  logic [STATUS_W-1:0] t_status[NUM_TAGS];
  logic [31:0] t_dw0[NUM_TAGS];
  logic [31:0] t_dw1[NUM_TAGS];
  int t_accept_cycle[NUM_TAGS];
  // A due record stands for a Read whose last data response came two cycles
  // before nd_tags first shows it. Its CQE address may show up to 5 cycles
  // after that showing, one later than the idle pipeline.
  logic t_due[NUM_TAGS];
  // A due record that nd_tags also marks late has lost its spare cycle
  // already, so its CQE address goes with the late hint from its first cycle.
  logic t_late[NUM_TAGS];
  int t_shown[NUM_TAGS];
  int due_checks;
  int late_checks;
  int marked_checks;
  logic t_reaped[NUM_TAGS];
  int t_gen[NUM_TAGS];
  int fresh_q[$];
  int rpl_q[$];
  int rpl_due[$];
  int generated;
  int completed;
  int discarded;
  int posted;
  int replays;
  int max_parked;
  int first_accept;
  int last_accept;
  int accepts;

  // presentation register of the nd_tags model
  logic p_valid;
  int p_tag;
  logic p_replay;

  // host write channel
  logic [ADDR_W-1:0] aw_q[$];
  logic [DATA_W-1:0] w_data_q[$];
  logic [STRB_W-1:0] w_strb_q[$];
  int b_tag_q[$];
  int b_due_q[$];
  logic b_err_q[$];
  int b_pending_tag;
  logic b_pending_err;
  int exp_free_tag[$];
  int exp_free_due[$];
  int exp_irq_vec[$];
  int exp_irq_due[$];
  int exp_err_tag[$];
  int exp_err_due[$];
  int aw_cycle[$];
  int max_latency;

  // knobs
  logic gen_on;
  int gen_budget;
  int gen_pct;
  int gen_sqs[$];
  int present_pct;
  int aw_pct;
  int w_pct;
  int rpl_pct;
  int rpl_mode;  // 0 random, 1 held low, 2 held high
  int b_lat_min;
  int b_lat_max;
  int err_pct;
  int reap_pct;
  int db_pct;
  logic withhold[NUM_Q];
  int due_pct;
  int late_pct;
  logic check_latency;

  // Function stop: the stop bits of the last three cycles, whether the CQE
  // address was waiting on the port in the last cycle, and the work of each
  // function that the model sees in the engine in the last three cycles.
  logic [NUM_FUNC-1:0] stop_d1;
  logic [NUM_FUNC-1:0] stop_d2;
  logic aw_waiting;
  logic [NUM_FUNC-1:0] work_d1;
  logic [NUM_FUNC-1:0] work_d2;
  logic [NUM_FUNC-1:0] work_d3;
  int stop_freed;
  int stop_decisions;
  int stop_c3_drops;
  int stop_aw_shown;
  int busy_checks;

  // doorbell requested by a directed step
  logic db_req;
  int db_req_q;
  int db_req_value;

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic int owner_of_tag(int tag);
    return int'(cfg_owner[t_cqid[tag]]);
  endfunction

  function automatic int inc_slot(int slot, int q);
    return (slot == int'(cfg_size[q])) ? 0 : slot + 1;
  endfunction

  function automatic logic [ADDR_W-1:0] cq_base(int q);
    return BASE0 + (ADDR_W'(q) << PAGE_SHIFT);
  endfunction

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  // -------------------------------------------------------------------------
  // observation at the clock edge: handshakes, the context model, landing
  // writes and the free, interrupt and error outputs

  task automatic land_write(input logic [ADDR_W-1:0] addr, input logic [DATA_W-1:0] data,
                            input logic [STRB_W-1:0] strb, output int landed);
    int q;
    int slot;
    int tag;
    logic [CQE_W-1:0] cqe;
    logic [STRB_W-1:0] want_strb;
    landed = -1;
    q = -1;
    for (int i = 0; i < NUM_Q; i++) begin
      if (addr >= cq_base(i) && addr < cq_base(i) + (1 << PAGE_SHIFT)) q = i;
    end
    if (q < 0) begin
      fail($sformatf("CQE write to %h outside every CQ", addr));
      return;
    end
    slot = int'((addr - cq_base(q)) >> CQE_SHIFT);
    if (addr[CQE_SHIFT-1:0] != 0) fail($sformatf("CQE address %h not 16-byte aligned", addr));
    want_strb = addr[CQE_SHIFT] ? {{(STRB_W / 2) {1'b1}}, {(STRB_W / 2) {1'b0}}} :
        {{(STRB_W / 2) {1'b0}}, {(STRB_W / 2) {1'b1}}};
    if (strb !== want_strb) fail($sformatf("CQE strobes %h for address %h", strb, addr));
    cqe = addr[CQE_SHIFT] ? data[DATA_W-1-:CQE_W] : data[CQE_W-1:0];
    if (slot > int'(cfg_size[q])) begin
      fail($sformatf("CQ %0d: CQE to slot %0d past the ring", q, slot));
      return;
    end
    if (slot != exp_tail[q])
      fail($sformatf("CQ %0d: CQE to slot %0d, expected %0d", q, slot, exp_tail[q]));
    if (owned[q][slot]) fail($sformatf("CQ %0d: slot %0d overwritten before its release", q, slot));
    if (cqe[CQE_PHASE_BIT] !== exp_phase[q])
      fail($sformatf(
           "CQ %0d slot %0d: phase %0b, expected wrap parity %0b",
           q,
           slot,
           cqe[CQE_PHASE_BIT],
           exp_phase[q]
           ));
    tag = int'(cqe[CQE_CID_LSB+:TAG_W]);
    if (t_state[tag] != T_IN || t_cid[tag] !== cqe[CQE_CID_LSB+:16]) begin
      fail($sformatf(
           "CQ %0d: CQE with CID %h names no record waiting to post", q, cqe[CQE_CID_LSB+:16]));
      return;
    end
    if (arrival[q].size() == 0 || arrival[q][0] != tag)
      fail($sformatf(
           "CQ %0d: tag %0d posted out of arrival order (expected %0d)",
           q,
           tag,
           arrival[q].size() ? arrival[q][0] : -1
           ));
    else void'(arrival[q].pop_front());
    if (t_cqid[tag] != q)
      fail($sformatf("tag %0d posted on CQ %0d, record says %0d", tag, q, t_cqid[tag]));
    if (cqe[CQE_DW0_LSB+:32] !== t_dw0[tag]) fail($sformatf("tag %0d: DW0 mismatch", tag));
    if (cqe[CQE_DW1_LSB+:32] !== t_dw1[tag]) fail($sformatf("tag %0d: DW1 mismatch", tag));
    if (cqe[CQE_SQHD_LSB+:16] !== sq_chead[t_sqid[tag]])
      fail($sformatf(
           "tag %0d: SQHD %h, expected %h", tag, cqe[CQE_SQHD_LSB+:16], sq_chead[t_sqid[tag]]));
    if (cqe[CQE_SQID_LSB+:16] !== 16'(t_lsqid[tag]))
      fail($sformatf(
           "tag %0d: SQID %h, expected the local SQID %h", tag, cqe[CQE_SQID_LSB+:16], t_lsqid[tag]
           ));
    if (cqe[CQE_STATUS_LSB+:STATUS_W] !== t_status[tag])
      fail($sformatf("tag %0d: status mismatch", tag));
    owned[q][slot] = 1'b1;
    mem_phase[q][slot] = cqe[CQE_PHASE_BIT];
    mem_cid[q][slot] = cqe[CQE_CID_LSB+:16];
    if (exp_tail[q] == int'(cfg_size[q])) exp_phase[q] = !exp_phase[q];
    exp_tail[q] = inc_slot(exp_tail[q], q);
    t_state[tag] = T_POSTED;
    landed = tag;
    posted++;
    b_tag_q.push_back(tag);
    b_due_q.push_back(cycle + $urandom_range(b_lat_max, b_lat_min));
    b_err_q.push_back(chance(err_pct));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      // record handshake
      if (tags_rec_valid && tags_rec_ready) begin
        if (p_replay) begin
          if (t_state[p_tag] != T_RPL) fail($sformatf("replay of tag %0d accepted twice", p_tag));
          t_state[p_tag] = T_IN;
        end else begin
          if (accepts == 0) first_accept = cycle;
          last_accept = cycle;
          accepts++;
          t_state[p_tag] = T_IN;
          t_accept_cycle[p_tag] = cycle;
          arrival[t_cqid[p_tag]].push_back(p_tag);
        end
        p_valid = 1'b0;
      end

      // replay request
      if (cq_rpl_valid && cq_rpl_ready) begin
        if (t_state[cq_rpl_tag] != T_IN)
          fail($sformatf("replay request for tag %0d, which is not parked", cq_rpl_tag));
        t_state[cq_rpl_tag] = T_RPL;
        replays++;
        rpl_q.push_back(int'(cq_rpl_tag));
        rpl_due.push_back(cycle + $urandom_range(6, 1));
      end

      begin
        int waiting;
        waiting = 0;
        for (int q = 0; q < NUM_Q; q++) waiting += arrival[q].size();
        if (waiting > max_parked) max_parked = waiting;
      end

      // tail writes
      if (cq_tail_wr_valid) begin
        int q;
        q = int'(cq_tail_wr_cqid);
        if (int'(cq_tail_wr_tail) != inc_slot(
                tw_tail[q], q
            ) || cq_tail_wr_phase !== (tw_phase[q] ^ (tw_tail[q] == int'(cfg_size[q]))))
          fail($sformatf(
               "CQ %0d: tail write %0d/%0b after %0d/%0b",
               q,
               cq_tail_wr_tail,
               cq_tail_wr_phase,
               tw_tail[q],
               tw_phase[q]
               ));
        if (tw_tail[q] == int'(cfg_size[q])) tw_phase[q] = !tw_phase[q];
        tw_tail[q] = inc_slot(tw_tail[q], q);
        if (int'(cq_tail_wr_tail) == ctx_head[q] && !(regs_db_cq_wr && regs_db_wr_qid == q))
          fail($sformatf("CQ %0d: tail %0d written onto the head", q, cq_tail_wr_tail));
      end

      // head doorbell commit releases slots
      if (regs_db_cq_wr) begin
        int q;
        q = int'(regs_db_wr_qid);
        while (rel_head[q] != int'(regs_db_wr_value)) begin
          owned[q][rel_head[q]] = 1'b0;
          rel_head[q] = inc_slot(rel_head[q], q);
        end
        ctx_head[q] = regs_db_wr_value;
      end
      if (cq_tail_wr_valid) begin
        ctx_tail[cq_tail_wr_cqid]  = cq_tail_wr_tail;
        ctx_phase[cq_tail_wr_cqid] = cq_tail_wr_phase;
      end

      // context read port, answered with the writes of this cycle
      if (cq_ctx_rd_valid) begin
        qctx_cq_base <= cq_base(cq_ctx_rd_cqid);
        qctx_cq_size <= cfg_size[cq_ctx_rd_cqid];
        qctx_cq_head <= ctx_head[cq_ctx_rd_cqid];
        qctx_cq_tail <= ctx_tail[cq_ctx_rd_cqid];
        qctx_cq_phase <= ctx_phase[cq_ctx_rd_cqid];
        qctx_cq_vec <= cfg_vec[cq_ctx_rd_cqid];
        qctx_cq_ien <= cfg_ien[cq_ctx_rd_cqid];
        qctx_cq_sq_chead <= sq_chead[cq_ctx_rd_sqid];
        qctx_cq_owner <= cfg_owner[cq_ctx_rd_cqid];
      end else begin
        qctx_cq_base <= {$urandom, $urandom};
        qctx_cq_size <= 16'($urandom);
        qctx_cq_head <= 16'($urandom);
        qctx_cq_tail <= 16'($urandom);
        qctx_cq_phase <= 1'($urandom);
        qctx_cq_vec <= 8'($urandom);
        qctx_cq_ien <= 1'($urandom);
        qctx_cq_sq_chead <= 16'($urandom);
        qctx_cq_owner <= FUNC_W'($urandom);
      end

      // No CQE address of a stopped function shows up later than the cycle
      // after the stop, except one already waiting on the port.
      if (cq_awvalid && !aw_waiting) begin
        for (int i = 0; i < NUM_Q; i++) begin
          if (cq_awaddr >= cq_base(
                  i
              ) && cq_awaddr < cq_base(
                  i
              ) + (1 << PAGE_SHIFT) && int'(cfg_owner[i]) < NUM_FUNC && stop_d2[cfg_owner[i]])
            fail($sformatf(
                 "CQ %0d: CQE AW of function %0d two cycles into its stop", i, cfg_owner[i]));
        end
      end
      aw_waiting = cq_awvalid && !cq_awready;

      // slack hints of the CQE address
      if (cq_awvalid) begin
        int   tag;
        logic any_due;
        tag = int'(u_dut.cq_tag_c3);
        if (t_due[tag]) begin
          due_checks++;
          if (!cq_aw_due) fail($sformatf("tag %0d: due record on AW without the due hint", tag));
          if (t_late[tag]) begin
            marked_checks++;
            if (!cq_aw_late)
              fail($sformatf(
                   "tag %0d: CQE address of a record marked late without the late hint, %0d cycles after the record",
                   tag,
                   cycle - t_shown[tag]
                   ));
          end else if (cycle > t_shown[tag] + 4) begin
            late_checks++;
            if (!cq_aw_late)
              fail($sformatf(
                   "tag %0d: CQE address %0d cycles after the record without the late hint",
                   tag,
                   cycle - t_shown[tag]
                   ));
          end
        end
        any_due = 1'b0;
        for (int t = 0; t < NUM_TAGS; t++) if (t_due[t] && t_state[t] == T_IN) any_due = 1'b1;
        if ((cq_aw_due || cq_aw_late) && !any_due)
          fail("CQE address with a slack hint and no due record in the pipeline");
        if (cq_aw_late && !cq_aw_due) fail("CQE address late but not due");
      end

      // host write channel
      if (cq_awvalid && cq_awready) begin
        aw_q.push_back(cq_awaddr);
        aw_cycle.push_back(cycle);
        if (cq_awlen != 0) fail("CQE write with more than one beat");
        for (int i = 0; i < NUM_Q; i++) begin
          if (cq_awaddr >= cq_base(
                  i
              ) && cq_awaddr < cq_base(
                  i
              ) + (1 << PAGE_SHIFT) && cq_awuser !== cfg_owner[i])
            fail($sformatf(
                 "CQ %0d: CQE AW carries function %0d, the CQ's owner is %0d",
                 i,
                 cq_awuser,
                 cfg_owner[i]
                 ));
        end
      end
      if (cq_wvalid && cq_wready) begin
        w_data_q.push_back(cq_wdata);
        w_strb_q.push_back(cq_wstrb);
        if (!cq_wlast) fail("CQE beat without WLAST");
      end
      while (aw_q.size() > 0 && w_data_q.size() > 0) begin
        int tag;
        int aw_at;
        aw_at = aw_cycle.pop_front();
        land_write(aw_q.pop_front(), w_data_q.pop_front(), w_strb_q.pop_front(), tag);
        if (tag >= 0) begin
          if (check_latency && aw_at - t_accept_cycle[tag] > 4)
            fail($sformatf(
                 "tag %0d: CQE AW %0d cycles after the record", tag, aw_at - t_accept_cycle[tag]));
          if (aw_at - t_accept_cycle[tag] > max_latency && check_latency)
            max_latency = aw_at - t_accept_cycle[tag];
        end
      end

      // B response delivered in the cycle that ends here
      if (cq_bvalid) begin
        int tag;
        tag = b_pending_tag;
        t_state[tag] = T_BDONE;
        exp_free_tag.push_back(tag);
        exp_free_due.push_back(cycle + 1);
        if (b_pending_err) begin
          exp_err_tag.push_back(tag);
          exp_err_due.push_back(cycle + 1);
        end else if (cfg_ien[t_cqid[tag]]) begin
          exp_irq_vec.push_back(int'(cfg_vec[t_cqid[tag]]));
          exp_irq_due.push_back(cycle + 1);
        end
      end

      // free
      if (exp_free_due.size() > 0 && exp_free_due[0] == cycle) begin
        int tag;
        tag = exp_free_tag.pop_front();
        void'(exp_free_due.pop_front());
        if (!cq_free_valid || int'(cq_free_tag) != tag)
          fail($sformatf("expected the free of tag %0d after its B response", tag));
        else begin
          t_state[tag] = T_FREE;
          completed++;
        end
      end else if (cq_free_valid) begin
        int owner;
        owner = owner_of_tag(int'(cq_free_tag));
        if (t_state[cq_free_tag] == T_IN && owner < NUM_FUNC && stop_d2[owner]) begin
          // freed without a CQE under the stop of its CQ's owner
          t_state[cq_free_tag]  = T_FREE;
          t_reaped[cq_free_tag] = 1'b1;
          void'(remove_arrival(int'(cq_free_tag)));
          stop_freed++;
          completed++;
        end else if (!ctl_discard || t_state[cq_free_tag] != T_IN)
          fail($sformatf("free of tag %0d without a B response or discard", cq_free_tag));
        else begin
          t_state[cq_free_tag] = T_FREE;
          void'(remove_arrival(int'(cq_free_tag)));
          discarded++;
          completed++;
        end
      end

      // interrupt and error reports
      if (exp_irq_due.size() > 0 && exp_irq_due[0] == cycle) begin
        int vec;
        vec = exp_irq_vec.pop_front();
        void'(exp_irq_due.pop_front());
        if (!cq_irq_valid || int'(cq_irq_vec) != vec)
          fail($sformatf("expected an interrupt on vector %0d", vec));
      end else if (cq_irq_valid) fail("interrupt without a CQE response");
      if (exp_err_due.size() > 0 && exp_err_due[0] == cycle) begin
        int tag;
        tag = exp_err_tag.pop_front();
        void'(exp_err_due.pop_front());
        if (!cq_cfs_set || !cq_ev_valid || cq_ev_data[EV_CODE_LSB+:EV_CODE_W] != EV_CQE_WR_ERR ||
            cq_ev_data[7:0] != 8'(t_cqid[tag]) || cq_ev_data[16+:TAG_W] != TAG_W'(tag) ||
            cq_cfs_func !== cfg_owner[t_cqid[tag]] ||
            cq_ev_data[EV_FUNC_LSB+:FUNC_W] !== cfg_owner[t_cqid[tag]])
          fail($sformatf("expected CFS and an event for the failed CQE of tag %0d", tag));
      end else if (cq_cfs_set || cq_ev_valid) fail("CFS or event without a failed CQE write");

      // A function with a record, parked tag or unanswered CQE write in each
      // of the last three cycles is busy.
      begin
        logic [NUM_FUNC-1:0] work;
        work = '0;
        for (int t = 0; t < NUM_TAGS; t++) begin
          if ((t_state[t] == T_IN || t_state[t] == T_RPL || t_state[t] == T_POSTED ||
               t_state[t] == T_BDONE) && owner_of_tag(
                  t
              ) < NUM_FUNC)
            work[owner_of_tag(t)] = 1'b1;
        end
        for (int f = 0; f < NUM_FUNC; f++) begin
          if (work_d1[f] && work_d2[f] && work_d3[f]) begin
            busy_checks++;
            if (!cq_func_busy[f]) fail($sformatf("function %0d has CQ work but is not busy", f));
          end
        end
        work_d3 = work_d2;
        work_d2 = work_d1;
        work_d1 = work;
      end

      // coverage of the stop cases
      if (u_dut.cq_drop_c3) stop_c3_drops++;
      if (u_dut.cq_awvalid && u_dut.cq_stop_c3 && u_dut.cq_shown_c3) stop_aw_shown++;
      if ((u_dut.cq_post_c2 || u_dut.cq_park_c2) &&
          int'(cfg_owner[u_dut.cq_cqid_c2]) < NUM_FUNC &&
          ctl_func_stop[cfg_owner[u_dut.cq_cqid_c2]] && !stop_d1[cfg_owner[u_dut.cq_cqid_c2]])
        stop_decisions++;
      stop_d2 = stop_d1;
      stop_d1 = ctl_func_stop;
    end
  end

  function automatic bit remove_arrival(int tag);
    for (int q = 0; q < NUM_Q; q++) begin
      for (int i = 0; i < arrival[q].size(); i++) begin
        if (arrival[q][i] == tag) begin
          arrival[q].delete(i);
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // -------------------------------------------------------------------------
  // stimulus between clock edges

  task automatic new_record(int sq);
    int tag;
    tag = -1;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (t_state[t] == T_FREE && t_reaped[t]) begin
        tag = t;
        break;
      end
    end
    if (tag < 0) return;
    t_gen[tag]++;
    t_state[tag] = T_WAIT;
    t_reaped[tag] = 1'b0;
    t_sqid[tag] = sq;
    t_lsqid[tag] = QID_W'($urandom);
    t_cqid[tag] = sq_cq[sq];
    t_cid[tag] = 16'((t_gen[tag] << TAG_W) | tag);
    t_status[tag] = STATUS_W'($urandom);
    t_dw0[tag] = $urandom;
    t_dw1[tag] = $urandom;
    t_due[tag] = chance(due_pct);
    t_late[tag] = t_due[tag] && chance(late_pct);
    fresh_q.push_back(tag);
    generated++;
  endtask

  task automatic host_reap(int q);
    int tag;
    if (mem_phase[q][host_head[q]] !== host_phase[q]) return;
    tag = int'(mem_cid[q][host_head[q]][TAG_W-1:0]);
    if (t_cid[tag] !== mem_cid[q][host_head[q]] || t_reaped[tag])
      fail($sformatf("CQ %0d: host reaps a stale or duplicate entry at slot %0d", q, host_head[q]));
    else t_reaped[tag] = 1'b1;
    if (host_head[q] == int'(cfg_size[q])) host_phase[q] = !host_phase[q];
    host_head[q] = inc_slot(host_head[q], q);
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      // back end
      if (gen_on && generated < gen_budget && chance(gen_pct) && gen_sqs.size() > 0)
        new_record(gen_sqs[$urandom_range(gen_sqs.size()-1)]);

      // nd_tags presents replays ahead of fresh records
      if (!p_valid) begin
        if (rpl_q.size() > 0 && rpl_due[0] <= cycle) begin
          p_tag = rpl_q.pop_front();
          t_due[p_tag] = 1'b0;
          t_late[p_tag] = 1'b0;
          void'(rpl_due.pop_front());
          p_replay = 1'b1;
          p_valid  = 1'b1;
        end else if (rpl_q.size() == 0 && fresh_q.size() > 0 && chance(present_pct)) begin
          p_tag = fresh_q.pop_front();
          t_shown[p_tag] = cycle;
          p_replay = 1'b0;
          p_valid = 1'b1;
        end
      end
      tags_rec_valid = p_valid;
      tags_rec_replay = p_valid ? p_replay : 1'($urandom);
      tags_rec_due = p_valid ? !p_replay && t_due[p_tag] : 1'($urandom);
      tags_rec_late = p_valid ? !p_replay && t_late[p_tag] : 1'($urandom);
      tags_rec_tag = p_valid ? TAG_W'(p_tag) : TAG_W'($urandom);
      tags_rec_sqid = p_valid ? QID_W'(t_sqid[p_tag]) : QID_W'($urandom);
      tags_rec_cqid = p_valid ? QID_W'(t_cqid[p_tag]) : QID_W'($urandom);
      tags_rec_cid = p_valid ? t_cid[p_tag] : 16'($urandom);
      tags_rec_status = p_valid ? t_status[p_tag] : STATUS_W'($urandom);
      tags_rec_dw0 = p_valid ? t_dw0[p_tag] : $urandom;
      tags_rec_dw1 = p_valid ? t_dw1[p_tag] : $urandom;
      tags_rec_local_sqid = p_valid ? t_lsqid[p_tag] : QID_W'($urandom);

      cq_rpl_ready = (rpl_mode == 2) || (rpl_mode == 0 && chance(rpl_pct));
      cq_awready = chance(aw_pct);
      cq_wready = chance(w_pct);

      // B responses in order
      cq_bvalid = 1'b0;
      cq_bresp = AXI_RESP_OKAY;
      if (b_tag_q.size() > 0 && b_due_q[0] <= cycle) begin
        b_pending_tag = b_tag_q.pop_front();
        void'(b_due_q.pop_front());
        b_pending_err = b_err_q.pop_front();
        cq_bvalid = 1'b1;
        cq_bresp = b_pending_err ? (chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR) : AXI_RESP_OKAY;
      end

      // host consumer and its head doorbells, one commit per cycle
      for (int q = 0; q < NUM_Q; q++) begin
        if (chance(reap_pct)) host_reap(q);
      end
      regs_db_cq_wr = 1'b0;
      regs_db_wr_qid = QID_W'($urandom);
      regs_db_wr_value = QPTR_W'($urandom);
      if (db_req) begin
        regs_db_cq_wr = 1'b1;
        regs_db_wr_qid = QID_W'(db_req_q);
        regs_db_wr_value = QPTR_W'(db_req_value);
        db_req = 1'b0;
      end else if (chance(db_pct)) begin
        int q;
        q = $urandom_range(NUM_Q - 1);
        if (!withhold[q] && host_head[q] != rel_head[q]) begin
          // any released position up to the consumer head, so doorbells batch
          int value;
          value = rel_head[q];
          do value = inc_slot(value, q); while (value != host_head[q] && chance(50));
          regs_db_cq_wr = 1'b1;
          regs_db_wr_qid = QID_W'(q);
          regs_db_wr_value = QPTR_W'(value);
        end
      end
    end
  end

  // -------------------------------------------------------------------------
  // phases

  task automatic setup(int sizes[NUM_Q]);
    rst_n = 1'b0;
    ctl_clear = 1'b0;
    ctl_discard = 1'b0;
    ctl_func_stop = '0;
    stop_d1 = '0;
    stop_d2 = '0;
    aw_waiting = 1'b0;
    work_d1 = '0;
    work_d2 = '0;
    work_d3 = '0;
    tags_rec_valid = 1'b0;
    cq_rpl_ready = 1'b0;
    cq_awready = 1'b0;
    cq_wready = 1'b0;
    cq_bvalid = 1'b0;
    cq_bresp = AXI_RESP_OKAY;
    regs_db_cq_wr = 1'b0;
    regs_db_wr_qid = '0;
    regs_db_wr_value = '0;
    p_valid = 1'b0;
    db_req = 1'b0;
    fresh_q.delete();
    rpl_q.delete();
    rpl_due.delete();
    aw_q.delete();
    aw_cycle.delete();
    w_data_q.delete();
    w_strb_q.delete();
    b_tag_q.delete();
    b_due_q.delete();
    b_err_q.delete();
    exp_free_tag.delete();
    exp_free_due.delete();
    exp_irq_vec.delete();
    exp_irq_due.delete();
    exp_err_tag.delete();
    exp_err_due.delete();
    generated = 0;
    accepts = 0;
    replays = 0;
    max_parked = 0;
    completed = 0;
    discarded = 0;
    posted = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      t_state[t]  = T_FREE;
      t_reaped[t] = 1'b1;
      t_due[t]    = 1'b0;
      t_late[t]   = 1'b0;
    end
    due_pct  = 50;
    late_pct = 30;
    for (int q = 0; q < NUM_Q; q++) begin
      cfg_size[q] = QPTR_W'(sizes[q] - 1);
      cfg_ien[q] = 1'($urandom);
      cfg_vec[q] = VEC_W'(q * 7 + 3);
      cfg_owner[q] = (q == 0) ? FUNC_PF : FUNC_W'($urandom_range(NUM_VF, 0));
      ctx_head[q] = '0;
      ctx_tail[q] = '0;
      ctx_phase[q] = 1'b1;
      exp_tail[q] = 0;
      exp_phase[q] = 1'b1;
      tw_tail[q] = 0;
      tw_phase[q] = 1'b1;
      host_head[q] = 0;
      host_phase[q] = 1'b1;
      rel_head[q] = 0;
      withhold[q] = 1'b0;
      arrival[q].delete();
      for (int s = 0; s < MAXE; s++) begin
        // new CQ memory: random bytes with a cleared phase bit
        mem_phase[q][s] = 1'b0;
        mem_cid[q][s] = 16'($urandom);
        owned[q][s] = 1'b0;
      end
    end
    for (int s = 0; s < NSQ; s++) begin
      sq_cq[s] = s % NUM_Q;
      sq_chead[s] = 16'($urandom);
    end
    gen_on = 1'b0;
    gen_budget = 0;
    gen_pct = 0;
    gen_sqs.delete();
    present_pct = 100;
    aw_pct = 100;
    w_pct = 100;
    rpl_pct = 100;
    rpl_mode = 0;
    b_lat_min = 1;
    b_lat_max = 1;
    err_pct = 0;
    reap_pct = 0;
    db_pct = 0;
    check_latency = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_done(string name, int limit);
    int start;
    start = cycle;
    while (!(completed == generated && fresh_q.size() == 0 && !p_valid)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "%s: %0d of %0d completions after %0d cycles", name, completed, generated, limit));
        return;
      end
    end
    repeat (4) @(posedge clk);
    if (!cq_idle || cq_busy != 0 || cq_func_busy != 0)
      fail($sformatf("%s: not idle at the end", name));
    $display("%s: %0d records, %0d posted, %0d discarded, %0d replays, %0d parked at most", name,
             generated, posted, discarded, replays, max_parked);
  endtask

  // idle pipeline: CQE AW within four cycles of the record
  task automatic phase_latency();
    int sizes[NUM_Q];
    foreach (sizes[q]) sizes[q] = 8;
    setup(sizes);
    check_latency = 1'b1;
    max_latency = 0;
    reap_pct = 100;
    db_pct = 100;
    for (int i = 0; i < 6; i++) begin
      @(negedge clk);
      new_record(i % NSQ);
      repeat (12) @(posedge clk);
    end
    wait_done("latency", 200);
    $display("latency: record to CQE AW %0d cycles, idle", max_latency);
  endtask

  // CQE addresses keep going out while the W channel is stalled
  task automatic phase_w_stall();
    int sizes[NUM_Q];
    foreach (sizes[q]) sizes[q] = 8;
    setup(sizes);
    check_latency = 1'b1;
    max_latency = 0;
    reap_pct = 100;
    db_pct = 100;
    w_pct = 0;
    for (int i = 0; i < 6; i++) begin
      @(negedge clk);
      new_record(i % 2 + 1);
      repeat (2) @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (aw_q.size() != 6) fail($sformatf("w stall: %0d of 6 CQE AWs without W", aw_q.size()));
    w_pct = 100;
    wait_done("w stall", 300);
    $display("w stall: record to CQE AW %0d cycles with W stalled", max_latency);
  endtask

  // back-to-back records on one CQ see each other's tail
  task automatic phase_burst();
    int sizes[NUM_Q];
    foreach (sizes[q]) sizes[q] = 8;
    setup(sizes);
    reap_pct = 100;
    db_pct   = 30;
    for (int i = 0; i < 24; i++) begin
      @(negedge clk);
      new_record((i / 6) % 2 == 0 ? 1 : 2);
    end
    wait_done("burst", 2000);
  endtask

  // records to different CQs with room are taken one per cycle
  task automatic phase_rate();
    int sizes[NUM_Q];
    foreach (sizes[q]) sizes[q] = 8;
    setup(sizes);
    reap_pct = 100;
    db_pct   = 100;
    for (int i = 0; i < 4 * NUM_Q; i++) new_record(i % NUM_Q);
    wait_done("rate", 500);
    if (accepts != 4 * NUM_Q || last_accept - first_accept != accepts - 1)
      fail($sformatf(
           "rate: %0d records taken in %0d cycles", accepts, last_accept - first_accept + 1));
    $display("rate: %0d records to %0d CQs taken in %0d cycles", accepts, NUM_Q,
             last_accept - first_accept + 1);
  endtask

  // Head doorbell at every cycle offset against a record on a full 2-entry
  // CQ. The host has reaped the one posted entry and not yet released it.
  task automatic phase_db_offsets();
    int sizes[NUM_Q];
    foreach (sizes[q]) sizes[q] = 2;
    setup(sizes);
    @(negedge clk);
    new_record(1);
    wait_done("offsets prologue", 200);
    for (int offset = -4; offset <= 12; offset++) begin
      int done_before;
      host_reap(1);
      done_before = completed;
      @(negedge clk);
      if (offset <= 0) begin
        db_req = 1'b1;
        db_req_q = 1;
        db_req_value = host_head[1];
        repeat (-offset) @(negedge clk);
        new_record(1);
      end else begin
        new_record(1);
        repeat (offset) @(negedge clk);
        db_req = 1'b1;
        db_req_q = 1;
        db_req_value = host_head[1];
      end
      wait_done($sformatf("doorbell offset %0d", offset), 60);
      if (completed != done_before + 1)
        fail($sformatf("doorbell offset %0d: completion lost", offset));
    end
  endtask

  // A fresh record parks in the cycle the drain pops the last parked tag of
  // its CQ. The replay request is held until the chosen cycle.
  task automatic phase_pop_append();
    int sizes[NUM_Q];
    foreach (sizes[q]) sizes[q] = 2;
    for (int offset = 0; offset <= 6; offset++) begin
      setup(sizes);
      rpl_mode = 1;
      @(negedge clk);
      new_record(1);
      wait_done("pop-append prologue", 200);
      host_reap(1);
      @(negedge clk);
      new_record(1);
      repeat (8) @(negedge clk);
      db_req = 1'b1;
      db_req_q = 1;
      db_req_value = host_head[1];
      repeat (3) @(negedge clk);
      if (!cq_rpl_valid) fail("pop-append: no replay request after the doorbell");
      new_record(1);
      repeat (offset) @(negedge clk);
      rpl_mode = 2;
      reap_pct = 100;
      db_pct   = 100;
      wait_done($sformatf("pop-append offset %0d", offset), 300);
    end
  endtask

  // 2-entry CQ shared by three SQs; the host withholds its head doorbell for
  // long stretches, so completions park until the tags run out
  task automatic phase_withhold();
    int sizes [NUM_Q];
    int start;
    foreach (sizes[q]) sizes[q] = 2;
    setup(sizes);
    for (int s = 1; s <= 3 && s < NSQ; s++) sq_cq[s] = 1;
    sq_cq[0] = 1;
    gen_sqs = '{0, 1, 2, 3};
    gen_on = 1'b1;
    gen_budget = 200;
    gen_pct = 60;
    reap_pct = 80;
    db_pct = 50;
    rpl_pct = 70;
    b_lat_min = 1;
    b_lat_max = 30;
    aw_pct = 70;
    w_pct = 70;
    start = cycle;
    while (completed < gen_budget && cycle - start < 200000) begin
      withhold[1] = 1'b1;
      repeat ($urandom_range(600, 100)) @(posedge clk);
      withhold[1] = 1'b0;
      repeat ($urandom_range(200, 20)) @(posedge clk);
    end
    wait_done("withhold", 20000);
    if (generated != 200) fail($sformatf("withhold: %0d records generated", generated));
  endtask

  // random traffic on every CQ with back-pressure, B latency and SLVERR
  task automatic phase_random(int count, int errors_pct, int stop_after = 0);
    int sizes [NUM_Q];
    int start;
    for (int q = 0; q < NUM_Q; q++) sizes[q] = $urandom_range(MAXE, 2);
    setup(sizes);
    for (int s = 0; s < NSQ; s++) begin
      sq_cq[s] = $urandom_range(NUM_Q - 1);
      gen_sqs.push_back(s);
    end
    gen_on = 1'b1;
    gen_budget = count;
    gen_pct = $urandom_range(90, 20);
    present_pct = $urandom_range(100, 40);
    reap_pct = $urandom_range(90, 10);
    db_pct = $urandom_range(80, 5);
    rpl_pct = $urandom_range(100, 30);
    aw_pct = $urandom_range(100, 30);
    w_pct = $urandom_range(100, 30);
    b_lat_min = 1;
    b_lat_max = $urandom_range(60, 2);
    err_pct = errors_pct;
    start = cycle;
    while (completed < count && cycle - start < 100000 &&
           (stop_after == 0 || cycle - start < stop_after)) begin
      int q;
      q = $urandom_range(NUM_Q - 1);
      withhold[q] = chance(30);
      repeat ($urandom_range(300, 20)) @(posedge clk);
    end
    foreach (withhold[q]) withhold[q] = 1'b0;
    if (stop_after > 0) begin
      // the next phase resets the engine in the middle of this traffic
      $display("random: reset with %0d of %0d records complete", completed, generated);
      return;
    end
    wait_done("random", 20000);
  endtask

  // discard while tags are parked and CQE writes are in flight
  task automatic phase_discard();
    int sizes[NUM_Q];
    foreach (sizes[q]) sizes[q] = 2;
    setup(sizes);
    gen_sqs = '{0, 1, 2, 3};
    gen_on = 1'b1;
    gen_budget = 60;
    gen_pct = 70;
    reap_pct = 50;
    db_pct = 10;
    b_lat_max = 40;
    aw_pct = 60;
    for (int q = 0; q < NUM_Q; q++) withhold[q] = 1'b1;
    repeat (300) @(posedge clk);
    ctl_discard = 1'b1;
    gen_budget  = generated;
    wait_done("discard", 5000);
    if (discarded == 0) fail("discard: no tag was discarded");
    ctl_discard = 1'b0;
    @(negedge clk);
    ctl_clear = 1'b1;
    @(negedge clk);
    ctl_clear = 1'b0;
    repeat (2) @(posedge clk);
    if (!cq_idle || cq_busy != 0) fail("discard: not idle after the clear");
  endtask

  // Owners for the stop phases: CQ 0 is the PF's, the I/O CQs go to VFs 1,
  // 2 and 3 in turn, so VF 1 owns two CQs when there are four.
  task automatic stop_owners();
    for (int q = 1; q < NUM_Q; q++) cfg_owner[q] = FUNC_W'((q - 1) % 3 + 1);
  endtask

  function automatic bit func_clear(int f);
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (t_state[t] != T_FREE && t_state[t] != T_WAIT && owner_of_tag(t) == f) return 0;
    end
    return 1;
  endfunction

  // Random traffic on every CQ while the host withholds the heads of the
  // stopped functions' CQs, so their tags park. The functions in stop_at
  // are stopped at their cycles, the others run on and must complete
  // normally. The withheld heads are never released, so only the stop can
  // free those tags.
  task automatic phase_stop(string name, int stop_func[$], int stop_at[$], int count);
    int sizes[NUM_Q];
    int start;
    int freed_before;
    for (int q = 0; q < NUM_Q; q++) sizes[q] = $urandom_range(4, 2);
    setup(sizes);
    stop_owners();
    for (int sq = 0; sq < NSQ; sq++) begin
      sq_cq[sq] = sq % NUM_Q;
      gen_sqs.push_back(sq);
    end
    gen_on = 1'b1;
    gen_budget = count;
    gen_pct = $urandom_range(90, 40);
    present_pct = $urandom_range(100, 50);
    reap_pct = 70;
    db_pct = 50;
    rpl_pct = $urandom_range(100, 40);
    aw_pct = $urandom_range(100, 30);
    w_pct = $urandom_range(100, 40);
    b_lat_max = $urandom_range(30, 2);
    for (int q = 1; q < NUM_Q; q++) begin
      foreach (stop_func[i]) if (int'(cfg_owner[q]) == stop_func[i]) withhold[q] = 1'b1;
    end
    freed_before = stop_freed;
    start = cycle;
    foreach (stop_func[i]) begin
      while (cycle - start < stop_at[i]) @(negedge clk);
      ctl_func_stop[stop_func[i]] = 1'b1;
    end
    wait_done(name, 20000);
    foreach (stop_func[i]) begin
      if (!func_clear(stop_func[i]))
        fail($sformatf("%s: function %0d keeps work", name, stop_func[i]));
    end
    if (stop_freed == freed_before) fail($sformatf("%s: no record freed by the stop", name));
  endtask

  // Parked CQEs of a function behind a head the host never releases, on a
  // 2-entry CQ, and then its stop. Every parked tag must come back as a
  // replay and be freed without a CQE.
  task automatic phase_stop_parked();
    int sizes[NUM_Q];
    int replays_before;
    int freed_before;
    foreach (sizes[q]) sizes[q] = 2;
    setup(sizes);
    stop_owners();
    withhold[1] = 1'b1;
    reap_pct = 100;
    for (int i = 0; i < 20 && i < NUM_TAGS - 4; i++) begin
      @(negedge clk);
      new_record(1);
    end
    repeat (200) @(posedge clk);
    if (arrival[1].size() < 10)
      fail($sformatf("stop parked: only %0d CQEs parked on CQ 1", arrival[1].size()));
    replays_before = replays;
    freed_before   = stop_freed;
    @(negedge clk);
    ctl_func_stop[cfg_owner[1]] = 1'b1;
    wait_done("stop parked", 2000);
    if (stop_freed - freed_before < 19 || replays - replays_before < 19)
      fail($sformatf(
           "stop parked: %0d freed by the stop, %0d replays",
           stop_freed - freed_before,
           replays - replays_before
           ));
  endtask

  // One record of a VF at a time, its stop raised at each offset from the
  // record, so that it meets the record in every stage and in the cycle of
  // its decision. With a slow AW channel the record also waits in C3.
  task automatic phase_stop_offsets();
    int sizes[NUM_Q];
    foreach (sizes[q]) sizes[q] = 8;
    for (int slow = 0; slow < 2; slow++) begin
      for (int offset = 0; offset <= 10; offset++) begin
        setup(sizes);
        stop_owners();
        reap_pct = 100;
        db_pct   = 100;
        aw_pct   = slow ? 20 : 100;
        @(negedge clk);
        new_record(1);
        new_record(2);
        repeat (offset) @(negedge clk);
        ctl_func_stop[cfg_owner[1]] = 1'b1;
        wait_done($sformatf("stop offset %0d%s", offset, slow ? " slow AW" : ""), 300);
      end
    end
  endtask

  initial begin
    errors = 0;
    stop_freed = 0;
    stop_decisions = 0;
    stop_c3_drops = 0;
    stop_aw_shown = 0;
    busy_checks = 0;
    due_checks = 0;
    late_checks = 0;
    marked_checks = 0;
    phase_latency();
    phase_w_stall();
    phase_burst();
    phase_rate();
    phase_db_offsets();
    phase_pop_append();
    phase_withhold();
    phase_random(800, 0);
    phase_random(400, 3);
    phase_random(400, 0, 150);
    phase_latency();
    phase_discard();
    if (NUM_VF >= 3) begin
      phase_stop_offsets();
      phase_stop_parked();
      phase_stop("stop one", '{1}, '{300}, 600);
      phase_stop("stop two at once", '{1, 2}, '{250, 250}, 600);
      phase_stop("stop three", '{2, 3, 1}, '{100, 180, 181}, 600);
      $display(
          "stop: %0d records freed by a stop, %0d decisions in the cycle of a stop, %0d C3 drops",
          stop_freed, stop_decisions, stop_c3_drops);
      $display("stop: %0d CQE addresses shown before the stop and taken after it", stop_aw_shown);
      if (stop_decisions == 0 || stop_c3_drops == 0)
        fail("stop: no decision met the stop, or no CQE address was withdrawn in C3");
    end
    $display("busy: %0d function busy checks", busy_checks);
    phase_latency();
    $display("slack: %0d due records on AW, %0d of them late, %0d marked late by nd_tags",
             due_checks, late_checks, marked_checks);
    if (due_checks == 0 || late_checks == 0 || marked_checks == 0)
      fail("slack: no due record, none late, or none marked late, on AW");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "watchdog: the test did not finish");
  end

endmodule
