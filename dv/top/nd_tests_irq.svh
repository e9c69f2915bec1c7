// Top-level tests of coalescing, arbitration, aborts, deletion, flush and the full-size disable

localparam bit [7:0] FID_ARBITRATION = 8'h01;
localparam bit [7:0] FID_COALESCING = 8'h08;
localparam bit [7:0] FID_VECTOR_CONFIG = 8'h09;
localparam bit [7:0] FID_ASYNC_CONFIG = 8'h0B;
localparam int COAL_TICK_CYCLES = 48000;

// host transactions still open, from the port monitors
function automatic int unsigned host_open();
  return mon_rd_open[0] + mon_rd_open[1] + mon_rd_open[2] + mon_rd_open[3] + mon_wr_open;
endfunction

// ---------------------------------------------------------------------
// Set Features through the admin queue, served by the firmware model
// ---------------------------------------------------------------------
task automatic set_feature(bit [7:0] fid, bit [31:0] value);
  bit [14:0] status;
  host.admin(8'h09, fid, value, 0, status);
  expect_true(status == 0, $sformatf("Set Features %h status %h", fid, status));
endtask

// Interrupt Coalescing, then CD of every vector listed; the model takes what
// the firmware wrote for every vector
task automatic coal_setup(int thr, int time_units, int vectors[$], bit cd = 0);
  set_feature(FID_COALESCING, thr | (time_units << 8));
  foreach (vectors[i]) set_feature(FID_VECTOR_CONFIG, vectors[i] | (32'(cd) << 16));
  for (int v = 0; v <= NUM_IOQ; v++)
    model.set_coal(v, thr, time_units, firmware.coalescing_disabled(v));
endtask

// Coalescing for the random mix. Interrupt Coalescing and Interrupt Vector
// Configuration go through the admin queue, and then firmware gives some
// vectors a threshold and time of their own. Vector 1 always coalesces, one
// other vector has CD set, and vector 0 is written with CD clear, which it
// must ignore.
task automatic random_coal_setup();
  int thr = $urandom_range(7, 0);
  int time_units = $urandom_range(2, 0);
  int off_vector = (io_queues >= 2) ? $urandom_range(io_queues, 2) : 0;
  string own = "";
  set_feature(FID_COALESCING, thr | (time_units << 8));
  for (int v = 0; v <= io_queues; v++) begin
    bit cd = (v == off_vector) || (v >= 2 && $urandom_range(3, 0) == 0);
    set_feature(FID_VECTOR_CONFIG, v | (32'(cd) << 16));
  end
  for (int v = 0; v <= NUM_IOQ; v++)
    model.set_coal(v, thr, time_units, firmware.coalescing_disabled(v));

  // a threshold and time of its own, then FW_COAL_CFG back as Set Features left it
  for (int v = 1; v <= io_queues; v++) begin
    logic [15:0] addrs[$];
    logic [31:0] datas[$];
    int own_thr;
    int own_time;
    if (firmware.coalescing_disabled(v) || $urandom_range(1, 0) == 0) continue;
    own_thr = $urandom_range(7, 0);
    own_time = $urandom_range(2, 0);
    addrs = '{FW_COAL_CFG, FW_COAL_VEC};
    datas = '{own_thr | (own_time << 8), v};
    firmware.bus.write_burst(addrs, datas);
    model.set_coal(v, own_thr, own_time, 0);
    own = {own, $sformatf(" %0d (%0d, %0d)", v, own_thr, own_time)};
  end
  firmware.write(FW_COAL_CFG, firmware.coal_cfg);
  $display("random: coalescing threshold %0d time %0d, CD on%s, own settings on%s", thr,
           time_units, cd_list(), (own == "") ? " none" : own);
endtask

function automatic string cd_list();
  string list = "";
  for (int v = 1; v <= io_queues; v++)
  if (firmware.coalescing_disabled(v)) list = {list, $sformatf(" %0d", v)};
  return (list == "") ? " none" : list;
endfunction

// every coalescing timer that is still open has run out
task automatic wait_coal_idle();
  int unsigned waited = 0;
  while (!model.idle() && waited < 4 * COAL_TICK_CYCLES) begin
    @(posedge clk);
    waited++;
  end
endtask

task automatic read_and_wait(int sqid, u64 slba);
  nd_cmd c;
  io_wait(sqid, 8'h02, slba, 512, 0, c);
endtask

task automatic wait_quiet(int cycles);
  repeat (cycles) @(posedge clk);
endtask

function automatic bit pba_bit(bit [31:0] word, int vector);
  return word[vector%32];
endfunction

// ---------------------------------------------------------------------
// interrupt coalescing
// ---------------------------------------------------------------------
// threshold 4 (0's based 3) with a long time: messages come from the count alone
task automatic test_coal_threshold();
  nd_cmd c;
  int unsigned first;
  boot();
  create_io_queues(3, 32, 32);
  coal_setup(3, 20, '{1, 2});
  first = model.coal_messages;

  // one at a time: a message after every fourth completion
  for (int i = 0; i < 8; i++) read_and_wait(1, 64'h1_0000 + 8 * i);
  wait_quiet(200);
  expect_true(
      model.coal_threshold_messages == 2, $sformatf(
      "coal_threshold: %0d threshold messages for 8 CQEs, expected 2", model.coal_threshold_messages
      ));

  // bursts of 12 on two vectors at once, and vector 3 uncoalesced beside them
  for (int i = 0; i < 12; i++)
    for (int q = 1; q <= 3; q++) begin
      c = host.new_cmd(q, 8'h02);
      host.build_rw(c, 64'h2_0000 + 64 * q + 8 * i, 512, 0);
      host.submit(c, 0);
    end
  for (int q = 1; q <= 3; q++) host.ring_sq(q);
  while (commands_open != 0) @(posedge clk);
  wait_quiet(400);
  expect_true(model.coal_faults == 0, "coal_threshold: coalescing faults");
  expect_true(model.coal_messages - first >= 8, $sformatf(
              "coal_threshold: %0d coalesced messages for 32 CQEs", model.coal_messages - first));
  $display("coal_threshold: %0d coalesced messages, %0d by threshold, %0d by timer",
           model.coal_messages - first, model.coal_threshold_messages, model.coal_timer_messages);
  settle();
endtask

// a large threshold, so the aggregation time sends the message
task automatic test_coal_timer();
  u64 start;
  int unsigned threshold_sent;
  max_cycles = 1_000_000;
  boot();
  create_io_queues(2, 32, 32);
  coal_setup(15, 1, '{1});

  // one CQE, then three spread over the period
  read_and_wait(1, 64'h3_0000);
  start = cycle;
  wait_quiet(COAL_TICK_CYCLES + 400);
  expect_true(model.coal_timer_messages == 1, $sformatf(
              "coal_timer: %0d timer messages after one CQE", model.coal_timer_messages));
  for (int i = 0; i < 3; i++) begin
    read_and_wait(1, 64'h3_0100 + 8 * i);
    wait_quiet(9000);
  end
  wait_quiet(COAL_TICK_CYCLES);
  expect_true(model.coal_timer_messages == 2, $sformatf(
              "coal_timer: %0d timer messages after two periods", model.coal_timer_messages));

  // aggregation time 2 on vector 2, whose message may not come in the first 100 us
  coal_setup(15, 2, '{2});
  read_and_wait(2, 64'h3_0200);
  wait_quiet(2 * COAL_TICK_CYCLES + 400);
  expect_true(model.coal_timer_messages == 3, $sformatf(
              "coal_timer: %0d timer messages after time 2", model.coal_timer_messages));

  // A threshold message, then one CQE more than a period later. The CQE that
  // fired the threshold message is within the model's carry window of it, and
  // the timer message must be timed from the later CQE, not from that one.
  coal_setup(2, 1, '{1});
  threshold_sent = model.coal_threshold_messages;
  for (int i = 0; i < 3; i++) read_and_wait(1, 64'h3_0300 + 8 * i);
  wait_quiet(400);
  expect_true(model.coal_threshold_messages == threshold_sent + 1, $sformatf(
              "coal_timer: %0d threshold messages after three CQEs",
              model.coal_threshold_messages - threshold_sent
              ));
  wait_quiet(COAL_TICK_CYCLES + 2000);
  read_and_wait(1, 64'h3_0400);
  wait_quiet(COAL_TICK_CYCLES + 400);
  expect_true(model.coal_timer_messages == 4, $sformatf(
              "coal_timer: %0d timer messages after the late CQE", model.coal_timer_messages));
  expect_true(model.coal_faults == 0, "coal_timer: coalescing faults");
  model.stat_coal_time.report();
  settle();
endtask

// Sixteen CQs at once: odd vectors coalesced, even ones not, CQs 15 and 16
// sharing vector 15, CQ 14 on vector 13 with interrupts off (its CQEs must not
// count), and vector 0 written with CD clear.
task automatic test_coal_mix();
  int coalesced_vectors[$];
  max_cycles = 1_500_000;
  boot();
  for (int q = 1; q <= 16; q++) begin
    host.create_cq(q, 32, (q == 16) ? 15 : (q == 14) ? 13 : q, q != 14);
    host.create_sq(q, 32, q);
  end
  io_queues = 16;
  for (int v = 1; v <= 15; v += 2) coalesced_vectors.push_back(v);
  coalesced_vectors.push_back(0);
  coal_setup(5, 1, coalesced_vectors);
  traffic_stop = 0;
  for (int q = 1; q <= 16; q++)
  fork
    automatic int sqid = q;
    keep_depth(sqid, 6, OPC_ANY, 2048, 62);
  join_none
  // admin completions on vector 0 while the I/O runs
  for (int i = 0; i < 6; i++) set_feature(FID_ASYNC_CONFIG, 0);
  wait fork;
  while (commands_open != 0) @(posedge clk);
  wait_quiet(COAL_TICK_CYCLES + 1000);
  expect_true(model.coal_faults == 0, "coal_mix: coalescing faults");
  expect_true(model.coal_messages > 0 && model.coal_timer_messages > 0, $sformatf(
              "coal_mix: %0d coalesced messages, %0d by timer",
              model.coal_messages,
              model.coal_timer_messages
              ));
  $display("coal_mix: %0d coalesced messages (%0d threshold, %0d timer), %0d MSI-X in all",
           model.coal_messages, model.coal_threshold_messages, model.coal_timer_messages,
           model.msix_checked);
  settle();
endtask

// masking vector 1 while its count is open, at threshold and at timer expiry
task automatic test_coal_mask();
  bit [31:0] pba;
  int unsigned sent;
  max_cycles = 1_000_000;
  boot();
  create_io_queues(1, 32, 32);
  coal_setup(3, 1, '{1});

  // masked below the threshold, unmasked with the count open: no message yet
  host.bar_write(BAR_MSIX_BASE + 16 + 12, 1);
  for (int i = 0; i < 2; i++) read_and_wait(1, 64'h5_0000 + 8 * i);
  wait_quiet(300);
  host.bar_read(BAR_PBA_BASE, pba);
  expect_true(!pba_bit(pba, 1), "coal_mask: pending with the count below the threshold");
  sent = model.msix_checked;
  host.bar_write(BAR_MSIX_BASE + 16 + 12, 0);
  wait_quiet(300);
  expect_true(model.msix_checked == sent, "coal_mask: unmask below the threshold sent a message");
  for (int i = 2; i < 4; i++) read_and_wait(1, 64'h5_0000 + 8 * i);
  wait_quiet(300);
  expect_true(model.msix_checked == sent + 1, $sformatf(
              "coal_mask: %0d messages at the threshold after the unmask", model.msix_checked - sent
              ));

  // threshold reached while masked: pending, sent by the unmask
  host.bar_write(BAR_MSIX_BASE + 16 + 12, 1);
  sent = model.msix_checked;
  for (int i = 0; i < 4; i++) read_and_wait(1, 64'h5_1000 + 8 * i);
  wait_quiet(300);
  host.bar_read(BAR_PBA_BASE, pba);
  expect_true(pba_bit(pba, 1) && model.msix_checked == sent,
              "coal_mask: threshold while masked did not set the pending bit");
  host.bar_write(BAR_MSIX_BASE + 16 + 12, 0);
  wait_quiet(300);
  host.bar_read(BAR_PBA_BASE, pba);
  expect_true(!pba_bit(pba, 1) && model.msix_checked == sent + 1,
              "coal_mask: unmask did not send the pending message");

  // timer expiry while masked
  host.bar_write(BAR_MSIX_BASE + 16 + 12, 1);
  sent = model.msix_checked;
  read_and_wait(1, 64'h5_2000);
  wait_quiet(COAL_TICK_CYCLES + 400);
  host.bar_read(BAR_PBA_BASE, pba);
  expect_true(pba_bit(pba, 1) && model.msix_checked == sent,
              "coal_mask: timer expiry while masked did not set the pending bit");
  host.bar_write(BAR_MSIX_BASE + 16 + 12, 0);
  wait_quiet(300);
  expect_true(model.msix_checked == sent + 1, "coal_mask: unmask after the timer sent no message");

  // function mask over a threshold
  set_msix_pins(1, 1);
  sent = model.msix_checked;
  for (int i = 0; i < 4; i++) read_and_wait(1, 64'h5_3000 + 8 * i);
  wait_quiet(300);
  expect_true(model.msix_checked == sent, "coal_mask: message sent under the function mask");
  set_msix_pins(1, 0);
  wait_quiet(300);
  expect_true(model.msix_checked == sent + 1, "coal_mask: function unmask sent no message");
  expect_true(model.coal_faults == 0, "coal_mask: coalescing faults");
  settle();
endtask

// CC.EN cleared with counts open on eight vectors: the counts and timers are
// dropped, and after a new enable one CQE per vector waits for the timer
task automatic test_coal_disable();
  nd_cmd c;
  bit [31:0] csts;
  int vectors[$];
  int unsigned msix_before;
  int polls = 0;
  max_cycles = 1_500_000;
  boot();
  create_io_queues(8, 32, 32);
  for (int v = 1; v <= 8; v++) vectors.push_back(v);
  coal_setup(3, 1, vectors);
  for (int q = 1; q <= 8; q++)
    for (int i = 0; i < 3; i++) read_and_wait(q, 64'h6_0000 + 64 * q + 8 * i);
  wait_quiet(100);
  msix_before = mon_msix_aws;
  host.reaper_on = 0;
  host.bar_write(BAR_CC, host.cc_value & ~32'h1);
  model.forget_interrupts();
  do begin
    repeat (64) @(posedge clk);
    host.bar_read(BAR_CSTS, csts);
    polls++;
  end while (csts[CSTS_RDY_BIT] && polls < 4000);
  expect_true(!csts[CSTS_RDY_BIT], "coal_disable: CSTS.RDY still set");
  wait_quiet(COAL_TICK_CYCLES + 2000);
  expect_true(mon_msix_aws == msix_before, $sformatf(
              "coal_disable: %0d MSI-X after CC.EN was cleared", mon_msix_aws - msix_before));

  // fresh queues, coalescing written again as a host does after a reset
  forget_all();
  host.forget();
  host.reaper_on = 1;
  host.enable(32, 0, 0);
  create_io_queues(8, 32, 32);
  coal_setup(3, 1, vectors);
  for (int q = 1; q <= 8; q++) read_and_wait(q, 64'h6_1000 + 64 * q);
  wait_quiet(COAL_TICK_CYCLES + 1000);
  expect_true(
      model.coal_timer_messages == 8, $sformatf(
      "coal_disable: %0d timer messages after the new enable, expected 8", model.coal_timer_messages
      ));
  expect_true(model.coal_faults == 0, "coal_disable: coalescing faults");
  settle();
endtask

// ---------------------------------------------------------------------
// arbitration
// ---------------------------------------------------------------------
// Every SQ is filled to its size before one doorbell each, so every queue
// stays non-empty until the first one has been fetched in full.
task automatic fill_sq(int sqid, int count);
  nd_cmd c;
  for (int i = 0; i < count; i++) begin
    c = host.new_cmd(sqid, 8'h00);
    host.build_rw(c, 0, 0, 0);
    host.submit(c, 0);
  end
endtask

// SQEs fetched per SQ, up to the fetch that completes the first SQ
function automatic void window_counts(int submitted[int], output int counts[int], output int total);
  bit done = 0;
  counts.delete();
  foreach (submitted[q]) counts[q] = 0;
  total = 0;
  foreach (fetch_order[i]) begin
    int q = fetch_order[i];
    if (done || !submitted.exists(q)) continue;
    counts[q] += fetch_size[i];
    total += fetch_size[i];
    if (counts[q] >= submitted[q]) done = 1;
  end
endfunction

function automatic void clear_fetch_log();
  fetch_sqes.delete();
  fetch_ars.delete();
  fetch_max_burst.delete();
  fetch_order.delete();
  fetch_cycle.delete();
  fetch_size.delete();
endfunction

function automatic void check_burst_limit(string name, int ab);
  foreach (fetch_max_burst[q])
  if (fetch_max_burst[q] > (1 << ab))
    fail($sformatf(
         "%s: SQ %0d got %0d SQEs in one fetch, arbitration burst %0d",
         name,
         q,
         fetch_max_burst[q],
         1 << ab
         ));
endfunction

function automatic void check_share(string name, string what, int got, int total, real expected,
                                    real tolerance);
  real share = real'(got) / total;
  $display("%s: %s %0d of %0d SQEs, share %0.3f, expected %0.3f", name, what, got, total, share,
           expected);
  if (share < expected * (1.0 - tolerance) || share > expected * (1.0 + tolerance))
    fail($sformatf(
         "%s: %s share %0.3f, expected %0.3f within %0.0f%%",
         name,
         what,
         share,
         expected,
         100 * tolerance
         ));
endfunction

// weighted classes: SQs 1-2 high, 3-4 medium, 5-6 low
task automatic arb_queues(bit wrr, int entries);
  boot();
  host.bar_write(BAR_CC, 0);
  repeat (400) @(posedge clk);
  forget_all();
  host.forget();
  host.enable(32, wrr, 0);
  for (int q = 1; q <= 8; q++) begin
    host.create_cq(q, entries, q, 1);
    host.create_sq(
        q, entries, q,
        (q <= 2) ? QPRIO_HIGH : (q <= 4) ? QPRIO_MEDIUM : (q <= 6) ? QPRIO_LOW : QPRIO_URGENT);
  end
  io_queues = 8;
endtask

// With idle set the idle watch runs as well.
task automatic arb_shares(bit wrr, int ab, int hpw, int mpw, int lpw, bit idle = 0);
  string name = wrr ? "wrr_shares" : "rr_shares";
  int entries = 1024;
  int submitted[int];
  int counts[int];
  int total;
  int last = wrr ? 6 : 8;
  real weight_sum = (hpw + 1) + (mpw + 1) + (lpw + 1);
  max_cycles = 2_000_000;
  arb_queues(wrr, entries);
  set_feature(FID_ARBITRATION, ab | (lpw << 8) | (mpw << 16) | (hpw << 24));
  for (int q = 1; q <= last; q++) begin
    fill_sq(q, entries - 1);
    submitted[q] = entries - 1;
  end
  clear_fetch_log();
  fetch_watch = 1;
  if (idle) idle_watch_start(wrr);
  for (int q = 1; q <= last; q++) host.ring_sq(q);
  while (commands_open != 0) @(posedge clk);
  fetch_watch = 0;
  if (idle) idle_watch_stop(name);
  window_counts(submitted, counts, total);
  expect_true(total >= 2000, $sformatf("%s: window of %0d SQEs only", name, total));
  check_burst_limit(name, ab);
  if (wrr) begin
    check_share(name, "high", counts[1] + counts[2], total, (hpw + 1) / weight_sum, 0.10);
    check_share(name, "medium", counts[3] + counts[4], total, (mpw + 1) / weight_sum, 0.10);
    check_share(name, "low", counts[5] + counts[6], total, (lpw + 1) / weight_sum, 0.10);
    for (int q = 1; q <= 6; q += 2)
    check_share(name, $sformatf("SQ %0d of its class", q), counts[q], counts[q] + counts[q+1], 0.5,
                0.10);
  end else begin
    for (int q = 1; q <= 8; q++)
    check_share(name, $sformatf("SQ %0d", q), counts[q], total, 1.0 / 8, 0.10);
  end
  settle(400000);
endtask

task automatic test_wrr_shares();
  arb_shares(1, 1, 7, 3, 1);
endtask

// one SQE per grant, where the weights alone set the shares
task automatic test_wrr_shares_single();
  arb_shares(1, 0, 7, 3, 1, 1);
endtask

task automatic test_rr_shares();
  arb_shares(0, 1, 7, 3, 1);
endtask

// Weighted ARs between two ARs of the favoured queues. Up to MAX_BETWEEN is
// taken as the arbiter's own pipeline and the mask of a queue whose head is
// being written back.
localparam int MAX_BETWEEN = 3;

function automatic void check_served_first(string name, string what, int favoured[$], int others[$],
                                           u64 from_cycle);
  int first = -1;
  int last = -1;
  int between = 0;
  int worst = 0;
  int favoured_ars = 0;
  foreach (fetch_order[i]) begin
    if (fetch_cycle[i] < from_cycle) continue;
    foreach (favoured[j])
    if (fetch_order[i] == favoured[j]) begin
      if (first < 0) first = i;
      last = i;
      favoured_ars++;
      if (between > worst) worst = between;
      between = 0;
    end
    if (first >= 0) foreach (others[j]) if (fetch_order[i] == others[j]) between++;
  end
  $display("%s: %0d %s fetches, at most %0d other fetches between two of them", name, favoured_ars,
           what, worst);
  if (first < 0) fail($sformatf("%s: no %s fetch seen", name, what));
  else if (worst > MAX_BETWEEN)
    fail($sformatf(
         "%s: %0d other fetches between two %s fetches, at most %0d expected",
         name,
         worst,
         what,
         MAX_BETWEEN
         ));
endfunction

// urgent SQs 7 and 8 rung while the weighted ones are full, then admin
task automatic test_wrr_urgent();
  int entries = 1024;
  u64 urgent_at;
  u64 admin_at;
  nd_cmd c;
  max_cycles = 2_000_000;
  arb_queues(1, entries);
  set_feature(FID_ARBITRATION, 1 | (7 << 8) | (3 << 16) | (1 << 24));
  for (int q = 1; q <= 6; q++) fill_sq(q, entries - 1);
  for (int q = 7; q <= 8; q++) fill_sq(q, 96);
  clear_fetch_log();
  fetch_watch = 1;
  for (int q = 1; q <= 6; q++) host.ring_sq(q);
  repeat (3000) @(posedge clk);
  urgent_at = cycle;
  host.ring_sq(7);
  host.ring_sq(8);
  repeat (3000) @(posedge clk);
  admin_at = cycle;
  for (int i = 0; i < 24; i++) begin
    c = host.new_cmd(0, 8'h09);
    c.cdw10 = FID_ASYNC_CONFIG;
    host.submit(c, 0);
  end
  host.ring_sq(0);
  while (commands_open != 0) @(posedge clk);
  fetch_watch = 0;
  check_served_first("wrr_urgent", "urgent", '{7, 8}, '{1, 2, 3, 4, 5, 6}, urgent_at);
  check_served_first("wrr_urgent", "admin", '{0}, '{1, 2, 3, 4, 5, 6, 7, 8}, admin_at);
  check_burst_limit("wrr_urgent", 1);
  settle(400000);
endtask

// ---------------------------------------------------------------------
// aborts, deletion and flush
// ---------------------------------------------------------------------
// Abort of one Read and one Write of 256 KiB by CID while their data moves.
// The abort is taken as in effect once the Abort command has completed and
// nd_tags has had time to scan every tag twice.
task automatic test_abort_data();
  nd_cmd victim_read;
  nd_cmd victim_write;
  nd_cmd other;
  bit [14:0] status;
  u64 scan = 2 * NUM_TAGS + 64;
  max_cycles = 2_000_000;
  boot();
  host.create_pair(1, 32, 32);
  backend.d2h_valid_pct = 20;
  backend.h2d_ready_pct = 20;

  host.io(1, 8'h02, 64'h7_0000, 262144, 0, 1, victim_read);
  host.io(1, 8'h02, 64'h7_1000, 16384, 0, 1, other);
  host.io(1, 8'h01, 64'h7_2000, 262144, 0, 1, victim_write);
  victim_read.exp_status  = 15'h0007;
  victim_read.partial_ok  = 1;
  victim_write.exp_status = 15'h0007;
  victim_write.partial_ok = 1;
  while (victim_read.bytes_written < 65536) @(posedge clk);
  host.admin(8'h08, 1 | (victim_read.cid << 16), 0, 0, status);
  expect_true(status == 0, "abort_data: Abort status");
  late_watch = '{victim_read};
  late_after = cycle + scan;
  while (backend.h2d_bytes < 65536) @(posedge clk);
  host.admin(8'h08, 1 | (victim_write.cid << 16), 0, 0, status);
  expect_true(status == 0, "abort_data: Abort status");
  repeat (scan) @(posedge clk);
  late_watch = '{victim_read, victim_write};
  late_after = cycle;
  host.wait_cmd(victim_read, 2_000_000);
  host.wait_cmd(victim_write, 2_000_000);
  host.wait_cmd(other, 2_000_000);
  $display("abort_data: Read wrote %0d of 262144 bytes, the back end took %0d H2D bytes",
           victim_read.bytes_written, backend.h2d_bytes);
  expect_true(victim_read.got_status == 15'h0007, $sformatf(
              "abort_data: aborted Read status %h", victim_read.got_status));
  expect_true(victim_write.got_status == 15'h0007, $sformatf(
              "abort_data: aborted Write status %h", victim_write.got_status));
  expect_true(other.got_status == 0, $sformatf("abort_data: other Read status %h", other.got_status
              ));
  expect_true(victim_read.bytes_written < 262144, "abort_data: the aborted Read wrote every byte");
  expect_true(backend.h2d_cut_count == 1, $sformatf(
              "abort_data: %0d H2D packets cut short, expected 1", backend.h2d_cut_count));
  late_watch.delete();
  backend.d2h_valid_pct = 100;
  backend.h2d_ready_pct = 100;
  read_and_wait(1, 64'h7_3000);
  settle();
endtask

// Delete I/O SQ 1 with 24 Reads and Writes held at the back end, beside SQ 2
task automatic test_qdel_inflight();
  nd_cmd doomed[$];
  nd_cmd kept[$];
  nd_cmd c;
  bit [14:0] status;
  max_cycles = 1_000_000;
  boot();
  create_io_queues(2, 32, 32);
  backend.hold = 1;
  for (int i = 0; i < 24; i++) begin
    c = host.new_cmd(1, (i % 3 == 1) ? 8'h01 : 8'h02);
    host.build_rw(c, 64'h8_0000 + 64 * i, 16384, 0);
    host.submit(c);
    c.exp_status = 15'h0008;
    c.partial_ok = 1;
    doomed.push_back(c);
  end
  for (int i = 0; i < 8; i++) begin
    c = host.new_cmd(2, (i % 2) ? 8'h01 : 8'h02);
    host.build_rw(c, 64'h8_1000 + 64 * i, 8192, 0);
    host.submit(c);
    kept.push_back(c);
  end
  while (mon_be_open < 32) @(posedge clk);
  repeat (200) @(posedge clk);
  fork
    begin
      host.delete_sq(1, status);
      expect_true(status == 0, $sformatf("qdel_inflight: Delete I/O SQ status %h", status));
    end
    begin
      wait (firmware.deletion_running);
      repeat (2 * NUM_TAGS + 64) @(posedge clk);
      late_watch.delete();
      foreach (doomed[i]) if (doomed[i].opcode == 8'h02) late_watch.push_back(doomed[i]);
      late_after   = cycle;
      backend.hold = 0;
    end
  join
  foreach (doomed[i]) host.wait_cmd(doomed[i]);
  foreach (kept[i]) host.wait_cmd(kept[i]);
  foreach (doomed[i]) begin
    expect_true(doomed[i].got_status == 15'h0008, $sformatf(
                "qdel_inflight: SQ 1 CID %0d status %h", doomed[i].cid, doomed[i].got_status));
    if (doomed[i].opcode == 8'h02)
      expect_true(doomed[i].bytes_written == 0, $sformatf(
                  "qdel_inflight: deleted Read CID %0d wrote %0d bytes",
                  doomed[i].cid,
                  doomed[i].bytes_written
                  ));
  end
  foreach (kept[i])
    expect_true(kept[i].got_status == 0, $sformatf(
                "qdel_inflight: SQ 2 CID %0d status %h", kept[i].cid, kept[i].got_status));
  late_watch.delete();
  host.delete_cq(1, status);
  expect_true(status == 0, "qdel_inflight: Delete I/O CQ status");

  // a new pair beside the deleted one
  host.create_pair(3, 16, 16);
  for (int i = 0; i < 4; i++) io_wait(3, (i % 2) ? 8'h01 : 8'h02, 64'h8_2000 + 8 * i, 4096, 0, c);
  settle();
endtask

// SQ 1 and CQ 1 deleted with traffic done, then created again under the same
// IDs at new addresses: the new CQ starts at slot 0 with phase 1
task automatic test_qdel_recreate();
  nd_cmd c;
  bit [14:0] status;
  boot();
  create_io_queues(2, 32, 32);
  for (int i = 0; i < 6; i++) io_wait(1, (i % 2) ? 8'h01 : 8'h02, 64'h8_3000 + 8 * i, 4096, 0, c);
  host.delete_sq(1, status);
  expect_true(status == 0, "qdel_recreate: Delete I/O SQ status");
  host.delete_cq(1, status);
  expect_true(status == 0, "qdel_recreate: Delete I/O CQ status");
  host.create_pair(1, 16, 16);
  for (int i = 0; i < 20; i++) io_wait(1, (i % 2) ? 8'h01 : 8'h02, 64'h8_4000 + 8 * i, 4096, 0, c);
  settle();
endtask

// Flush among Reads and Writes on four queues: NSID 1, the broadcast NSID, an
// inactive NSID (served by firmware) and a Flush that the back end fails
task automatic test_flush_mix();
  nd_cmd c;
  nd_cmd all[$];
  int unsigned flush_nsid1 = 0;
  int unsigned flush_all = 0;
  boot();
  create_io_queues(4, 64, 64);
  for (int round = 0; round < 12; round++)
    for (int q = 1; q <= 4; q++) begin
      int kind = (round + q) % 6;
      bit [7:0] opcode = (kind == 0) ? 8'h02 : (kind == 1) ? 8'h01 : (kind == 2) ? 8'h02 : 8'h00;
      c = host.new_cmd(q, opcode);
      host.build_rw(c, 64'h9_0000 + 256 * round + 32 * q, 1024 * (1 + kind % 3), 0);
      if (opcode == 8'h00) begin
        if (kind == 4) c.nsid = 32'hFFFF_FFFF;
        if (kind == 5 && round % 2 == 0) begin
          c.nsid = 40;
          c.to_firmware = 1;
        end
        if (kind == 5 && round % 2 == 1) be_status_by_lba[c.slba] = ST_MEDIA_WRITE_DNR;
        if (c.to_firmware);
        else if (c.nsid == 1) flush_nsid1++;
        else flush_all++;
      end
      host.submit(c, 0);
      if (c.to_firmware) c.exp_status = 15'h0001;
      all.push_back(c);
    end
  for (int q = 1; q <= 4; q++) host.ring_sq(q);
  foreach (all[i]) host.wait_cmd(all[i]);
  foreach (all[i])
    expect_true(all[i].got_status == all[i].exp_status, $sformatf(
                "flush_mix: SQ %0d CID %0d opcode %h status %h, expected %h",
                all[i].sqid,
                all[i].cid,
                all[i].opcode,
                all[i].got_status,
                all[i].exp_status
                ));
  expect_true(mon_be_flush_by_nsid.exists(1) && mon_be_flush_by_nsid[1] == flush_nsid1, $sformatf(
              "flush_mix: Flushes of NSID 1 at the back end, expected %0d", flush_nsid1));
  expect_true(mon_be_flush_by_nsid.exists(32'hFFFF_FFFF
              ) && mon_be_flush_by_nsid[32'hFFFF_FFFF] == flush_all, $sformatf(
              "flush_mix: Flushes of every NSID at the back end, expected %0d", flush_all));
  expect_true(!mon_be_flush_by_nsid.exists(40), "flush_mix: Flush of an inactive NSID executed");
  settle();
endtask

// ---------------------------------------------------------------------
// CC.EN cleared with every tag in use and every data read outstanding
// ---------------------------------------------------------------------
// commands that hold a tag: SQEs fetched and not yet completed by a CQE
function automatic int unsigned tags_held();
  return mon_sqes_fetched - mon_cqe_aws;
endfunction

task automatic wait_stable(output int unsigned value, input int unsigned hold_cycles,
                           input int unsigned timeout, input int which);
  int unsigned last = '1;
  int unsigned steady = 0;
  int unsigned waited = 0;
  while (steady < hold_cycles && waited < timeout) begin
    int unsigned now = (which == 0) ? tags_held() : mon_rd_open[RID_SRC_RDMA];
    @(posedge clk);
    waited++;
    if (now == last) steady++;
    else steady = 0;
    last = now;
  end
  value = last;
endtask

// NUM_TAGS / 16 commands on each of 16 queues, the last eighth of them Writes
// (4 KiB, or 64 KiB at small builds, so that their data reads outlast the
// fill). With writes_after the Writes are submitted once the Reads hold their
// tags, which keeps them behind every Read.
localparam int FILL_READS = 0;
localparam int FILL_WRITES_LAST = 1;
localparam int FILL_WRITES_AFTER = 2;

task automatic fill_tags(int mode, output int unsigned held);
  nd_cmd c;
  int per_queue = NUM_TAGS / 16;
  int write_count = (per_queue / 8 > 1) ? per_queue / 8 : 1;
  int unsigned write_bytes = (NUM_TAGS >= 512) ? 4096 : 65536;
  for (int q = 1; q <= io_queues; q++)
    for (int i = 0; i < per_queue; i++) begin
      bit is_write = (mode != FILL_READS) && (i >= per_queue - write_count);
      if (is_write && mode == FILL_WRITES_AFTER) continue;
      c = host.new_cmd(q, is_write ? 8'h01 : 8'h02);
      host.build_rw(c, random_lba(), is_write ? write_bytes : 512, 0);
      host.submit(c, 0);
    end
  for (int q = 1; q <= io_queues; q++) host.ring_sq(q);
  wait_stable(held, 3000, 400000, 0);
  if (mode != FILL_WRITES_AFTER) return;
  for (int q = 1; q <= io_queues; q++)
    for (int i = 0; i < write_count; i++) begin
      c = host.new_cmd(q, 8'h01);
      host.build_rw(c, random_lba(), write_bytes, 0);
      host.submit(c, 0);
    end
  for (int q = 1; q <= io_queues; q++) host.ring_sq(q);
  wait_stable(held, 3000, 400000, 0);
endtask

task automatic test_cc_disable_full(int mode);
  nd_cmd c;
  bit [31:0] csts;
  int unsigned io_held;
  int unsigned io_again;
  int unsigned all_held;
  int unsigned reads_open;
  int unsigned handshakes;
  int unsigned cqe_before;
  int unsigned msix_before;
  u64 written;
  int polls = 0;
  max_cycles = 3_000_000;
  host_mem.read_latency = 480;
  host_mem.write_latency = 480;
  backend.hold = 1;
  boot();
  create_io_queues(16, 128, 128);

  // I/O first, so that admin finds only its own reserve
  fill_tags(mode, io_held);
  for (int i = 0; i < 2 * TAG_RESERVE; i++) begin
    c = host.new_cmd(0, 8'h0C);
    host.submit(c);
  end
  wait_stable(all_held, 2000, 100000, 0);

  // no read issued from here on returns before the disable
  host_mem.read_latency = 10_000_000;
  wait_stable(reads_open, 2000, 100000, 1);
  $display(
      "cc_disable_full: %0d tags held (%0d I/O), %0d at the back end, %0d held by firmware, %0d data reads open",
      tags_held(), io_held, mon_be_open, firmware.aer_held.size(), mon_rd_open[RID_SRC_RDMA]);
  expect_true(
      tags_held() == NUM_TAGS, $sformatf(
      "cc_disable_full: %0d commands hold tags at the disable, expected %0d", tags_held(), NUM_TAGS
      ));
  expect_true(mon_rd_open[RID_SRC_RDMA] == NUM_RD, $sformatf(
              "cc_disable_full: %0d data reads open at the disable, expected %0d",
              mon_rd_open[RID_SRC_RDMA],
              NUM_RD
              ));

  foreach (commands[k]) commands[k].lost = 1;
  host.reaper_on = 0;
  cqe_before = mon_cqe_aws;
  msix_before = mon_msix_aws;
  host.bar_write(BAR_CC, host.cc_value & ~32'h1);
  written = cycle;
  model.cqe_forbidden_after = written;
  model.forget_interrupts();
  foreach (host_mem.reads[i]) host_mem.reads[i].due = cycle + 480;
  host_mem.read_latency = 480;
  repeat (2000) @(posedge clk);
  backend.hold = 0;
  polls = 0;
  do begin
    repeat (16) @(posedge clk);
    host.bar_read(BAR_CSTS, csts);
    polls++;
  end while (csts[CSTS_RDY_BIT] && polls < 40000);
  expect_true(!csts[CSTS_RDY_BIT], "cc_disable_full: CSTS.RDY still set");
  expect_true(host_open() == 0, $sformatf(
              "cc_disable_full: %0d host transactions open when RDY read 0 (reads %0d/%0d/%0d, writes %0d)",
              host_open(),
              mon_rd_open[0],
              mon_rd_open[1],
              mon_rd_open[2],
              mon_wr_open
              ));
  expect_true(mon_be_open == 0, $sformatf(
              "cc_disable_full: %0d back end commands without done when RDY read 0", mon_be_open));
  expect_true(firmware.aer_held.size() == 0, "cc_disable_full: firmware still holds commands");
  expect_true(mon_cqe_aws == cqe_before && mon_msix_aws == msix_before, $sformatf(
              "cc_disable_full: %0d CQEs and %0d MSI-X after CC.EN was cleared",
              mon_cqe_aws - cqe_before,
              mon_msix_aws - msix_before
              ));
  handshakes = mon_host_handshakes;
  repeat (1000) @(posedge clk);
  expect_true(mon_host_handshakes == handshakes,
              "cc_disable_full: host transactions after RDY read 0 and before a new enable");

  // a new enable with new queues gives I/O as many tags as before
  model.cqe_forbidden_after = '1;
  forget_all();
  host.forget();
  host.reaper_on = 1;
  host_mem.read_latency = 20;
  host_mem.write_latency = 20;
  host.enable(32, 0, 0);
  create_io_queues(16, 128, 128);
  mon_sqes_fetched = 0;
  mon_cqe_aws = 0;
  backend.hold = 1;
  fill_tags(FILL_READS, io_again);
  expect_true(io_again == io_held && mon_be_tags.num() == io_held, $sformatf(
              "cc_disable_full: %0d tags held after the new enable (%0d distinct at the back end), %0d before",
              io_again,
              mon_be_tags.num(),
              io_held
              ));
  backend.hold = 0;
  settle(400000);
endtask
