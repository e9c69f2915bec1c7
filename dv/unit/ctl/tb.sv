// nd_ctl unit test: enable checks, the controller reset drain with an
// enable written during it, shutdown with a command held by firmware or a
// mover still busy, SQ and CQ deletion, every wait with a grant and a fetch
// still on their way, and the VF enables with their checks, failures, CFS
// rules and the PF's drain, and the function reset of the VFs against a
// model of its causes, waits and clear steps

module tb;

  parameter int NUM_IOQ = 128;
  parameter int NUM_TAGS = 1024;
  parameter int NUM_RD = 48;
  parameter int NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_regmap.vh"

  localparam int WATCHDOG = 100000;
  // cycles within which a decision must show
  localparam int REACT = 12;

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

  logic [31:0] regs_cc = '0;
  logic [31:0] regs_aqa = '0;
  logic [ADDR_W-1:0] regs_asq = '0;
  logic [ADDR_W-1:0] regs_acq = '0;
  logic regs_shn_ack = 1'b0;
  logic regs_qdel_valid = 1'b0;
  logic regs_qdel_ready;
  logic regs_qdel_cq = 1'b0;
  logic [QID_W-1:0] regs_qdel_qid = '0;
  logic sqfetch_cfs_set = 1'b0;
  logic cq_cfs_set = 1'b0;
  logic irq_cfs_set = 1'b0;
  logic sqfetch_idle = 1'b1;
  logic ptrwalk_idle = 1'b1;
  logic rdma_idle = 1'b1;
  logic wdma_idle = 1'b1;
  logic cq_idle = 1'b1;
  logic irq_idle = 1'b1;
  logic tags_idle = 1'b1;
  logic tags_hw_idle = 1'b1;
  logic [NUM_Q-1:0] tags_qidle = '1;
  logic [NUM_Q-1:0] cq_busy = '0;
  logic [NUM_Q-1:0] qctx_sq_work = '0;
  logic [NUM_Q-1:0] sqarb_sq_busy = '0;
  logic [1:0] sqarb_gnt_busy = '0;

  // function table, VF registers and the pair valid bits of nd_qctx
  logic [NUM_FUNC*QID_W-1:0] regs_func_qbase = '0;
  logic [NUM_FUNC*QID_W-1:0] regs_func_qcount = '0;
  logic [NUM_FUNC*VEC_W-1:0] regs_func_vbase = '0;
  logic [NUM_FUNC*VEC_W-1:0] regs_func_vcount = '0;
  logic [NUM_FUNC*TAG_QUOTA_W-1:0] regs_func_tag_quota = '0;
  logic [NUM_FUNC-1:0] regs_func_online = '0;
  logic [NUM_FUNC-1:0] regs_func_cc_en;
  logic ctl_vf_cfg_rd_valid;
  logic [FUNC_W-1:0] ctl_vf_cfg_rd_func;
  logic [REG_DATA_W-1:0] regs_vf_cfg_cc = '0;
  logic [REG_DATA_W-1:0] regs_vf_cfg_aqa = '0;
  logic [ADDR_W-1:0] regs_vf_cfg_asq = '0;
  logic [ADDR_W-1:0] regs_vf_cfg_acq = '0;
  logic [NUM_Q-1:0] qctx_pair_valid = '0;
  logic [FUNC_W-1:0] sqfetch_cfs_func = '0;
  logic [FUNC_W-1:0] cq_cfs_func = '0;
  logic [FUNC_W-1:0] irq_cfs_func = '0;
  logic [NUM_FUNC-1:0] ctl_func_rdy;
  logic [NUM_FUNC-1:0] ctl_func_cfs;
  logic [2*NUM_FUNC-1:0] ctl_func_shst;
  logic ctl_drain_busy;
  logic ctl_vf_load_valid;
  logic [FUNC_W-1:0] ctl_vf_load_func;
  logic [QID_W-1:0] ctl_vf_load_qid;
  logic [VEC_W-1:0] ctl_vf_load_vec;
  logic [REG_DATA_W-1:0] ctl_vf_load_aqa;
  logic [ADDR_W-1:0] ctl_vf_load_asq;
  logic [ADDR_W-1:0] ctl_vf_load_acq;
  logic ctl_csts_rdy, ctl_csts_cfs;
  logic [1:0] ctl_csts_shst;
  logic ctl_fw_shn_req, ctl_fw_rst_req, ctl_stop_all, ctl_stop_io, ctl_abort_all, ctl_discard;
  logic ctl_clear, ctl_load_admin;
  logic ctl_qdis_valid, ctl_qdis_cq;
  logic [QID_W-1:0] ctl_qdis_qid;
  logic ctl_sq_abort_valid;
  logic [QID_W-1:0] ctl_sq_abort_qid;
  logic ctl_sq_abort_clear;
  logic ctl_qdel_done_valid, ctl_qdel_done_cq;
  logic [QID_W-1:0] ctl_qdel_done_qid;

  // function reset
  localparam int VF_BITS = (NUM_VF > 0) ? NUM_VF : 1;
  logic [VF_BITS-1:0] pcie_vf_flr_req = '0;
  logic [VF_BITS-1:0] pcie_vf_flr_done;
  logic regs_func_rst_valid = 1'b0;
  logic [FUNC_W-1:0] regs_func_rst_func = '0;
  logic [NUM_FUNC*TAGCNT_W-1:0] tags_func_count = '0;
  logic [NUM_FUNC-1:0] sqarb_func_busy = '0;
  logic [NUM_FUNC-1:0] ptrwalk_func_busy = '0;
  logic [NUM_FUNC-1:0] cq_func_busy = '0;
  logic [NUM_FUNC-1:0] irq_func_busy = '0;
  logic [NUM_Q*FUNC_W-1:0] qctx_sq_owner;
  logic [NUM_Q*FUNC_W-1:0] qctx_cq_owner_vec;
  logic [NUM_FUNC-1:0] ctl_func_stop;
  logic [NUM_FUNC-1:0] ctl_func_rst_take;
  logic [NUM_FUNC-1:0] ctl_func_rip;
  logic [NUM_FUNC-1:0] ctl_func_flr;
  logic ctl_func_clear_valid;
  logic [FUNC_W-1:0] ctl_func_clear_func;
  logic ctl_func_clear_flr;
  logic ctl_func_clear_regs;
  logic ctl_func_clear_offline;

  nd_ctl #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) dut (
      .*
  );

  // pulse counters
  int n_load, n_clear, n_shn_req, n_rst_req, n_qdis, n_sq_abort, n_abort_clear, n_done;
  int last_load, last_clear, last_qdis, last_sq_abort, last_abort_clear, last_done;
  int   mon_cycle = 0;
  logic rdy_prev = 1'b0;
  int   rdy_rises = 0;
  int   total_loads = 0;
  always @(posedge clk) begin
    // every rise of RDY follows an admin load of its own
    if (rst_n && ctl_csts_rdy && !rdy_prev) begin
      rdy_rises++;
      check(total_loads >= rdy_rises, "RDY set before the admin load");
    end
    rdy_prev = ctl_csts_rdy;
    if (ctl_load_admin) begin
      total_loads++;
      n_load++;
      last_load = mon_cycle;
    end
    if (ctl_clear) begin
      n_clear++;
      last_clear = mon_cycle;
      check(
          sqfetch_idle && ptrwalk_idle && rdma_idle && wdma_idle && cq_idle && irq_idle &&
            tags_idle,
          "controller contexts cleared while a unit is busy");
    end
    if (ctl_fw_shn_req) n_shn_req++;
    if (ctl_fw_rst_req) n_rst_req++;
    if (ctl_qdis_valid) begin
      n_qdis++;
      last_qdis = mon_cycle;
    end
    if (ctl_sq_abort_valid) begin
      n_sq_abort++;
      last_sq_abort = mon_cycle;
    end
    if (ctl_sq_abort_clear) begin
      n_abort_clear++;
      last_abort_clear = mon_cycle;
    end
    if (ctl_qdel_done_valid) begin
      n_done++;
      last_done = mon_cycle;
    end
    mon_cycle++;
  end

  task automatic clear_counts();
    {n_load, n_clear, n_shn_req, n_rst_req, n_qdis, n_sq_abort, n_abort_clear, n_done} = '0;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // wait up to REACT cycles for a condition set by the caller's check
  task automatic wait_rdy(input bit value, input string what);
    int i = 0;
    while (ctl_csts_rdy !== value && i < 4 * REACT) begin
      @(negedge clk);
      i++;
    end
    check(ctl_csts_rdy === value, what);
    // let the monitors count the pulses of this cycle
    @(negedge clk);
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n   = 1'b0;
    regs_cc = '0;
    vf_clear();
    wait_cycles(2);
    rst_n = 1'b1;
    wait_cycles(2);
    clear_counts();
  endtask

  // settings that pass every enable check
  task automatic good_settings();
    regs_aqa = {4'd0, 12'($urandom_range(1, 4095)), 4'd0, 12'($urandom_range(1, 4095))};
    regs_asq = {$urandom, $urandom} & ~64'hFFF;
    regs_acq = {$urandom, $urandom} & ~64'hFFF;
    regs_cc = '0;
    regs_cc[CC_AMS_LSB+:3] = 3'($urandom_range(1));
    regs_cc[CC_IOSQES_LSB+:4] = 4'd6;
    regs_cc[CC_IOCQES_LSB+:4] = 4'd4;
  endtask

  task automatic enable_ok(input bit cfs = 1'b0);
    @(negedge clk);
    regs_cc[CC_EN_BIT] = 1'b1;
    wait_rdy(1'b1, "RDY not set after a good enable");
    check(n_load == 1, $sformatf("%0d admin loads at enable", n_load));
    check(ctl_csts_cfs == cfs, "CFS after a good enable");
    check(!ctl_stop_all && !ctl_stop_io, "fetches stopped while ready");
  endtask

  // ---------------------------------------------------------------------
  task automatic test_enable_checks();
    for (int bad = 0; bad < 11; bad++) begin
      do_reset();
      good_settings();
      case (bad)
        0: regs_aqa[11:0] = 0;
        1: regs_aqa[27:16] = 0;
        2: regs_asq[11:0] = 12'($urandom_range(1, 4095));
        3: regs_acq[11:0] = 12'h800;
        4: regs_cc[CC_MPS_LSB+:4] = 4'($urandom_range(1, 15));
        5: regs_cc[CC_CSS_LSB+:3] = 3'($urandom_range(1, 7));
        6: regs_cc[CC_AMS_LSB+:3] = 3'($urandom_range(2, 7));
        7: regs_cc[CC_IOSQES_LSB+:4] = 4'd7;
        8: regs_cc[CC_IOCQES_LSB+:4] = 4'd0;
        9: regs_cc[CC_IOSQES_LSB+:4] = 4'd0;
        default: regs_cc[CC_IOCQES_LSB+:4] = 4'd5;
      endcase
      @(negedge clk);
      regs_cc[CC_EN_BIT] = 1'b1;
      wait_cycles(4 * REACT);
      check(ctl_csts_cfs, $sformatf("bad setting %0d: CFS not set", bad));
      check(!ctl_csts_rdy, $sformatf("bad setting %0d: RDY set", bad));
      check(n_load == 0, $sformatf("bad setting %0d: admin pair loaded", bad));
      check(ctl_stop_all, $sformatf("bad setting %0d: fetches not stopped", bad));
      // the host clears EN, fixes the setting and enables again
      regs_cc[CC_EN_BIT] = 1'b0;
      wait_cycles(4);
      good_settings();
      enable_ok(1'b1);
    end

    // the fatal-status pulses
    do_reset();
    good_settings();
    enable_ok();
    for (int src = 0; src < 3; src++) begin
      do_reset();
      check(!ctl_csts_cfs, "CFS after rst_n");
      @(negedge clk);
      case (src)
        0: sqfetch_cfs_set = 1'b1;
        1: cq_cfs_set = 1'b1;
        default: irq_cfs_set = 1'b1;
      endcase
      @(negedge clk);
      {sqfetch_cfs_set, cq_cfs_set, irq_cfs_set} = '0;
      wait_cycles(2);
      check(ctl_csts_cfs, $sformatf("CFS not set by source %0d", src));
    end
  endtask

  // ---------------------------------------------------------------------
  task automatic set_busy(input bit busy);
    {sqfetch_idle, ptrwalk_idle, rdma_idle, wdma_idle, cq_idle, irq_idle, tags_idle} = {7{!busy}};
  endtask

  task automatic test_drain();
    logic [6:0] idle;
    do_reset();
    good_settings();
    enable_ok();
    for (int round = 0; round < 6; round++) begin
      clear_counts();
      set_busy(1);
      tags_hw_idle = 1'b0;
      @(negedge clk);
      regs_cc[CC_EN_BIT] = 1'b0;
      wait_cycles(3);
      check(n_rst_req == 1, "no firmware reset request at CC.EN cleared");
      check(ctl_stop_all && ctl_abort_all && ctl_discard, "drain not started");
      // units go idle one at a time, and may bounce
      idle = '0;
      for (int i = 0; i < 40; i++) begin
        @(negedge clk);
        idle[$urandom_range(6)] = (i > 20) ? 1'b1 : 1'($urandom);
        if (i == 10 && round % 2 == 1) regs_cc[CC_EN_BIT] = 1'b1;
        {sqfetch_idle, ptrwalk_idle, rdma_idle, wdma_idle, cq_idle, irq_idle, tags_idle} = idle;
        if (idle != '1) check(n_clear == 0, "drain ended with a unit busy");
      end
      set_busy(0);
      tags_hw_idle = 1'b1;
      if (round % 2 == 1) begin
        // the enable written during the drain takes effect after it
        wait_cycles(4 * REACT);
        check(n_clear == 1, "no clear at the end of the drain");
        check(ctl_csts_rdy && n_load == 1 && last_load > last_clear,
              "enable written during the drain not taken after it");
      end else begin
        wait_rdy(1'b0, "RDY not cleared by the drain");
        check(n_clear == 1, "no clear at the end of the drain");
        check(ctl_csts_shst == SHST_NORMAL, "SHST after the drain");
        check(ctl_stop_all && !ctl_abort_all && !ctl_discard, "drain signals after the drain");
        wait_cycles(REACT);
        check(n_load == 0 && !ctl_csts_rdy, "enabled with EN clear");
        enable_ok();
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // shutdown while firmware holds an Asynchronous Event Request
  task automatic test_shutdown();
    do_reset();
    good_settings();
    enable_ok();
    tags_idle = 1'b0;
    tags_hw_idle = 1'b0;
    sqfetch_idle = 1'b0;
    @(negedge clk);
    regs_cc[CC_SHN_LSB+:2] = 2'b01;
    wait_cycles(3);
    check(ctl_csts_shst == SHST_BUSY, "SHST not 01b after CC.SHN");
    check(n_shn_req == 1, "no firmware shutdown request");
    check(ctl_stop_io && !ctl_stop_all && ctl_csts_rdy, "I/O fetches not stopped for shutdown");
    // the acknowledge comes before the hardware is done
    wait_cycles(5);
    regs_shn_ack = 1'b1;
    @(negedge clk);
    regs_shn_ack = 1'b0;
    wait_cycles(30);
    check(ctl_csts_shst == SHST_BUSY, "shutdown finished with hardware commands in use");
    tags_hw_idle = 1'b1;
    wait_cycles(30);
    check(ctl_csts_shst == SHST_BUSY, "shutdown finished with the fetch unit busy");
    sqfetch_idle = 1'b1;
    wait_cycles(REACT);
    check(ctl_csts_shst == SHST_DONE, "shutdown held up by a command held by firmware");
    check(ctl_stop_io && ctl_csts_rdy, "state after shutdown");
    regs_cc[CC_SHN_LSB+:2] = 2'b00;
    wait_cycles(4);
    check(ctl_csts_shst == SHST_DONE, "SHST left 10b without a controller reset");

    // no acknowledge, no completion
    do_reset();
    good_settings();
    enable_ok();
    @(negedge clk);
    regs_cc[CC_SHN_LSB+:2] = 2'b10;
    wait_cycles(60);
    check(ctl_csts_shst == SHST_BUSY, "shutdown finished without the firmware acknowledge");
    regs_shn_ack = 1'b1;
    @(negedge clk);
    regs_shn_ack = 1'b0;
    wait_cycles(REACT);
    check(ctl_csts_shst == SHST_DONE, "shutdown not finished after the acknowledge");

    // controller reset after shutdown: firmware posts the held request
    tags_idle = 1'b0;
    @(negedge clk);
    regs_cc[CC_EN_BIT] = 1'b0;
    wait_cycles(30);
    check(ctl_csts_rdy && n_clear == 0, "drain ended with a command held by firmware");
    tags_idle = 1'b1;
    wait_rdy(1'b0, "RDY not cleared after shutdown and reset");
    check(ctl_csts_shst == SHST_NORMAL, "SHST not back to 00b after the controller reset");
  endtask

  // ---------------------------------------------------------------------
  // Shutdown with the hardware commands done but one mover still busy, such
  // as the MSI-X write of the last CQE. A held AER keeps tags_idle low.
  task automatic test_shutdown_movers();
    string names[6] = '{"irq", "cq", "wdma", "rdma", "ptrwalk", "sqfetch"};
    logic [5:0] busy;
    for (int unit = 0; unit < 6; unit++) begin
      do_reset();
      good_settings();
      enable_ok();
      tags_idle = 1'b0;
      tags_hw_idle = 1'b1;
      busy = '0;
      busy[unit] = 1'b1;
      {sqfetch_idle, ptrwalk_idle, rdma_idle, wdma_idle, cq_idle, irq_idle} = ~busy;
      @(negedge clk);
      regs_cc[CC_SHN_LSB+:2] = 2'b01;
      wait_cycles(3);
      regs_shn_ack = 1'b1;
      @(negedge clk);
      regs_shn_ack = 1'b0;
      wait_cycles(60);
      check(ctl_csts_shst == SHST_BUSY, $sformatf("shutdown finished with %s busy", names[unit]));
      {sqfetch_idle, ptrwalk_idle, rdma_idle, wdma_idle, cq_idle, irq_idle} = '1;
      wait_cycles(REACT);
      check(ctl_csts_shst == SHST_DONE, $sformatf(
            "shutdown held up by a held AER after %s went idle", names[unit]));
      tags_idle = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------
  task automatic request_delete(input bit cq, input int qid);
    @(negedge clk);
    regs_qdel_valid = 1'b1;
    regs_qdel_cq = cq;
    regs_qdel_qid = QID_W'(qid);
    do @(posedge clk); while (!regs_qdel_ready);
    @(negedge clk);
    regs_qdel_valid = 1'b0;
  endtask

  task automatic test_delete();
    int q;
    do_reset();
    good_settings();
    enable_ok();
    for (int round = 0; round < 8; round++) begin
      q = $urandom_range(1, NUM_IOQ);
      clear_counts();

      // SQ: disable, abort, wait for its count, then done
      tags_qidle[q] = 1'b0;
      request_delete(0, q);
      wait_cycles(3);
      check(n_qdis == 1 && ctl_qdis_qid == q && !ctl_qdis_cq, "SQ not disabled");
      check(n_sq_abort == 1 && ctl_sq_abort_qid == q, "SQ commands not aborted");
      check(!regs_qdel_ready, "second deletion taken while one runs");
      tags_qidle = '1;
      tags_qidle[q] = 1'b0;
      wait_cycles(40);
      check(n_done == 0, "SQ deletion done with commands left");
      tags_qidle[q] = 1'b1;
      wait_cycles(REACT);
      check(n_done == 1 && !ctl_qdel_done_cq && ctl_qdel_done_qid == q, "SQ deletion not done");
      check(n_abort_clear == 1 && last_abort_clear <= last_done, "abort mark not cleared");
      check(regs_qdel_ready, "deletion port not free after done");

      // CQ: wait for no parked tags or CQE writes, then disable and done
      clear_counts();
      cq_busy[q] = 1'b1;
      cq_busy[(q+1)%NUM_Q] = 1'b1;
      request_delete(1, q);
      wait_cycles(40);
      check(n_done == 0 && n_qdis == 0, "CQ deleted while busy");
      cq_busy[q] = 1'b0;
      wait_cycles(REACT);
      check(n_qdis == 1 && ctl_qdis_cq && ctl_qdis_qid == q, "CQ not disabled");
      check(n_done == 1 && ctl_qdel_done_cq && ctl_qdel_done_qid == q && last_qdis <= last_done,
            "CQ deletion not done");
      check(n_sq_abort == 0, "CQ deletion aborted commands");
      cq_busy = '0;
    end
  endtask

  // ---------------------------------------------------------------------
  // A grant and a fetch on their way when the stop comes. The grant stays in
  // flight for longer than any fixed wait would cover, then hands over to
  // the command count of nd_tags in one cycle, as the fetch path does.
  task automatic fetch_in_flight(input int q, input int grant_cycles, input int count_cycles);
    sqarb_sq_busy[q] = 1'b1;
    wait_cycles(grant_cycles);
    check(n_done == 0, $sformatf("SQ %0d deletion done with a grant in flight", q));
    sqarb_sq_busy[q] = 1'b0;
    tags_qidle[q] = 1'b0;
    wait_cycles(count_cycles);
    check(n_done == 0, $sformatf("SQ %0d deletion done with a fetched command counted", q));
    tags_qidle[q] = 1'b1;
  endtask

  task automatic test_delete_in_flight();
    int q;
    int t0;
    do_reset();
    good_settings();
    enable_ok();
    for (int round = 0; round < 8; round++) begin
      q = $urandom_range(1, NUM_IOQ);
      clear_counts();

      // work bit, grant and fetch all seen in the cycle of the request
      @(negedge clk);
      while (!regs_qdel_ready) @(negedge clk);
      qctx_sq_work[q] = 1'b1;
      regs_qdel_valid = 1'b1;
      regs_qdel_cq = 1'b0;
      regs_qdel_qid = QID_W'(q);
      @(negedge clk);
      regs_qdel_valid  = 1'b0;
      // nd_qctx drops the work bit a cycle after the disable, when the
      // arbiter still holds the queue as a candidate
      sqarb_sq_busy[q] = 1'b1;
      wait_cycles(1);
      qctx_sq_work[q] = 1'b0;
      fetch_in_flight(q, $urandom_range(16, 40), $urandom_range(1, 30));
      t0 = mon_cycle;
      wait_cycles(REACT);
      check(n_done == 1 && ctl_qdel_done_qid == q, "SQ deletion not done after the fetch drained");
      check(last_done - t0 <= 2, $sformatf(
            "SQ deletion done %0d cycles after the queue drained", last_done - t0));

      // a grant on another queue does not hold the deletion up
      clear_counts();
      sqarb_sq_busy[(q%NUM_Q)+1-((q==NUM_IOQ)?NUM_Q-1 : 0)] = (NUM_IOQ > 1);
      sqarb_gnt_busy = 2'b11;
      t0 = mon_cycle;
      request_delete(0, q);
      wait_cycles(REACT);
      check(n_done == 1, "SQ deletion held up by a grant on another queue");
      check(last_done - t0 <= 4, $sformatf("deletion of an idle SQ took %0d cycles", last_done - t0
            ));
      sqarb_sq_busy  = '0;
      sqarb_gnt_busy = '0;
    end
  endtask

  // CC.EN cleared and shutdown while a grant is in flight
  task automatic test_stop_in_flight();
    int t0;
    for (int round = 0; round < 4; round++) begin
      do_reset();
      good_settings();
      enable_ok();
      clear_counts();

      // controller reset: every unit idle but a grant of either class
      @(negedge clk);
      sqarb_gnt_busy[round%2] = 1'b1;
      regs_cc[CC_EN_BIT] = 1'b0;
      wait_cycles($urandom_range(20, 40));
      check(ctl_csts_rdy && n_clear == 0, "drain ended with a grant in flight");
      // the grant reaches sqfetch, which is busy for a while
      sqarb_gnt_busy = '0;
      sqfetch_idle   = 1'b0;
      wait_cycles($urandom_range(1, 10));
      check(ctl_csts_rdy && n_clear == 0, "drain ended with a fetch in flight");
      sqfetch_idle = 1'b1;
      t0 = mon_cycle;
      wait_rdy(1'b0, "RDY not cleared after the grant drained");
      check(last_clear - t0 <= 3, $sformatf(
            "drain ended %0d cycles after the units went idle", last_clear - t0));

      // shutdown: an I/O grant holds it, an admin grant does not
      do_reset();
      good_settings();
      enable_ok();
      @(negedge clk);
      sqarb_gnt_busy = (round % 2) ? 2'b10 : 2'b11;
      regs_cc[CC_SHN_LSB+:2] = 2'b01;
      wait_cycles(3);
      regs_shn_ack = 1'b1;
      @(negedge clk);
      regs_shn_ack = 1'b0;
      wait_cycles($urandom_range(20, 40));
      check(ctl_csts_shst == SHST_BUSY, "shutdown finished with an I/O grant in flight");
      sqarb_gnt_busy[1] = 1'b0;
      wait_cycles(3);
      check(ctl_csts_shst == SHST_DONE, "shutdown not finished after the I/O grant drained");
      sqarb_gnt_busy = '0;
    end
  endtask


  // ---------------------------------------------------------------------
  // VF side: the registers and table entry that nd_regs keeps per function,
  // and the pair valid bits of nd_qctx, written from the interface timing

  localparam int RESERVE = (NUM_TAGS / 128 > 1) ? NUM_TAGS / 128 : 1;
  // VFs that get a pair of their own in this build
  localparam int VF_PAIRS = (NUM_VF < NUM_IOQ) ? NUM_VF : NUM_IOQ;

  logic [31:0] vf_cc [NUM_FUNC];
  logic [31:0] vf_aqa[NUM_FUNC];
  logic [63:0] vf_asq[NUM_FUNC];
  logic [63:0] vf_acq[NUM_FUNC];

  always_comb begin
    for (int f = 0; f < NUM_FUNC; f++) begin
      regs_func_cc_en[f] = (f == 0) ? regs_cc[CC_EN_BIT] : vf_cc[f][CC_EN_BIT];
    end
  end

  // the register RAM answers in the next cycle, with noise otherwise
  always @(posedge clk) begin
    if (ctl_vf_cfg_rd_valid && ctl_vf_cfg_rd_func < NUM_FUNC) begin
      regs_vf_cfg_cc  <= vf_cc[ctl_vf_cfg_rd_func];
      regs_vf_cfg_aqa <= vf_aqa[ctl_vf_cfg_rd_func];
      regs_vf_cfg_asq <= vf_asq[ctl_vf_cfg_rd_func];
      regs_vf_cfg_acq <= vf_acq[ctl_vf_cfg_rd_func];
    end else begin
      regs_vf_cfg_cc  <= $urandom;
      regs_vf_cfg_aqa <= $urandom;
      regs_vf_cfg_asq <= {$urandom, $urandom};
      regs_vf_cfg_acq <= {$urandom, $urandom};
    end
  end

  // nd_qctx writes the SQ a cycle after the load and its valid bit shows a
  // cycle later; a clear empties every pair, and the clear step of a
  // function reset every pair the function owns
  logic load_d1 = 1'b0;
  logic [QID_W-1:0] load_qid_d1;
  int sq_owner[NUM_Q];
  int cq_owner[NUM_Q];
  always @(posedge clk) begin
    load_d1 <= ctl_vf_load_valid;
    load_qid_d1 <= ctl_vf_load_qid;
    if (ctl_vf_load_valid && ctl_vf_load_qid < NUM_Q) begin
      sq_owner[ctl_vf_load_qid] <= ctl_vf_load_func;
      cq_owner[ctl_vf_load_qid] <= ctl_vf_load_func;
    end
    if (load_d1 && load_qid_d1 < NUM_Q) qctx_pair_valid[load_qid_d1] <= 1'b1;
    if (ctl_load_admin) qctx_pair_valid[0] <= 1'b1;
    if (ctl_clear) qctx_pair_valid <= '0;
    if (ctl_func_clear_valid) begin
      for (int q = 0; q < NUM_Q; q++) begin
        if (sq_owner[q] == ctl_func_clear_func || cq_owner[q] == ctl_func_clear_func) begin
          qctx_pair_valid[q] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int q = 0; q < NUM_Q; q++) begin
      qctx_sq_owner[q*FUNC_W+:FUNC_W] = FUNC_W'(sq_owner[q]);
      qctx_cq_owner_vec[q*FUNC_W+:FUNC_W] = FUNC_W'(cq_owner[q]);
    end
  end

  // nd_regs: ONLINE cleared and CC, AQA, ASQ and ACQ written to 0 by the
  // clear step
  always @(posedge clk) begin
    if (ctl_func_clear_valid && ctl_func_clear_func >= 1 && ctl_func_clear_func <= NUM_VF) begin
      automatic int f = ctl_func_clear_func;
      if (ctl_func_clear_offline) regs_func_online[f] <= 1'b0;
      if (ctl_func_clear_regs) begin
        vf_cc[f]  <= '0;
        vf_aqa[f] <= '0;
        vf_asq[f] <= '0;
        vf_acq[f] <= '0;
      end
    end
  end

  function automatic int entry_qbase(int f);
    return regs_func_qbase[f*QID_W+:QID_W];
  endfunction

  function automatic int entry_vbase(int f);
    return regs_func_vbase[f*VEC_W+:VEC_W];
  endfunction

  // every check that a VF enable must pass
  function automatic bit vf_settings_ok(int f);
    logic [31:0] cc = vf_cc[f];
    logic [31:0] aqa = vf_aqa[f];
    int qbase = entry_qbase(f);
    return aqa[11:0] != 0 && aqa[27:16] != 0 && vf_asq[f][11:0] == 0 && vf_acq[f][11:0] == 0 &&
        cc[10:7] == 0 && cc[6:4] == 0 && cc[13:11] == 0 && cc[19:16] == 6 && cc[23:20] == 4 &&
        regs_func_online[f] && regs_func_qcount[f*QID_W+:QID_W] >= 1 &&
        regs_func_vcount[f*VEC_W+:VEC_W] >= 1 &&
        regs_func_tag_quota[f*TAG_QUOTA_W+:TAG_QUOTA_W] > RESERVE && qbase >= 1 &&
        qbase <= NUM_IOQ && entry_vbase(
        f
    ) <= NUM_IOQ && !qctx_pair_valid[qbase];
  endfunction

  int vf_cycle = 0;
  int vf_loads[NUM_FUNC];
  int vf_load_at[NUM_FUNC];
  int vf_load_order[$];
  int vf_reads = 0;
  logic [NUM_FUNC-1:0] vf_rdy_prev = '0;

  always @(posedge clk) begin
    vf_cycle++;
    if (rst_n) begin
      check(
          ctl_func_rdy[0] === ctl_csts_rdy && ctl_func_cfs[0] === ctl_csts_cfs &&
              ctl_func_shst[1:0] === ctl_csts_shst,
          "PF bits of the function outputs");
      for (int f = 1; f < NUM_FUNC; f++) begin
        check(ctl_func_shst[2*f+:2] === 2'b00, $sformatf("SHST of VF %0d not 00b", f));
      end
      check(ctl_drain_busy === (ctl_abort_all || ctl_clear), "drain busy outside the drain");
      if (ctl_vf_cfg_rd_valid) begin
        vf_reads++;
        check(!ctl_drain_busy, "VF registers read during the PF drain");
        check(ctl_vf_cfg_rd_func >= 1 && ctl_vf_cfg_rd_func <= NUM_VF, $sformatf(
              "register read of function %0d", ctl_vf_cfg_rd_func));
      end
      if (ctl_vf_load_valid) begin
        automatic int f = ctl_vf_load_func;
        check(f >= 1 && f <= NUM_VF, $sformatf("admin pair load of function %0d", f));
        if (f >= 1 && f <= NUM_VF) begin
          check(vf_settings_ok(f), $sformatf("VF %0d loaded with a failing setting", f));
          check(ctl_vf_load_qid == entry_qbase(f) && ctl_vf_load_vec == entry_vbase(f
                ) && ctl_vf_load_aqa == vf_aqa[f] && ctl_vf_load_asq == vf_asq[f] &&
                    ctl_vf_load_acq == vf_acq[f],
                $sformatf("payload of the load of VF %0d", f));
          check(!ctl_func_rdy[f], $sformatf("VF %0d loaded while ready", f));
          vf_loads[f]++;
          vf_load_at[f] = vf_cycle;
          vf_load_order.push_back(f);
        end
      end
      for (int f = 1; f < NUM_FUNC; f++) begin
        if (ctl_func_rdy[f] && !vf_rdy_prev[f]) begin
          check(vf_cycle - vf_load_at[f] == 3, $sformatf(
                "RDY of VF %0d rose %0d cycles after its load", f, vf_cycle - vf_load_at[f]));
        end
      end
      vf_rdy_prev = ctl_func_rdy;
    end else begin
      vf_rdy_prev = '0;
    end
  end

  task automatic vf_clear();
    for (int f = 0; f < NUM_FUNC; f++) begin
      vf_cc[f] = '0;
      vf_aqa[f] = '0;
      vf_asq[f] = '0;
      vf_acq[f] = '0;
      vf_loads[f] = 0;
      vf_load_at[f] = -100;
    end
    vf_load_order.delete();
    for (int q = 0; q < NUM_Q; q++) begin
      sq_owner[q] = 0;
      cq_owner[q] = 0;
    end
    pcie_vf_flr_req = '0;
    regs_func_rst_valid = 1'b0;
    tags_func_count = '0;
    sqarb_func_busy = '0;
    ptrwalk_func_busy = '0;
    cq_func_busy = '0;
    irq_func_busy = '0;
    regs_func_qbase = '0;
    regs_func_qcount = '0;
    regs_func_vbase = '0;
    regs_func_vcount = '0;
    regs_func_tag_quota = '0;
    regs_func_online = '0;
    qctx_pair_valid = '0;
  endtask

  // a table entry and registers that pass every check, EN still 0
  task automatic vf_setup(int f);
    regs_func_qbase[f*QID_W+:QID_W] = QID_W'(f);
    regs_func_qcount[f*QID_W+:QID_W] = QID_W'($urandom_range(1, 4));
    regs_func_vbase[f*VEC_W+:VEC_W] = VEC_W'(f);
    regs_func_vcount[f*VEC_W+:VEC_W] = VEC_W'($urandom_range(1, 4));
    regs_func_tag_quota[f*TAG_QUOTA_W+:TAG_QUOTA_W] =
        TAG_QUOTA_W'($urandom_range(RESERVE + 1, NUM_TAGS));
    regs_func_online[f] = 1'b1;
    vf_aqa[f] = {4'd0, 12'($urandom_range(1, 4095)), 4'd0, 12'($urandom_range(1, 4095))};
    vf_asq[f] = {$urandom, $urandom} & ~64'hFFF;
    vf_acq[f] = {$urandom, $urandom} & ~64'hFFF;
    vf_cc[f] = '0;
    vf_cc[f][CC_IOSQES_LSB+:4] = 4'd6;
    vf_cc[f][CC_IOCQES_LSB+:4] = 4'd4;
  endtask

  task automatic vf_wait_served(int f, int limit);
    int i = 0;
    while (!ctl_func_rdy[f] && i < limit) begin
      @(negedge clk);
      i++;
    end
    wait_cycles(1);
  endtask

  // VFs enabled in one cycle are served one at a time in round robin
  task automatic test_vf_enable();
    int n = (VF_PAIRS < 8) ? VF_PAIRS : 8;
    do_reset();
    for (int f = 1; f <= n; f++) vf_setup(f);
    @(negedge clk);
    for (int f = 1; f <= n; f++) vf_cc[f][CC_EN_BIT] = 1'b1;
    vf_wait_served(n, 12 * n);
    wait_cycles(4);
    for (int f = 1; f <= n; f++) begin
      check(ctl_func_rdy[f] && !ctl_func_cfs[f], $sformatf("VF %0d not ready after a good enable", f
            ));
      check(vf_loads[f] == 1, $sformatf("VF %0d loaded %0d times", f, vf_loads[f]));
    end
    for (int i = 0; i < vf_load_order.size(); i++) begin
      check(vf_load_order[i] == i + 1, $sformatf("load %0d was of VF %0d", i, vf_load_order[i]));
    end
    check(!ctl_csts_rdy && ctl_stop_all, "PF enabled by a VF enable");

    // EN written 0 and 1 again while RDY is 1 is a controller reset of the
    // VF, and the rise during it is kept and served once it has ended
    for (int f = 1; f <= n; f++) begin
      @(negedge clk);
      vf_cc[f][CC_EN_BIT] = 1'b0;
      wait_cycles($urandom_range(1, 4));
      vf_cc[f][CC_EN_BIT] = 1'b1;
    end
    wait_cycles(20 * n + 6 * REACT);
    for (int f = 1; f <= n; f++) begin
      check(ctl_func_rdy[f] && vf_loads[f] == 2 && fr_clears[f] == 1, $sformatf(
            "VF %0d after CC.EN cleared and set while ready: RDY %0b, %0d loads, %0d clears",
            f,
            ctl_func_rdy[f],
            vf_loads[f],
            fr_clears[f]
            ));
    end

    // the pointer moves on: VFs above the last served come first
    if (n >= 3) begin
      do_reset();
      for (int f = 1; f <= 3; f++) vf_setup(f);
      @(negedge clk);
      vf_cc[2][CC_EN_BIT] = 1'b1;
      vf_wait_served(2, 4 * REACT);
      vf_cc[1][CC_EN_BIT] = 1'b1;
      vf_cc[3][CC_EN_BIT] = 1'b1;
      vf_wait_served(1, 8 * REACT);
      check(vf_load_order.size() == 3 && vf_load_order[1] == 3 && vf_load_order[2] == 1,
            "VF enables not served in round robin");
    end
  endtask

  // every failing check sets the VF's CFS and loads nothing; CFS clears
  // once EN is 0 with RDY 0, and a fixed enable then passes
  task automatic test_vf_fail();
    int f;
    for (int bad = 0; bad < 19; bad++) begin
      do_reset();
      f = $urandom_range(1, VF_PAIRS);
      vf_setup(f);
      case (bad)
        0: vf_aqa[f][11:0] = 0;
        1: vf_aqa[f][27:16] = 0;
        2: vf_asq[f][11:0] = 12'($urandom_range(1, 4095));
        3: vf_acq[f][11:0] = 12'h800;
        4: vf_cc[f][CC_MPS_LSB+:4] = 4'($urandom_range(1, 15));
        5: vf_cc[f][CC_CSS_LSB+:3] = 3'($urandom_range(1, 7));
        6: vf_cc[f][CC_AMS_LSB+:3] = 3'd1;
        7: vf_cc[f][CC_IOSQES_LSB+:4] = 4'd7;
        8: vf_cc[f][CC_IOCQES_LSB+:4] = 4'd5;
        9: regs_func_online[f] = 1'b0;
        10: regs_func_qcount[f*QID_W+:QID_W] = '0;
        11: regs_func_vcount[f*VEC_W+:VEC_W] = '0;
        12: regs_func_tag_quota[f*TAG_QUOTA_W+:TAG_QUOTA_W] = TAG_QUOTA_W'(RESERVE);
        13: regs_func_tag_quota[f*TAG_QUOTA_W+:TAG_QUOTA_W] = '0;
        14: qctx_pair_valid[f] = 1'b1;
        15: regs_func_qbase[f*QID_W+:QID_W] = '0;
        16: regs_func_qbase[f*QID_W+:QID_W] = QID_W'(NUM_IOQ + 1);
        17: regs_func_vbase[f*VEC_W+:VEC_W] = VEC_W'(NUM_IOQ + 1);
        default: vf_cc[f][CC_AMS_LSB+:3] = 3'($urandom_range(2, 7));
      endcase
      @(negedge clk);
      vf_cc[f][CC_EN_BIT] = 1'b1;
      wait_cycles(4 * REACT);
      check(ctl_func_cfs[f], $sformatf("VF bad setting %0d: CFS not set", bad));
      check(!ctl_func_rdy[f] && vf_loads[f] == 0, $sformatf("VF bad setting %0d: loaded", bad));
      check(!ctl_csts_cfs, $sformatf("VF bad setting %0d: CFS of the PF set", bad));
      vf_cc[f][CC_EN_BIT] = 1'b0;
      wait_cycles(3);
      check(!ctl_func_cfs[f], $sformatf("VF bad setting %0d: CFS kept with EN and RDY 0", bad));
      vf_setup(f);
      qctx_pair_valid[f] = 1'b0;
      @(negedge clk);
      vf_cc[f][CC_EN_BIT] = 1'b1;
      vf_wait_served(f, 4 * REACT);
      check(ctl_func_rdy[f] && !ctl_func_cfs[f] && vf_loads[f] == 1, $sformatf(
            "VF bad setting %0d: no enable after the fix", bad));
    end

    // EN cleared and raised again while the enable is served, at every
    // step: the VF ends ready without CFS. It is loaded once, or twice when
    // RDY was already 1, since EN at 0 then resets the VF.
    for (int offset = 1; offset < 9; offset++) begin
      automatic bit was_ready;
      do_reset();
      vf_setup(1);
      @(negedge clk);
      vf_cc[1][CC_EN_BIT] = 1'b1;
      wait_cycles(offset);
      vf_cc[1][CC_EN_BIT] = 1'b0;
      was_ready = ctl_func_rdy[1];
      @(negedge clk);
      vf_cc[1][CC_EN_BIT] = 1'b1;
      wait_cycles(6 * REACT);
      check(
          vf_loads[1] == (was_ready ? 2 : 1) && ctl_func_rdy[1] && !ctl_func_cfs[1] &&
                fr_clears[1] == (was_ready ? 1 : 0),
          $sformatf(
          "EN cleared and set %0d cycles into the enable: %0d loads, RDY %0b, CFS %0b",
          offset,
          vf_loads[1],
          ctl_func_rdy[1],
          ctl_func_cfs[1]
          ));
    end

    // EN raised and cleared again before the VF is served loads nothing
    do_reset();
    vf_setup(1);
    @(negedge clk);
    vf_cc[1][CC_EN_BIT] = 1'b1;
    @(negedge clk);
    vf_cc[1][CC_EN_BIT] = 1'b0;
    wait_cycles(4 * REACT);
    check(vf_loads[1] == 0 && !ctl_func_rdy[1] && !ctl_func_cfs[1],
          "VF enable cleared before service still acted on");
  endtask

  // S16: enables held while the PF drains; the end of the drain clears
  // every VF's RDY and fails those whose EN is still 1
  task automatic test_vf_drain();
    int n = (VF_PAIRS < 3) ? VF_PAIRS : 3;
    for (int round = 0; round < 4; round++) begin
      do_reset();
      good_settings();
      enable_ok();
      for (int f = 1; f <= n; f++) vf_setup(f);
      // VF 1 (and 2) enabled before the drain
      @(negedge clk);
      for (int f = 1; f < n || f == 1; f++) vf_cc[f][CC_EN_BIT] = 1'b1;
      vf_wait_served(n > 1 ? n - 1 : 1, 8 * REACT);
      if (n > 1) vf_cc[1][CC_EN_BIT] = 1'b0;
      set_busy(1);
      @(negedge clk);
      regs_cc[CC_EN_BIT] = 1'b0;
      wait_cycles($urandom_range(1, 3));
      // the last VF enables during the drain, or the first fails by an error
      if (n > 1 || round % 2 == 0) vf_cc[n][CC_EN_BIT] = 1'b1;
      wait_cycles(40);
      check(vf_loads[n] == (n > 1 ? 0 : 1), "VF enable served during the PF drain");
      set_busy(0);
      wait_rdy(1'b0, "PF drain did not end");
      wait_cycles(8 * REACT);
      for (int f = 1; f < n; f++) begin
        check(!ctl_func_rdy[f], $sformatf("VF %0d still ready after the PF drain", f));
        check(ctl_func_cfs[f] == (f != 1), $sformatf("CFS of VF %0d after the PF drain", f));
      end
      if (n > 1) begin
        check(ctl_func_rdy[n] && !ctl_func_cfs[n] && vf_loads[n] == 1,
              "VF enable held over the drain not served after it");
      end else begin
        check(!ctl_func_rdy[1] && ctl_func_cfs[1], "VF 1 after the PF drain");
      end
      // the failed VF clears EN and enables again
      if (n > 2) begin
        vf_cc[2][CC_EN_BIT] = 1'b0;
        wait_cycles(3);
        check(!ctl_func_cfs[2], "CFS of VF 2 kept after EN cleared");
        vf_cc[2][CC_EN_BIT] = 1'b1;
        vf_wait_served(2, 4 * REACT);
        check(ctl_func_rdy[2] && vf_loads[2] == 2, "VF 2 not enabled again after the drain");
      end
    end
  endtask

  // S14: a host error sets CFS of the function named with it only
  task automatic pulse_cfs(int src, int f);
    @(negedge clk);
    case (src)
      0: begin
        sqfetch_cfs_set  = 1'b1;
        sqfetch_cfs_func = FUNC_W'(f);
      end
      1: begin
        cq_cfs_set  = 1'b1;
        cq_cfs_func = FUNC_W'(f);
      end
      default: begin
        irq_cfs_set  = 1'b1;
        irq_cfs_func = FUNC_W'(f);
      end
    endcase
    @(negedge clk);
    {sqfetch_cfs_set, cq_cfs_set, irq_cfs_set} = '0;
    {sqfetch_cfs_func, cq_cfs_func, irq_cfs_func} = $urandom;
    wait_cycles(2);
  endtask

  // A VF enable whose steps meet the start of a short PF drain, at every
  // offset. The VF ends either served after the drain or failed by it,
  // never ready on a pair that the drain cleared.
  task automatic test_vf_drain_race();
    int clear_at;
    for (int offset = 0; offset < 10; offset++) begin
      do_reset();
      good_settings();
      enable_ok();
      vf_setup(1);
      @(negedge clk);
      vf_cc[1][CC_EN_BIT] = 1'b1;
      wait_cycles(offset);
      regs_cc[CC_EN_BIT] = 1'b0;
      clear_at = -1;
      for (int i = 0; i < 8 * REACT; i++) begin
        @(negedge clk);
        if (n_clear > 0 && clear_at < 0) clear_at = vf_cycle;
      end
      check(n_clear == 1, $sformatf("offset %0d: PF drain did not end", offset));
      if (ctl_func_rdy[1]) begin
        check(!ctl_func_cfs[1] && vf_load_at[1] >= clear_at, $sformatf(
              "offset %0d: VF ready on a load from before the drain end", offset));
      end else begin
        check(ctl_func_cfs[1] && vf_loads[1] == 1, $sformatf(
              "offset %0d: VF neither served after the drain nor failed", offset));
      end
    end
  endtask

  task automatic test_vf_drain_all();
    if (VF_PAIRS > 0) begin
      test_vf_drain();
      test_vf_drain_race();
    end
  endtask

  task automatic test_vf_cfs();
    logic [NUM_FUNC-1:0] want;
    for (int src = 0; src < 3; src++) begin
      do_reset();
      good_settings();
      enable_ok();
      if (VF_PAIRS >= 1) begin
        vf_setup(1);
        @(negedge clk);
        vf_cc[1][CC_EN_BIT] = 1'b1;
        vf_wait_served(1, 4 * REACT);
      end
      // above NUM_VF nothing is set
      if (NUM_VF < 63) pulse_cfs(src, NUM_VF + 1);
      check(ctl_func_cfs == '0, "CFS set by an error of no function");
      // a disabled VF keeps no CFS
      if (NUM_VF >= 2) begin
        pulse_cfs(src, 2);
        check(ctl_func_cfs == '0, "CFS of a disabled VF set");
      end
      want = '0;
      if (VF_PAIRS >= 1) begin
        pulse_cfs(src, 1);
        want[1] = 1'b1;
        check(ctl_func_cfs == want, $sformatf("CFS %h after an error of VF 1", ctl_func_cfs));
      end
      pulse_cfs(src, 0);
      want[0] = 1'b1;
      check(ctl_func_cfs == want, $sformatf("CFS %h after an error of the PF", ctl_func_cfs));
      if (VF_PAIRS >= 1) begin
        // EN cleared while RDY is 1 keeps CFS; the PF drain then clears RDY
        vf_cc[1][CC_EN_BIT] = 1'b0;
        wait_cycles(4);
        check(ctl_func_cfs[1] && ctl_func_rdy[1], "CFS of VF 1 cleared while its RDY is 1");
        @(negedge clk);
        regs_cc[CC_EN_BIT] = 1'b0;
        wait_rdy(1'b0, "PF drain did not end");
        wait_cycles(2);
        check(!ctl_func_rdy[1] && !ctl_func_cfs[1], "CFS of VF 1 after the drain with EN 0");
        check(ctl_csts_cfs, "CFS of the PF cleared by the drain");
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Function reset model. A cause seen in cycle x is taken in x + 1 and the
  // stop holds from x + 2. A stopped VF whose busy inputs, deletion and
  // enable read idle in two cycles running is picked in the next cycle (c0)
  // in round robin when no clear runs, its clear pulse comes in c1 with the
  // causes taken before c0, and the reset ends in c6. A cause taken from c0
  // on starts a new reset in c7.

  int m_t = 0;
  int m_take[NUM_FUNC];
  int m_pick[NUM_FUNC];
  bit m_flr[NUM_FUNC];
  bit m_fw[NUM_FUNC];
  bit m_next_flr[NUM_FUNC];
  bit m_next_fw[NUM_FUNC];
  bit m_taken_flr[NUM_FUNC];
  bit m_taken_fw[NUM_FUNC];
  bit m_quiet1[NUM_FUNC];
  bit m_quiet2[NUM_FUNC];
  bit m_req[NUM_FUNC];
  bit m_req_prev[NUM_FUNC];
  bit m_flr_level[NUM_FUNC];
  bit m_done[NUM_FUNC];
  bit m_done_prev[NUM_FUNC];
  bit m_pay_flr[NUM_FUNC];
  bit m_pay_fw[NUM_FUNC];
  bit m_cc_en_prev[NUM_FUNC];
  bit m_in_reset_prev[NUM_FUNC];
  int m_en_rd[NUM_FUNC];
  int m_en_load[NUM_FUNC];
  int m_last_pick;
  int m_ptr;
  bit m_del_active;
  bit [NUM_FUNC-1:0] m_del_owners;
  // per VF: clear pulses, ends, done rises, resets taken
  int fr_clears[NUM_FUNC];
  int fr_ends[NUM_FUNC];
  int fr_takes[NUM_FUNC];
  int fr_dones[NUM_FUNC];
  int fr_first_clear[NUM_FUNC];
  int fr_first_take[NUM_FUNC];
  int fr_clear_order[$];
  int fr_errors_at_start;

  function automatic bit m_stop(int f, int t);
    return m_take[f] >= 0 && t >= m_take[f] + 1 && (m_pick[f] < 0 || t < m_pick[f] + 6);
  endfunction

  function automatic bit m_in_reset(int f, int t);
    return m_take[f] >= 0 && t >= m_take[f] && (m_pick[f] < 0 || t < m_pick[f] + 6);
  endfunction

  task automatic m_clear();
    for (int f = 0; f < NUM_FUNC; f++) begin
      m_take[f] = -1;
      m_pick[f] = -1;
      {m_flr[f], m_fw[f], m_next_flr[f], m_next_fw[f], m_taken_flr[f], m_taken_fw[f]} = '0;
      {m_quiet1[f], m_quiet2[f], m_req[f], m_req_prev[f], m_flr_level[f], m_done[f]} = '0;
      m_done_prev[f] = 1'b0;
      {m_pay_flr[f], m_pay_fw[f], m_cc_en_prev[f], m_in_reset_prev[f]} = '0;
      m_en_rd[f] = -100;
      m_en_load[f] = -100;
      fr_clears[f] = 0;
      fr_ends[f] = 0;
      fr_takes[f] = 0;
      fr_dones[f] = 0;
      fr_first_clear[f] = -1;
      fr_first_take[f] = -1;
    end
    fr_clear_order.delete();
    m_last_pick = -100;
    m_ptr = 0;
    m_del_active = 1'b0;
    m_del_owners = '0;
  endtask

  function automatic bit [NUM_FUNC-1:0] pair_owners(int q);
    bit [NUM_FUNC-1:0] owners = '0;
    if (sq_owner[q] < NUM_FUNC) owners[sq_owner[q]] = 1'b1;
    if (cq_owner[q] < NUM_FUNC) owners[cq_owner[q]] = 1'b1;
    return owners;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      m_clear();
      m_t = 0;
    end else begin
      automatic int t = m_t;
      automatic bit [NUM_FUNC-1:0] del_now;
      automatic bit [NUM_FUNC-1:0] quiet_now = '0;
      automatic bit [NUM_FUNC-1:0] in_reset_now = '0;
      automatic int picked = -1;

      // outputs of this cycle
      check(!ctl_func_stop[0] && !ctl_func_rst_take[0] && !ctl_func_rip[0] && !ctl_func_flr[0],
            "function reset bits of the PF set");
      check(ctl_func_clear_valid === (m_last_pick == t - 1), $sformatf(
            "clear pulse %0b at model cycle %0d, model picked at %0d",
            ctl_func_clear_valid,
            t,
            m_last_pick
            ));
      if (ctl_func_clear_valid && m_last_pick == t - 1) begin
        automatic int f = ctl_func_clear_func;
        check(f >= 1 && f < NUM_FUNC && m_pick[f] == t - 1, $sformatf(
              "clear of function %0d, the model picked another", f));
        if (f >= 1 && f < NUM_FUNC) begin
          check(
              ctl_func_clear_flr == (m_pay_flr[f] || m_pay_fw[f]) &&
                    ctl_func_clear_regs == m_pay_flr[f] && ctl_func_clear_offline == m_pay_fw[f],
              $sformatf(
              "clear payload of VF %0d: flr %0b regs %0b offline %0b, model FLR %0b FW %0b",
              f,
              ctl_func_clear_flr,
              ctl_func_clear_regs,
              ctl_func_clear_offline,
              m_pay_flr[f],
              m_pay_fw[f]
              ));
          fr_clears[f]++;
          if (fr_first_clear[f] < 0) fr_first_clear[f] = t;
          fr_clear_order.push_back(f);
        end
      end
      for (int f = 1; f < NUM_FUNC; f++) begin
        check(ctl_func_rst_take[f] === (m_take[f] == t), $sformatf(
              "take of VF %0d is %0b at model cycle %0d, model %0d",
              f,
              ctl_func_rst_take[f],
              t,
              m_take[f]
              ));
        check(ctl_func_stop[f] === m_stop(f, t) && ctl_func_rip[f] === m_stop(f, t), $sformatf(
              "stop of VF %0d is %0b at model cycle %0d, model taken %0d picked %0d",
              f,
              ctl_func_stop[f],
              t,
              m_take[f],
              m_pick[f]
              ));
        check(ctl_func_flr[f] === m_flr_level[f], $sformatf(
              "FLR level of VF %0d is %0b, model %0b", f, ctl_func_flr[f], m_flr_level[f]));
        check(pcie_vf_flr_done[f-1] === m_done[f], $sformatf(
              "FLR done of VF %0d is %0b, model %0b", f, pcie_vf_flr_done[f-1], m_done[f]));
        if (ctl_func_rst_take[f]) begin
          fr_takes[f]++;
          if (fr_first_take[f] < 0) fr_first_take[f] = t;
        end
        if (pcie_vf_flr_done[f-1] && !m_done_prev[f]) fr_dones[f]++;
        m_done_prev[f] = pcie_vf_flr_done[f-1];
        if (m_pick[f] >= 0 && t == m_pick[f] + 6) begin
          fr_ends[f]++;
          check(!ctl_func_rdy[f], $sformatf("RDY of VF %0d not 0 at the end of its reset", f));
          if (m_pay_flr[f]) begin
            check(!ctl_func_cfs[f], $sformatf("CFS of VF %0d kept at the end of an FLR", f));
          end else if (m_pay_fw[f] && m_cc_en_prev[f]) begin
            check(ctl_func_cfs[f], $sformatf(
                  "CFS of VF %0d not set at the end of a firmware reset with CC.EN 1", f));
          end
        end
        if (ctl_vf_cfg_rd_valid && ctl_vf_cfg_rd_func == f) begin
          check(!m_in_reset_prev[f], $sformatf("enable of VF %0d picked while in reset", f));
        end
      end

      // deletions and enables in service
      if (ctl_qdel_done_valid) m_del_active = 1'b0;
      del_now = m_del_active ? m_del_owners : '0;
      if (regs_qdel_valid && regs_qdel_ready) begin
        m_del_owners = pair_owners(regs_qdel_qid);
        m_del_active = 1'b1;
        del_now = del_now | m_del_owners;
      end
      if (ctl_vf_cfg_rd_valid && ctl_vf_cfg_rd_func < NUM_FUNC) m_en_rd[ctl_vf_cfg_rd_func] = t;
      if (ctl_vf_load_valid && ctl_vf_load_func < NUM_FUNC) m_en_load[ctl_vf_load_func] = t;

      for (int f = 1; f < NUM_FUNC; f++) begin
        automatic
        bit
        busy = tags_func_count[f*TAGCNT_W+:TAGCNT_W] != 0 || sqarb_func_busy[f] ||
            ptrwalk_func_busy[f] || cq_func_busy[f] || irq_func_busy[f] || del_now[f] ||
            (t - m_en_rd[f] <= 1) || (t - m_en_load[f] <= 2);
        quiet_now[f] = m_stop(f, t) && !busy;
        in_reset_now[f] = m_in_reset(f, t);
      end

      // clear pick
      if (m_last_pick <= t - 6) begin
        for (int i = 0; i < NUM_FUNC && picked < 0; i++) begin
          automatic int f = (m_ptr + i) % NUM_FUNC;
          if (f != 0 && m_stop(f, t) && m_pick[f] < 0 && m_quiet1[f] && m_quiet2[f]) picked = f;
        end
        if (picked > 0) begin
          m_pick[picked] = t;
          m_last_pick = t;
          m_pay_flr[picked] = m_flr[picked];
          m_pay_fw[picked] = m_fw[picked];
          m_ptr = (picked + 1) % NUM_FUNC;
        end
      end

      for (int f = 1; f < NUM_FUNC; f++) begin
        automatic bit seen_flr = m_req[f] && !m_req_prev[f];
        automatic bit seen_fw = regs_func_rst_valid && regs_func_rst_func == f;
        automatic bit seen_level = !regs_func_cc_en[f] && ctl_func_rdy[f] && !in_reset_now[f];
        automatic bit kept = m_next_flr[f] || m_next_fw[f];
        automatic bit taken = m_taken_flr[f] || m_taken_fw[f];
        automatic bit ends_next = m_pick[f] >= 0 && t == m_pick[f] + 5;

        // causes taken in this cycle join the reset before its pick, and
        // are kept from the pick on
        if (taken && in_reset_now[f]) begin
          if (m_pick[f] < 0) begin
            m_flr[f] |= m_taken_flr[f];
            m_fw[f] |= m_taken_fw[f];
          end else begin
            m_next_flr[f] |= m_taken_flr[f];
            m_next_fw[f] |= m_taken_fw[f];
          end
        end

        // FLR done at the end, held until the request falls
        m_flr_level[f] = m_taken_flr[f] || (m_flr_level[f] && !(m_done[f] && !m_req[f]));
        m_done[f] = (m_done[f] || (ends_next && m_pay_flr[f])) && m_req[f];

        if (!in_reset_now[f] && (seen_flr || seen_fw || seen_level || kept || taken)) begin
          m_take[f] = t + 1;
          m_pick[f] = -1;
          m_flr[f] = m_next_flr[f] || (taken && m_taken_flr[f]);
          m_fw[f] = m_next_fw[f] || (taken && m_taken_fw[f]);
          m_next_flr[f] = 1'b0;
          m_next_fw[f] = 1'b0;
        end
        m_taken_flr[f] = seen_flr;
        m_taken_fw[f] = seen_fw;
        m_quiet2[f] = m_quiet1[f];
        m_quiet1[f] = quiet_now[f];
        m_req_prev[f] = m_req[f];
        m_req[f] = pcie_vf_flr_req[f-1];
        m_cc_en_prev[f] = regs_func_cc_en[f];
        m_in_reset_prev[f] = in_reset_now[f];
      end
      m_t++;
    end
  end


  // ---------------------------------------------------------------------
  // function reset tests

  localparam int FR_LEVEL = 0;
  localparam int FR_FLR = 1;
  localparam int FR_FW = 2;
  localparam int FR_BUSY_SOURCES = 5;
  string fr_cause_name[3] = '{"CC.EN", "FLR", "FW_FUNC_RESET"};

  task automatic vf_up(int f);
    vf_setup(f);
    @(negedge clk);
    vf_cc[f][CC_EN_BIT] = 1'b1;
    vf_wait_served(f, 4 * REACT);
    check(ctl_func_rdy[f], $sformatf("VF %0d not ready after its enable", f));
  endtask

  // Called at a negedge. The cause is seen in this cycle, an FLR request in
  // the next one, when its registered copy rises.
  task automatic fr_cause(int kind, int f);
    case (kind)
      FR_LEVEL: vf_cc[f][CC_EN_BIT] = 1'b0;
      FR_FLR:   pcie_vf_flr_req[f-1] = 1'b1;
      default: begin
        regs_func_rst_valid = 1'b1;
        regs_func_rst_func  = FUNC_W'(f);
        @(negedge clk);
        regs_func_rst_valid = 1'b0;
        regs_func_rst_func  = FUNC_W'($urandom);
      end
    endcase
  endtask

  // busy inputs: tag count, arbiter, walker, completion, interrupt
  task automatic fr_busy(int source, int f, bit value);
    case (source)
      0:
      tags_func_count[f*TAGCNT_W+:TAGCNT_W] = value ? TAGCNT_W'($urandom_range(1, NUM_TAGS)) : '0;
      1: sqarb_func_busy[f] = value;
      2: ptrwalk_func_busy[f] = value;
      3: cq_func_busy[f] = value;
      default: irq_func_busy[f] = value;
    endcase
  endtask

  task automatic fr_settle(input string what, input int limit = 600);
    int quiet = 0;
    int i = 0;
    while (quiet < 12 && i < limit) begin
      @(negedge clk);
      quiet = (ctl_func_stop == '0 && ctl_func_rst_take == '0) ? quiet + 1 : 0;
      i++;
    end
    check(quiet >= 12, $sformatf("%s: function resets still running after %0d cycles", what, i));
  endtask

  // done raised, held until the request falls, then lowered with the FLR level
  task automatic flr_finish(int f, string what);
    int i = 0;
    while (!pcie_vf_flr_done[f-1] && i < 400) begin
      @(negedge clk);
      i++;
    end
    check(pcie_vf_flr_done[f-1], $sformatf("%s: no FLR done for VF %0d", what, f));
    wait_cycles($urandom_range(0, 6));
    check(pcie_vf_flr_done[f-1] && ctl_func_flr[f], $sformatf(
          "%s: FLR done or level of VF %0d fell with the request high", what, f));
    pcie_vf_flr_req[f-1] = 1'b0;
    wait_cycles(3);
    check(!pcie_vf_flr_done[f-1] && !ctl_func_flr[f], $sformatf(
          "%s: FLR done of VF %0d kept after the request fell", what, f));
  endtask

  // state of a VF after one reset with the given causes
  task automatic fr_check_end(int f, bit flr, bit fw, bit cc_en, string what);
    check(fr_takes[f] == 1 && fr_clears[f] == 1 && fr_ends[f] == 1, $sformatf(
          "%s: VF %0d had %0d takes, %0d clears, %0d ends",
          what,
          f,
          fr_takes[f],
          fr_clears[f],
          fr_ends[f]
          ));
    check(!ctl_func_rdy[f], $sformatf("%s: VF %0d ready after its reset", what, f));
    check(!qctx_pair_valid[entry_qbase(f)], $sformatf("%s: pair of VF %0d not disabled", what, f));
    if (flr) check(!ctl_func_cfs[f], $sformatf("%s: CFS of VF %0d after an FLR", what, f));
    else if (fw && cc_en) check(ctl_func_cfs[f], $sformatf("%s: CFS of VF %0d not set", what, f));
    if (fw) check(!regs_func_online[f], $sformatf("%s: VF %0d still online", what, f));
  endtask

  // Each cause alone, against each busy input held and bouncing, a
  // deletion of a pair the VF owns, and a deletion of a PF pair that must
  // not hold the VF up.
  task automatic test_fr_causes();
    int f, q, x, r, hold;
    string what;
    for (int kind = 0; kind < 3; kind++) begin
      for (int source = 0; source < FR_BUSY_SOURCES + 3; source++) begin
        what = $sformatf("%s reset, busy source %0d", fr_cause_name[kind], source);
        do_reset();
        f = $urandom_range(1, VF_PAIRS);
        vf_up(f);
        q = entry_qbase(f);
        if (kind == FR_FLR) pulse_cfs($urandom_range(2), f);
        @(negedge clk);
        if (source < FR_BUSY_SOURCES) begin
          fr_busy(source, f, 1'b1);
        end else if (source == FR_BUSY_SOURCES) begin
          cq_busy[q] = 1'b1;
          request_delete(1, q);
        end else if (source == FR_BUSY_SOURCES + 1) begin
          cq_busy[0] = 1'b1;
          request_delete(1, 0);
        end else begin
          for (int s = 0; s < FR_BUSY_SOURCES; s++) fr_busy(s, f, 1'b1);
        end
        x = m_t;
        fr_cause(kind, f);
        hold = $urandom_range(4, 40);
        for (int i = 0; i < hold; i++) begin
          @(negedge clk);
          if (source < FR_BUSY_SOURCES) fr_busy(source, f, (i % 5 != 3) || (i == hold - 1));
          // the tag count stays up while the others bounce
          if (source == FR_BUSY_SOURCES + 2) fr_busy($urandom_range(1, 4), f, 1'($urandom));
          if (source != FR_BUSY_SOURCES + 1) begin
            check(fr_clears[f] == 0, $sformatf("%s: cleared while busy", what));
          end
        end
        // one busy cycle ahead of the release
        if (source < FR_BUSY_SOURCES) fr_busy(source, f, 1'b1);
        if (source == FR_BUSY_SOURCES + 2) begin
          for (int s = 0; s < FR_BUSY_SOURCES; s++) fr_busy(s, f, 1'b1);
        end
        @(negedge clk);
        for (int s = 0; s < FR_BUSY_SOURCES; s++) fr_busy(s, f, 1'b0);
        cq_busy[q] = 1'b0;
        r = m_t;
        fr_settle(what);
        check(fr_first_take[f] == x + ((kind == FR_FLR) ? 2 : 1), $sformatf(
              "%s: taken %0d cycles after the cause", what, fr_first_take[f] - x));
        if (source != FR_BUSY_SOURCES + 1) begin
          check(fr_first_clear[f] >= r + 3, $sformatf(
                "%s: clear %0d cycles after the busy inputs fell", what, fr_first_clear[f] - r));
        end
        fr_check_end(f, kind == FR_FLR, kind == FR_FW, 1'b1, what);
        if (kind == FR_LEVEL) check(!ctl_func_cfs[f], $sformatf("%s: CFS set", what));
        if (kind == FR_FLR) flr_finish(f, what);
        cq_busy = '0;
        wait_cycles(REACT);
      end
    end
  endtask

  // A first cause, then a second one swept from four cycles before the pick
  // (c0) to after the end (c6). A second cause taken before c0 joins the
  // reset, and one taken from c0 on starts a second reset.
  task automatic test_fr_merge();
    int f, n0, r, seen, taken, hold;
    string what;
    for (int first = 0; first < 3; first++) begin
      for (int second = FR_FLR; second <= FR_FW; second++) begin
        if (first == FR_FLR && second == FR_FLR) continue;
        for (int k = 0; k < 13; k++) begin
          what =
              $sformatf("%s then %s at offset %0d", fr_cause_name[first], fr_cause_name[second], k);
          do_reset();
          f = $urandom_range(1, VF_PAIRS);
          vf_up(f);
          @(negedge clk);
          fr_busy($urandom_range(FR_BUSY_SOURCES - 1), f, 1'b1);
          fr_cause(first, f);
          wait_cycles(3);
          @(negedge clk);
          n0 = m_t;
          r = n0 + 5;
          seen = n0 + 2 + k;
          taken = seen + 1;
          hold = 0;
          for (int i = 0; i < 24; i++) begin
            if (m_t == r) for (int s = 0; s < FR_BUSY_SOURCES; s++) fr_busy(s, f, 1'b0);
            if (second == FR_FLR && m_t == seen - 1) pcie_vf_flr_req[f-1] = 1'b1;
            if (second == FR_FW) begin
              regs_func_rst_valid = (m_t == seen);
              regs_func_rst_func  = (m_t == seen) ? FUNC_W'(f) : FUNC_W'($urandom);
            end
            @(negedge clk);
          end
          regs_func_rst_valid = 1'b0;
          fr_settle(what);
          // quiet in r and r + 1, picked in r + 2
          check(fr_first_clear[f] == r + 3, $sformatf(
                "%s: first clear %0d cycles after the busy input fell", what, fr_first_clear[f] - r
                ));
          check(fr_clears[f] == ((taken < r + 2) ? 1 : 2), $sformatf(
                "%s: %0d clears for a cause taken %0d cycles after c0",
                what,
                fr_clears[f],
                taken - (r + 2)
                ));
          check(!ctl_func_rdy[f] && !qctx_pair_valid[entry_qbase(f)], $sformatf(
                "%s: VF ready or its pair left", what));
          if (first == FR_FLR || second == FR_FLR) flr_finish(f, what);
        end
      end
    end
  endtask

  // Several VFs reset at once: they wait side by side and their clears
  // come one at a time in round robin.
  task automatic test_fr_several();
    int n = (VF_PAIRS < 6) ? VF_PAIRS : 6;
    int source[NUM_FUNC];
    int order[$];
    int r;
    for (int round = 0; round < 4; round++) begin
      do_reset();
      for (int f = 1; f <= n; f++) vf_up(f);
      @(negedge clk);
      for (int f = 1; f <= n; f++) begin
        source[f] = $urandom_range(FR_BUSY_SOURCES - 1);
        fr_busy(source[f], f, 1'b1);
        if (f % 3 == 1) pcie_vf_flr_req[f-1] = 1'b1;
        else if (f % 3 == 2) vf_cc[f][CC_EN_BIT] = 1'b0;
      end
      for (int f = 3; f <= n; f += 3) fr_cause(FR_FW, f);
      wait_cycles(8);
      case (round)
        0: begin
          // released together, cleared in VF order from the pointer
          for (int f = 1; f <= n; f++) fr_busy(source[f], f, 1'b0);
          r = m_t;
        end
        1: begin
          // released apart in reverse order, cleared in that order
          for (int f = n; f >= 1; f--) begin
            fr_busy(source[f], f, 1'b0);
            wait_cycles(8);
          end
        end
        default: begin
          for (int i = 0; i < 40; i++) begin
            automatic int f = $urandom_range(1, n);
            @(negedge clk);
            fr_busy(source[f], f, (i < 30) ? 1'($urandom) : 1'b0);
          end
          for (int f = 1; f <= n; f++) fr_busy(source[f], f, 1'b0);
        end
      endcase
      fr_settle($sformatf("%0d VFs, round %0d", n, round));
      for (int f = 1; f <= n; f++) begin
        fr_check_end(f, f % 3 == 1, f % 3 == 0, 1'b1, $sformatf(
                     "VF %0d of %0d, round %0d", f, n, round));
      end
      order = fr_clear_order;
      if (round == 0) begin
        for (int i = 0; i < order.size(); i++) begin
          check(order[i] == i + 1, $sformatf("clear %0d was of VF %0d", i, order[i]));
        end
        check(
            order.size() == n && fr_first_clear[1] == r + 3 && fr_first_clear[n] == r + 3 + 6 *
                  (n - 1),
            "clears of VFs released together not one every 7 cycles");
      end
      if (round == 1) begin
        for (int i = 0; i < order.size(); i++) begin
          check(order[i] == n - i, $sformatf("clear %0d was of VF %0d", i, order[i]));
        end
      end
      for (int f = 1; f <= n; f += 3) flr_finish(f, "several VFs");
    end
  endtask

  // S23: an FLR or FW_FUNC_RESET taken at each cycle of the VF's enable,
  // from its pick to after its RDY. The pair never outlives the reset, and
  // the VF enables again on a free pair.
  task automatic test_fr_enable_sweep();
    int f, n0, seen;
    string what;
    for (int kind = FR_FLR; kind <= FR_FW; kind++) begin
      for (int k = 0; k < 10; k++) begin
        what = $sformatf("%s taken %0d cycles after the enable pick", fr_cause_name[kind], k);
        do_reset();
        f = $urandom_range(1, VF_PAIRS);
        vf_setup(f);
        @(negedge clk);
        // the rise is seen now and the VF picked in the next cycle (e0)
        vf_cc[f][CC_EN_BIT] = 1'b1;
        n0 = m_t;
        seen = n0 + k;
        while (m_t < seen - ((kind == FR_FLR) ? 1 : 0)) @(negedge clk);
        fr_cause(kind, f);
        fr_settle(what);
        fr_check_end(f, kind == FR_FLR, kind == FR_FW, 1'b1, what);
        check(vf_loads[f] <= 1, $sformatf("%s: %0d loads", what, vf_loads[f]));
        if (kind == FR_FLR) flr_finish(f, what);
        // back online, CC.EN cleared and set: the enable finds its pair free
        vf_setup(f);
        @(negedge clk);
        wait_cycles(3);
        check(!ctl_func_cfs[f], $sformatf("%s: CFS kept with CC.EN 0", what));
        vf_cc[f][CC_EN_BIT] = 1'b1;
        vf_wait_served(f, 4 * REACT);
        check(ctl_func_rdy[f] && !ctl_func_cfs[f], $sformatf("%s: no enable after the reset", what
              ));
      end
    end
  endtask

  // CC.EN cleared and set again during the reset: the rise is kept and
  // served after the end, and no second reset starts. During a firmware
  // reset the VF is offline by then, so the kept enable fails.
  task automatic test_fr_en_again();
    int f, n0, source;
    string what;
    for (int kind = FR_LEVEL; kind <= FR_FW; kind += 2) begin
      for (int k = 0; k < 16; k++) begin
        what = $sformatf("%s reset, CC.EN set again %0d cycles in", fr_cause_name[kind], k);
        do_reset();
        f = $urandom_range(1, VF_PAIRS);
        vf_up(f);
        @(negedge clk);
        source = $urandom_range(FR_BUSY_SOURCES - 1);
        fr_busy(source, f, 1'b1);
        n0 = m_t;
        fr_cause(kind, f);
        for (int i = 0; i < 24; i++) begin
          if (m_t == n0 + 6) fr_busy(source, f, 1'b0);
          if (kind == FR_FW && m_t == n0 + 1 + k / 2) vf_cc[f][CC_EN_BIT] = 1'b0;
          if (m_t == n0 + 1 + k) vf_cc[f][CC_EN_BIT] = 1'b1;
          @(negedge clk);
        end
        fr_settle(what);
        wait_cycles(4 * REACT);
        check(fr_takes[f] == 1 && fr_clears[f] == 1, $sformatf(
              "%s: %0d takes and %0d clears", what, fr_takes[f], fr_clears[f]));
        if (kind == FR_LEVEL) begin
          check(ctl_func_rdy[f] && !ctl_func_cfs[f] && vf_loads[f] == 2, $sformatf(
                "%s: RDY %0b CFS %0b after %0d loads",
                what,
                ctl_func_rdy[f],
                ctl_func_cfs[f],
                vf_loads[f]
                ));
        end else begin
          check(!ctl_func_rdy[f] && ctl_func_cfs[f] && vf_loads[f] == 1, $sformatf(
                "%s: RDY %0b CFS %0b after %0d loads",
                what,
                ctl_func_rdy[f],
                ctl_func_cfs[f],
                vf_loads[f]
                ));
        end
      end
    end
  endtask

  // An FLR whose request falls after done and rises again once done has
  // fallen, and an FLR merged into a running controller reset of the VF.
  task automatic test_fr_flr_again();
    int f;
    for (int round = 0; round < 4; round++) begin
      do_reset();
      f = $urandom_range(1, VF_PAIRS);
      vf_up(f);
      @(negedge clk);
      fr_cause(FR_FLR, f);
      fr_settle("first FLR");
      flr_finish(f, "first FLR");
      wait_cycles(round);
      fr_cause(FR_FLR, f);
      fr_settle("second FLR");
      check(fr_takes[f] == 2 && fr_clears[f] == 2 && fr_dones[f] == 2, $sformatf(
            "FLR twice: %0d takes, %0d clears, %0d dones", fr_takes[f], fr_clears[f], fr_dones[f]));
      flr_finish(f, "second FLR");

      do_reset();
      f = $urandom_range(1, VF_PAIRS);
      vf_up(f);
      @(negedge clk);
      fr_busy(round, f, 1'b1);
      fr_cause(FR_LEVEL, f);
      wait_cycles(3 + round);
      fr_cause(FR_FLR, f);
      wait_cycles(4);
      fr_busy(round, f, 1'b0);
      fr_settle("FLR in a controller reset");
      fr_check_end(f, 1'b1, 1'b0, 1'b0, "FLR in a controller reset");
      check(fr_dones[f] == 1, "FLR merged into a controller reset got no done");
      flr_finish(f, "FLR in a controller reset");
    end
  endtask

  // The PF's controller reset drain overlapping a VF's FLR, ending before,
  // with or after it. Each ends on its own conditions.
  task automatic test_fr_pf_drain();
    int f, source;
    for (int round = 0; round < 3; round++) begin
      do_reset();
      good_settings();
      enable_ok();
      f = $urandom_range(1, VF_PAIRS);
      vf_up(f);
      clear_counts();
      @(negedge clk);
      source = $urandom_range(FR_BUSY_SOURCES - 1);
      fr_busy(source, f, 1'b1);
      fr_cause(FR_FLR, f);
      set_busy(1);
      wait_cycles(2);
      regs_cc[CC_EN_BIT] = 1'b0;
      wait_cycles(10);
      case (round)
        0: begin
          set_busy(0);
          wait_rdy(1'b0, "PF drain did not end");
          wait_cycles(10);
          check(ctl_func_stop[f] && fr_clears[f] == 0, "VF reset ended by the PF drain");
          fr_busy(source, f, 1'b0);
        end
        1: begin
          fr_busy(source, f, 1'b0);
          wait_cycles(20);
          check(!ctl_func_stop[f] && fr_clears[f] == 1 && n_clear == 0,
                "VF reset held up by the PF drain");
          set_busy(0);
        end
        default: begin
          fr_busy(source, f, 1'b0);
          set_busy(0);
        end
      endcase
      fr_settle("FLR beside the PF drain");
      wait_cycles(REACT);
      check(n_clear == 1 && !ctl_csts_rdy, "PF drain did not end");
      fr_check_end(f, 1'b1, 1'b0, 1'b0, "FLR beside the PF drain");
      flr_finish(f, "FLR beside the PF drain");
    end
  endtask

  // Firmware resets of function 0 and of functions above NUM_VF take
  // nothing. Then an FLR of every VF at once, which in a build without VFs
  // must leave every function reset output at 0.
  task automatic test_fr_other_functions();
    do_reset();
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      regs_func_rst_valid = 1'b1;
      regs_func_rst_func  = (i == 0) ? FUNC_PF : FUNC_W'(NUM_VF + i);
      @(negedge clk);
      regs_func_rst_valid = 1'b0;
      wait_cycles(6);
      check(ctl_func_stop == '0 && ctl_func_rst_take == '0 && ctl_func_flr == '0, $sformatf(
            "firmware reset of function %0d taken", (i == 0) ? 0 : NUM_VF + i));
    end
    @(negedge clk);
    pcie_vf_flr_req = '1;
    if (NUM_VF == 0) begin
      for (int i = 0; i < 30; i++) begin
        @(negedge clk);
        check(
            ctl_func_stop == '0 && ctl_func_rst_take == '0 && ctl_func_rip == '0 &&
                  ctl_func_flr == '0 && !ctl_func_clear_valid && pcie_vf_flr_done == '0,
            "function reset output set in a build without VFs");
      end
    end else begin
      fr_settle("FLR of every VF", 64 + 8 * NUM_FUNC);
      for (int f = 1; f < NUM_FUNC; f++) begin
        check(fr_takes[f] == 1 && fr_clears[f] == 1 && pcie_vf_flr_done[f-1], $sformatf(
              "FLR of every VF: VF %0d had %0d takes and %0d clears", f, fr_takes[f], fr_clears[f]
              ));
      end
    end
    pcie_vf_flr_req = '0;
    wait_cycles(3);
    check(pcie_vf_flr_done == '0 && ctl_func_flr == '0, "FLR done kept after the requests fell");
  endtask

  // A deletion of a pair the VF owns, accepted in each cycle around the
  // pick, holds the wait from its acceptance to its done. One accepted in
  // the pick cycle itself is not seen.
  task automatic test_fr_delete_sweep();
    int f, q, n0, r, a;
    string what;
    for (int k = 0; k < 7; k++) begin
      what = $sformatf("deletion accepted %0d cycles after the first idle cycle", k - 2);
      do_reset();
      f = $urandom_range(1, VF_PAIRS);
      vf_up(f);
      q = entry_qbase(f);
      @(negedge clk);
      fr_busy(0, f, 1'b1);
      fr_cause(FR_FW, f);
      wait_cycles(3);
      n0 = m_t;
      r = n0 + 4;
      a = r - 2 + k;
      cq_busy[q] = 1'b1;
      for (int i = 0; i < 30; i++) begin
        if (m_t == r) fr_busy(0, f, 1'b0);
        regs_qdel_valid = (m_t == a);
        regs_qdel_cq = 1'b1;
        regs_qdel_qid = QID_W'(q);
        if (m_t == a + 6) cq_busy[q] = 1'b0;
        @(negedge clk);
      end
      regs_qdel_valid = 1'b0;
      fr_settle(what);
      check(fr_clears[f] == 1, $sformatf("%s: %0d clears", what, fr_clears[f]));
      if (a <= r + 1) begin
        check(fr_first_clear[f] > a + 6, $sformatf(
              "%s: cleared %0d cycles after the deletion was accepted", what, fr_first_clear[f] - a
              ));
      end else begin
        check(fr_first_clear[f] == r + 3, $sformatf(
              "%s: cleared %0d cycles after the VF went idle", what, fr_first_clear[f] - r));
      end
    end
  endtask

  // VF 1 starts a second reset from a cause kept at its pick, and becomes
  // ready again around the cycle VF 2 does. The turn goes on from VF 1, so
  // VF 2 is cleared first when both are ready.
  task automatic test_fr_rr_kept();
    int n0, r1, r2;
    for (int k = 0; k < 6; k++) begin
      do_reset();
      vf_up(1);
      vf_up(2);
      @(negedge clk);
      fr_busy(1, 1, 1'b1);
      fr_busy(2, 2, 1'b1);
      vf_cc[1][CC_EN_BIT] = 1'b0;
      vf_cc[2][CC_EN_BIT] = 1'b0;
      wait_cycles(4);
      n0 = m_t;
      r1 = n0 + 2;
      r2 = r1 + 7 + k;
      for (int i = 0; i < 30; i++) begin
        if (m_t == r1) fr_busy(1, 1, 1'b0);
        if (m_t == r2) fr_busy(2, 2, 1'b0);
        regs_func_rst_valid = (m_t == r1 + 2);
        regs_func_rst_func  = 6'd1;
        @(negedge clk);
      end
      regs_func_rst_valid = 1'b0;
      fr_settle("kept reset beside a waiting VF");
      check(fr_clears[1] == 2 && fr_clears[2] == 1, $sformatf(
            "kept reset beside a waiting VF: %0d and %0d clears", fr_clears[1], fr_clears[2]));
      if (r2 + 2 == r1 + 12) begin
        check(fr_clear_order.size() == 3 && fr_clear_order[1] == 2, "VF 1 cleared twice in a row");
      end
    end
  endtask

  task automatic test_fr_all();
    test_fr_other_functions();
    if (VF_PAIRS > 0) begin
      test_fr_causes();
      test_fr_merge();
      test_fr_several();
      test_fr_delete_sweep();
      if (VF_PAIRS >= 2) test_fr_rr_kept();
      test_fr_enable_sweep();
      test_fr_en_again();
      test_fr_flr_again();
      test_fr_pf_drain();
    end
  endtask

  initial begin
    wait_cycles(2);
    rst_n = 1'b1;
    test_enable_checks();
    test_drain();
    test_shutdown();
    test_shutdown_movers();
    test_delete();
    test_delete_in_flight();
    test_stop_in_flight();
    if (VF_PAIRS > 0) begin
      test_vf_enable();
      test_vf_fail();
    end
    test_vf_drain_all();
    test_vf_cfs();
    test_fr_all();
    wait_cycles(5);
    $display("ctl: %0d VF register reads", vf_reads);
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule
