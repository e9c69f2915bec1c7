// nd_ctl unit test: enable checks, the controller reset drain with an
// enable written during it, shutdown with a command held by firmware or a
// mover still busy, SQ and CQ deletion, every wait with a grant and a fetch
// still on their way, and the VF enables with their checks, failures, CFS
// rules and the PF's drain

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
  // cycle later; a clear empties every pair
  logic load_d1 = 1'b0;
  logic [QID_W-1:0] load_qid_d1;
  always @(posedge clk) begin
    load_d1 <= ctl_vf_load_valid;
    load_qid_d1 <= ctl_vf_load_qid;
    if (load_d1 && load_qid_d1 < NUM_Q) qctx_pair_valid[load_qid_d1] <= 1'b1;
    if (ctl_load_admin) qctx_pair_valid[0] <= 1'b1;
    if (ctl_clear) qctx_pair_valid <= '0;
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

    // S7: EN written 0 and 1 again while RDY is 1 is stored only
    for (int f = 1; f <= n; f++) begin
      @(negedge clk);
      vf_cc[f][CC_EN_BIT] = 1'b0;
      wait_cycles($urandom_range(1, 4));
      vf_cc[f][CC_EN_BIT] = 1'b1;
    end
    wait_cycles(6 * REACT);
    for (int f = 1; f <= n; f++) begin
      check(ctl_func_rdy[f] && vf_loads[f] == 1, $sformatf("VF %0d enabled again while ready", f));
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
    // step: the VF is loaded once and ends ready without CFS
    for (int offset = 1; offset < 9; offset++) begin
      do_reset();
      vf_setup(1);
      @(negedge clk);
      vf_cc[1][CC_EN_BIT] = 1'b1;
      wait_cycles(offset);
      vf_cc[1][CC_EN_BIT] = 1'b0;
      @(negedge clk);
      vf_cc[1][CC_EN_BIT] = 1'b1;
      wait_cycles(6 * REACT);
      check(vf_loads[1] == 1 && ctl_func_rdy[1] && !ctl_func_cfs[1], $sformatf(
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
    wait_cycles(5);
    $display("ctl: %0d VF register reads", vf_reads);
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule
