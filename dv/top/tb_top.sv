// Top-level testbench of nd_top

`timescale 1ns / 1ps

module tb;
  import nd_tb_pkg::*;

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  localparam int VF_BITS = (NUM_VF > 0) ? NUM_VF : 1;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_regmap.vh"

  // 480 MHz in name only, the figures are counted in cycles
  logic clk = 0;
  logic rst_n = 1'b1;

  // A reset low from time zero has no falling edge, and a synchronizer that
  // starts from a random 1 would stay released until the first clock edge.
  initial #0.25 rst_n = 1'b0;
  always #1 clk = ~clk;
  always @(negedge clk) cycle++;

  // ports
  logic bar_awvalid, bar_awready, bar_wvalid, bar_wready, bar_bvalid, bar_bready;
  logic bar_arvalid, bar_arready, bar_rvalid, bar_rready;
  logic [13:0] bar_awaddr, bar_araddr;
  logic [5:0] bar_awuser, bar_aruser, host_awuser, host_aruser, be_cmd_func;
  logic [31:0] bar_wdata, bar_rdata;
  logic [3:0] bar_wstrb;
  logic [1:0] bar_bresp, bar_rresp;
  logic host_awvalid, host_awready, host_wvalid, host_wready, host_wlast, host_bvalid;
  logic host_bready, host_arvalid, host_arready, host_rvalid, host_rready, host_rlast;
  logic [7:0] host_awid, host_awlen, host_bid, host_arid, host_arlen, host_rid;
  logic [63:0] host_awaddr, host_araddr;
  logic [2:0] host_awsize, host_arsize;
  logic [1:0] host_awburst, host_arburst, host_bresp, host_rresp;
  logic [255:0] host_wdata, host_rdata;
  logic [31:0] host_wstrb;
  logic [NUM_VF:0] pcie_msix_enable;
  logic [NUM_VF:0] pcie_msix_func_mask;
  logic [VF_BITS-1:0] pcie_vf_flr_req, pcie_vf_flr_done;
  logic be_cmd_valid, be_cmd_ready, be_cmd_read, be_cmd_write, be_cmd_flush, be_cmd_fua;
  logic [ 9:0] be_cmd_tag;
  logic [31:0] be_cmd_nsid;
  logic [63:0] be_cmd_slba;
  logic [15:0] be_cmd_nlb;
  logic [18:0] be_cmd_bytes;
  logic h2d_tvalid, h2d_tready, h2d_tlast, h2d_tuser;
  logic [255:0] h2d_tdata;
  logic [ 31:0] h2d_tkeep;
  logic [  9:0] h2d_tid;
  logic d2h_tvalid, d2h_tready, d2h_tlast;
  logic [255:0] d2h_tdata;
  logic [  9:0] d2h_tid;
  logic be_done_valid, be_done_ready;
  logic [ 9:0] be_done_tag;
  logic [14:0] be_done_status;
  logic fw_awvalid, fw_awready, fw_wvalid, fw_wready, fw_bvalid, fw_bready;
  logic fw_arvalid, fw_arready, fw_rvalid, fw_rready, fw_irq;
  logic [15:0] fw_awaddr, fw_araddr;
  logic [31:0] fw_wdata, fw_rdata;
  logic [3:0] fw_wstrb;
  logic [1:0] fw_bresp, fw_rresp;

  nd_top #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) dut (
      .*
  );

  nd_pcie_sb #(
      .NUM_VF(NUM_VF)
  ) sideband (
      .clk           (clk),
      .rst_n         (rst_n),
      .msix_enable   (pcie_msix_enable),
      .msix_func_mask(pcie_msix_func_mask),
      .vf_flr_req    (pcie_vf_flr_req),
      .vf_flr_done   (pcie_vf_flr_done)
  );

  // the function table of the testbench follows rst_n
  initial forget_functions(NUM_IOQ, NUM_TAGS);
  always @(negedge rst_n) forget_functions(NUM_IOQ, NUM_TAGS);

  nd_host_mem host_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(host_awvalid),
      .awready(host_awready),
      .awid   (host_awid),
      .awaddr (host_awaddr),
      .awlen  (host_awlen),
      .awuser (host_awuser),
      .awsize (host_awsize),
      .awburst(host_awburst),
      .wvalid (host_wvalid),
      .wready (host_wready),
      .wdata  (host_wdata),
      .wstrb  (host_wstrb),
      .wlast  (host_wlast),
      .bvalid (host_bvalid),
      .bready (host_bready),
      .bid    (host_bid),
      .bresp  (host_bresp),
      .arvalid(host_arvalid),
      .arready(host_arready),
      .arid   (host_arid),
      .araddr (host_araddr),
      .arlen  (host_arlen),
      .aruser (host_aruser),
      .arsize (host_arsize),
      .arburst(host_arburst),
      .rvalid (host_rvalid),
      .rready (host_rready),
      .rid    (host_rid),
      .rdata  (host_rdata),
      .rresp  (host_rresp),
      .rlast  (host_rlast)
  );

  nd_be_model #(
      .NUM_TAGS(NUM_TAGS)
  ) backend (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_valid  (be_cmd_valid),
      .cmd_ready  (be_cmd_ready),
      .cmd_tag    (be_cmd_tag),
      .cmd_func   (be_cmd_func),
      .cmd_read   (be_cmd_read),
      .cmd_write  (be_cmd_write),
      .cmd_flush  (be_cmd_flush),
      .cmd_nsid   (be_cmd_nsid),
      .cmd_slba   (be_cmd_slba),
      .cmd_nlb    (be_cmd_nlb),
      .cmd_fua    (be_cmd_fua),
      .cmd_bytes  (be_cmd_bytes),
      .h2d_tvalid (h2d_tvalid),
      .h2d_tready (h2d_tready),
      .h2d_tdata  (h2d_tdata),
      .h2d_tkeep  (h2d_tkeep),
      .h2d_tlast  (h2d_tlast),
      .h2d_tid    (h2d_tid),
      .h2d_tuser  (h2d_tuser),
      .d2h_tvalid (d2h_tvalid),
      .d2h_tready (d2h_tready),
      .d2h_tdata  (d2h_tdata),
      .d2h_tlast  (d2h_tlast),
      .d2h_tid    (d2h_tid),
      .done_valid (be_done_valid),
      .done_ready (be_done_ready),
      .done_tag   (be_done_tag),
      .done_status(be_done_status)
  );

  nd_fw_model #(
      .NUM_IOQ(NUM_IOQ)
  ) firmware (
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
      .rresp  (fw_rresp),
      .irq    (fw_irq)
  );

  nd_host_drv #(
      .NUM_IOQ(NUM_IOQ)
  ) host (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(bar_awvalid),
      .awready(bar_awready),
      .awaddr (bar_awaddr),
      .awuser (bar_awuser),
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
      .aruser (bar_aruser),
      .rvalid (bar_rvalid),
      .rready (bar_rready),
      .rdata  (bar_rdata),
      .rresp  (bar_rresp)
  );

  nd_ref_model #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_VF  (NUM_VF)
  ) model (
      .clk            (clk),
      .rst_n          (rst_n),
      .awvalid        (host_awvalid),
      .awready        (host_awready),
      .awid           (host_awid),
      .awaddr         (host_awaddr),
      .awlen          (host_awlen),
      .awuser         (host_awuser),
      .wvalid         (host_wvalid),
      .wready         (host_wready),
      .wdata          (host_wdata),
      .wstrb          (host_wstrb),
      .bvalid         (host_bvalid),
      .bready         (host_bready),
      .bid            (host_bid),
      .bresp          (host_bresp),
      .arvalid        (host_arvalid),
      .arready        (host_arready),
      .arid           (host_arid),
      .araddr         (host_araddr),
      .arlen          (host_arlen),
      .aruser         (host_aruser),
      .rvalid         (host_rvalid),
      .rready         (host_rready),
      .rid            (host_rid),
      .rresp          (host_rresp),
      .rlast          (host_rlast),
      .bar_awvalid    (bar_awvalid),
      .bar_awready    (bar_awready),
      .bar_awaddr     (bar_awaddr),
      .bar_awuser     (bar_awuser),
      .bar_wvalid     (bar_wvalid),
      .bar_wready     (bar_wready),
      .bar_wdata      (bar_wdata),
      .fw_awvalid     (fw_awvalid),
      .fw_awready     (fw_awready),
      .fw_awaddr      (fw_awaddr),
      .fw_wvalid      (fw_wvalid),
      .fw_wready      (fw_wready),
      .fw_wdata       (fw_wdata),
      .fw_arvalid     (fw_arvalid),
      .fw_arready     (fw_arready),
      .fw_araddr      (fw_araddr),
      .fw_rvalid      (fw_rvalid),
      .fw_rready      (fw_rready),
      .fw_rdata       (fw_rdata),
      .be_cmd_valid   (be_cmd_valid),
      .be_cmd_slba    (be_cmd_slba),
      .bar_bvalid     (bar_bvalid),
      .bar_bready     (bar_bready),
      .fw_bvalid      (fw_bvalid),
      .fw_bready      (fw_bready),
      .vf_flr_req     (pcie_vf_flr_req),
      .vf_flr_done    (pcie_vf_flr_done),
      .exp_ar_func    (),
      .exp_aw_func    (),
      .exp_aw_func_alt(),
      .exp_be_func    ()
  );

  // ---------------------------------------------------------------------
  // watchdog
  // ---------------------------------------------------------------------
  longint unsigned max_cycles = 400000;

  always @(posedge clk)
    if (cycle > max_cycles)
      $fatal(1, "watchdog: test still running after %0d cycles", cycle);

  `include "nd_monitors.svh"
  `include "nd_list_late_mon.svh"

  // The tests and their steps are methods of one class, because Verilator
  // inlines a module task into every caller but compiles a class method once.
  // With the tasks in the module, the test selection became one C++ function
  // too large for gcc to compile in a CI run.
  class nd_tests;

    // ---------------------------------------------------------------------
    // common steps
    // ---------------------------------------------------------------------
    task automatic apply_reset(int cycles = 10);
      rst_n = 0;
      repeat (cycles) @(posedge clk);
      #0.5 rst_n = 1;
    endtask

    // the testbench forgets every queue and command
    function automatic void forget_all();
      foreach (commands[k]) unindex(commands[k]);
      commands.delete();
      commands_open = 0;
      sq_table.delete();
      cq_table.delete();
      page_segs.delete();
      seg_owner.delete();
    endfunction

    task automatic boot(int admin_entries = 32);
      apply_reset();
      repeat (20) @(posedge clk);
      wait (firmware.configured);
      host.enable(admin_entries);
    endtask

    // all commands reaped and every message sent
    task automatic settle(int unsigned timeout = 100000);
      int unsigned waited = 0;
      while ((commands_open != 0) && waited < timeout) begin
        @(posedge clk);
        waited++;
      end
      // write responses and messages owed, up to 100 us
      waited = 0;
      while (!model.idle() && waited < 48000) begin
        @(posedge clk);
        waited++;
      end
      repeat (200) @(posedge clk);
    endtask

    task automatic finish_test();
      int unsigned total;
      bit [31:0] pending;
      model.final_check();
      foreach (model.irq_credit[v])
        if (model.irq_credit[v] != 0) begin
          host.bar_read(BAR_PBA_BASE + 4 * (v / 32), pending);
          $display("vector %0d: PBA bit %0d, vector control read below", v, pending[v%32]);
          host.bar_read(BAR_MSIX_BASE + 16 * v + 12, pending);
          $display("vector %0d: vector control %h", v, pending);
        end
      model.report();
`ifndef ND_GATE_LEVEL
      if (model.resets_taken > 0)
        $display(
            "host port: %0d data write bursts of a stopped VF after the bound",
            dut.u_flr_chk.late_data_bursts
        );
`endif
      if (late_list_reads > 0)
        $display(
            "list reads after the CQE of their command: %0d, the latest %0d cycles after it",
            late_list_reads,
            late_list_worst
        );
      total = errors + dut.u_inv_chk.faults + host.bar.bad_responses + firmware.bus.bad_responses;
      // the function and reset checkers are bound to the RTL only
`ifndef ND_GATE_LEVEL
      total += dut.u_func_chk.faults + dut.u_flr_chk.faults;
`endif
      $display("checks: %0d CQEs, %0d MSI-X, %0d data bytes; %0d back end commands, %0d dones",
               model.cqes_checked, model.msix_checked, model.data_bytes_checked,
               backend.commands_seen, backend.dones_sent);
      if (total == 0 && model.cqes_checked > 0) $display("TEST PASSED");
      else $error("TEST FAILED: %0d errors", total);
      $finish;
    endtask

    task automatic expect_true(bit condition, string what);
      if (!condition) fail(what);
    endtask

    function automatic bit has_event(bit [7:0] code, bit [55:0] mask, bit [55:0] value);
      foreach (firmware.events[i])
      if (firmware.events[i][63:56] == code && (firmware.events[i][55:0] & mask) == value) return 1;
      return 0;
    endfunction

    `include "nd_tests.svh"

  endclass

  // ---------------------------------------------------------------------
  // test selection
  // ---------------------------------------------------------------------
  initial begin
    string name;
    int unsigned seed;
    string state;
    nd_tests tests;

    // Creating the object draws from the random stream of this process, so the
    // stream is put back and the draws of every seed stay as they were.
    state = process::self().get_randstate();
    tests = new();
    process::self().set_randstate(state);

    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    pattern_seed = $urandom();
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    $display("test %s, NUM_IOQ %0d NUM_TAGS %0d NUM_RD %0d NUM_VF %0d", name, NUM_IOQ, NUM_TAGS,
             NUM_RD, NUM_VF);
    tests.run_test(name);
    tests.finish_test();
  end

endmodule
