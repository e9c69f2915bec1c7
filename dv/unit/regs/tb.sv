// nd_regs unit test: BAR0 registers and reset, doorbell checks against a
// queue context model, MSI-X table and PBA, and the firmware map with its
// mailbox, event queue, transfers and data buffer

module tb;

  parameter int NUM_IOQ = 128;
  parameter int NUM_TAGS = 1024;
  parameter int NUM_RD = 48;
  parameter int NUM_VF = 32;
  parameter int DB_BATCHES = 60;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_regmap.vh"

  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  int cycle = 0;
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
  end

  task automatic check(input bit ok, input string what);
    if (!ok) begin
      $error("%s", what);
      errors++;
    end
  endtask

  // ports
  logic bar_awvalid, bar_awready, bar_wvalid, bar_wready, bar_bvalid, bar_bready;
  logic bar_arvalid, bar_arready, bar_rvalid, bar_rready;
  logic [REG_ADDR_W-1:0] bar_awaddr, bar_araddr;
  logic [31:0] bar_wdata, bar_rdata;
  logic [3:0] bar_wstrb;
  logic [1:0] bar_bresp, bar_rresp;
  logic fw_awvalid, fw_awready, fw_wvalid, fw_wready, fw_bvalid, fw_bready;
  logic fw_arvalid, fw_arready, fw_rvalid, fw_rready;
  logic [FW_ADDR_W-1:0] fw_awaddr, fw_araddr;
  logic [31:0] fw_wdata, fw_rdata;
  logic [3:0] fw_wstrb;
  logic [1:0] fw_bresp, fw_rresp;
  logic fw_irq;
  logic [31:0] regs_cc, regs_aqa;
  logic [ADDR_W-1:0] regs_asq, regs_acq;
  logic regs_shn_ack;
  logic ctl_csts_rdy = 1'b0;
  logic ctl_csts_cfs = 1'b0;
  logic [1:0] ctl_csts_shst = 2'd0;
  logic ctl_fw_shn_req = 1'b0;
  logic ctl_fw_rst_req = 1'b0;
  logic regs_db_lk_valid, regs_db_lk_cq;
  logic [QID_W-1:0] regs_db_lk_qid;
  logic qctx_db_exists;
  logic qctx_db_value_ok;
  logic [QPTR_W-1:0] regs_db_lk_value;
  logic regs_db_sq_wr, regs_db_cq_wr;
  logic [ QID_W-1:0] regs_db_wr_qid;
  logic [QPTR_W-1:0] regs_db_wr_value;
  logic regs_qc_valid, regs_qc_cq, regs_qc_ien;
  logic [QID_W-1:0] regs_qc_qid, regs_qc_cqid;
  logic [ADDR_W-1:0] regs_qc_base;
  logic [QPTR_W-1:0] regs_qc_size;
  logic [ CLS_W-1:0] regs_qc_class;
  logic [ VEC_W-1:0] regs_qc_vec;
  logic regs_qdel_valid, regs_qdel_cq;
  logic regs_qdel_ready = 1'b0;
  logic [QID_W-1:0] regs_qdel_qid;
  logic ctl_qdel_done_valid = 1'b0;
  logic ctl_qdel_done_cq = 1'b0;
  logic [QID_W-1:0] ctl_qdel_done_qid = '0;
  logic [2:0] regs_arb_ab;
  logic [7:0] regs_arb_hpw, regs_arb_mpw, regs_arb_lpw;
  logic [NS_MAX-1:0] regs_ns_active;
  logic regs_coal_wr_valid, regs_coal_cd;
  logic [VEC_W-1:0] regs_coal_vec;
  logic [7:0] regs_coal_thr, regs_coal_time;
  logic regs_abort_valid, regs_abort_by_cid;
  logic regs_abort_ready = 1'b0;
  logic [QID_W-1:0] regs_abort_sqid;
  logic [15:0] regs_abort_cid;
  logic tags_mb_valid = 1'b0;
  logic tags_mb_ready;
  logic [TAG_W-1:0] tags_mb_tag = '0;
  logic [QID_W-1:0] tags_mb_sqid = '0;
  logic [SQE_W-1:0] tags_mb_sqe = '0;
  logic regs_post_valid;
  logic regs_post_ready = 1'b0;
  logic [TAG_W-1:0] regs_post_tag;
  logic [31:0] regs_post_dw0, regs_post_dw1;
  logic [STATUS_W-1:0] regs_post_status;
  logic regs_xfer_start_valid, regs_xfer_start_d2h;
  logic [TAG_W-1:0] regs_xfer_start_tag;
  logic regs_pwl_valid, regs_pwl_sgl;
  logic regs_pwl_ready = 1'b0;
  logic [TAG_W-1:0] regs_pwl_tag;
  logic [DPTR_W-1:0] regs_pwl_dptr;
  logic [LEN_W-1:0] regs_pwl_len;
  logic regs_rjob_valid;
  logic regs_rjob_ready = 1'b0;
  logic [TAG_W-1:0] regs_rjob_tag;
  logic [LEN_W-1:0] regs_rjob_len;
  logic [FWB_OFF_W-1:0] regs_rjob_off;
  logic regs_fws_tvalid, regs_fws_tlast;
  logic regs_fws_tready = 1'b0;
  logic [DATA_W-1:0] regs_fws_tdata;
  logic [TAG_W-1:0] regs_fws_tid;
  logic rdma_fwb_wr_valid = 1'b0;
  logic [FWB_ADDR_W-1:0] rdma_fwb_wr_addr = '0;
  logic [DATA_W-1:0] rdma_fwb_wr_data = '0;
  logic [STRB_W-1:0] rdma_fwb_wr_strb = '0;
  logic rdma_fin_valid = 1'b0;
  logic [TAG_W-1:0] rdma_fin_tag = '0;
  logic rdma_fin_fw = 1'b0;
  logic rdma_fin_err = 1'b0;
  logic [SC_W-1:0] rdma_fin_sc = '0;
  logic wdma_fin_valid = 1'b0;
  logic [TAG_W-1:0] wdma_fin_tag = '0;
  logic wdma_fin_fw = 1'b0;
  logic wdma_fin_err = 1'b0;
  logic [SC_W-1:0] wdma_fin_sc = '0;
  // function ports
  logic [AXI_USER_W-1:0] bar_awuser = '0;
  logic [AXI_USER_W-1:0] bar_aruser = '0;
  logic [NUM_FUNC-1:0] ctl_func_rdy = '0;
  logic [NUM_FUNC-1:0] ctl_func_cfs = '0;
  logic [NUM_FUNC*2-1:0] ctl_func_shst = '0;
  logic ctl_drain_busy = 1'b0;
  logic ctl_vf_cfg_rd_valid = 1'b0;
  logic [FUNC_W-1:0] ctl_vf_cfg_rd_func = '0;
  logic [31:0] regs_vf_cfg_cc, regs_vf_cfg_aqa;
  logic [ADDR_W-1:0] regs_vf_cfg_asq, regs_vf_cfg_acq;
  logic [NUM_FUNC*QID_W-1:0] regs_func_qbase, regs_func_qcount;
  logic [NUM_FUNC*VEC_W-1:0] regs_func_vbase, regs_func_vcount;
  logic [NUM_FUNC*TAG_QUOTA_W-1:0] regs_func_tag_quota;
  logic [NUM_FUNC*NS_ATTACH_W-1:0] regs_func_ns_attach;
  logic [NUM_FUNC-1:0] regs_func_online, regs_func_cc_en;
  logic regs_func_barrier_valid;
  logic [FUNC_W-1:0] regs_func_barrier_func;
  logic [NUM_FUNC-1:0] tags_func_barrier = '1;
  logic [FUNC_W-1:0] regs_db_lk_func;
  logic [FUNC_W-1:0] regs_qc_owner;
  logic [QID_W-1:0] regs_qc_local_qid;
  logic [NUM_Q-1:0] qctx_vec_bound = '0;
  logic [FUNC_W-1:0] tags_mb_func = '0;
  logic [QID_W-1:0] tags_mb_local_sqid = '0;
  logic regs_xfer_func_rd_valid;
  logic regs_xfer_func_rd_ready = 1'b1;
  logic [TAG_W-1:0] regs_xfer_func_rd_tag;
  logic tags_xfer_func_valid = 1'b0;
  logic [FUNC_W-1:0] tags_xfer_func = '0;
  logic [FUNC_W-1:0] regs_pwl_func, regs_rjob_func;
  logic [FUNC_W-1:0] regs_tbl_rd_func;
  logic [NUM_Q-1:0] regs_vec_clear;
  logic [NUM_FUNC-1:0] pcie_msix_enable = '1;
  logic [NUM_FUNC-1:0] pcie_msix_func_mask = '0;
  logic irq_tbl_rd_valid = 1'b0;
  logic [VEC_W-1:0] irq_tbl_rd_vec = '0;
  logic [ADDR_W-1:0] regs_tbl_rd_addr;
  logic [31:0] regs_tbl_rd_data;
  logic [NUM_Q-1:0] regs_msix_mask;
  logic [NUM_Q-1:0] irq_pba = '0;
  // function reset ports
  logic [NUM_FUNC-1:0] ctl_func_stop = '0;
  logic [NUM_FUNC-1:0] ctl_func_rst_take;
  logic [NUM_FUNC-1:0] ctl_func_rip = '0;
  logic [NUM_FUNC-1:0] ctl_func_flr = '0;
  logic ctl_func_clear_valid = 1'b0;
  logic [FUNC_W-1:0] ctl_func_clear_func = '0;
  logic ctl_func_clear_flr = 1'b0;
  logic ctl_func_clear_regs = 1'b0;
  logic ctl_func_clear_offline = 1'b0;
  logic regs_func_rst_valid;
  logic [FUNC_W-1:0] regs_func_rst_func;
  logic sqfetch_ev_valid = 1'b0;
  logic tags_ev_valid = 1'b0;
  logic cq_ev_valid = 1'b0;
  logic irq_ev_valid = 1'b0;
  logic [EV_W-1:0] sqfetch_ev_data = '0;
  logic [EV_W-1:0] tags_ev_data = '0;
  logic [EV_W-1:0] cq_ev_data = '0;
  logic [EV_W-1:0] irq_ev_data = '0;

  nd_regs #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) dut (
      .*
  );

  axil_master #(
      .AW(REG_ADDR_W)
  ) bar (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(bar_awvalid),
      .awready(bar_awready),
      .awaddr (bar_awaddr),
      .wvalid (bar_wvalid),
      .wready (bar_wready),
      .wdata  (bar_wdata),
      .wstrb  (bar_wstrb),
      .bvalid (bar_bvalid),
      .bready (bar_bready),
      .bresp  (bar_bresp),
      .arvalid(bar_arvalid),
      .arready(bar_arready),
      .araddr (bar_araddr),
      .rvalid (bar_rvalid),
      .rready (bar_rready),
      .rdata  (bar_rdata),
      .rresp  (bar_rresp)
  );

  axil_master #(
      .AW(FW_ADDR_W)
  ) fw (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(fw_awvalid),
      .awready(fw_awready),
      .awaddr (fw_awaddr),
      .wvalid (fw_wvalid),
      .wready (fw_wready),
      .wdata  (fw_wdata),
      .wstrb  (fw_wstrb),
      .bvalid (fw_bvalid),
      .bready (fw_bready),
      .bresp  (fw_bresp),
      .arvalid(fw_arvalid),
      .arready(fw_arready),
      .araddr (fw_araddr),
      .rvalid (fw_rvalid),
      .rready (fw_rready),
      .rdata  (fw_rdata),
      .rresp  (fw_rresp)
  );

  task automatic bar_expect(input logic [REG_ADDR_W-1:0] addr, input logic [31:0] value);
    logic [31:0] data;
    bar.read(addr, data);
    check(data === value, $sformatf("BAR0 0x%04h read 0x%08h, expected 0x%08h", addr, data, value));
  endtask

  task automatic fw_expect(input logic [FW_ADDR_W-1:0] addr, input logic [31:0] value);
    logic [31:0] data;
    fw.read(addr, data);
    check(data === value, $sformatf("fw 0x%04h read 0x%08h, expected 0x%08h", addr, data, value));
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------
  // queue context model: commits land at the clock edge, and a lookup
  // answers in the next cycle with every commit up to its own cycle
  logic sq_exists[NUM_Q];
  logic cq_exists[NUM_Q];
  logic [15:0] sq_size[NUM_Q];
  logic [15:0] cq_size[NUM_Q];
  logic [15:0] ctx_sq_tail[NUM_Q];
  logic [15:0] ctx_cq_head[NUM_Q];
  logic [15:0] cq_tail[NUM_Q];
  int pair_owner[NUM_Q];

  typedef struct {
    bit cq;
    int qid;
    int value;
  } commit_t;
  commit_t seen_commits[$];

  always @(posedge clk) begin
    if (rst_n) begin
      check(!(regs_db_sq_wr && regs_db_cq_wr), "SQ and CQ doorbell commit in one cycle");
      if (regs_db_sq_wr) begin
        ctx_sq_tail[regs_db_wr_qid] = regs_db_wr_value;
        seen_commits.push_back('{0, regs_db_wr_qid, regs_db_wr_value});
      end
      if (regs_db_cq_wr) begin
        ctx_cq_head[regs_db_wr_qid] = regs_db_wr_value;
        seen_commits.push_back('{1, regs_db_wr_qid, regs_db_wr_value});
      end
    end
    if (regs_db_lk_valid) begin
      check(regs_db_lk_qid <= NUM_IOQ, "lookup of a queue past NUM_IOQ");
      qctx_db_exists   <= (regs_db_lk_cq ? cq_exists[regs_db_lk_qid] : sq_exists[regs_db_lk_qid]) &&
          (pair_owner[regs_db_lk_qid] == int'(regs_db_lk_func));
      qctx_db_value_ok <= db_value_ok(regs_db_lk_cq, regs_db_lk_qid, regs_db_lk_value);
    end else begin
      // noise outside the answer cycle
      qctx_db_exists   <= 1'($urandom);
      qctx_db_value_ok <= 1'($urandom);
    end
  end

  // The value checks that nd_qctx makes: an SQ tail within the ring, and a
  // CQ head no further along the ring from the old head than the tail.
  function automatic bit db_value_ok(bit cq, int qid, logic [15:0] value);
    int entries = (cq ? cq_size[qid] : sq_size[qid]) + 1;
    int head = ctx_cq_head[qid];
    if (value >= entries) return 0;
    if (!cq) return 1;
    return ((value - head + entries) % entries) <= ((cq_tail[qid] - head + entries) % entries);
  endfunction

  // nd_tags answers a function request in the next cycle from its queue table
  int tag_func[int];
  int func_requests = 0;
  always @(posedge clk) begin
    tags_xfer_func_valid <= regs_xfer_func_rd_valid && regs_xfer_func_rd_ready;
    if (regs_xfer_func_rd_valid && regs_xfer_func_rd_ready) begin
      tags_xfer_func <= FUNC_W'(tag_func.exists(
          regs_xfer_func_rd_tag
      ) ? tag_func[regs_xfer_func_rd_tag] : 0);
      func_requests++;
    end
  end

  // a firmware transfer carries the function of its tag
  always @(posedge clk) begin
    if (rst_n && regs_pwl_valid && regs_pwl_ready) begin
      check(int'(regs_pwl_func) == (tag_func.exists(regs_pwl_tag) ? tag_func[regs_pwl_tag] : 0),
            $sformatf("walker load of tag %0d with function %0d", regs_pwl_tag, regs_pwl_func));
    end
    if (rst_n && regs_rjob_valid && regs_rjob_ready) begin
      check(int'(regs_rjob_func) == (tag_func.exists(regs_rjob_tag) ? tag_func[regs_rjob_tag] : 0),
            $sformatf("H2D job of tag %0d with function %0d", regs_rjob_tag, regs_rjob_func));
    end
  end

  // ---------------------------------------------------------------------
  // doorbell reference: outcome of each write from the rules of the map
  logic [15:0] ref_cq_head[NUM_Q];
  commit_t exp_commits[$];
  logic [63:0] exp_events[$];

  function automatic bit cq_posted(input int head, input int tail, input int value);
    if (tail >= head) return value >= head && value <= tail;
    return value >= head || value <= tail;
  endfunction

  function automatic logic [63:0] db_event(input logic [7:0] code, input int qid, input bit cq,
                                           input int value);
    logic [63:0] word = '0;
    word[63:56] = code;
    word[7:0] = 8'(qid);
    word[8] = cq;
    if (code == EV_DB_VALUE) word[31:16] = 16'(value);
    return word;
  endfunction

  task automatic ring(input int y, input bit cq, input int value);
    int size;
    bit exists;
    bit ok = 1'b1;
    logic [63:0] ev;
    if (!ctl_csts_rdy || y > NUM_IOQ) begin
      ok = 0;
      ev = db_event(EV_DB_REG, y, cq, value);
    end else begin
      exists = cq ? cq_exists[y] : sq_exists[y];
      size   = cq ? cq_size[y] : sq_size[y];
      if (!exists) begin
        ok = 0;
        ev = db_event(EV_DB_REG, y, cq, value);
      end else if (value > size || (cq && !cq_posted(ref_cq_head[y], cq_tail[y], value))) begin
        ok = 0;
        ev = db_event(EV_DB_VALUE, y, cq, value);
      end
    end
    if (ok) begin
      exp_commits.push_back('{cq, y, value});
      if (cq) ref_cq_head[y] = 16'(value);
    end else begin
      exp_events.push_back(ev);
    end
    bar.write(14'(BAR_DB_BASE + 8 * y + (cq ? 4 : 0)), 32'(value) | ($urandom & 32'hFFFF_0000));
  endtask

  // read the event queue empty and compare with the expected events
  task automatic drain_events(input string what);
    logic [31:0] status, low, high;
    int count;
    wait_cycles(4);
    fw.read(FW_EV_STATUS, status);
    count = status[FW_EV_COUNT_LSB+:FW_EV_COUNT_W];
    check(count == exp_events.size(), $sformatf(
          "%s: %0d events, expected %0d", what, count, exp_events.size()));
    check(!status[FW_EV_OVF_BIT], $sformatf("%s: event overflow", what));
    for (int i = 0; i < count; i++) begin
      fw.read(FW_EV_LO, low);
      fw.read(FW_EV_HI, high);
      fw.write_wait(FW_EV_POP, 32'd0);
      if (exp_events.size() != 0) begin
        check({high, low} == exp_events[0], $sformatf(
              "%s: event 0x%016h, expected 0x%016h", what, {high, low}, exp_events[0]));
        void'(exp_events.pop_front());
      end
    end
    exp_events.delete();
  endtask

  task automatic check_commits(input string what);
    check(seen_commits.size() == exp_commits.size(), $sformatf(
          "%s: %0d commits, expected %0d", what, seen_commits.size(), exp_commits.size()));
    while (seen_commits.size() != 0 && exp_commits.size() != 0) begin
      commit_t s = seen_commits.pop_front();
      commit_t e = exp_commits.pop_front();
      check(s == e, $sformatf(
            "%s: commit cq %0d q %0d value %0d, expected cq %0d q %0d value %0d",
            what,
            s.cq,
            s.qid,
            s.value,
            e.cq,
            e.qid,
            e.value
            ));
    end
    seen_commits.delete();
    exp_commits.delete();
  endtask

  // random queue set, with full CQ rings and some one-entry gaps
  task automatic setup_queues();
    for (int q = 0; q < NUM_Q; q++) begin
      sq_exists[q] = ($urandom_range(99) < 80);
      cq_exists[q] = ($urandom_range(99) < 80);
      sq_size[q] = ($urandom_range(3) == 0) ? 16'hFFFF : 16'($urandom_range(1, 15));
      cq_size[q] = ($urandom_range(3) == 0) ? 16'hFFFF : 16'($urandom_range(1, 15));
      ctx_sq_tail[q] = 0;
      ctx_cq_head[q] = 0;
      ref_cq_head[q] = 0;
      cq_tail[q] = 0;
    end
  endtask

  // one doorbell value, mostly legal, sometimes past the end
  function automatic int pick_value(input int y, input bit cq);
    int size, span;
    if (y > NUM_IOQ) return $urandom_range(65535);
    size = cq ? cq_size[y] : sq_size[y];
    if ($urandom_range(99) < 15)
      return (size == 65535) ? $urandom_range(65535) : size + 1 + $urandom_range(3);
    if (!cq) return $urandom_range(size);
    span = (cq_tail[y] >= ref_cq_head[y]) ? cq_tail[y] - ref_cq_head[y] :
        cq_tail[y] + size + 1 - ref_cq_head[y];
    if ($urandom_range(99) < 20) return $urandom_range(size);
    return (ref_cq_head[y] + $urandom_range(span)) % (size + 1);
  endfunction

  task automatic test_doorbells();
    int y;
    bit cq;
    setup_queues();
    for (int batch = 0; batch < DB_BATCHES; batch++) begin
      // state between batches: readiness, posted CQ entries, traffic shape
      ctl_csts_rdy = ($urandom_range(99) < 85);
      for (int q = 0; q < NUM_Q; q++) begin
        if (cq_exists[q] && $urandom_range(3) == 0) begin
          cq_tail[q] = 16'((ref_cq_head[q] + $urandom_range(cq_size[q])) % (cq_size[q] + 1));
        end
      end
      bar.gap_pct = (batch % 3 == 0) ? 0 : 30;
      bar.bready_pct = (batch % 3 == 0) ? 100 : 60;
      for (int i = 0; i < 24; i++) begin
        y  = ($urandom_range(99) < 70) ? $urandom_range(3) : $urandom_range(NUM_IOQ + 3);
        cq = $urandom_range(1);
        ring(y, cq, pick_value(y, cq));
      end
      bar.flush();
      drain_events($sformatf("doorbell batch %0d", batch));
      check_commits($sformatf("doorbell batch %0d", batch));
    end
    bar.gap_pct = 0;
    bar.bready_pct = 100;
  endtask

  // A head doorbell to the tail and one back to the old head in the next
  // cycle: the second is only legal if the first was not seen.
  int stall_cycles;
  always @(posedge clk) begin
    if ((bar_awvalid && !bar_awready) || (bar_wvalid && !bar_wready)) stall_cycles++;
  end

  task automatic test_back_to_back();
    int start;
    int n = 0;
    ctl_csts_rdy = 1'b1;
    cq_exists[1] = 1'b1;
    cq_size[1] = 16'd63;
    sq_exists[1] = 1'b1;
    sq_size[1] = 16'd63;
    ref_cq_head[1] = ctx_cq_head[1];
    cq_tail[1] = 16'((ctx_cq_head[1] + 20) % 64);
    bar.gap_pct = 0;
    bar.bready_pct = 100;
    wait_cycles(4);
    stall_cycles = 0;
    start = bar.b_count;
    for (int i = 0; i < 16; i++) begin
      ring(1, 1, cq_tail[1]);
      ring(1, 1, (ref_cq_head[1] + 44) % 64);
      ring(1, 0, $urandom_range(63));
      ring(1, 1, cq_tail[1]);
      n += 4;
    end
    bar.flush();
    check(stall_cycles == 0, $sformatf("back-to-back doorbells stalled %0d cycles", stall_cycles));
    drain_events("back-to-back doorbells");
    check_commits("back-to-back doorbells");
  endtask

  // ---------------------------------------------------------------------
  // BAR0 controller registers
  logic [REG_ADDR_W-1:0] reserved_offsets[] = '{
      14'h0018,
      14'h0020,
      14'h0038,
      14'h003C,
      14'h0040,
      14'h0E00,
      14'h0FFC
  };

  task automatic test_bar_registers();
    logic [31:0] data;
    bar_expect(BAR_CAP_LO, 32'h1403_FFFF);
    bar_expect(BAR_CAP_HI, 32'h0000_0020);
    bar_expect(BAR_VS, 32'h0001_0400);
    bar_expect(BAR_CC, 32'h0);
    bar_expect(BAR_AQA, 32'h0);

    // writable fields only
    bar.write_wait(BAR_CC, 32'hFFFF_FFFF);
    bar_expect(BAR_CC, 32'h00FF_FFF1);
    check(regs_cc == 32'h00FF_FFF1, "regs_cc after all-ones write");
    bar.write_wait(BAR_CC, 32'h0046_0001, 4'b0001);
    bar_expect(BAR_CC, 32'h00FF_FF01);
    bar.write_wait(BAR_CC, 32'h0046_0000);
    bar_expect(BAR_CC, 32'h0046_0000);
    bar.write_wait(BAR_AQA, 32'hFFFF_FFFF);
    bar_expect(BAR_AQA, 32'h0FFF_0FFF);
    bar.write_wait(BAR_AQA, 32'h001F_003F);
    check(regs_aqa == 32'h001F_003F, "regs_aqa");
    bar.write_wait(BAR_ASQ_LO, 32'h1234_5000);
    bar.write_wait(BAR_ASQ_HI, 32'h0000_00AB);
    bar.write_wait(BAR_ACQ_LO, 32'h0000_6001);
    bar.write_wait(BAR_ACQ_HI, 32'h8000_0000);
    bar.write_wait(BAR_ACQ_HI, 32'h0000_0012, 4'b0001);
    bar_expect(BAR_ASQ_LO, 32'h1234_5000);
    bar_expect(BAR_ASQ_HI, 32'h0000_00AB);
    bar_expect(BAR_ACQ_LO, 32'h0000_6001);
    bar_expect(BAR_ACQ_HI, 32'h8000_0012);
    check(regs_asq == 64'h0000_00AB_1234_5000, "regs_asq");
    check(regs_acq == 64'h8000_0012_0000_6001, "regs_acq");

    // interrupt mask set and clear
    bar.write_wait(BAR_INTMS, 32'h0000_00F0);
    bar.write_wait(BAR_INTMS, 32'h0000_0003);
    bar.write_wait(BAR_INTMC, 32'h0000_0011);
    bar_expect(BAR_INTMS, 32'h0000_00E2);
    bar_expect(BAR_INTMC, 32'h0000_00E2);

    // CSTS follows nd_ctl
    ctl_csts_rdy  = 1'b1;
    ctl_csts_cfs  = 1'b1;
    ctl_csts_shst = 2'b10;
    bar_expect(BAR_CSTS, 32'h0000_000B);
    ctl_csts_cfs  = 1'b0;
    ctl_csts_shst = 2'b00;
    bar.write_wait(BAR_CSTS, 32'hFFFF_FFFF);
    bar_expect(BAR_CSTS, 32'h0000_0001);

    // reserved offsets and doorbell reads
    foreach (reserved_offsets[i]) begin
      bar.write_wait(reserved_offsets[i], 32'hFFFF_FFFF);
      bar_expect(reserved_offsets[i], 32'h0);
    end
    bar_expect(BAR_CAP_LO, 32'h1403_FFFF);
    bar_expect(BAR_VS, 32'h0001_0400);
    bar_expect(BAR_CC, 32'h0046_0000);
    bar_expect(BAR_AQA, 32'h001F_003F);
    for (int i = 0; i < 8; i++) begin
      bar_expect(14'(BAR_DB_BASE + 4 * $urandom_range(1023)), 32'h0);
    end
    bar.read(BAR_PBA_BASE + 14'h0FFC, data);
    check(data == 0, "PBA past the last vector");
    bar.read(14'(BAR_MSIX_BASE + 16 * NUM_Q), data);
    check(data == 0, "MSI-X entry past the last vector");
    bar.read(14'(BAR_MSIX_BASE + 16 * NUM_Q + 12), data);
    check(data == 0, "MSI-X vector control past the last vector");
  endtask

  // ---------------------------------------------------------------------
  // reset: no ready while asserted, and a write taken in the first cycle
  task automatic test_reset();
    logic [31:0] data;
    // doorbells in flight when rst_n is asserted are lost
    setup_queues();
    sq_exists[1] = 1'b1;
    sq_size[1]   = 16'd63;
    ctl_csts_rdy = 1'b1;
    for (int i = 0; i < 20; i++) bar.write(14'(BAR_DB_BASE + 8), 32'(i));
    wait_cycles(4 + $urandom_range(6));
    @(negedge clk);
    rst_n = 1'b0;
    bar.clear();
    fw.clear();
    seen_commits.delete();
    bar.write(BAR_CC, 32'h0046_0001);
    fw.write(FW_NS_ACTIVE, 32'h0000_00A5);
    repeat (4) begin
      @(posedge clk);
      check(!bar_awready && !bar_wready && !bar_arready, "BAR0 ready in reset");
      check(!fw_awready && !fw_wready && !fw_arready, "firmware port ready in reset");
    end
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    check(bar_awvalid && bar_awready && bar_wvalid && bar_wready,
          "BAR0 write not taken in the first cycle after reset");
    check(fw_awvalid && fw_awready && fw_wvalid && fw_wready,
          "firmware write not taken in the first cycle after reset");
    bar.flush();
    fw.flush();
    wait_cycles(8);
    check(seen_commits.size() == 0, "doorbell committed after rst_n");
    fw.read(FW_EV_STATUS, data);
    check(data == 0, "event left over from before rst_n");
    bar_expect(BAR_CC, 32'h0046_0001);
    fw_expect(FW_NS_ACTIVE, 32'h0000_00A5);
    check(regs_msix_mask == {NUM_Q{1'b1}}, "MSI-X vectors not all masked after reset");
  endtask

  // ---------------------------------------------------------------------
  // MSI-X table, masks, nd_irq read port and PBA
  logic [95:0] table_model[NUM_Q];
  int m_owner[NUM_Q];
  bit irq_reads_on = 0;
  int irq_reads = 0;
  logic irq_rd_pending = 0;
  logic [VEC_W-1:0] irq_rd_vec_q;

  always @(posedge clk) begin
    if (irq_rd_pending) begin
      irq_reads++;
      check({regs_tbl_rd_data, regs_tbl_rd_addr} == table_model[irq_rd_vec_q], $sformatf(
            "table read of vector %0d gave %h, expected %h",
            irq_rd_vec_q,
            {
              regs_tbl_rd_data, regs_tbl_rd_addr
            },
            table_model[irq_rd_vec_q]
            ));
    end
    if (irq_rd_pending) begin
      check(regs_tbl_rd_func == FUNC_W'(m_owner[irq_rd_vec_q]), $sformatf(
            "owner of vector %0d read as %0d", irq_rd_vec_q, regs_tbl_rd_func));
    end
    irq_rd_pending = irq_tbl_rd_valid;
    irq_rd_vec_q   = irq_tbl_rd_vec;
  end

  always @(negedge clk) begin
    irq_tbl_rd_valid = irq_reads_on && ($urandom_range(99) < 60);
    irq_tbl_rd_vec   = VEC_W'($urandom_range(NUM_Q - 1));
  end

  task automatic test_msix();
    logic [31:0] data;
    logic [NUM_Q-1:0] mask_model = {NUM_Q{1'b1}};
    int v;
    for (int vec = 0; vec < NUM_Q; vec++) begin
      table_model[vec] = {$urandom, $urandom, $urandom};
      bar.write(14'(BAR_MSIX_BASE + 16 * vec + 0), table_model[vec][31:0]);
      bar.write(14'(BAR_MSIX_BASE + 16 * vec + 4), table_model[vec][63:32]);
      bar.write(14'(BAR_MSIX_BASE + 16 * vec + 8), table_model[vec][95:64]);
    end
    bar.flush();

    // nd_irq reads run alongside BAR0 reads and take the port first
    irq_reads_on = 1;
    for (int i = 0; i < 40; i++) begin
      v = $urandom_range(NUM_Q - 1);
      bar.read(14'(BAR_MSIX_BASE + 16 * v + 4 * (i % 3)), data);
      check(data == table_model[v][32*(i%3)+:32], $sformatf(
            "MSI-X vector %0d dword %0d read %h", v, i % 3, data));
      bar.read(14'(BAR_MSIX_BASE + 16 * v + 12), data);
      check(data == {31'd0, mask_model[v]}, $sformatf("vector control %0d read %h", v, data));
    end
    irq_reads_on = 0;
    wait_cycles(2);
    check(irq_reads > 20, "too few table reads by nd_irq");

    // byte strobes on a table dword
    bar.write_wait(14'(BAR_MSIX_BASE + 16 * 1 + 8), 32'hAABB_CCDD, 4'b0101);
    table_model[1][64+:8] = 8'hDD;
    table_model[1][80+:8] = 8'hBB;
    bar_expect(14'(BAR_MSIX_BASE + 16 * 1 + 8), table_model[1][95:64]);

    // masks in flops
    for (int i = 0; i < 3 * NUM_Q; i++) begin
      v = $urandom_range(NUM_Q - 1);
      mask_model[v] = $urandom_range(1);
      bar.write(14'(BAR_MSIX_BASE + 16 * v + 12), {31'($urandom), mask_model[v]});
    end
    bar.flush();
    wait_cycles(2);
    check(regs_msix_mask == mask_model, "regs_msix_mask after mask writes");
    bar_expect(14'(BAR_MSIX_BASE + 16 * v + 12), {31'd0, mask_model[v]});

    // pending bits
    for (int i = 0; i < 4; i++) begin
      for (int b = 0; b < NUM_Q; b++) irq_pba[b] = $urandom_range(1);
      for (int dw = 0; dw * 32 < NUM_Q; dw++) begin
        logic [31:0] expected = 0;
        for (int b = 0; b < 32; b++) if (dw * 32 + b < NUM_Q) expected[b] = irq_pba[dw*32+b];
        bar_expect(14'(BAR_PBA_BASE + 4 * dw), expected);
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // firmware registers, pulses and handshakes
  int qc_pulses = 0;
  int coal_pulses = 0;
  int shn_acks = 0;
  always @(posedge clk) begin
    if (regs_qc_valid) qc_pulses++;
    if (regs_coal_wr_valid) coal_pulses++;
    if (regs_shn_ack) shn_acks++;
  end

  task automatic pulse(ref logic sig);
    @(negedge clk);
    sig = 1'b1;
    @(negedge clk);
    sig = 1'b0;
  endtask

  task automatic test_fw_registers();
    logic [31:0] data;
    // configuration outputs and reset values
    fw_expect(FW_ARB, 32'h0000_0003);
    fw_expect(FW_IRQ_STATUS, 32'h0);
    fw.write_wait(FW_ARB, 32'h4433_2205);
    check(
        regs_arb_ab == 3'd5 && regs_arb_lpw == 8'h22 && regs_arb_mpw == 8'h33 &&
          regs_arb_hpw == 8'h44,
        "arbitration outputs");
    fw_expect(FW_ARB, 32'h4433_2205);
    fw.write_wait(FW_NS_ACTIVE, 32'h8000_0001);
    check(regs_ns_active == 32'h8000_0001, "namespace outputs");

    // queue create pulses once with the staged fields
    qc_pulses = 0;
    fw.write(FW_QC_QID, 32'd7);
    fw.write(FW_QC_BASE_LO, 32'h1234_5000);
    fw.write(FW_QC_BASE_HI, 32'h0000_0001);
    fw.write(FW_QC_SIZE, 32'd1023);
    fw.write(FW_QC_SQ_ATTR, 32'h0002_0005);
    fw.write(FW_QC_CQ_ATTR, 32'h0001_0009);
    fw.write_wait(FW_QC_CREATE, 32'd0);
    wait_cycles(2);
    check(qc_pulses == 1, $sformatf("%0d queue create pulses", qc_pulses));
    check(
        regs_qc_qid == 7 && regs_qc_base == 64'h1_1234_5000 && regs_qc_size == 1023 &&
          regs_qc_cqid == 5 && regs_qc_class == 2 && regs_qc_vec == 9 && regs_qc_ien &&
          !regs_qc_cq,
        "queue create fields");
    fw.write_wait(FW_QC_CREATE, 32'd1);
    wait_cycles(2);
    check(qc_pulses == 2 && regs_qc_cq, "CQ create");
    fw_expect(FW_QC_SQ_ATTR, 32'h0002_0005);
    fw_expect(FW_QC_CQ_ATTR, 32'h0001_0009);

    // coalescing
    coal_pulses = 0;
    fw.write(FW_COAL_CFG, 32'h0000_0A03);
    fw.write_wait(FW_COAL_VEC, 32'h0001_0011);
    wait_cycles(2);
    check(
        coal_pulses == 1 && regs_coal_vec == 8'h11 && regs_coal_thr == 3 &&
          regs_coal_time == 10 && regs_coal_cd,
        "coalescing write");

    // shutdown acknowledge
    shn_acks = 0;
    fw.write_wait(FW_SHN_ACK, 32'd1);
    wait_cycles(2);
    check(shn_acks == 1, "shutdown acknowledge pulse");

    // sticky causes, interrupt enable and fw_irq
    fw.write_wait(FW_IRQ_ENABLE, 32'h3F);
    check(!fw_irq, "fw_irq with no cause");
    pulse(ctl_fw_shn_req);
    wait_cycles(2);
    check(fw_irq, "fw_irq after a shutdown request");
    pulse(ctl_fw_rst_req);
    fw_expect(FW_IRQ_STATUS, 32'h30);
    fw.write_wait(FW_IRQ_STATUS, 32'h10);
    fw_expect(FW_IRQ_STATUS, 32'h20);
    fw.write_wait(FW_IRQ_ENABLE, 32'h1F);
    wait_cycles(2);
    check(!fw_irq, "fw_irq with the cause disabled");
    fw.write_wait(FW_IRQ_STATUS, 32'h20);
    fw_expect(FW_IRQ_STATUS, 32'h0);
    fw_expect(FW_CTL_STATUS, {
              21'd0, regs_cc[15:14], regs_cc[0], 4'd0, ctl_csts_shst, ctl_csts_cfs, ctl_csts_rdy});

    // queue deletion: held until nd_ctl takes it, sticky done
    fw.write_wait(FW_QDEL_REQ, 32'h0001_0003);
    fw_expect(FW_QDEL_STATUS, 32'h2);
    check(regs_qdel_valid && regs_qdel_cq && regs_qdel_qid == 3, "deletion request");
    fw.write_wait(FW_QDEL_REQ, 32'h0000_0009);
    check(regs_qdel_qid == 3, "second deletion taken while busy");
    @(negedge clk);
    regs_qdel_ready = 1'b1;
    @(negedge clk);
    regs_qdel_ready = 1'b0;
    check(!regs_qdel_valid, "deletion request held after ready");
    wait_cycles(5);
    @(negedge clk);
    ctl_qdel_done_valid = 1'b1;
    ctl_qdel_done_cq = 1'b1;
    ctl_qdel_done_qid = 8'd3;
    @(negedge clk);
    ctl_qdel_done_valid = 1'b0;
    fw_expect(FW_QDEL_STATUS, 32'h0001_0301);
    fw_expect(FW_IRQ_STATUS, 32'h08);
    check(fw_irq, "fw_irq on deletion done");
    fw.write_wait(FW_QDEL_STATUS, 32'h1);
    fw_expect(FW_QDEL_STATUS, 32'h0001_0300);

    // abort request
    fw.write(FW_ABORT_CID, 32'h0000_BEEF);
    fw.write_wait(FW_ABORT_REQ, 32'h0001_0004);
    fw_expect(FW_ABORT_STATUS, 32'h1);
    check(
        regs_abort_valid && regs_abort_by_cid && regs_abort_sqid == 4 && regs_abort_cid == 16'hBEEF,
        "abort request");

    // a new CID and request while BUSY leave the pending request alone
    fw.write_wait(FW_ABORT_CID, 32'h0000_1234);
    fw.write_wait(FW_ABORT_REQ, 32'h0000_0007);
    fw_expect(FW_ABORT_CID, 32'h0000_1234);
    check(
        regs_abort_valid && regs_abort_by_cid && regs_abort_sqid == 4 && regs_abort_cid == 16'hBEEF,
        "abort request changed while busy");
    @(negedge clk);
    regs_abort_ready = 1'b1;
    @(negedge clk);
    regs_abort_ready = 1'b0;
    fw_expect(FW_ABORT_STATUS, 32'h0);

    // the next request takes the CID written while BUSY
    fw.write_wait(FW_ABORT_REQ, 32'h0001_0005);
    check(
        regs_abort_valid && regs_abort_by_cid && regs_abort_sqid == 5 && regs_abort_cid == 16'h1234,
        "abort request after busy");
    @(negedge clk);
    regs_abort_ready = 1'b1;
    @(negedge clk);
    regs_abort_ready = 1'b0;
    fw_expect(FW_ABORT_STATUS, 32'h0);

    // completion post waits for nd_tags and holds later writes
    fw.write(FW_POST_TAG, 32'd17);
    fw.write(FW_POST_DW0, 32'hCAFE_0000);
    fw.write(FW_POST_DW1, 32'h0000_F00D);
    fw.write(FW_POST_STATUS, 32'h0000_4002);
    fw.write(FW_POST_TAG, 32'd18);
    // The four writes ahead of the held one finish at the master's random
    // BREADY rate, so we wait for them before looking for the held one.
    for (int i = 0; i < 200 && fw.b_count < fw.wr_list.size() - 1; i++) @(posedge clk);
    wait_cycles(12);
    check(
        regs_post_valid && regs_post_tag == 17 && regs_post_dw0 == 32'hCAFE_0000 &&
          regs_post_dw1 == 32'h0000_F00D && regs_post_status == 15'h4002,
        "completion post");
    check(fw.b_count == fw.wr_list.size() - 1, "write after a held post was not held");
    @(negedge clk);
    regs_post_ready = 1'b1;
    @(negedge clk);
    regs_post_ready = 1'b0;
    fw.flush();
    check(!regs_post_valid, "post still valid after ready");
    fw_expect(FW_POST_TAG, 32'd18);
    fw_expect(FW_POST_STATUS, 32'h0000_4002);

    // reserved offsets
    fw.write_wait(16'h0010, 32'hFFFF_FFFF);
    fw_expect(16'h0010, 32'h0);
    fw_expect(16'h9000, 32'h0);
    fw_expect(16'hFFFC, 32'h0);
    fw_expect(FW_MB_POP, 32'h0);
  endtask

  // every plain firmware register keeps what was written, its fields only
  task automatic test_fw_readback();
    logic [FW_ADDR_W-1:0] addr[$];
    logic [31:0] mask[$];
    logic [31:0] value[$];
    logic [31:0] tag_mask = (32'd1 << TAG_W) - 1;
    // FW_POST_STATUS posts when written, the completion post test covers it
    addr = '{
        FW_IRQ_ENABLE,
        FW_POST_TAG,
        FW_POST_DW0,
        FW_POST_DW1,
        FW_XFER_TAG,
        FW_XFER_CTRL,
        FW_XFER_LEN,
        FW_XFER_OFF,
        FW_XFER_DPTR0,
        FW_XFER_DPTR1,
        FW_XFER_DPTR2,
        FW_XFER_DPTR3,
        FW_QC_QID,
        FW_QC_BASE_LO,
        FW_QC_BASE_HI,
        FW_QC_SIZE,
        FW_QC_SQ_ATTR,
        FW_QC_CQ_ATTR,
        FW_ABORT_CID,
        FW_NS_ACTIVE,
        FW_ARB,
        FW_COAL_CFG,
        FW_COAL_VEC,
        FW_QC_OWNER,
        FW_FUNC_SEL
    };
    mask = '{
        32'h1FF,
        tag_mask,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        tag_mask,
        32'h31,
        32'h1FFF,
        32'hFE0,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFF,
        32'hFFFF_FFFF,
        32'hFFFF_FFFF,
        32'hFFFF,
        32'h3_00FF,
        32'h1_00FF,
        32'hFFFF,
        32'hFFFF_FFFF,
        32'hFFFF_FF07,
        32'hFFFF,
        32'h1_00FF,
        32'hFF3F,
        32'h3F
    };
    for (int round = 0; round < 2; round++) begin
      value.delete();
      foreach (addr[i]) begin
        value.push_back($urandom);
        fw.write(addr[i], value[i]);
      end
      fw.flush();
      foreach (addr[i]) fw_expect(addr[i], value[i] & mask[i]);
    end
    fw.write_wait(FW_IRQ_ENABLE, 32'h0);
  endtask

  // ---------------------------------------------------------------------
  // event queue: four sources at once overflow it, the first 32 stay
  task automatic test_event_overflow();
    logic [63:0] sent[$];
    logic [31:0] low, high, status;
    fw.write_wait(FW_IRQ_ENABLE, 32'h0);
    for (int c = 0; c < 12; c++) begin
      @(negedge clk);
      sqfetch_ev_valid = 1'b1;
      tags_ev_valid = (c % 3) != 1;
      cq_ev_valid = 1'b1;
      irq_ev_valid = (c % 2) == 0;
      sqfetch_ev_data = {EV_SQ_FETCH_ERR, 24'(c), 32'($urandom)};
      tags_ev_data = {EV_CMD_ERR, 24'(c), 32'($urandom)};
      cq_ev_data = {EV_CQE_WR_ERR, 24'(c), 32'($urandom)};
      irq_ev_data = {EV_MSIX_WR_ERR, 24'(c), 32'($urandom)};
      if (sqfetch_ev_valid) sent.push_back(sqfetch_ev_data);
      if (tags_ev_valid) sent.push_back(tags_ev_data);
      if (cq_ev_valid) sent.push_back(cq_ev_data);
      if (irq_ev_valid) sent.push_back(irq_ev_data);
    end
    @(negedge clk);
    {sqfetch_ev_valid, tags_ev_valid, cq_ev_valid, irq_ev_valid} = 4'b0;
    fw.read(FW_EV_STATUS, status);
    check(status == 32'h8000_0020, $sformatf("event status %h after overflow", status));
    check(fw_irq == 1'b0, "fw_irq with the event cause disabled");
    fw.write_wait(FW_IRQ_ENABLE, 32'h2);
    wait_cycles(2);
    check(fw_irq, "fw_irq with events queued");
    // a deletion that ends while the queue is full is still reported
    @(negedge clk);
    ctl_qdel_done_valid = 1'b1;
    ctl_qdel_done_cq = 1'b0;
    ctl_qdel_done_qid = 8'd2;
    @(negedge clk);
    ctl_qdel_done_valid = 1'b0;
    fw_expect(FW_QDEL_STATUS, 32'h0000_0201);
    fw.write_wait(FW_QDEL_STATUS, 32'h1);
    fw.write_wait(FW_EV_STATUS, 32'h8000_0000);
    fw_expect(FW_EV_STATUS, 32'h0000_0020);
    for (int i = 0; i < 32; i++) begin
      fw.read(FW_EV_LO, low);
      fw.read(FW_EV_HI, high);
      check({high, low} == sent[i], $sformatf(
            "event %0d is %h, expected %h", i, {high, low}, sent[i]));
      fw.write_wait(FW_EV_POP, 32'd0);
    end
    fw_expect(FW_EV_STATUS, 32'h0);
    fw_expect(FW_EV_HI, 32'h0);
    fw.write_wait(FW_EV_POP, 32'd0);
    fw_expect(FW_EV_STATUS, 32'h0);
    fw.write_wait(FW_IRQ_ENABLE, 32'h0);
  endtask

  // ---------------------------------------------------------------------
  // A deletion's DONE must not outlive a controller reset, nor be read as
  // the DONE of the next deletion.
  task automatic qdel_take();
    @(negedge clk);
    regs_qdel_ready = 1'b1;
    @(negedge clk);
    regs_qdel_ready = 1'b0;
  endtask

  task automatic qdel_finish(input bit cq, input int qid);
    @(negedge clk);
    ctl_qdel_done_valid = 1'b1;
    ctl_qdel_done_cq = cq;
    ctl_qdel_done_qid = QID_W'(qid);
    @(negedge clk);
    ctl_qdel_done_valid = 1'b0;
  endtask

  task automatic controller_reset();
    @(negedge clk);
    ctl_csts_rdy = 1'b0;
    wait_cycles(3);
  endtask

  task automatic test_qdel_stale();
    int q = NUM_IOQ;
    logic [31:0] status;
    @(negedge clk);
    ctl_csts_rdy = 1'b1;

    // done before the reset, cleared by it
    fw.write_wait(FW_QDEL_REQ, q);
    qdel_take();
    qdel_finish(1'b0, q);
    fw_expect(FW_QDEL_STATUS, {15'd0, 1'b0, 8'(q), 8'h01});
    controller_reset();
    fw_expect(FW_QDEL_STATUS, 32'h0);
    fw.read(FW_IRQ_STATUS, status);
    check(!status[FW_IRQ_QDEL_BIT], "deletion cause kept over a controller reset");

    // done after the reset, then cleared by the next request
    @(negedge clk);
    ctl_csts_rdy = 1'b1;
    fw.write_wait(FW_QDEL_REQ, 32'h0001_0000 | q);
    qdel_take();
    controller_reset();
    qdel_finish(1'b1, q);
    fw_expect(FW_QDEL_STATUS, {15'd0, 1'b1, 8'(q), 8'h01});
    @(negedge clk);
    ctl_csts_rdy = 1'b1;
    fw.write_wait(FW_QDEL_REQ, 1);
    fw_expect(FW_QDEL_STATUS, 32'h2);
    fw.read(FW_IRQ_STATUS, status);
    check(!status[FW_IRQ_QDEL_BIT], "deletion cause of an earlier deletion kept at a request");
    qdel_take();
    fw_expect(FW_QDEL_STATUS, 32'h2);
    qdel_finish(1'b0, 1);
    fw_expect(FW_QDEL_STATUS, 32'h0000_0101);
    fw.write_wait(FW_QDEL_STATUS, 32'h1);
    fw_expect(FW_QDEL_STATUS, 32'h0000_0100);
  endtask

  // ---------------------------------------------------------------------
  // mailbox: fill it, see ready drop, read and pop in order
  typedef struct {
    logic [TAG_W-1:0]  tag;
    logic [QID_W-1:0]  sqid;
    logic [SQE_W-1:0]  sqe;
    logic [FUNC_W-1:0] func;
    logic [QID_W-1:0]  local_sqid;
  } mb_entry_t;
  mb_entry_t mb_sent[$];

  task automatic mb_push(input int n);
    for (int i = 0; i < n; i++) begin
      @(negedge clk);
      tags_mb_valid = 1'b1;
      tags_mb_tag   = TAG_W'($urandom);
      tags_mb_sqid  = QID_W'($urandom_range(NUM_IOQ));
      for (int d = 0; d < 16; d++) tags_mb_sqe[32*d+:32] = $urandom;
      // nd_tags repeats the SQID as the local SQID of a PF queue
      tags_mb_func = FUNC_W'($urandom_range(NUM_VF));
      tags_mb_local_sqid = (tags_mb_func == 0) ? tags_mb_sqid : QID_W'($urandom_range(7));
      do @(posedge clk); while (!tags_mb_ready);
      mb_sent.push_back('{tags_mb_tag, tags_mb_sqid, tags_mb_sqe, tags_mb_func, tags_mb_local_sqid
                        });
    end
    @(negedge clk);
    tags_mb_valid = 1'b0;
  endtask

  task automatic mb_check_pop(input int n);
    logic [31:0] data;
    mb_entry_t e;
    for (int i = 0; i < n; i++) begin
      e = mb_sent.pop_front();
      fw_expect(FW_MB_ENTRY, {8'(e.local_sqid), 8'(e.sqid), 6'(e.func), 10'(e.tag)});
      for (int d = 0; d < 16; d += 1 + (i % 4)) fw_expect(16'(FW_MB_SQE + 4 * d), e.sqe[32*d+:32]);
      fw.write_wait(FW_MB_POP, 32'd0);
    end
  endtask

  task automatic test_mailbox();
    fw_expect(FW_MB_STATUS, 32'd0);
    fw_expect(FW_MB_ENTRY, 32'd0);
    mb_push(32);
    wait_cycles(2);
    check(!tags_mb_ready, "mailbox ready with 32 entries");
    fw_expect(FW_MB_STATUS, 32'd32);
    fw.write_wait(FW_IRQ_ENABLE, 32'h1);
    wait_cycles(2);
    check(fw_irq, "fw_irq with a full mailbox");
    mb_check_pop(5);
    fw_expect(FW_MB_STATUS, 32'd27);
    fork
      mb_push(5);
      mb_check_pop(20);
    join
    mb_check_pop(12);
    fw_expect(FW_MB_STATUS, 32'd0);
    fw_expect(FW_IRQ_STATUS, 32'd0);
    fw.write_wait(FW_IRQ_ENABLE, 32'h0);
  endtask

  // ---------------------------------------------------------------------
  // transfers and the data buffer
  logic [7:0] buf_model[FW_BUF_BYTES];
  int xfer_starts = 0;
  logic [TAG_W-1:0] xfer_start_tag;
  logic xfer_start_d2h;
  always @(posedge clk) begin
    if (regs_xfer_start_valid) begin
      xfer_starts++;
      xfer_start_tag = regs_xfer_start_tag;
      xfer_start_d2h = regs_xfer_start_d2h;
    end
  end

  task automatic rdma_write(input int word, input logic [STRB_W-1:0] strb);
    @(negedge clk);
    rdma_fwb_wr_valid = 1'b1;
    rdma_fwb_wr_addr  = FWB_ADDR_W'(word);
    for (int d = 0; d < 8; d++) rdma_fwb_wr_data[32*d+:32] = $urandom;
    rdma_fwb_wr_strb = strb;
    for (int b = 0; b < STRB_W; b++) begin
      if (strb[b]) buf_model[word*STRB_W+b] = rdma_fwb_wr_data[8*b+:8];
    end
    @(negedge clk);
    rdma_fwb_wr_valid = 1'b0;
  endtask

  task automatic fw_buf_write(input int byte_addr, input logic [31:0] data, input logic [3:0] strb);
    fw.write(16'(FW_BUF_BASE + byte_addr), data, strb);
    for (int b = 0; b < 4; b++) if (strb[b]) buf_model[byte_addr+b] = data[8*b+:8];
  endtask

  task automatic fw_buf_check(input int first_word, input int words);
    logic [31:0] expected;
    for (int a = first_word * STRB_W; a < (first_word + words) * STRB_W; a += 4) begin
      expected = {buf_model[a+3], buf_model[a+2], buf_model[a+1], buf_model[a]};
      fw_expect(16'(FW_BUF_BASE + a), expected);
    end
  endtask

  // Firmware writes back to back with B taken at once: one write per cycle,
  // half to the transfer pointer words and half to the data buffer.
  int fw_stall_cycles;
  int cycle_count;
  always @(posedge clk) begin
    cycle_count++;
    if ((fw_awvalid && !fw_awready) || (fw_wvalid && !fw_wready)) fw_stall_cycles++;
  end

  task automatic test_fw_back_to_back();
    localparam int WRITES = 32;
    int start;
    int took;
    fw.gap_pct = 0;
    fw.bready_pct = 100;
    wait_cycles(4);
    fw_stall_cycles = 0;
    start = cycle_count;
    for (int i = 0; i < WRITES / 2; i++) begin
      fw.write(16'(FW_XFER_DPTR0 + 4 * (i % 4)), $urandom());
      fw_buf_write(4 * i, $urandom(), 4'hF);
    end
    fw.flush();
    took = cycle_count - start;
    check(fw_stall_cycles == 0, $sformatf(
          "back-to-back firmware writes stalled %0d cycles", fw_stall_cycles));
    check(took <= WRITES + 4, $sformatf("%0d firmware writes took %0d cycles", WRITES, took));
    fw_buf_check(0, WRITES / 2 * 4 / STRB_W);
  endtask

  task automatic handshake_after(ref logic ready, input int delay);
    repeat (delay) @(negedge clk);
    ready = 1'b1;
  endtask

  // one device-to-host transfer from start to its last beat, data checked
  task automatic d2h_transfer(input int tag, input int word, input int len);
    logic [31:0] status;
    int beats = (len + 31) / 32;
    int seen = 0;
    int starts = xfer_starts;
    fw.write(FW_XFER_TAG, tag);
    fw.write(FW_XFER_CTRL, 32'h21);
    fw.write(FW_XFER_LEN, len);
    fw.write(FW_XFER_OFF, word * 32);
    fw.write_wait(FW_XFER_START, 32'd1);
    wait_cycles(2);
    check(
        regs_pwl_valid && regs_pwl_tag == TAG_W'(tag) && regs_pwl_sgl &&
          regs_pwl_len == LEN_W'(len),
        "D2H walker load");
    handshake_after(regs_pwl_ready, $urandom_range(1, 4));
    @(negedge clk);
    regs_pwl_ready = 1'b0;
    while (seen < beats) begin
      @(negedge clk);
      regs_fws_tready = $urandom_range(3) != 0;
      @(posedge clk);
      if (regs_fws_tvalid && regs_fws_tready) begin
        logic [DATA_W-1:0] expected;
        for (int b = 0; b < STRB_W; b++) begin
          expected[8*b+:8] = buf_model[((word+seen)%(FW_BUF_BYTES/STRB_W))*STRB_W+b];
        end
        check(regs_fws_tdata == expected, $sformatf("D2H %0d bytes: beat %0d data", len, seen));
        check(regs_fws_tid == TAG_W'(tag), "D2H beat TID");
        check(regs_fws_tlast == (seen == beats - 1), $sformatf("D2H beat %0d TLAST", seen));
        seen++;
      end
    end
    @(negedge clk);
    regs_fws_tready = 1'b1;
    wait_cycles(4);
    check(!regs_fws_tvalid, "D2H stream longer than its transfer");
    regs_fws_tready = 1'b0;
    check(xfer_starts == starts + 1 && xfer_start_tag == TAG_W'(tag) && xfer_start_d2h,
          "D2H start pulse");
    fw.read(FW_XFER_STATUS, status);
    check(!status[FW_XFER_BUSY_BIT], "transfer busy after its last beat");
  endtask

  task automatic test_transfers();
    logic [31:0] data;
    int beats, len, seen;
    logic [DPTR_W-1:0] dptr = {$urandom, $urandom, $urandom, $urandom};

    // the buffer RAM is not reset, so give every byte a value first
    for (int w = 0; w < FW_BUF_BYTES / STRB_W; w++) rdma_write(w, '1);

    // host to device: walker load, job, buffer written by nd_rdma
    xfer_starts   = 0;
    func_requests = 0;
    fw.write(FW_XFER_TAG, 32'd33);
    fw.write(FW_XFER_CTRL, 32'h10);
    fw.write(FW_XFER_LEN, 32'd100);
    fw.write(FW_XFER_OFF, 32'h60);
    for (int d = 0; d < 4; d++) fw.write(16'(FW_XFER_DPTR0 + 4 * d), dptr[32*d+:32]);
    fw.write_wait(FW_XFER_START, 32'd1);
    wait_cycles(3);
    check(xfer_starts == 1 && xfer_start_tag == 33 && !xfer_start_d2h, "H2D start pulse");
    check(
        regs_pwl_valid && regs_pwl_tag == 33 && regs_pwl_dptr == dptr && regs_pwl_sgl &&
          regs_pwl_len == 100,
        "H2D walker load");
    fw_expect(FW_XFER_STATUS, 32'h8000_0000);
    handshake_after(regs_pwl_ready, 2);
    @(negedge clk);
    regs_pwl_ready = 1'b0;
    wait_cycles(2);
    check(regs_rjob_valid && regs_rjob_tag == 33 && regs_rjob_len == 100 && regs_rjob_off == 12'h60,
          "H2D job");
    handshake_after(regs_rjob_ready, 1);
    @(negedge clk);
    regs_rjob_ready = 1'b0;
    wait_cycles(1);
    check(!regs_rjob_valid && !regs_pwl_valid, "H2D handshakes not finished");
    rdma_write(3, '1);
    rdma_write(4, '1);
    rdma_write(5, 32'h0000_FFFF);
    rdma_write(6, 32'hF000_000F);
    fw_buf_check(3, 4);
    @(negedge clk);
    rdma_fin_valid = 1'b1;
    rdma_fin_fw = 1'b1;
    rdma_fin_tag = 33;
    @(negedge clk);
    rdma_fin_valid = 1'b0;
    fw_expect(FW_XFER_STATUS, 32'h0000_0001);
    fw_expect(FW_XFER_LAST, 32'd33);
    fw_expect(FW_IRQ_STATUS, 32'h04);

    // firmware buffer writes wait while nd_rdma writes other words
    fork
      for (int i = 0; i < 24; i++) rdma_write(64 + (i % 8), STRB_W'({$urandom, $urandom}));
      begin
        for (int a = 10 * STRB_W; a < 17 * STRB_W; a += 4) fw_buf_write(a, $urandom, 4'($urandom));
        fw.flush();
      end
    join
    fw_buf_check(10, 7);
    fw_buf_check(64, 8);

    // device to host: the buffer streamed out as one packet
    len   = 200;
    beats = (len + 31) / 32;
    fw.write(FW_XFER_TAG, 32'd44);
    fw.write(FW_XFER_CTRL, 32'h1);
    fw.write(FW_XFER_LEN, len);
    fw.write(FW_XFER_OFF, 32'h140);
    fw.write_wait(FW_XFER_START, 32'd1);
    wait_cycles(3);
    check(xfer_starts == 2 && xfer_start_tag == 44 && xfer_start_d2h, "D2H start pulse");
    check(regs_pwl_valid && !regs_pwl_sgl && regs_pwl_len == LEN_W'(len), "D2H walker load");
    // a second start is held on the bus until the first is handed off
    fw.write(FW_XFER_START, 32'd1);
    handshake_after(regs_pwl_ready, 1);
    @(negedge clk);
    regs_pwl_ready = 1'b0;
    seen = 0;
    while (seen < beats) begin
      @(negedge clk);
      regs_fws_tready = $urandom_range(1);
      @(posedge clk);
      if (regs_fws_tvalid && regs_fws_tready) begin
        logic [DATA_W-1:0] expected;
        for (int b = 0; b < STRB_W; b++) expected[8*b+:8] = buf_model[(10+seen)*STRB_W+b];
        check(regs_fws_tdata == expected, $sformatf("D2H beat %0d data", seen));
        check(regs_fws_tid == 44, "D2H beat TID");
        check(regs_fws_tlast == (seen == beats - 1), $sformatf("D2H beat %0d TLAST", seen));
        seen++;
      end
      check(fw.b_count < fw.wr_list.size(), "start taken while the previous one is busy");
    end
    @(negedge clk);
    regs_fws_tready = 1'b0;
    fw.flush();
    wait_cycles(2);
    check(xfer_starts == 3, "held start never ran");
    check(regs_pwl_valid, "second D2H walker load");
    handshake_after(regs_pwl_ready, 1);
    @(negedge clk);
    regs_pwl_ready  = 1'b0;
    regs_fws_tready = 1'b1;
    wait_cycles(beats + 4);
    regs_fws_tready = 1'b0;
    @(negedge clk);
    wdma_fin_valid = 1'b1;
    wdma_fin_fw = 1'b1;
    wdma_fin_tag = 44;
    wdma_fin_err = 1'b1;
    wdma_fin_sc = SC_DATA_XFER_ERR;
    rdma_fin_valid = 1'b1;
    rdma_fin_tag = 45;
    @(negedge clk);
    wdma_fin_valid = 1'b0;
    rdma_fin_valid = 1'b0;
    fw_expect(FW_XFER_STATUS, 32'h0104_0003);
    fw_expect(FW_XFER_LAST, 32'h0003_002C);
    fw.write_wait(FW_XFER_STATUS, 32'h0100_0000);
    fw_expect(FW_XFER_STATUS, 32'h0004_0003);
    fw.write_wait(FW_IRQ_STATUS, 32'h04);
    fw_expect(FW_IRQ_STATUS, 32'h0);

    // lengths from one byte to the whole buffer, wrapping at its end
    d2h_transfer(50, $urandom_range(127), $urandom_range(1, 31));
    d2h_transfer(51, 120, 512);
    d2h_transfer(52, 0, FW_BUF_BYTES);
    d2h_transfer(53, $urandom_range(127), $urandom_range(1, FW_BUF_BYTES));

    // a failed host-to-device transfer
    @(negedge clk);
    rdma_fin_valid = 1'b1;
    rdma_fin_tag = 46;
    rdma_fin_err = 1'b1;
    rdma_fin_sc = SC_PRP_OFFSET;
    @(negedge clk);
    rdma_fin_valid = 1'b0;
    fw_expect(FW_XFER_STATUS, 32'h0113_0004);
    fw_expect(FW_XFER_LAST, 32'h0001_002E);
    fw_expect(FW_IRQ_STATUS, 32'h04);
    check(func_requests == xfer_starts, $sformatf(
          "%0d function requests for %0d transfers", func_requests, xfer_starts));
  endtask

  // ---------------------------------------------------------------------
  // functions: a model of the function table written from the register map
  localparam int LAST_SEL = (NUM_VF < NUM_VF_MAX) ? NUM_VF + 1 : NUM_VF;
  int m_qbase[NUM_FUNC_MAX];
  int m_qcount[NUM_FUNC_MAX];
  int m_vbase[NUM_FUNC_MAX];
  int m_vcount[NUM_FUNC_MAX];
  int m_quota[NUM_FUNC_MAX];
  logic [31:0] m_ns[NUM_FUNC_MAX];
  bit m_online[NUM_FUNC_MAX];
  logic [31:0] m_cc[NUM_FUNC_MAX];
  bit m_rej = 0;
  int m_rej_func = 0;
  int m_rej_reg = 0;
  int bar_wr_func[int];
  int clear_cycles[NUM_Q] = '{default: 0};
  int barrier_pulses[$];

  // the master drives AW at the falling edge, and the function goes with it
  always @(negedge clk) begin
    bar_awuser <= AXI_USER_W'(bar_wr_func.exists(bar.aw_count) ? bar_wr_func[bar.aw_count] : 0);
  end

  always @(posedge clk) begin
    // the flops hold their start values until the first edge in reset
    if (rst_n) for (int v = 0; v < NUM_Q; v++) if (regs_vec_clear[v]) clear_cycles[v]++;
    if (regs_func_barrier_valid) barrier_pulses.push_back(int'(regs_func_barrier_func));
  end

  task automatic model_reset();
    for (int f = 0; f < NUM_FUNC_MAX; f++) begin
      m_qbase[f] = 0;
      m_qcount[f] = (f == 0) ? NUM_Q : 0;
      m_vbase[f] = 0;
      m_vcount[f] = (f == 0) ? NUM_Q : 0;
      m_quota[f] = (f == 0) ? NUM_TAGS : 0;
      m_ns[f] = (f == 0) ? '1 : '0;
      m_online[f] = (f == 0);
      m_cc[f] = 0;
    end
    for (int v = 0; v < NUM_Q; v++) begin
      m_owner[v] = 0;
      clear_cycles[v] = 0;
    end
  endtask

  task automatic bar_write_f(input int f, input logic [REG_ADDR_W-1:0] addr,
                             input logic [31:0] data, input logic [3:0] strb = 4'hF);
    bar_wr_func[bar.wr_list.size()] = f;
    bar.write(addr, data, strb);
  endtask

  task automatic bar_read_f(input int f, input logic [REG_ADDR_W-1:0] addr,
                            output logic [31:0] data);
    bar_aruser = AXI_USER_W'(f);
    bar.read(addr, data);
    bar_aruser = '0;
  endtask

  task automatic bar_expect_f(input int f, input logic [REG_ADDR_W-1:0] addr,
                              input logic [31:0] value);
    logic [31:0] data;
    bar_read_f(f, addr, data);
    check(data == value, $sformatf(
          "function %0d BAR0 0x%04h read 0x%08h, expected 0x%08h", f, addr, data, value));
  endtask

  function automatic bit func_rdy(input int f);
    return (f == 0) ? ctl_csts_rdy : ctl_func_rdy[f];
  endfunction

  // one table write with the outcome the register map gives
  task automatic func_write(input int f, input logic [FW_ADDR_W-1:0] offset,
                            input logic [31:0] data);
    bit range = offset inside {FW_FUNC_QUEUES, FW_FUNC_VECTORS, FW_FUNC_ONLINE};
    bit bad = f > NUM_VF;
    int base = data[7:0];
    int count = data[15:8];
    int moved = 0;
    int expect_clear[NUM_Q];
    if (range && !bad) begin
      bad = m_cc[f][0] || func_rdy(f) || ctl_drain_busy;
      if (f != 0 && offset != FW_FUNC_ONLINE && base == 0) bad = 1;
    end
    foreach (expect_clear[v]) expect_clear[v] = 0;
    if (!bad && offset == FW_FUNC_VECTORS) begin
      int new_owner [NUM_Q];
      bit bound = 0;
      for (int v = 0; v < NUM_Q; v++) begin
        new_owner[v] = (v >= base && v < base + count) ? f : (m_owner[v] == f) ? 0 : m_owner[v];
        if (new_owner[v] != m_owner[v] && qctx_vec_bound[v]) bound = 1;
      end
      if (bound) begin
        bad = 1;
      end else begin
        for (int v = 0; v < NUM_Q; v++) begin
          if (new_owner[v] != m_owner[v]) begin
            expect_clear[v] = 2;
            moved++;
          end
          m_owner[v] = new_owner[v];
        end
        m_vbase[f]  = base;
        m_vcount[f] = count;
      end
    end
    if (bad) begin
      m_rej = 1;
      m_rej_func = f;
      m_rej_reg = offset[7:0];
    end else begin
      case (offset)
        FW_FUNC_QUEUES: begin
          if (f != 0) m_qbase[f] = base;
          m_qcount[f] = count;
        end
        FW_FUNC_ONLINE: if (f != 0) m_online[f] = data[0];
        FW_FUNC_TAG_QUOTA: m_quota[f] = data[TAG_QUOTA_W-1:0];
        FW_FUNC_NS_ATTACH: m_ns[f] = data;
        default: ;
      endcase
    end
    for (int v = 0; v < NUM_Q; v++) clear_cycles[v] = 0;
    barrier_pulses.delete();
    fw.write(FW_FUNC_SEL, f);
    fw.write_wait(offset, data);
    wait_cycles(5);
    for (int v = 0; v < NUM_Q; v++) begin
      check(clear_cycles[v] == expect_clear[v], $sformatf(
            "vector %0d clear held %0d cycles, expected %0d", v, clear_cycles[v], expect_clear[v]));
    end
    if (!bad && offset inside {FW_FUNC_TAG_QUOTA, FW_FUNC_NS_ATTACH}) begin
      check(barrier_pulses.size() == 1 && barrier_pulses[0] == f, $sformatf(
            "barrier pulse after a write of function %0d: %p", f, barrier_pulses));
    end else begin
      check(barrier_pulses.size() == 0, "barrier pulse without an accepted write");
    end
  endtask

  task automatic check_func_table(input string what);
    logic [31:0] data;
    for (int f = 0; f < NUM_FUNC; f++) begin
      check(
          regs_func_qbase[QID_W*f+:QID_W] == QID_W'(m_qbase[f]) &&
              regs_func_qcount[QID_W*f+:QID_W] == QID_W'(m_qcount[f]) &&
              regs_func_vbase[VEC_W*f+:VEC_W] == VEC_W'(m_vbase[f]) &&
              regs_func_vcount[VEC_W*f+:VEC_W] == VEC_W'(m_vcount[f]) &&
              regs_func_tag_quota[TAG_QUOTA_W*f+:TAG_QUOTA_W] == TAG_QUOTA_W'(m_quota[f]) &&
              regs_func_ns_attach[NS_ATTACH_W*f+:NS_ATTACH_W] == m_ns[f] &&
              regs_func_online[f] == m_online[f],
          $sformatf("%s: table outputs of function %0d", what, f));
    end
    for (int n = 0; n < 4; n++) begin
      int f = (n == 3) ? LAST_SEL : $urandom_range(NUM_VF);
      bit live = f <= NUM_VF;
      fw.write_wait(FW_FUNC_SEL, f);
      fw_expect(FW_FUNC_QUEUES, live ? {16'd0, 8'(m_qcount[f]), 8'(m_qbase[f])} : 0);
      fw_expect(FW_FUNC_VECTORS, live ? {16'd0, 8'(m_vcount[f]), 8'(m_vbase[f])} : 0);
      fw_expect(FW_FUNC_TAG_QUOTA, live ? 32'(m_quota[f]) : 0);
      fw_expect(FW_FUNC_NS_ATTACH, live ? m_ns[f] : 0);
      fw_expect(FW_FUNC_ONLINE, live ? 32'(m_online[f]) : 0);
    end
    fw_expect(FW_FUNC_REJECT, {8'd0, 8'(m_rej_reg), 2'd0, 6'(m_rej_func), 7'd0, m_rej});
    fw.read(FW_IRQ_STATUS, data);
    check(data[FW_IRQ_FUNC_BIT] == m_rej, $sformatf("%s: FW_IRQ_STATUS.FUNC", what));
    for (int v = 0; v < NUM_Q; v++) begin
      if (clear_cycles[v] != 0)
        check(regs_msix_mask[v], $sformatf("moved vector %0d not masked", v));
    end
  endtask

  // random table writes against the model, with every write rule
  task automatic test_func_table();
    logic [FW_ADDR_W-1:0] offsets[] = '{
        FW_FUNC_QUEUES,
        FW_FUNC_VECTORS,
        FW_FUNC_ONLINE,
        FW_FUNC_TAG_QUOTA,
        FW_FUNC_NS_ATTACH
    };
    check_func_table("after reset");
    for (int i = 0; i < 120; i++) begin
      int f = ($urandom_range(9) == 0) ? LAST_SEL : $urandom_range(NUM_VF);
      int base = ($urandom_range(7) == 0) ? 0 : $urandom_range(NUM_IOQ);
      int count = $urandom_range(NUM_Q - base);
      logic [FW_ADDR_W-1:0] offset = offsets[$urandom_range(offsets.size()-1)];
      if (f == 0 && offset == FW_FUNC_VECTORS && $urandom_range(1)) begin
        base  = 0;
        count = NUM_Q;
      end
      // enable state of the function and the bound vectors
      if (f <= NUM_VF) begin
        m_cc[f][0] = $urandom_range(3) == 0;
        bar_write_f(f, BAR_CC, m_cc[f]);
        bar.flush();
        if (f == 0) ctl_csts_rdy = $urandom_range(4) == 0;
        else ctl_func_rdy[f] = $urandom_range(4) == 0;
      end
      ctl_drain_busy = $urandom_range(9) == 0;
      for (int v = 0; v < NUM_Q; v++) qctx_vec_bound[v] = $urandom_range(15) == 0;
      func_write(f, offset, {$urandom_range(65535), 8'(count), 8'(base)});
      if (i % 10 == 9) begin
        check_func_table($sformatf("after write %0d", i));
        if (m_rej && $urandom_range(1)) begin
          fw.write_wait($urandom_range(1) ? FW_FUNC_REJECT : FW_IRQ_STATUS, 32'h41);
          m_rej = 0;
        end
      end
    end
    ctl_drain_busy = 0;
    qctx_vec_bound = '0;
    ctl_csts_rdy   = 0;
    ctl_func_rdy   = '0;
    for (int f = 0; f <= NUM_VF; f++) begin
      m_cc[f] = 0;
      bar_write_f(f, BAR_CC, 0);
    end
    bar.flush();
    check_func_table("end of table test");
  endtask

  // barrier bits: held low for three cycles after the write, then nd_tags
  int tags_low_left[NUM_FUNC];
  int tags_low_cycles = 20;
  int tags_delay[$];
  always @(posedge clk) begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      if (tags_low_left[f] > 0) tags_low_left[f]--;
    end
  end
  always @(negedge clk) begin
    for (int f = 0; f < NUM_FUNC; f++) tags_func_barrier[f] = tags_low_left[f] == 0;
  end
  // nd_tags flips two cycles after the pulse, that is three after the write
  always @(posedge clk) begin
    if (regs_func_barrier_valid) begin
      fork
        begin
          automatic int f = regs_func_barrier_func;
          automatic int low = tags_low_cycles;
          @(posedge clk);
          tags_low_left[f] = low;
        end
      join_none
    end
  end

  task automatic test_barrier();
    logic [31:0] data;
    int f = NUM_VF > 0 ? $urandom_range(1, NUM_VF) : 0;
    fw.write_wait(FW_IRQ_STATUS, 32'h80);
    fw_expect(FW_FUNC_BARRIER_LO, 32'((64'd1 << NUM_FUNC) - 1));
    // a write with tags of the function still held
    tags_low_cycles = 40;
    fw.write(FW_FUNC_SEL, f);
    fw.write(FW_FUNC_NS_ATTACH, 32'h5);
    m_ns[f] = 32'h5;
    fw.read(f < 32 ? FW_FUNC_BARRIER_LO : FW_FUNC_BARRIER_HI, data);
    check(!data[f%32], "barrier bit set while nd_tags holds old tags");
    fw.read(FW_IRQ_STATUS, data);
    check(!data[FW_IRQ_BARRIER_BIT], "BARRIER interrupt before the barrier");
    wait_cycles(50);
    fw.read(f < 32 ? FW_FUNC_BARRIER_LO : FW_FUNC_BARRIER_HI, data);
    check(data[f%32], "barrier bit clear after nd_tags set it");
    fw.read(FW_IRQ_STATUS, data);
    check(data[FW_IRQ_BARRIER_BIT], "no BARRIER interrupt after the barrier set");
    fw.write_wait(FW_IRQ_STATUS, 32'h80);
    fw.read(FW_IRQ_STATUS, data);
    check(!data[FW_IRQ_BARRIER_BIT], "BARRIER interrupt not cleared");
    // The old set bit of nd_tags lasts for the masked cycles only, so a
    // write with nothing held raises the interrupt again.
    tags_low_cycles = 0;
    fw.write_wait(FW_FUNC_TAG_QUOTA, 32'd77);
    m_quota[f] = 77;
    wait_cycles(6);
    fw.read(FW_IRQ_STATUS, data);
    check(data[FW_IRQ_BARRIER_BIT], "no BARRIER interrupt after a write with nothing held");
    fw.write_wait(FW_IRQ_STATUS, 32'h80);
    tags_low_cycles = 20;
  endtask

  // BAR0 registers of every function
  logic [31:0] m_vf_aqa[NUM_FUNC_MAX];
  logic [63:0] m_vf_asq[NUM_FUNC_MAX];
  logic [63:0] m_vf_acq[NUM_FUNC_MAX];

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    for (int b = 0; b < 4; b++) if (strb[b]) old[8*b+:8] = data[8*b+:8];
    return old;
  endfunction

  task automatic test_func_bar();
    logic [31:0] data;
    int f;
    int cfg_func, cfg_delay;
    for (int g = 0; g < NUM_FUNC_MAX; g++) begin
      m_vf_aqa[g] = 0;
      m_vf_asq[g] = 0;
      m_vf_acq[g] = 0;
    end
    // CAP, CC and CSTS of each function
    for (int n = 0; n < 6; n++) begin
      f = (n == 5) ? LAST_SEL : $urandom_range(NUM_VF);
      bar_expect_f(f, BAR_CAP_LO, f > NUM_VF ? 0 : f == 0 ? 32'h1403_FFFF : 32'h1401_FFFF);
      bar_expect_f(f, BAR_CAP_HI, f > NUM_VF ? 0 : 32'h0000_0020);
      bar_expect_f(f, BAR_VS, f > NUM_VF ? 0 : 32'h0001_0400);
      data = $urandom & 32'h00FF_FFF0;
      bar_write_f(f, BAR_CC, data);
      bar.flush();
      if (f <= NUM_VF) m_cc[f] = data;
      for (int g = 0; g <= NUM_VF; g++) begin
        check(regs_func_cc_en[g] == m_cc[g][0], $sformatf("regs_func_cc_en of function %0d", g));
      end
      check(regs_cc == m_cc[0], "regs_cc after CC writes of other functions");
      bar_expect_f(f, BAR_CC, f > NUM_VF ? 0 : m_cc[f]);
      if (f != 0 && f <= NUM_VF) begin
        ctl_func_rdy[f] = 1;
        ctl_func_shst[2*f+:2] = 2'b01;
        bar_expect_f(f, BAR_CSTS, 32'h5);
        bar_expect_f(0, BAR_CSTS, {28'd0, ctl_csts_shst, ctl_csts_cfs, ctl_csts_rdy});
        ctl_func_rdy[f] = 0;
        ctl_func_cfs[f] = 1;
        ctl_func_shst[2*f+:2] = 2'b00;
        bar_expect_f(f, BAR_CSTS, 32'h2);
        ctl_func_cfs[f] = 0;
        // a VF has no INTMS or INTMC
        bar_write_f(f, BAR_INTMS, 32'hFFFF_FFFF);
        bar.flush();
        bar_expect_f(f, BAR_INTMS, 0);
      end
    end
    bar_expect_f(LAST_SEL, BAR_CSTS,
                 NUM_VF < NUM_VF_MAX ? 0 : {28'd0, ctl_func_shst[2*LAST_SEL+:2],
                                                              ctl_func_cfs[LAST_SEL], ctl_func_rdy[LAST_SEL]});

    // AQA, ASQ and ACQ of the VFs, nd_ctl reading beside BAR0
    for (int n = 0; n < 60; n++) begin
      logic [REG_ADDR_W-1:0] regs[] = '{BAR_AQA, BAR_ASQ_LO, BAR_ASQ_HI, BAR_ACQ_LO, BAR_ACQ_HI};
      logic [REG_ADDR_W-1:0] r = regs[$urandom_range(4)];
      logic [3:0] strb = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
      f = ($urandom_range(7) == 0) ? 0 : $urandom_range(NUM_VF);
      data = $urandom;
      bar_write_f(f, r, data, strb);
      bar.flush();
      if (f != 0) begin
        case (r)
          BAR_AQA: m_vf_aqa[f] = merge(m_vf_aqa[f], data, strb) & AQA_WR_MASK;
          BAR_ASQ_LO: m_vf_asq[f][31:0] = merge(m_vf_asq[f][31:0], data, strb);
          BAR_ASQ_HI: m_vf_asq[f][63:32] = merge(m_vf_asq[f][63:32], data, strb);
          BAR_ACQ_LO: m_vf_acq[f][31:0] = merge(m_vf_acq[f][31:0], data, strb);
          default: m_vf_acq[f][63:32] = merge(m_vf_acq[f][63:32], data, strb);
        endcase
      end
      f = $urandom_range(NUM_VF);
      if (f == 0) continue;
      cfg_func  = $urandom_range(1, NUM_VF);
      cfg_delay = $urandom_range(3);
      fork
        bar_expect_f(f, r,
                     r == BAR_AQA ? m_vf_aqa[f] : r == BAR_ASQ_LO ? m_vf_asq[f][31:0] :
                     r == BAR_ASQ_HI ? m_vf_asq[f][63:32] : r == BAR_ACQ_LO ? m_vf_acq[f][31:0] :
                     m_vf_acq[f][63:32]);
        begin
          int g = cfg_func;
          repeat (cfg_delay + 1) @(negedge clk);
          ctl_vf_cfg_rd_valid = 1;
          ctl_vf_cfg_rd_func  = FUNC_W'(g);
          @(negedge clk);
          ctl_vf_cfg_rd_valid = 0;
          ctl_vf_cfg_rd_func  = '0;
          check(
              regs_vf_cfg_aqa == m_vf_aqa[g] && regs_vf_cfg_asq == m_vf_asq[g] &&
                  regs_vf_cfg_acq == m_vf_acq[g] && regs_vf_cfg_cc == m_cc[g],
              $sformatf(
              "nd_ctl read of VF %0d: %h %h %h %h, expected %h %h %h %h",
              g,
              regs_vf_cfg_aqa,
              regs_vf_cfg_asq,
              regs_vf_cfg_acq,
              regs_vf_cfg_cc,
              m_vf_aqa[g],
              m_vf_asq[g],
              m_vf_acq[g],
              m_cc[g]
              ));
        end
      join
    end
    // the PF's stay in flops, untouched by the VFs
    bar_expect_f(0, BAR_AQA, regs_aqa);
    bar_expect_f(0, BAR_ASQ_LO, regs_asq[31:0]);
  endtask

  // doorbells of every function through its pair range
  task automatic ring_f(input int f, input int y, input bit cq, input int value);
    int g = m_qbase[f] + y;
    bit ok = 1;
    logic [63:0] ev;
    bit live = f <= NUM_VF;
    if (!func_rdy(f) || y > NUM_IOQ || y >= m_qcount[f] || g > NUM_IOQ) begin
      ok = 0;
      ev = db_event(EV_DB_REG, y, cq, value);
    end else if (!(cq ? cq_exists[g] : sq_exists[g]) || pair_owner[g] != f) begin
      ok = 0;
      ev = db_event(EV_DB_REG, y, cq, value);
    end else if (value > (cq ? cq_size[g] : sq_size[g]) || (cq && !cq_posted(
            ref_cq_head[g], cq_tail[g], value
        ))) begin
      ok = 0;
      ev = db_event(EV_DB_VALUE, y, cq, value);
    end
    ev[15:10] = 6'(f);
    if (!live || ctl_func_stop[live?f : 0]) begin
      // nothing at all for a function past NUM_VF or a stopped one
    end else if (ok) begin
      exp_commits.push_back('{cq, g, value});
      if (cq) ref_cq_head[g] = 16'(value);
    end else begin
      exp_events.push_back(ev);
    end
    bar_write_f(f, 14'(BAR_DB_BASE + 8 * y + (cq ? 4 : 0)),
                32'(value) | ($urandom & 32'hFFFF_0000));
  endtask

  // give every VF a pair range through the table, then ring from all of them
  task automatic setup_func_ranges();
    int next = 1;
    ctl_csts_rdy = 0;
    ctl_func_rdy = '0;
    for (int f = 1; f <= NUM_VF; f++) begin
      int count = (next <= NUM_IOQ) ? $urandom_range(1, 4) : 0;
      if (next + count > NUM_Q) count = NUM_Q - next;
      func_write(f, FW_FUNC_QUEUES, {16'd0, 8'(count), 8'(next <= NUM_IOQ ? next : 1)});
      func_write(f, FW_FUNC_VECTORS, {16'd0, 8'(count), 8'(next <= NUM_IOQ ? next : 1)});
      next += count;
    end
    func_write(0, FW_FUNC_QUEUES, {16'd0, 8'(NUM_Q), 8'd0});
    for (int q = 0; q < NUM_Q; q++) begin
      pair_owner[q] = 0;
      for (int f = 1; f <= NUM_VF; f++) begin
        if (q >= m_qbase[f] && q < m_qbase[f] + m_qcount[f]) pair_owner[q] = f;
      end
      // one pair in ten belongs to nobody the doorbell names
      if ($urandom_range(9) == 0) pair_owner[q] = NUM_VF_MAX;
    end
  endtask

  task automatic test_func_doorbells();
    bar.gap_pct = 10;
    setup_func_ranges();
    for (int q = 0; q < NUM_Q; q++) begin
      sq_exists[q] = $urandom_range(5) != 0;
      cq_exists[q] = $urandom_range(5) != 0;
      sq_size[q] = 16'($urandom_range(1, 63));
      cq_size[q] = 16'($urandom_range(1, 63));
      ref_cq_head[q] = ctx_cq_head[q];
      cq_tail[q] = 16'($urandom_range(cq_size[q]));
      ref_cq_head[q] = (ref_cq_head[q] > cq_size[q]) ? 0 : ref_cq_head[q];
      ctx_cq_head[q] = ref_cq_head[q];
    end
    for (int batch = 0; batch < 20; batch++) begin
      ctl_csts_rdy = $urandom_range(9) != 0;
      for (int f = 1; f <= NUM_VF; f++) ctl_func_rdy[f] = $urandom_range(9) != 0;
      wait_cycles(2);
      for (int i = 0; i < 24; i++) begin
        int f = ($urandom_range(19) == 0) ? LAST_SEL : $urandom_range(NUM_VF);
        int y = ($urandom_range(
            9
        ) == 0) ? $urandom_range(
            NUM_IOQ + 2
        ) : $urandom_range(
            m_qcount[f] + 1
        );
        ring_f(f, y, $urandom_range(1), $urandom_range(70));
      end
      bar.flush();
      wait_cycles(4);
      drain_events($sformatf("function doorbells %0d", batch));
      check_commits($sformatf("function doorbells %0d", batch));
    end
    ctl_csts_rdy = 0;
    ctl_func_rdy = '0;
    bar.gap_pct  = 0;
  endtask

  // table dword d of entry i of function f, 0 for an entry it does not own
  function automatic logic [31:0] entry_model(input int f, input int i, input int d);
    int g = m_vbase[f] + i;
    // below entry 0 the address falls in the doorbell window, which reads 0
    if (i < 0 || i >= m_vcount[f] || g >= NUM_Q || m_owner[g] != f) return 0;
    return table_model[g][32*d+:32];
  endfunction

  // MSI-X table and PBA of a VF through its vector range
  task automatic test_func_msix();
    logic [31:0] data;
    int f = NUM_VF > 0 ? $urandom_range(1, NUM_VF) : 0;
    int base, count;
    logic [NUM_Q-1:0] mask_before;
    if (NUM_VF == 0) begin
      // function 1 decodes nothing
      mask_before = regs_msix_mask;
      bar_write_f(1, BAR_MSIX_BASE + 12, {31'd0, !mask_before[0]});
      bar.flush();
      wait_cycles(2);
      bar_expect_f(1, BAR_MSIX_BASE + 12, 0);
      bar_expect_f(1, BAR_PBA_BASE, 0);
      check(regs_msix_mask == mask_before, "function 1 changed a vector mask");
      return;
    end
    // a range of its own, moved from whoever held it
    base  = $urandom_range(1, NUM_IOQ);
    count = $urandom_range(1, NUM_Q - base);
    func_write(f, FW_FUNC_VECTORS, {16'd0, 8'(count), 8'(base)});
    check_func_table("VF vector range");
    for (int i = 0; i < count; i++) begin
      check(regs_msix_mask[base+i], $sformatf("vector %0d unmasked after its move", base + i));
    end

    // entries written by the VF land in its global vectors
    for (int i = 0; i < count + 2; i++) begin
      logic [95:0] entry = {$urandom, $urandom, $urandom};
      for (int d = 0; d < 3; d++)
      bar_write_f(f, 14'(BAR_MSIX_BASE + 16 * i + 4 * d), entry[32*d+:32]);
      if (i < count) table_model[base+i] = entry;
    end
    bar.flush();
    irq_reads_on = 1;
    for (int i = 0; i < count + 2; i++) begin
      for (int d = 0; d < 3; d++) begin
        bar_expect_f(f, 14'(BAR_MSIX_BASE + 16 * i + 4 * d),
                     i < count ? table_model[base+i][32*d+:32] : 0);
      end
    end
    irq_reads_on = 0;
    // the PF no longer sees them
    bar_expect_f(0, 14'(BAR_MSIX_BASE + 16 * (base - m_vbase[0])), entry_model(
                 0, base - m_vbase[0], 0));

    // and their writes to it are dropped
    if (base >= m_vbase[0]) begin
      bar_write_f(0, 14'(BAR_MSIX_BASE + 16 * (base - m_vbase[0]) + 8), ~table_model[base][95:64]);
      bar_write_f(0, 14'(BAR_MSIX_BASE + 16 * (base - m_vbase[0]) + 12), 32'h0);
      bar.flush();
      bar_expect_f(f, BAR_MSIX_BASE + 8, table_model[base][95:64]);
      bar_expect_f(f, BAR_MSIX_BASE + 12, 32'h1);
    end

    // vector control of the VF, and the function term of the mask
    mask_before = regs_msix_mask;
    bar_write_f(f, 14'(BAR_MSIX_BASE + 16 * 0 + 12), 32'h0);
    bar_write_f(f, 14'(BAR_MSIX_BASE + 16 * count + 12), 32'h0);
    bar.flush();
    wait_cycles(2);
    check(!regs_msix_mask[base], "VF unmask of its entry 0");
    if (base + count < NUM_Q) begin
      check(regs_msix_mask[base+count] == mask_before[base+count],
            "VF unmasked a vector past VCOUNT");
    end
    bar_expect_f(f, BAR_MSIX_BASE + 12, 0);
    bar_expect_f(f, 14'(BAR_MSIX_BASE + 16 * count + 12), 0);
    pcie_msix_func_mask[f] = 1;
    wait_cycles(3);
    check(regs_msix_mask[base], "function mask of the VF not seen by nd_irq");
    pcie_msix_func_mask[f] = 0;
    pcie_msix_enable[f] = 0;
    wait_cycles(3);
    check(regs_msix_mask[base], "MSI-X enable of the VF not seen by nd_irq");
    pcie_msix_enable[f] = 1;
    wait_cycles(3);
    check(!regs_msix_mask[base], "VF vector still masked after its function term cleared");
    bar_expect_f(f, BAR_MSIX_BASE + 12, 0);

    // the owner goes with each nd_irq read, checked by the read monitor
    irq_reads = 0;
    irq_reads_on = 1;
    wait_cycles(4 * NUM_Q);
    irq_reads_on = 0;
    wait_cycles(2);

    // PBA of the VF from its own entry 0
    for (int n = 0; n < 4; n++) begin
      for (int b = 0; b < NUM_Q; b++) irq_pba[b] = $urandom_range(1);
      for (int dw = 0; dw * 32 < count + 32; dw++) begin
        logic [31:0] expected = 0;
        for (int b = 0; b < 32; b++) begin
          if (dw * 32 + b < count) expected[b] = irq_pba[base+dw*32+b];
        end
        bar_expect_f(f, 14'(BAR_PBA_BASE + 4 * dw), expected);
      end
    end

    // A pending vector moved back to the PF is masked and cleared, and a
    // move from under a bound CQ is refused.
    irq_pba = '0;
    irq_pba[base] = 1'b1;
    qctx_vec_bound[base] = 1'b1;
    func_write(f, FW_FUNC_VECTORS, {16'd0, 8'd0, 8'(base)});
    check_func_table("move refused by a bound vector");
    check(!regs_msix_mask[base], "refused move masked the vector");
    qctx_vec_bound[base] = 1'b0;
    func_write(f, FW_FUNC_VECTORS, {16'd0, 8'd0, 8'(base)});
    check_func_table("vectors returned to the PF");
    check(regs_msix_mask[base], "vector returned to the PF left unmasked");
    bar_expect_f(0, 14'(BAR_MSIX_BASE + 16 * (base - m_vbase[0]) + 8), entry_model(
                 0, base - m_vbase[0], 2));
    fw.write_wait(FW_FUNC_REJECT, 32'h1);
    m_rej = 0;
  endtask


  // ---------------------------------------------------------------------
  // function reset: a model of FW_FUNC_RESET, FW_FUNC_RST, RIP, the stop,
  // the FLR drop and the clear step, written from the register map
  logic [NUM_FUNC-1:0] take_drive = '0;
  logic [NUM_FUNC-1:0] take_on_clear = '0;
  logic [63:0] m_rst = '0;
  int rst_pulses[$];
  int take_meets_clear = 0;

  // a take can be made to land in the cycle of a W1C write of FW_FUNC_RST
  wire rst_clear_fires = dut.fw_func_wr_valid &&
      (dut.fw_func_wr_reg == FW_FUNC_RST_LO || dut.fw_func_wr_reg == FW_FUNC_RST_HI);
  assign ctl_func_rst_take = take_drive | (rst_clear_fires ? take_on_clear : '0);

  always @(posedge clk) begin
    if (rst_n && regs_func_rst_valid) rst_pulses.push_back(int'(regs_func_rst_func));
    if (rst_n && rst_clear_fires && (take_on_clear != 0)) take_meets_clear++;
  end

  task automatic take(input logic [NUM_FUNC-1:0] bits);
    @(negedge clk);
    take_drive = bits;
    @(negedge clk);
    take_drive = '0;
    for (int f = 1; f < NUM_FUNC; f++) if (bits[f]) m_rst[f] = 1'b1;
  endtask

  task automatic rst_expect(input string what);
    logic [31:0] data;
    fw.read(FW_FUNC_RST_LO, data);
    check(data == m_rst[31:0], $sformatf(
          "%s: FW_FUNC_RST_LO 0x%08h, expected 0x%08h", what, data, m_rst[31:0]));
    fw.read(FW_FUNC_RST_HI, data);
    check(data == m_rst[63:32], $sformatf(
          "%s: FW_FUNC_RST_HI 0x%08h, expected 0x%08h", what, data, m_rst[63:32]));
    fw.read(FW_IRQ_STATUS, data);
    check(data[FW_IRQ_FRST_BIT] == (m_rst != 0), $sformatf("%s: FW_IRQ_STATUS.FRST", what));
  endtask

  function automatic logic [31:0] func_ctl_status(input int f);
    logic [31:0] word = '0;
    if (f > NUM_VF) return 0;
    word[FW_CTL_RDY_BIT] = func_rdy(f);
    word[FW_CTL_CFS_BIT] = (f == 0) ? ctl_csts_cfs : ctl_func_cfs[f];
    word[FW_CTL_SHST_LSB+:2] = (f == 0) ? ctl_csts_shst : ctl_func_shst[2*f+:2];
    word[FW_CTL_RIP_BIT] = (f == 0) ? 1'b0 : ctl_func_rip[f];
    word[FW_CTL_EN_BIT] = m_cc[f][0];
    word[FW_CTL_SHN_LSB+:2] = m_cc[f][15:14];
    return word;
  endfunction

  // FW_FUNC_RESET, FW_FUNC_RST, FRST and RIP
  task automatic test_func_reset_regs();
    logic [31:0] data;
    int f;
    m_rst = '0;
    fw.write_wait(FW_IRQ_ENABLE, 32'h0);
    rst_expect("after reset");
    fw_expect(FW_FUNC_RESET, 32'h0);

    // a reset request of every kind of function, bits 31:6 ignored
    for (int n = 0; n < 16; n++) begin
      f = (n == 0) ? 0 : (n == 1) ? NUM_VF_MAX : (n == 2) ? LAST_SEL : $urandom_range(NUM_VF_MAX);
      rst_pulses.delete();
      fw.write_wait(FW_FUNC_RESET, {26'($urandom), 6'(f)});
      wait_cycles(3);
      if (f >= 1 && f <= NUM_VF) begin
        check(rst_pulses.size() == 1 && rst_pulses[0] == f, $sformatf(
              "FW_FUNC_RESET of function %0d: requests %p", f, rst_pulses));
      end else begin
        check(rst_pulses.size() == 0, $sformatf(
              "FW_FUNC_RESET of function %0d passed on: %p", f, rst_pulses));
        m_rej = 1;
        m_rej_func = f;
        m_rej_reg = FW_FUNC_RESET[7:0];
      end
      fw_expect(FW_FUNC_REJECT, {8'd0, 8'(m_rej_reg), 2'd0, 6'(m_rej_func), 7'd0, m_rej});
      fw.read(FW_IRQ_STATUS, data);
      check(data[FW_IRQ_FUNC_BIT] == m_rej, "FW_IRQ_STATUS.FUNC after FW_FUNC_RESET");
      if (m_rej && $urandom_range(1)) begin
        fw.write_wait(FW_FUNC_REJECT, 32'h1);
        m_rej = 0;
      end
    end
    // two requests back to back give two pulses
    if (NUM_VF > 0) begin
      rst_pulses.delete();
      fw.write(FW_FUNC_RESET, 32'(NUM_VF));
      fw.write_wait(FW_FUNC_RESET, 32'd1);
      wait_cycles(3);
      check(rst_pulses.size() == 2 && rst_pulses[0] == NUM_VF && rst_pulses[1] == 1, $sformatf(
            "two FW_FUNC_RESET writes: requests %p", rst_pulses));
    end
    check_func_table("after FW_FUNC_RESET writes");

    // taken resets set FW_FUNC_RST, bit 0 never, and W1C clears them
    take(1);
    rst_expect("take of the PF");
    for (int n = 0; n < (NUM_VF > 0 ? 10 : 0); n++) begin
      logic [NUM_FUNC-1:0] bits = '0;
      logic [31:0] low = $urandom;
      logic [31:0] high = $urandom;
      for (int k = 0; k < 1 + $urandom_range(3); k++) bits[$urandom_range(NUM_VF)] = 1'b1;
      take(bits);
      rst_expect($sformatf("take %0d", n));
      fw.write_wait(FW_FUNC_RST_LO, low);
      m_rst[31:0] &= ~low;
      fw.write_wait(FW_FUNC_RST_HI, high);
      m_rst[63:32] &= ~high;
      rst_expect($sformatf("clear %0d", n));
    end

    // a take wins over a W1C clear of its bit in the same cycle
    if (NUM_VF > 0) begin
      f = $urandom_range(1, NUM_VF);
      take_meets_clear = 0;
      take_on_clear = '0;
      take_on_clear[f] = 1'b1;
      fw.write_wait(f < 32 ? FW_FUNC_RST_LO : FW_FUNC_RST_HI, 32'hFFFF_FFFF);
      take_on_clear = '0;
      check(take_meets_clear == 1, $sformatf("%0d takes met the clear", take_meets_clear));
      if (f < 32) m_rst[31:0] = '0;
      else m_rst[63:32] = '0;
      m_rst[f] = 1'b1;
      rst_expect("take meeting a clear");
    end

    // FRST alone raises fw_irq and is read only in FW_IRQ_STATUS
    fw.write_wait(FW_IRQ_ENABLE, 32'h100);
    fw_expect(FW_IRQ_ENABLE, 32'h100);
    wait_cycles(2);
    check(fw_irq == (m_rst != 0), "fw_irq with FRST enabled");
    fw.write_wait(FW_FUNC_RST_LO, 32'hFFFF_FFFF);
    fw.write_wait(FW_FUNC_RST_HI, 32'hFFFF_FFFF);
    m_rst = '0;
    wait_cycles(2);
    check(!fw_irq, "fw_irq with FW_FUNC_RST clear");
    if (NUM_VF > 0) begin
      f = $urandom_range(1, NUM_VF);
      @(negedge clk);
      take_drive[f] = 1'b1;
      @(negedge clk);
      take_drive = '0;
      m_rst[f]   = 1'b1;
      check(!fw_irq, "fw_irq in the cycle FW_FUNC_RST sets");
      @(negedge clk);
      check(fw_irq, "fw_irq a cycle after FW_FUNC_RST set");
      fw.write_wait(FW_IRQ_STATUS, 32'h1FF);
      m_rej = 0;
      rst_expect("W1C of FW_IRQ_STATUS");
      check(fw_irq, "fw_irq after a write of FW_IRQ_STATUS");
      fw.write_wait(FW_IRQ_ENABLE, 32'h0FF);
      wait_cycles(2);
      check(!fw_irq, "fw_irq with FRST disabled");
      fw.write_wait(f < 32 ? FW_FUNC_RST_LO : FW_FUNC_RST_HI, 32'd1 << (f % 32));
      m_rst[f] = 1'b0;
      rst_expect("last bit cleared");
    end
    fw.write_wait(FW_IRQ_ENABLE, 32'h0);
    if (m_rej) begin
      fw.write_wait(FW_FUNC_REJECT, 32'h1);
      m_rej = 0;
    end

    // RIP of the selected function only
    for (int n = 0; n < 6; n++) begin
      ctl_func_rip = '0;
      for (int k = 1; k <= NUM_VF; k++) ctl_func_rip[k] = $urandom_range(2) == 0;
      f = (n == 0) ? 0 : (n == 5) ? LAST_SEL : $urandom_range(NUM_VF);
      fw.write_wait(FW_FUNC_SEL, f);
      fw_expect(FW_FUNC_CTL_STATUS, func_ctl_status(f));
      fw.read(FW_CTL_STATUS, data);
      check(!data[FW_CTL_RIP_BIT], "RIP in FW_CTL_STATUS");
    end
    ctl_func_rip = '0;
  endtask

  // doorbells while some functions are stopped, each batch with its own set
  task automatic test_stop_doorbells();
    bar.gap_pct = 10;
    for (int batch = 0; batch < 12; batch++) begin
      ctl_csts_rdy  = 1'b1;
      ctl_func_stop = '0;
      for (int f = 1; f <= NUM_VF; f++) begin
        ctl_func_rdy[f]  = $urandom_range(7) != 0;
        ctl_func_stop[f] = $urandom_range(2) == 0;
      end
      wait_cycles(2);
      for (int i = 0; i < 24; i++) begin
        int f = $urandom_range(NUM_VF);
        int y = $urandom_range(m_qcount[f]);
        ring_f(f, y, $urandom_range(1), $urandom_range(70));
      end
      bar.flush();
      wait_cycles(4);
      drain_events($sformatf("doorbells with stops %0d", batch));
      check_commits($sformatf("doorbells with stops %0d", batch));
    end
    ctl_func_stop = '0;
    ctl_func_rdy  = '0;
    ctl_csts_rdy  = 1'b0;
    bar.gap_pct   = 0;
  endtask

  // A stop that meets a doorbell: the doorbell is dropped if the stop is high
  // in its handshake or lookup cycle, and commits two cycles after the
  // handshake otherwise.
  time db_fire_time;
  time db_commit_time;
  always @(posedge clk) begin
    if (dut.bar_db_valid) db_fire_time = $time;
    if (regs_db_sq_wr || regs_db_cq_wr) db_commit_time = $time;
  end

  task automatic test_stop_meets_doorbell();
    int f, g, value;
    time period;
    if (NUM_VF == 0) return;
    f = $urandom_range(1, NUM_VF);
    if (m_qcount[f] == 0) f = 1;
    g = m_qbase[f];
    pair_owner[g] = f;
    sq_exists[g] = 1'b1;
    sq_size[g] = 16'd63;
    ctl_func_rdy[f] = 1'b1;
    bar.gap_pct = 0;
    bar.bready_pct = 100;
    @(posedge clk);
    period = $time;
    @(posedge clk);
    period = $time - period;
    // the stop rises k cycles after the handshake cycle (-1: before it), or
    // falls in the lookup (-2) or check (-3) cycle
    for (int k = -3; k <= 3; k++) begin
      bit dropped = (k <= 0);
      value = $urandom_range(63);
      ctl_func_stop[f] = (k < 0);
      wait_cycles(2);
      fork
        begin
          bar_write_f(f, 14'(BAR_DB_BASE + 0), 32'(value));
          bar.flush();
        end
        begin
          do @(posedge clk); while (!(dut.bar_db_valid && dut.bar_db_func == FUNC_W'(f)));
          if (k >= 0) begin
            repeat (k) @(posedge clk);
            @(negedge clk);
            ctl_func_stop[f] = 1'b1;
          end else if (k == -2) begin
            @(negedge clk);
            ctl_func_stop[f] = 1'b0;
          end else if (k == -3) begin
            @(posedge clk);
            @(negedge clk);
            ctl_func_stop[f] = 1'b0;
          end
        end
      join
      if (!dropped) exp_commits.push_back('{0, g, value});
      wait_cycles(4);
      if (!dropped) begin
        check(db_commit_time - db_fire_time == 2 * period, $sformatf(
              "doorbell with the stop %0d cycles after it committed %0t after its handshake",
              k,
              db_commit_time - db_fire_time
              ));
      end
      drain_events($sformatf("stop at %0d", k));
      check_commits($sformatf("stop at %0d", k));
      ctl_func_stop = '0;
    end
    ctl_func_rdy = '0;
  endtask

  // the stop bit of the owner masks every vector of a stopped function
  task automatic test_stop_mask();
    int f, g, base, count;
    logic [NUM_Q-1:0] old_mask;
    logic [NUM_Q-1:0] owned;
    if (NUM_VF == 0) begin
      @(negedge clk);
      old_mask = regs_msix_mask;
      ctl_func_stop = '1;
      wait_cycles(3);
      check(regs_msix_mask == old_mask, "stop bit 0 changed the PF's masks");
      ctl_func_stop = '0;
      return;
    end
    f = $urandom_range(1, NUM_VF);
    g = (NUM_VF > 1) ? ((f % NUM_VF) + 1) : 0;
    base = $urandom_range(1, NUM_IOQ);
    count = $urandom_range(1, NUM_Q - base);
    func_write(f, FW_FUNC_VECTORS, {16'd0, 8'(count), 8'(base)});
    for (int i = 0; i < count; i++) bar_write_f(f, 14'(BAR_MSIX_BASE + 16 * i + 12), 32'h0);
    for (int v = 0; v < NUM_Q; v++) begin
      if (m_owner[v] == 0 && v >= m_vbase[0] && v < m_vbase[0] + m_vcount[0] && $urandom_range(
              1
          )) begin
        bar_write_f(0, 14'(BAR_MSIX_BASE + 16 * (v - m_vbase[0]) + 12), 32'h0);
      end
    end
    bar.flush();
    wait_cycles(3);
    for (int v = 0; v < NUM_Q; v++) owned[v] = m_owner[v] == f;
    check((regs_msix_mask & owned) == 0, "vectors of the VF masked before its stop");
    for (int n = 0; n < 3; n++) begin
      @(negedge clk);
      old_mask = regs_msix_mask;
      ctl_func_stop[f] = 1'b1;
      if (n == 2 && g != 0) ctl_func_stop[g] = 1'b1;
      #0 check(regs_msix_mask == old_mask, "mask changed in the cycle the stop rose");
      @(negedge clk);
      for (int v = 0; v < NUM_Q; v++) begin
        bit expect_mask = old_mask[v] || owned[v] || (ctl_func_stop[g] && g != 0 && m_owner[v] == g);
        check(regs_msix_mask[v] == expect_mask, $sformatf(
              "vector %0d mask %0d a cycle after the stop, expected %0d",
              v,
              regs_msix_mask[v],
              expect_mask
              ));
      end
      // vector control keeps the table's mask bit
      bar_expect_f(f, BAR_MSIX_BASE + 12, 32'h0);
      @(negedge clk);
      ctl_func_stop = '0;
      @(negedge clk);
      check(regs_msix_mask == old_mask, "masks after the stop fell");
    end
  endtask

  // BAR0 under FLR: writes of the function dropped from the cycle after the
  // rise until the fall, reads of it 0, other functions served
  int flr_fires[$];
  int flr_watch = -1;
  bit flr_prev = 0;
  always @(posedge clk) begin
    if (rst_n && flr_watch >= 0 && dut.u_bar.bar_wr_fire &&
        dut.u_bar.bar_wr_func == FUNC_W'(flr_watch)) begin
      flr_fires.push_back(!(ctl_func_flr[flr_watch] && flr_prev));
    end
    flr_prev = (flr_watch >= 0) ? ctl_func_flr[flr_watch] : 1'b0;
  end

  function automatic logic [31:0] vf_reg_model(input int f, input logic [REG_ADDR_W-1:0] r);
    case (r)
      BAR_CC: return m_cc[f];
      BAR_AQA: return m_vf_aqa[f];
      BAR_ASQ_LO: return m_vf_asq[f][31:0];
      BAR_ASQ_HI: return m_vf_asq[f][63:32];
      BAR_ACQ_LO: return m_vf_acq[f][31:0];
      default: return m_vf_acq[f][63:32];
    endcase
  endfunction

  task automatic vf_reg_set(input int f, input logic [REG_ADDR_W-1:0] r, input logic [31:0] data);
    case (r)
      BAR_CC: m_cc[f] = data & CC_WR_MASK;
      BAR_AQA: m_vf_aqa[f] = data & AQA_WR_MASK;
      BAR_ASQ_LO: m_vf_asq[f][31:0] = data;
      BAR_ASQ_HI: m_vf_asq[f][63:32] = data;
      BAR_ACQ_LO: m_vf_acq[f][31:0] = data;
      default: m_vf_acq[f][63:32] = data;
    endcase
  endtask

  task automatic test_flr_bar();
    logic [REG_ADDR_W-1:0] regs[] = '{
        BAR_CC,
        BAR_AQA,
        BAR_ASQ_LO,
        BAR_ASQ_HI,
        BAR_ACQ_LO,
        BAR_ACQ_HI
    };
    logic [31:0] values[6];
    logic [31:0] data;
    int f, g;
    if (NUM_VF == 0) return;
    f = $urandom_range(1, NUM_VF);
    g = (NUM_VF > 1) ? ((f % NUM_VF) + 1) : 0;
    bar.gap_pct = 0;
    bar.bready_pct = 100;
    foreach (regs[i]) begin
      data = $urandom & ((regs[i] == BAR_CC) ? 32'h00FF_FFF0 : 32'hFFFF_FFFF);
      bar_write_f(f, regs[i], data);
      vf_reg_set(f, regs[i], data);
    end
    bar.flush();

    // the rise and the fall meet a stream of writes, one per cycle
    for (int n = 0; n < 6; n++) begin
      int rise = $urandom_range(6);
      int len = 1 + $urandom_range(4);
      flr_fires.delete();
      flr_watch = f;
      fork
        begin
          foreach (regs[i]) begin
            values[i] = $urandom & ((regs[i] == BAR_CC) ? 32'h00FF_FFF0 : 32'hFFFF_FFFF);
            bar_write_f(f, regs[i], values[i]);
          end
          bar.flush();
        end
        begin
          repeat (rise) @(negedge clk);
          ctl_func_flr[f] = 1'b1;
          repeat (len) @(negedge clk);
          ctl_func_flr[f] = 1'b0;
        end
      join
      flr_watch = -1;
      check(flr_fires.size() == regs.size(), $sformatf("%0d writes seen", flr_fires.size()));
      foreach (regs[i]) if (i < flr_fires.size() && flr_fires[i]) vf_reg_set(f, regs[i], values[i]);
      ctl_func_flr = '0;
      foreach (regs[i]) bar_expect_f(f, regs[i], vf_reg_model(f, regs[i]));
      check(regs_func_cc_en[f] == m_cc[f][0], "CC.EN output after writes under FLR");
    end

    // held FLR: every write dropped, every read 0, the other function served
    @(negedge clk);
    ctl_func_flr[f] = 1'b1;
    ctl_func_rdy[f] = 1'b1;
    wait_cycles(2);
    foreach (regs[i]) bar_write_f(f, regs[i], $urandom);
    bar_write_f(f, BAR_MSIX_BASE + 12, 32'h1);
    bar_write_f(f, BAR_DB_BASE, 32'h1);
    data = $urandom & 32'h00FF_FFF0;
    bar_write_f(g, BAR_CC, data);
    bar.flush();
    m_cc[g] = data;
    wait_cycles(4);
    check(seen_commits.size() == 0, "doorbell committed under FLR");
    drain_events("doorbell under FLR");
    foreach (regs[i]) bar_expect_f(f, regs[i], 32'h0);
    bar_expect_f(f, BAR_CAP_LO, 32'h0);
    bar_expect_f(f, BAR_VS, 32'h0);
    bar_expect_f(f, BAR_CSTS, 32'h0);
    bar_expect_f(f, BAR_MSIX_BASE + 8, 32'h0);
    bar_expect_f(f, BAR_PBA_BASE, 32'h0);
    bar_expect_f(g, BAR_CC, m_cc[g]);
    bar_expect_f(g, BAR_VS, 32'h0001_0400);
    check(regs_func_cc_en[f] == m_cc[f][0], "CC.EN output under FLR");
    @(negedge clk);
    ctl_func_flr[f] = 1'b0;
    ctl_func_rdy[f] = 1'b0;
    foreach (regs[i]) bar_expect_f(f, regs[i], vf_reg_model(f, regs[i]));
    bar_expect_f(f, BAR_CSTS, 32'h0);
    bar_expect_f(f, BAR_VS, 32'h0001_0400);
    // restore a disabled VF for the tests after this one
    bar_write_f(f, BAR_CC, 32'h0);
    bar_write_f(g, BAR_CC, 32'h0);
    bar.flush();
    m_cc[f] = 0;
    m_cc[g] = 0;
  endtask

  // clear steps with every combination of flags
  task automatic clear_step(input int f, input bit flr, input bit regs, input bit offline);
    @(negedge clk);
    ctl_func_clear_valid = 1'b1;
    ctl_func_clear_func = FUNC_W'(f);
    ctl_func_clear_flr = flr;
    ctl_func_clear_regs = regs;
    ctl_func_clear_offline = offline;
    @(negedge clk);
    ctl_func_clear_valid = 1'b0;
    ctl_func_clear_func = FUNC_W'($urandom);
    ctl_func_clear_flr = $urandom_range(1);
    ctl_func_clear_regs = $urandom_range(1);
    ctl_func_clear_offline = $urandom_range(1);
  endtask

  task automatic test_clear_step();
    logic [REG_ADDR_W-1:0] regs[] = '{
        BAR_CC,
        BAR_AQA,
        BAR_ASQ_LO,
        BAR_ASQ_HI,
        BAR_ACQ_LO,
        BAR_ACQ_HI
    };
    logic [NUM_Q-1:0] masks;
    int f, g, base, count;
    logic [31:0] data;
    if (NUM_VF == 0) begin
      // a clear of the PF does nothing
      masks = regs_msix_mask;
      for (int v = 0; v < NUM_Q; v++) clear_cycles[v] = 0;
      clear_step(0, 1, 1, 1);
      wait_cycles(6);
      for (int v = 0; v < NUM_Q; v++) check(clear_cycles[v] == 0, "vector cleared by a PF clear");
      check(regs_msix_mask == masks && regs_func_online[0], "PF clear changed the PF");
      bar_expect_f(0, BAR_CC, m_cc[0]);
      return;
    end
    for (int combo = 0; combo < 16; combo++) begin
      bit flr = combo[0];
      bit regs_flag = combo[1];
      bit offline = combo[2];
      f = $urandom_range(1, NUM_VF);
      g = (NUM_VF > 1) ? ((f % NUM_VF) + 1) : 0;
      ctl_func_rdy = '0;
      base = $urandom_range(1, NUM_IOQ);
      count = $urandom_range(combo[3], NUM_Q - base);
      func_write(f, FW_FUNC_VECTORS, {16'd0, 8'(count), 8'(base)});
      func_write(f, FW_FUNC_ONLINE, 32'h1);
      // live registers and unmasked vectors of the VF and of its neighbour
      foreach (regs[i]) begin
        data = $urandom & ((regs[i] == BAR_CC) ? 32'h00FF_FFF1 : 32'hFFFF_FFFF);
        bar_write_f(f, regs[i], data);
        vf_reg_set(f, regs[i], data);
        if (g != 0) begin
          data = $urandom & ((regs[i] == BAR_CC) ? 32'h00FF_FFF0 : 32'hFFFF_FFFF);
          bar_write_f(g, regs[i], data);
          vf_reg_set(g, regs[i], data);
        end
      end
      for (int i = 0; i < count; i++) bar_write_f(f, 14'(BAR_MSIX_BASE + 16 * i + 12), 32'h0);
      bar.flush();
      wait_cycles(2);
      masks = regs_msix_mask;

      // the reset as nd_ctl runs it: stopped, RDY still 1, then the clear
      @(negedge clk);
      ctl_func_stop[f] = 1'b1;
      ctl_func_rdy[f]  = 1'b1;
      wait_cycles(3);
      for (int v = 0; v < NUM_Q; v++) clear_cycles[v] = 0;
      clear_step(f, flr, regs_flag, offline);
      // nd_ctl reads the entry at once, which must already be 0
      ctl_vf_cfg_rd_valid = 1'b1;
      ctl_vf_cfg_rd_func  = FUNC_W'(f);
      check(regs_func_online[f] == !offline, "ONLINE in the cycle after the clear");
      @(negedge clk);
      ctl_vf_cfg_rd_valid = 1'b0;
      if (!regs_flag) begin
        check(
            regs_vf_cfg_cc == m_cc[f] && regs_vf_cfg_aqa == m_vf_aqa[f] &&
                  regs_vf_cfg_asq == m_vf_asq[f] && regs_vf_cfg_acq == m_vf_acq[f],
            "nd_ctl read of a VF after a clear without regs");
      end else begin
        check(
            regs_vf_cfg_cc == 0 && regs_vf_cfg_aqa == 0 && regs_vf_cfg_asq == 0 &&
                  regs_vf_cfg_acq == 0,
            "nd_ctl read of a VF after its registers were cleared");
      end
      wait_cycles(4);
      for (int v = 0; v < NUM_Q; v++) begin
        check(clear_cycles[v] == ((m_owner[v] == f) ? 2 : 0), $sformatf(
              "clear of VF %0d held vector %0d for %0d cycles", f, v, clear_cycles[v]));
        clear_cycles[v] = 0;
      end
      @(negedge clk);
      ctl_func_stop = '0;
      ctl_func_rdy  = '0;
      @(negedge clk);

      // what the flags cleared, and nothing of the neighbour
      if (regs_flag) begin
        m_cc[f] = 0;
        m_vf_aqa[f] = 0;
        m_vf_asq[f] = 0;
        m_vf_acq[f] = 0;
      end
      if (offline) m_online[f] = 0;
      for (int v = 0; v < NUM_Q; v++) begin
        bit expect_mask = masks[v] || (flr && m_owner[v] == f);
        check(regs_msix_mask[v] == expect_mask, $sformatf(
              "vector %0d mask %0d after a clear with flr %0d", v, regs_msix_mask[v], flr));
      end
      for (int i = 0; i < count; i++) bar_expect_f(f, 14'(BAR_MSIX_BASE + 16 * i + 12), 32'(flr));
      foreach (regs[i]) begin
        bar_expect_f(f, regs[i], vf_reg_model(f, regs[i]));
        if (g != 0) bar_expect_f(g, regs[i], vf_reg_model(g, regs[i]));
      end
      check(regs_func_cc_en[f] == m_cc[f][0], "CC.EN output after a clear");
      check_func_table($sformatf("after clear %0d", combo));

      // a cleared dword starts again as after reset, strobes and all
      if (regs_flag) begin
        bar_write_f(f, BAR_ASQ_LO, 32'hA5A5_5A5A, 4'b0100);
        bar.flush();
        m_vf_asq[f][31:0] = 32'h00A5_0000;
        bar_expect_f(f, BAR_ASQ_LO, m_vf_asq[f][31:0]);
      end
      bar_write_f(f, BAR_CC, 32'h0);
      bar.flush();
      m_cc[f] = 0;
    end
  endtask

  // ---------------------------------------------------------------------
  initial begin
    for (int b = 0; b < FW_BUF_BYTES; b++) buf_model[b] = 8'h00;
    for (int t = 0; t < NUM_TAGS; t++) tag_func[t] = $urandom_range(NUM_VF);
    wait_cycles(3);
    rst_n <= 1'b1;
    wait_cycles(2);
    test_bar_registers();
    test_reset();
    test_msix();
    test_doorbells();
    test_back_to_back();
    test_fw_back_to_back();
    // firmware port with gaps and back-pressure from here on
    fw.gap_pct = 20;
    fw.bready_pct = 70;
    fw.rready_pct = 70;
    bar.rready_pct = 70;
    test_fw_registers();
    test_fw_readback();
    test_event_overflow();
    test_qdel_stale();
    test_mailbox();
    test_transfers();
    // functions
    fw.gap_pct = 0;
    model_reset();
    test_func_table();
    test_barrier();
    test_func_bar();
    test_func_doorbells();
    test_func_msix();
    test_func_reset_regs();
    test_stop_doorbells();
    test_stop_meets_doorbell();
    test_stop_mask();
    test_flr_bar();
    test_clear_step();
    wait_cycles(10);
    errors += bar.errors + fw.errors;
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule
