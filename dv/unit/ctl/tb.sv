// nd_ctl unit test: enable checks, the controller reset drain with an
// enable written during it, shutdown with a command held by firmware or a
// mover still busy, SQ and CQ deletion, and every wait with a grant and a
// fetch still on their way

module tb;

  parameter int NUM_IOQ = 128;
  parameter int NUM_TAGS = 1024;
  parameter int NUM_RD = 48;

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
      .NUM_RD  (NUM_RD)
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
    wait_cycles(5);
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule
