// Function reset of a VF: FLR, CC.EN cleared and FW_FUNC_RESET under traffic

localparam int FLR_DONE_TIMEOUT = 300000;
localparam int CLEAR_STEP_CYCLES = 7;

// From the last host response, back end done or firmware post of a VF to the
// end of its wait: the R or B register, three cycles to the tag count, the two
// cycles running and the join of the clear vector, about 7 after a CQE
// response, and as much again for a back end done to free its tag.
localparam int DRAIN_LAG = 16;

bit flr_halt[int];

// One SQ of a function kept at a depth with the random mix until halted, or
// until the function is stopped, whose later commands would never be fetched.
task automatic flr_keep(int func, int sqid, int depth, int unsigned max_count,
                        bit random_shape = 1);
  nd_cmd inflight[$];
  int unsigned issued = 0;
  while (!traffic_stop && !(flr_halt.exists(
      func
  ) && flr_halt[func]) && !func_stopped(
      func
  ) && issued < max_count) begin
    for (int i = inflight.size() - 1; i >= 0; i--)
    if (inflight[i].reaped || inflight[i].reset_ok) inflight.delete(i);
    if (inflight.size() < depth) begin
      nd_cmd c;
      bit [7:0] op = ($urandom_range(9, 0) == 0) ? 8'h00 : $urandom_range(2, 1);
      int unsigned size = random_shape ? random_bytes(32) : 4096;
      int unsigned offset = random_shape ? random_offset() : 0;
      c = host.new_cmd(sqid, op, func);
      if (random_shape && op != 8'h00 && $urandom_range(3, 0) == 0)
        build_random_sgl(c, random_lba(), size);
      else host.build_rw(c, random_lba(), size, offset);
      host.submit(c);
      inflight.push_back(c);
      issued++;
      traffic_issued++;
    end else begin
      @(posedge clk);
    end
  end
endtask

// The host forgets the queues and commands of a VF whose reset has ended.
// Its open commands stay out of the page pool, so a late write to one of
// their buffers finds no command.
function automatic int drop_function(int func, string name);
  int keys[$];
  int ended = 0;
  foreach (commands[k]) if (commands[k].func == func) keys.push_back(k);
  foreach (keys[i]) begin
    nd_cmd c = commands[keys[i]];
    if (!c.reset_ok && !c.cqe_seen)
      fail($sformatf(
           "%s: SQ %0d CID %0d of function %0d open after its reset, not open at the stop",
           name,
           c.sqid,
           c.cid,
           func
           ));
    if (!c.cqe_seen) ended++;
    unindex(c);
    commands.delete(keys[i]);
    commands_open--;
  end
  host.forget_function(func);
  $display("%s: %0d commands of function %0d ended by its reset without a CQE", name, ended, func);
  return ended;
endfunction

// FLR of one VF, up to its done
task automatic flr_run(int vf, string name, output u64 x, output u64 done);
  bit seen;
  sideband.flr_request(vf);
  @(posedge clk);
  #0.2 x = sideband.req_at[vf];
  sideband.flr_wait_done(vf, FLR_DONE_TIMEOUT, seen);
  @(posedge clk);
  #0.2 done = sideband.done_at.exists(vf) ? sideband.done_at[vf] : 0;
  expect_true(seen, $sformatf("%s: FLR done of VF %0d not raised, request at %0d", name, vf, x));
  if (seen)
    $display(
        "%s: FLR of VF %0d, request at %0d, done at %0d, %0d cycles", name, vf, x, done, done - x
    );
endtask

task automatic flr_release(int vf, string name);
  bit fell;
  sideband.flr_release(vf, fell);
  expect_true(fell, $sformatf("%s: FLR done of VF %0d still high after the request fell", name, vf
              ));
endtask

// Drops the request and writes a BAR0 register of the VF in the first cycle
// after done falls. The bus is held from before the fall, so the write goes
// out in the cycle the fall is seen.
task automatic flr_release_with_write(int vf, bit [13:0] addr, bit [31:0] data, string name);
  bit written = 0;
  u64 presented = 0;
  host.bar.acquire();
  @(posedge clk);
  #0.1 sideband.vf_flr_req[vf-1] = 1'b0;
  fork
    begin
      fork
        begin
          @(negedge pcie_vf_flr_done[vf-1]);
          presented = cycle + 1;
          host.bar.write_raw(addr, data, 4'hF, vf);
          written = 1;
        end
        repeat (2000) @(posedge clk);
      join_any
      disable fork;
    end
  join
  host.bar.release_bus();
  expect_true(written, $sformatf("%s: FLR done of VF %0d never fell", name, vf));
  if (written) begin
    $display("%s: done of VF %0d fell at %0d, BAR0 write presented at %0d", name, vf,
             sideband.done_fall_at[vf], presented);
    expect_true(presented == sideband.done_fall_at[vf], $sformatf(
                "%s: BAR0 write at %0d, not in the first cycle after done fell at %0d",
                name,
                presented,
                sideband.done_fall_at[vf]
                ));
  end
endtask

// CSTS and CC of a function as firmware sees them, RIP in bit 4
task automatic func_status(int func, output bit [31:0] value);
  firmware.func_ctl_status(func, value);
endtask

// Waits for RIP of the VF to clear and tells the model the reset has ended.
task automatic wait_reset_end(int func, string name, output u64 ended);
  bit [31:0] status;
  int polls = 0;
  do begin
    repeat (16) @(posedge clk);
    func_status(func, status);
    polls++;
  end while (status[FW_FUNC_RIP_POS] && polls < 20000);
  ended = cycle;
  expect_true(!status[FW_FUNC_RIP_POS], $sformatf(
              "%s: RIP of VF %0d still set at %0d", name, func, cycle));
  model.end_reset(func);
  $display("%s: reset of VF %0d seen ended at %0d, status %h", name, func, ended, status);
endtask

task automatic expect_csts(int func, bit rdy, bit cfs, string name);
  bit [31:0] value;
  host.bar_read(BAR_CSTS, value, func);
  expect_true(
      value[CSTS_RDY_BIT] == rdy && value[CSTS_CFS_BIT] == cfs, $sformatf(
      "%s: CSTS of function %0d reads %h, expected RDY %0d CFS %0d", name, func, value, rdy, cfs));
endtask

task automatic expect_bar(int func, bit [13:0] addr, bit [31:0] expected, string name);
  bit [31:0] value;
  host.bar_read(addr, value, func);
  expect_true(
      value == expected, $sformatf(
      "%s: BAR0 0x%0h of function %0d reads %h, expected %h", name, addr, func, value, expected));
endtask

// every MSI-X entry of the function masked, or every one unmasked, and no pending bit
task automatic expect_vectors(int func, bit masked, string name);
  bit [31:0] value;
  nd_func entry = func_entry(func);
  for (int i = 0; i < entry.vcount; i++) begin
    if (func_vector(func, i) < 0) continue;
    host.bar_read(BAR_MSIX_BASE + 16 * i + 12, value, func);
    expect_true(value[0] == masked, $sformatf(
                "%s: vector control of entry %0d of function %0d reads %h, expected mask %0d",
                name,
                i,
                func,
                value,
                masked
                ));
  end
  host.bar_read(BAR_PBA_BASE, value, func);
  expect_true(value == 0, $sformatf("%s: PBA of function %0d reads %h", name, func, value));
endtask

// pairs 1 and 2 of every function up to the last VF
task automatic flr_pairs(int last_func, int entries = 32);
  for (int f = 0; f <= last_func; f++)
    for (int q = 1; q <= 2; q++) host.create_pair(q, entries, entries, 1, f);
endtask

task automatic flr_traffic(int last_func, int depth, int unsigned count);
  for (int f = 0; f <= last_func; f++)
    for (int q = 1; q <= 2; q++)
    fork
      automatic int func = f;
      automatic int sqid = q;
      flr_keep(func, sqid, depth, count);
    join_none
endtask

// a VF enabled again after its reset runs commands on fresh pairs
task automatic flr_vf_again(int vf, string name, bit set_table = 0);
  nd_cmd c;
  if (set_table)
    firmware.set_function(vf, vf_qbase(vf), VF_PAIRS, vf_qbase(vf), VF_PAIRS, vf_quota,
                          VF_NAMESPACES, 1);
  host.enable(16, 0, 1, vf);
  expect_true(model.func_ready.exists(vf) && model.func_ready[vf], $sformatf(
              "%s: the model refused the enable of VF %0d", name, vf));
  host.create_pair(1, 16, 16, 1, vf);
  for (int i = 0; i < 6; i++) begin
    host.io(1, (i % 2) ? 8'h01 : 8'h02, 64'h7_0000 + 64 * i + 4096 * vf, 2048, 0, 1, c, vf);
    host.wait_cmd(c);
    expect_true(c.got_status == 0, $sformatf(
                "%s: VF %0d command %0d after its reset ended with %h", name, vf, i, c.got_status));
  end
endtask

// ---------------------------------------------------------------------
// FLR of a VF in mid-traffic
// ---------------------------------------------------------------------
// The PF and VFs 1 and 2 run the random mix on two pairs each. VF 1 gets an
// FLR. Its registers read 0 and drop writes until done falls, a write in the
// first cycle after the fall is taken, its vectors are masked, and it runs
// commands once enabled again. Every command of the PF and VF 2 completes
// as predicted.
task automatic test_flr_mid_traffic();
  localparam string NAME = "flr_mid_traffic";
  u64 x;
  u64 done;
  bit [31:0] value;
  max_cycles = 2_000_000;
  sriov_boot(2);
  flr_pairs(2);
  // a CQ without an SQ, whose vector must be free again after the FLR (S24)
  host.create_cq(3, 16, 3, 1, 1);
  set_backpressure(80);
  traffic_stop = 0;
  flr_halt.delete();
  flr_traffic(2, 6, 40);
  repeat (3000) @(posedge clk);

  flr_run(1, NAME, x, done);
  expect_bar(1, BAR_CC, 0, NAME);
  expect_bar(1, BAR_CSTS, 0, NAME);
  host.bar_write(BAR_AQA, 32'h0007_0007, 1);
  flr_release_with_write(1, BAR_ASQ_LO, 32'h1234_5000, NAME);
  expect_bar(1, BAR_ASQ_LO, 32'h1234_5000, NAME);
  expect_bar(1, BAR_AQA, 0, NAME);
  expect_bar(1, BAR_ASQ_HI, 0, NAME);
  expect_bar(1, BAR_ACQ_LO, 0, NAME);
  expect_bar(1, BAR_ACQ_HI, 0, NAME);
  expect_csts(1, 0, 0, NAME);
  expect_vectors(1, 1, NAME);
  void'(drop_function(1, NAME));
  firmware.write(FW_FUNC_REJECT, 1 << FW_FUNC_REJ_BIT);
  firmware.set_function_field(1, FW_FUNC_VECTORS, vf_qbase(1) | (3 << FW_FUNC_COUNT_LSB));
  firmware.set_function_field(1, FW_FUNC_VECTORS, vf_qbase(1) | (VF_PAIRS << FW_FUNC_COUNT_LSB));
  firmware.read(FW_FUNC_REJECT, value);
  expect_true(value[FW_FUNC_REJ_BIT] == 0, $sformatf(
              "%s: vector range of VF 1 refused after the FLR, its CQ 3 still bound, FW_FUNC_REJECT %h",
              NAME,
              value
              ));

  // VF 1 again beside the others, whose traffic runs on
  set_backpressure(100);
  flr_vf_again(1, NAME);
  wait fork;
  settle(400000);
  for (int f = 0; f <= 2; f++) expect_func_traffic(NAME, f, 1, 1);
endtask

// ---------------------------------------------------------------------
// FLR of every VF at once
// ---------------------------------------------------------------------
// VF Enable is cleared under load: every FLR request rises in one cycle
// while the PF and 8 VFs run the random mix. No transaction of any VF is
// presented after x + 6, and each done comes within the slowest drain plus
// the clear steps of every VF, one after another.
`ifdef ND_GATE_LEVEL
task automatic test_flr_all_vfs();
  $fatal(
      1,
      "test_flr_all_vfs: needs the host port checker bound in nd_top, not available on a netlist");
endtask
`else
task automatic test_flr_all_vfs();
  localparam string NAME = "flr_all_vfs";
  localparam int VFS = 8;
  u64 x;
  u64 quiet[int];
  u64 slowest = 0;
  u64 last_done = 0;
  u64 bound;
  max_cycles = 3_000_000;
  sriov_boot(VFS);
  flr_pairs(VFS, 32);
  traffic_stop = 0;
  flr_halt.delete();
  flr_traffic(VFS, 4, 40);
  repeat (3000) @(posedge clk);

  sideband.flr_request_all();
  @(posedge clk);
  #0.2 x = sideband.req_at[1];
  for (int vf = 1; vf <= NUM_VF; vf++) begin
    bit seen;
    sideband.flr_wait_done(vf, FLR_DONE_TIMEOUT, seen);
    expect_true(seen, $sformatf("%s: FLR done of VF %0d not raised", NAME, vf));
  end
  repeat (2) @(posedge clk);

  // the drain of each VF ends at its last response, back end done or post
  for (int vf = 1; vf <= NUM_VF; vf++) begin
    quiet[vf] = x;
    if (dut.u_flr_chk.last_response.exists(vf) && dut.u_flr_chk.last_response[vf] > quiet[vf])
      quiet[vf] = dut.u_flr_chk.last_response[vf];
    if (backend.last_done_by_func.exists(vf) && backend.last_done_by_func[vf] > quiet[vf])
      quiet[vf] = backend.last_done_by_func[vf];
    if (firmware.reset_posted_at.exists(vf) && firmware.reset_posted_at[vf] > quiet[vf])
      quiet[vf] = firmware.reset_posted_at[vf];
    if (quiet[vf] - x > slowest) slowest = quiet[vf] - x;
    $display("%s: VF %0d last response %0d, back end done %0d, post %0d, FLR done %0d", NAME, vf,
             dut.u_flr_chk.last_response.exists(vf) ? dut.u_flr_chk.last_response[vf] : 0,
             backend.last_done_by_func.exists(vf) ? backend.last_done_by_func[vf] : 0,
             firmware.reset_posted_at.exists(vf) ? firmware.reset_posted_at[vf] : 0,
             sideband.done_at.exists(vf) ? sideband.done_at[vf] : 0);
  end
  bound = slowest + DRAIN_LAG + CLEAR_STEP_CYCLES * NUM_VF;
  for (int vf = 1; vf <= NUM_VF; vf++) begin
    u64 took = sideband.done_at.exists(vf) ? sideband.done_at[vf] - x : '1;
    if (sideband.done_at.exists(vf) && sideband.done_at[vf] > last_done)
      last_done = sideband.done_at[vf];
    expect_true(took <= bound, $sformatf(
                "%s: done of VF %0d %0d cycles after the requests at %0d, bound %0d (slowest drain %0d)",
                NAME,
                vf,
                took,
                x,
                bound,
                slowest
                ));
  end
  $display(
      "FIGURE flr_all_vfs: %0d FLRs at %0d, slowest drain %0d cycles, last done after %0d cycles, bound %0d",
      NUM_VF, x, slowest, last_done - x, bound);

  for (int vf = 1; vf <= NUM_VF; vf++) flr_release(vf, NAME);
  for (int vf = 1; vf <= VFS; vf++) begin
    expect_csts(vf, 0, 0, NAME);
    void'(drop_function(vf, NAME));
  end
  flr_vf_again(1, NAME);
  flr_vf_again(VFS, NAME);
  wait fork;
  settle(400000);
  expect_func_traffic(NAME, 0, 1, 1);
endtask
`endif

// ---------------------------------------------------------------------
// a VF's CC.EN cleared
// ---------------------------------------------------------------------
// VF 1 clears CC.EN in mid-traffic: RDY falls after the drain, AQA, ASQ,
// ACQ and its vector masks are kept, the other functions run on and VF 1
// is enabled again. Then VF 1 clears and sets CC.EN while its reset waits
// on a slow back end (S26): the enable is served once the reset has ended
// and loads the admin pair afresh.
task automatic test_vf_ccen_clear();
  localparam string NAME = "vf_ccen_clear";
  nd_cmd c;
  nd_cmd slow[$];
  u64 ended;
  bit [31:0] status;
  int polls;
  max_cycles = 2_000_000;
  sriov_boot(2);
  flr_pairs(2);
  traffic_stop = 0;
  flr_halt.delete();
  flr_traffic(2, 6, 30);
  repeat (3000) @(posedge clk);

  host.bar_write(BAR_CC, host.cc_values[1] & ~32'h1, 1);
  @(posedge clk);
  #0.2 expect_true(func_stopped(1), {NAME, ": the model took no reset of VF 1"});
  wait_reset_end(1, NAME, ended);
  expect_csts(1, 0, 0, NAME);
  expect_bar(1, BAR_CC, host.cc_values[1] & ~32'h1, NAME);
  expect_bar(1, BAR_AQA, (host.admin_size[1] - 1) | ((host.admin_size[1] - 1) << AQA_ACQS_LSB),
             NAME);
  expect_bar(1, BAR_ASQ_LO, host.admin_sq_base[1][31:0], NAME);
  expect_bar(1, BAR_ACQ_LO, host.admin_cq_base[1][31:0], NAME);
  expect_vectors(1, 0, NAME);
  void'(drop_function(1, NAME));
  flr_vf_again(1, NAME);

  // CC.EN cleared and set again while the reset waits for the back end
  backend.min_latency = 3000;
  backend.max_latency = 4000;
  for (int i = 0; i < 8; i++) begin
    host.io(1, 8'h02, 64'h8_0000 + 64 * i, 1024, 0, 1, c, 1);
    slow.push_back(c);
  end
  repeat (400) @(posedge clk);
  host.bar_write(BAR_CC, host.cc_values[1] & ~32'h1, 1);

  // doorbells of the stopped VF are dropped without an event, so the SQE is never read
  wait_events(200);
  firmware.events.delete();
  host.io(1, 8'h02, 64'h8_0800, 1024, 0, 1, c, 1);
  host.bar_write(host.cq_doorbell(1), 0, 1);
  host.bar_write(BAR_CC, host.cc_values[1], 1);
  func_status(1, status);
  expect_true(status[FW_FUNC_RIP_POS] && status[FW_CTL_RDY_BIT], $sformatf(
              "%s: VF 1 status %h with its reset waiting on the back end", NAME, status));
  wait_events(200);
  foreach (firmware.events[i])
    expect_true(
        !(firmware.events[i][63:56] inside {EV_DB_REG, EV_DB_VALUE} &&
                firmware.events[i][15:10] == 1),
        $sformatf("%s: event %h for a doorbell of VF 1 during its reset", NAME, firmware.events[i]
        ));
  wait_reset_end(1, NAME, ended);
  void'(drop_function(1, NAME));
  host.track_admin(1, host.admin_sq_base[1], host.admin_cq_base[1], host.admin_size[1]);
  polls = 0;
  do begin
    repeat (8) @(posedge clk);
    host.bar_read(BAR_CSTS, status, 1);
    polls++;
  end while (!status[CSTS_RDY_BIT] && !status[CSTS_CFS_BIT] && polls < 500);
  expect_true(status[CSTS_RDY_BIT] && !status[CSTS_CFS_BIT], $sformatf(
              "%s: the enable kept over the reset of VF 1 gave CSTS %h", NAME, status));
  expect_true(model.func_ready.exists(1) && model.func_ready[1], {
              NAME, ": the model did not serve the kept enable"});
  backend.min_latency = 4;
  backend.max_latency = 60;
  host.create_pair(1, 16, 16, 1, 1);
  for (int i = 0; i < 4; i++) begin
    host.io(1, (i % 2) ? 8'h01 : 8'h02, 64'h8_1000 + 64 * i, 4096, 0, 1, c, 1);
    host.wait_cmd(c);
  end
  wait fork;
  settle(400000);
  expect_func_traffic(NAME, 2, 1, 1);
endtask

// ---------------------------------------------------------------------
// FW_FUNC_RESET
// ---------------------------------------------------------------------
// A pending vector of VF 1 at FW_FUNC_RESET is cleared and masked, and once
// given to VF 2 sends nothing until VF 2 writes and unmasks it (S5). The
// reset with CC.EN 1 ends with CFS and ONLINE 0, so the guest's next enable
// fails until firmware sets ONLINE again (S27). FRST alone enabled raises
// fw_irq (S30), and a reset of function 0 is refused.
task automatic test_fw_func_reset();
  localparam string NAME = "fw_func_reset";
  nd_cmd c;
  bit [31:0] value;
  u64 ended;
  u64 asked;
  int vector = vf_qbase(1) + 3;
  int irq_before;
  max_cycles = 1_000_000;
  sriov_boot(1);
  host.create_pair(1, 16, 16, 1, 1);
  host.create_cq(3, 16, 3, 1, 1);
  host.create_sq(3, 16, 3, 0, 1);
  host.bar_write(BAR_MSIX_BASE + 16 * 3 + 12, 1, 1);
  host.io(3, 8'h02, 64'h9000, 1024, 0, 1, c, 1);
  host.wait_cmd(c);
  repeat (100) @(posedge clk);
  host.bar_read(BAR_PBA_BASE, value, 1);
  expect_true(value[3] == 1, $sformatf("%s: PBA of VF 1 reads %h before the reset", NAME, value));

  firmware.write(FW_FUNC_RESET_ADDR, 1);
  wait_reset_end(1, NAME, ended);
  expect_true(firmware.frst_seen.exists(1), {NAME, ": firmware saw no FRST for VF 1"});
  expect_csts(1, 0, 1, NAME);
  expect_bar(1, BAR_CC, host.cc_values[1], NAME);
  firmware.write(FW_FUNC_SEL, 1);
  firmware.read(FW_FUNC_ONLINE, value);
  expect_true(value[0] == 0, {NAME, ": ONLINE of VF 1 still set after FW_FUNC_RESET"});
  expect_vectors(1, 1, NAME);
  void'(drop_function(1, NAME));
  repeat (100) @(posedge clk);
  irq_before = writes_of(WID_IRQ, 1) + writes_of(WID_IRQ, 2);

  // the vector goes to VF 2, which writes and unmasks its entry
  firmware.write(FW_FUNC_REJECT, 1 << FW_FUNC_REJ_BIT);
  firmware.set_function(2, vf_qbase(2), VF_PAIRS, vector, 1, vf_quota, VF_NAMESPACES, 1);
  firmware.read(FW_FUNC_REJECT, value);
  expect_true(value[FW_FUNC_REJ_BIT] == 0, $sformatf(
              "%s: the move was refused, FW_FUNC_REJECT %h", NAME, value));
  host.enable(16, 0, 1, 2);
  repeat (500) @(posedge clk);
  expect_true(writes_of(WID_IRQ, 1) + writes_of(WID_IRQ, 2) == irq_before, $sformatf(
              "%s: %0d messages after the move with no completion of VF 2",
              NAME,
              writes_of(
                  WID_IRQ, 1
              ) + writes_of(
                  WID_IRQ, 2
              ) - irq_before
              ));
  host.create_pair(1, 16, 16, 1, 2);
  host.io(1, 8'h02, 64'h9100, 1024, 0, 1, c, 2);
  host.wait_cmd(c);

  // the guest enables VF 1 again: CFS while ONLINE is 0
  host.bar_write(BAR_CC, 0, 1);
  expect_csts(1, 0, 0, NAME);
  host.enable(16, 0, 1, 1, 0);
  expect_true(host.csts_seen[CSTS_CFS_BIT] && !host.csts_seen[CSTS_RDY_BIT], $sformatf(
              "%s: VF 1 enabled with ONLINE 0, CSTS %h", NAME, host.csts_seen));
  host.bar_write(BAR_CC, 0, 1);
  expect_csts(1, 0, 0, NAME);
  forget_admin(1);
  firmware.set_function_field(1, FW_FUNC_ONLINE, 1);
  flr_vf_again(1, NAME);

  // FRST alone enabled, with the firmware model asleep
  firmware.enabled = 0;
  repeat (600) @(posedge clk);
  firmware.write(FW_IRQ_STATUS, 32'hFF);
  firmware.write(FW_IRQ_ENABLE, 1 << FW_IRQ_FRST_POS);
  repeat (4) @(posedge clk);
  expect_true(fw_irq == 0, {NAME, ": fw_irq high with only FRST enabled and no reset"});
  firmware.write(FW_FUNC_RESET_ADDR, 2);
  asked = cycle;
  while (fw_irq !== 1'b1 && cycle < asked + 64) @(posedge clk);
  expect_true(fw_irq === 1'b1, {NAME, ": fw_irq not raised by FRST"});
  $display("%s: FW_FUNC_RESET of VF 2 written at %0d, fw_irq at %0d", NAME, asked, cycle);
  firmware.read(FW_IRQ_STATUS, value);
  expect_true(value[FW_IRQ_FRST_POS], $sformatf("%s: FW_IRQ_STATUS %h without FRST", NAME, value));
  firmware.read(FW_FUNC_RST_LO_ADDR, value);
  expect_true(value == 32'h4, $sformatf("%s: FW_FUNC_RST_LO reads %h, expected bit 2", NAME, value
              ));
  wait_reset_end(2, NAME, ended);
  expect_true(fw_irq === 1'b1, {NAME, ": fw_irq fell before firmware cleared FW_FUNC_RST"});
  firmware.write(FW_FUNC_RST_LO_ADDR, 32'h4);
  repeat (4) @(posedge clk);
  expect_true(fw_irq === 1'b0, {NAME, ": fw_irq still high after FW_FUNC_RST was cleared"});
  firmware.read(FW_IRQ_STATUS, value);
  expect_true(!value[FW_IRQ_FRST_POS], $sformatf("%s: FRST still set, FW_IRQ_STATUS %h", NAME, value
              ));
  void'(drop_function(2, NAME));

  // a reset of the PF is refused
  firmware.write(FW_FUNC_REJECT, 1 << FW_FUNC_REJ_BIT);
  firmware.write(FW_FUNC_RESET_ADDR, 0);
  firmware.read(FW_FUNC_REJECT, value);
  expect_true(value[FW_FUNC_REJ_BIT] && value[13:8] == 0 && value[23:16] == FW_FUNC_RESET_ADDR[7:0],
              $sformatf("%s: FW_FUNC_RESET of function 0 gave FW_FUNC_REJECT %h", NAME, value));
  firmware.write(FW_FUNC_REJECT, 1 << FW_FUNC_REJ_BIT);
  firmware.write(FW_IRQ_ENABLE, 32'h3F | (32'h1 << FW_IRQ_FRST_POS));
  firmware.enabled = 1;
  settle();
endtask

// the admin pair the host set up for an enable that failed
function automatic void forget_admin(int func);
  host.forget_function(func);
  foreach (commands[k])
  if (commands[k].func == func)
    fail(
        $sformatf(
        "forget_admin: SQ %0d CID %0d of function %0d open", commands[k].sqid, commands[k].cid, func
        ));
endfunction

// ---------------------------------------------------------------------
// FLR with work parked, held or outstanding
// ---------------------------------------------------------------------
// Each case runs PF traffic beside VF 1 and ends with an FLR or
// FW_FUNC_RESET of VF 1 that must end, with every PF command completed as
// predicted, and with VF 1 enabled again.
task automatic flr_case_start(int quota = 0, int admin_entries = 16);
  boot();
  vf_quota = (quota > 0) ? quota : (NUM_TAGS - 2 * TAG_RESERVE) / 2;
  firmware.set_function_field(0, FW_FUNC_TAG_QUOTA, NUM_TAGS - 2 * TAG_RESERVE - vf_quota);
  bring_up_vf(1, vf_quota, VF_NAMESPACES, VF_PAIRS, admin_entries);
  host.create_pair(1, 32, 32);
  traffic_stop = 0;
  flr_halt.delete();
  fork
    flr_keep(0, 1, 4, 100000);
  join_none
endtask

task automatic flr_case_end(string name, int vf = 1);
  void'(drop_function(vf, name));
  flr_vf_again(vf, name);
  traffic_stop = 1;
  wait fork;
  settle(400000);
  err_ranges.delete();
endtask

task automatic flr_end_by_flr(string name, output u64 x, output u64 done);
  flr_run(1, name, x, done);
  flr_release(1, name);
endtask

// S20: 24 Reads behind a CQ of 2 entries whose head the host withholds
task automatic flr_case_parked();
  localparam string NAME = "flr_parked";
  u64 x;
  u64 done;
  int open = 0;
  int cq;
  flr_case_start();
  host.create_cq(1, 2, 1, 1, 1);
  host.create_sq(1, 64, 1, 0, 1);
  cq = host.global_cq(1, 1);
  host.cq_withhold[cq] = 1;
  for (int i = 0; i < 24; i++) begin
    nd_cmd c = host.new_cmd(1, 8'h02, 1);
    host.build_rw(c, random_lba(), 512, 0);
    host.submit(c, 0);
  end
  host.ring_sq(1, 1);
  repeat (3000) @(posedge clk);
  foreach (commands[k]) if (commands[k].func == 1 && !commands[k].cqe_seen) open++;
  $display("%s: %0d Reads of VF 1 without a CQE at the FLR", NAME, open);
  expect_true(open >= 20, $sformatf("%s: only %0d Reads of VF 1 parked", NAME, open));
  flr_end_by_flr(NAME, x, done);
  flr_case_end(NAME);
endtask

// S19: SQEs rung but not fetched, with VF 1 at its quota behind a slow back
// end, then below it with the host holding AR
task automatic flr_case_unfetched();
  localparam string NAME = "flr_unfetched";
  u64 x;
  u64 done;
  flr_case_start(TAG_RESERVE + 8);
  host.create_pair(1, 64, 64, 1, 1);
  backend.min_latency = 3000;
  backend.max_latency = 3000;
  for (int i = 0; i < 40; i++) begin
    nd_cmd c = host.new_cmd(1, 8'h02, 1);
    host.build_rw(c, random_lba(), 512, 0);
    host.submit(c, 0);
  end
  host.ring_sq(1, 1);
  repeat (1000) @(posedge clk);
  $display("%s: %0d SQE reads of VF 1 for 40 SQEs at its quota", NAME, vf_fetches_of(1));
  flr_end_by_flr(NAME, x, done);
  expect_true(backend.last_done_by_func.exists(1) && backend.last_done_by_func[1] < done, $sformatf(
              "%s: done at %0d before the back end done of every VF 1 command", NAME, done));
  backend.min_latency = 4;
  backend.max_latency = 60;
  void'(drop_function(1, NAME));
  flr_vf_again(1, NAME);

  host.create_pair(2, 64, 64, 1, 1);
  host_mem.ar_ready_pct = 0;
  repeat (50) @(posedge clk);
  for (int i = 0; i < 20; i++) begin
    nd_cmd c = host.new_cmd(2, 8'h02, 1);
    host.build_rw(c, random_lba(), 512, 0);
    host.submit(c, 0);
  end
  host.ring_sq(2, 1);
  repeat (200) @(posedge clk);
  sideband.flr_request(1);
  repeat (300) @(posedge clk);
  host_mem.ar_ready_pct = 100;
  begin
    bit seen;
    sideband.flr_wait_done(1, FLR_DONE_TIMEOUT, seen);
    expect_true(seen, {NAME, ": FLR done of VF 1 not raised below its quota"});
  end
  flr_release(1, NAME);
  flr_case_end(NAME);
endtask

function automatic int vf_fetches_of(int func);
  return model.vf_fetches.exists(func) ? model.vf_fetches[func] : 0;
endfunction

// S21: AERs held by firmware and admin SQEs behind a full mailbox
task automatic flr_case_mailbox();
  localparam string NAME = "flr_mailbox";
  u64 x;
  u64 done;
  bit seen;
  flr_case_start(0, 64);
  for (int i = 0; i < 4; i++) begin
    nd_cmd c = host.new_cmd(0, 8'h0C, 1);
    host.submit(c);
  end
  while (firmware.aer_held.size() < 4) @(posedge clk);
  firmware.enabled = 0;
  repeat (600) @(posedge clk);
  for (int i = 0; i < 40; i++) begin
    nd_cmd c = host.new_cmd(0, 8'h0A, 1);
    c.exp_status = 15'h0001;
    host.submit(c, 0);
  end
  host.ring_sq(0, 1);
  repeat (1500) @(posedge clk);
  sideband.flr_request(1);
  @(posedge clk);
  #0.2 x = sideband.req_at[1];
  repeat (2000) @(posedge clk);
  expect_true(pcie_vf_flr_done[0] == 0, {
              NAME, ": FLR done with firmware still holding commands of VF 1"});
  firmware.enabled = 1;
  sideband.flr_wait_done(1, FLR_DONE_TIMEOUT, seen);
  expect_true(seen, {NAME, ": FLR done of VF 1 not raised"});
  @(posedge clk);
  #0.2 done = sideband.done_at.exists(1) ? sideband.done_at[1] : 0;
  $display("%s: FLR at %0d, done at %0d, firmware posted %0d commands of VF 1, the last at %0d",
           NAME, x, done, firmware.reset_posts.exists(1) ? firmware.reset_posts[1] : 0,
           firmware.reset_posted_at.exists(1) ? firmware.reset_posted_at[1] : 0);
  expect_true(firmware.reset_posts.exists(1) && firmware.reset_posts[1] >= 4, {
              NAME, ": firmware did not post the held AERs of VF 1"});
  expect_true(firmware.reset_posted_at.exists(1) && firmware.reset_posted_at[1] < done, {
              NAME, ": FLR done before firmware posted"});
  foreach (firmware.aer_held[i])
    expect_true(firmware.aer_owner[firmware.aer_held[i]] != 1, {NAME, ": an AER of VF 1 still held"
                });
  flr_release(1, NAME);
  flr_case_end(NAME);
endtask

// S22: 128 KiB Writes of VF 1 with the host at 1 us
task automatic flr_case_writes();
  localparam string NAME = "flr_writes";
  u64 x;
  u64 done;
  int cut_before;
  flr_case_start();
  host.create_pair(1, 16, 16, 1, 1);
  host.create_pair(2, 16, 16, 1, 1);
  host_mem.read_latency = 480;
  for (int i = 0; i < 8; i++) begin
    nd_cmd c = host.new_cmd(1 + i % 2, 8'h01, 1);
    host.build_rw(c, random_lba(), 128 * 1024, 0);
    host.submit(c);
  end
  repeat (3000) @(posedge clk);
  cut_before = backend.h2d_cut_by_func.exists(1) ? backend.h2d_cut_by_func[1] : 0;
  flr_end_by_flr(NAME, x, done);
  $display("%s: %0d H2D packets of VF 1 cut short", NAME, backend.h2d_cut_by_func.exists(1
           ) ? backend.h2d_cut_by_func[1] - cut_before : 0);
  expect_true(backend.h2d_cut_by_func.exists(1) && backend.h2d_cut_by_func[1] > cut_before, {
              NAME, ": no H2D packet of VF 1 ended with TUSER"});
  host_mem.read_latency = 20;
  flr_case_end(NAME);
endtask

// S29: SGL Reads of VF 1 whose list reads are still on the host
`ifdef ND_GATE_LEVEL
task automatic flr_case_lists();
  $fatal(1,
         "flr_case_lists: needs the host port checker bound in nd_top, not available on a netlist");
endtask
`else
task automatic flr_case_lists();
  localparam string NAME = "flr_lists";
  u64 x;
  u64 done;
  int waited = 0;
  flr_case_start();
  host.create_pair(1, 16, 16, 1, 1);
  host_mem.list_read_latency = 3000;
  for (int i = 0; i < 8; i++) begin
    nd_cmd c = host.new_cmd(1, (i % 2) ? 8'h01 : 8'h02, 1);
    build_random_sgl(c, random_lba(), 8192);
    host.submit(c);
  end
  while (!(dut.u_flr_chk.ar_open.exists(
      1
  ) && dut.u_flr_chk.ar_open[1] > 0) && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  repeat (100) @(posedge clk);
  expect_true(dut.u_flr_chk.ar_open.exists(1) && dut.u_flr_chk.ar_open[1] > 0, {
              NAME, ": no read of VF 1 open at the FLR"});
  flr_end_by_flr(NAME, x, done);
  expect_true(dut.u_flr_chk.last_response.exists(1) && dut.u_flr_chk.last_response[1] > x, {
              NAME, ": no read of VF 1 returned after the FLR"});
  host_mem.list_read_latency = -1;
  flr_case_end(NAME);
endtask
`endif

// an FLR while firmware runs the deletion of an SQ of VF 1
task automatic flr_case_deletion();
  localparam string NAME = "flr_qdel";
  u64 x;
  u64 done;
  nd_cmd del;
  int done_before;
  flr_case_start();
  host.create_pair(1, 16, 16, 1, 1);
  host.create_pair(2, 16, 16, 1, 1);
  backend.min_latency = 2000;
  backend.max_latency = 3000;
  for (int i = 0; i < 8; i++) begin
    nd_cmd c = host.new_cmd(2, 8'h02, 1);
    host.build_rw(c, random_lba(), 1024, 0);
    c.abort_ok = 1;
    host.submit(c);
  end
  repeat (300) @(posedge clk);
  done_before = firmware.deletions_done;
  del = host.new_cmd(0, 8'h00, 1);
  del.cdw10 = 2;
  host.submit(del);
  while (!firmware.deletion_running) @(posedge clk);
  repeat (100) @(posedge clk);
  flr_end_by_flr(NAME, x, done);
  for (int i = 0; i < 2000 && firmware.deletions_done == done_before; i++) @(posedge clk);
  expect_true(firmware.deletions_done == done_before + 1, {
              NAME, ": the deletion of SQ 2 of VF 1 did not finish"});
  backend.min_latency = 4;
  backend.max_latency = 60;
  flr_case_end(NAME);
endtask

// FW_FUNC_RESET of VF 1 while firmware holds AERs and a transfer runs
task automatic flr_case_held();
  localparam string NAME = "flr_fw_held";
  u64 ended;
  nd_cmd ident;
  flr_case_start();
  for (int i = 0; i < 3; i++) begin
    nd_cmd c = host.new_cmd(0, 8'h0C, 1);
    host.submit(c);
  end
  while (firmware.aer_held.size() < 3) @(posedge clk);
  ident = host.new_cmd(0, 8'h06, 1);
  ident.cdw10 = 1;
  ident.kind = DATA_IDENT;
  ident.bytes = 4096;
  host.build_prp(ident, 0);
  host.submit(ident);
  repeat (40) @(posedge clk);
  firmware.write(FW_FUNC_RESET_ADDR, 1);
  wait_reset_end(1, NAME, ended);
  expect_true(firmware.reset_posts.exists(1) && firmware.reset_posts[1] >= 3, {
              NAME, ": firmware did not post the held AERs of VF 1"});
  expect_true(firmware.reset_posted_at.exists(1) && firmware.reset_posted_at[1] < ended, {
              NAME, ": reset ended before firmware posted"});
  host.bar_write(BAR_CC, 0, 1);
  firmware.set_function_field(1, FW_FUNC_ONLINE, 1);
  flr_case_end(NAME);
endtask

// rst_n in mid-traffic with VFs running and an FLR under way
task automatic flr_case_rst_n();
  localparam string NAME = "flr_rst_n";
  bit [31:0] value;
  sriov_boot(2);
  flr_pairs(2, 32);
  traffic_stop = 0;
  flr_halt.delete();
  fork
    begin
      flr_traffic(2, 6, 1000);
      repeat (3000) @(posedge clk);
      sideband.flr_request(2);
      repeat (5) @(posedge clk);
      rst_n = 0;
      disable fork;
    end
  join
  traffic_stop = 1;
  forget_all();
  host.free_pages.delete();
  repeat (5) @(posedge clk);
  expect_true(pcie_vf_flr_req == 0, {NAME, ": FLR request still high in reset"});
  fork
    host.bar.write_at_release(BAR_AQA, 32'h000F_0007);
    begin
      @(negedge clk);
      rst_n = 1;
    end
  join
  host.bar_read(BAR_AQA, value);
  expect_true(value == 32'h000F_0007, {NAME, ": BAR0 write in the first cycle lost"});
  expect_true(pcie_vf_flr_done == 0, {NAME, ": FLR done high after rst_n"});
  wait (firmware.configured);
  sriov_boot(2);
  flr_pairs(2, 32);
  traffic_stop = 0;
  flr_traffic(2, 4, 20);
  wait fork;
  settle(400000);
endtask

// Each case is a test of its own, so that every run stays well inside the
// time limit of one simulation.
task automatic run_flr_test(string name, output bit found);
  found = 1;
  max_cycles = 2_000_000;
  case (name)
    "flr_mid_traffic": test_flr_mid_traffic();
    "flr_all_vfs": test_flr_all_vfs();
    "vf_ccen_clear": test_vf_ccen_clear();
    "fw_func_reset": test_fw_func_reset();
    "flr_parked": flr_case_parked();
    "flr_unfetched": flr_case_unfetched();
    "flr_mailbox": flr_case_mailbox();
    "flr_writes": flr_case_writes();
    "flr_lists": flr_case_lists();
    "flr_qdel": flr_case_deletion();
    "flr_fw_held": flr_case_held();
    "flr_rst_n": flr_case_rst_n();
    default: found = 0;
  endcase
  if (found) expect_func_checked(name);
endtask
