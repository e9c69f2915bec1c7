// Weighted round robin counted in commands: shares, trickle, drains, idle cycles, latency

localparam int CLS_HIGH = 0;
localparam int CLS_MEDIUM = 1;
localparam int CLS_LOW = 2;

int wrr_class_of[int];  // weighted class of each I/O SQ
int wrr_fill[int];  // SQEs placed in each SQ for the current measurement

// ---------------------------------------------------------------------
// reference shares
// ---------------------------------------------------------------------
// Shares of the classes that have work, (weight + 1) over the sum, as the
// Arbitration feature counts them in commands
function automatic real wrr_expected(int weights[3], bit busy[3], int cls);
  real sum = 0.0;
  for (int i = 0; i < 3; i++) if (busy[i]) sum += weights[i] + 1;
  return busy[cls] ? (weights[cls] + 1) / sum : 0.0;
endfunction

// A fetch reads at most 2^AB SQEs (8 at most), and never more than the
// class can hold in credit, which is capped at 2 x (weight + 1).
function automatic int wrr_burst_limit(int ab, int weight);
  int limit = (ab >= 3) ? 8 : (1 << ab);
  return (2 * (weight + 1) < limit) ? 2 * (weight + 1) : limit;
endfunction

function automatic bit [31:0] arb_value(int ab, int hpw, int mpw, int lpw);
  return ab | (lpw << 8) | (mpw << 16) | (hpw << 24);
endfunction

// ---------------------------------------------------------------------
// queues
// ---------------------------------------------------------------------
// The controller is enabled again with CC.AMS = 1, and one CQ per class
// (IDs 1 to 3, no interrupts) takes the completions of its SQs. SQ IDs
// follow the classes listed, and an urgent SQ is given class -1.
task automatic wrr_boot(int classes[$], int sq_entries, int cq_entries = 1024);
  bit [1:0] prio[3] = '{QPRIO_HIGH, QPRIO_MEDIUM, QPRIO_LOW};
  boot();
  host.bar_write(BAR_CC, 0);
  repeat (400) @(posedge clk);
  forget_all();
  host.forget();
  host.enable(32, 1, 0);
  wrr_class_of.delete();
  for (int cq = 1; cq <= 4; cq++) host.create_cq(cq, cq_entries, cq, 0);
  foreach (classes[i]) begin
    int q = i + 1;
    if (classes[i] < 0) host.create_sq(q, sq_entries, 4, QPRIO_URGENT);
    else host.create_sq(q, sq_entries, classes[i] + 1, prio[classes[i]]);
    wrr_class_of[q] = classes[i];
  end
  io_queues = classes.size();
  backend.min_latency = 1;
  backend.max_latency = 2;
endtask

// count Flushes placed in an SQ without a doorbell
task automatic wrr_fill_sq(int sqid, int count);
  fill_sq(sqid, count);
  wrr_fill[sqid] = count;
endtask

task automatic wrr_wait_all(int unsigned timeout = 2_000_000);
  int unsigned waited = 0;
  while (commands_open != 0 && waited < timeout) begin
    @(posedge clk);
    waited++;
  end
  expect_true(commands_open == 0, $sformatf("wrr: %0d commands still open", commands_open));
endtask

// SQEs per class from the first fetch at or after from_cycle, up to and
// including the fetch that takes the last entry of any SQ in wrr_fill. Fetches
// before from_cycle still count against the fill.
function automatic void wrr_window(u64 from_cycle, output int counts[3], output int total,
                                   output u64 end_cycle);
  int left[int];
  counts = '{0, 0, 0};
  total = 0;
  end_cycle = 0;
  foreach (wrr_fill[q]) left[q] = wrr_fill[q];
  foreach (fetch_order[i]) begin
    int q = fetch_order[i];
    if (!left.exists(q)) continue;
    left[q] -= fetch_size[i];
    if (fetch_cycle[i] >= from_cycle && wrr_class_of[q] >= 0) begin
      counts[wrr_class_of[q]] += fetch_size[i];
      total += fetch_size[i];
      end_cycle = fetch_cycle[i];
    end
    if (left[q] <= 0) break;
  end
endfunction

function automatic void wrr_check_bursts(string name, int ab, int weights[3]);
  int over = 0;
  foreach (fetch_order[i]) begin
    int q = fetch_order[i];
    int limit;
    if (!wrr_class_of.exists(q) || wrr_class_of[q] < 0) continue;
    limit = wrr_burst_limit(ab, weights[wrr_class_of[q]]);
    if (fetch_size[i] > limit) begin
      over++;
      if (over <= 5)
        fail($sformatf(
             "%s: SQ %0d read %0d SQEs at %0d, at most %0d with AB %0d and weight %0d",
             name,
             q,
             fetch_size[i],
             fetch_cycle[i],
             limit,
             ab,
             weights[wrr_class_of[q]]
             ));
    end
  end
  if (over > 5) fail($sformatf("%s: %0d fetches over the burst limit in all", name, over));
endfunction

function automatic void wrr_check_shares(string name, int counts[3], int total, int weights[3],
                                         bit busy[3]);
  string names[3] = '{"high", "medium", "low"};
  for (int c = 0; c < 3; c++) begin
    real expected = wrr_expected(weights, busy, c);
    real share = (total == 0) ? 0.0 : real'(counts[c]) / total;
    if (!busy[c]) continue;
    $display("%s: %s (weight %0d) %0d of %0d SQEs, share %0.4f, expected %0.4f", name, names[c],
             weights[c], counts[c], total, share, expected);
    if (share < 0.95 * expected || share > 1.05 * expected)
      fail($sformatf(
           "%s: %s share %0.4f, expected %0.4f within 5%%", name, names[c], share, expected));
  end
endfunction

// One measurement at full SQs: every SQ of a class gets its part of 60 rounds
// and a quarter more, one doorbell each in class order, and the shares are
// taken from the last doorbell until the first SQ runs dry.
task automatic wrr_measure(string name, int ab, int weights[3], int per_class);
  int rounds;
  int sum = weights[0] + weights[1] + weights[2] + 3;
  int counts[3];
  int total;
  u64 from_cycle;
  u64 end_cycle;
  bit busy[3] = '{1, 1, 1};
  rounds = (1500 + sum - 1) / sum;
  if (rounds < 60) rounds = 60;
  set_feature(FID_ARBITRATION, arb_value(ab, weights[0], weights[1], weights[2]));
  wrr_fill.delete();
  foreach (wrr_class_of[q]) begin
    int cls = wrr_class_of[q];
    if (cls < 0) continue;
    wrr_fill_sq(q, (rounds * (weights[cls] + 1) * 5 / 4 + per_class - 1) / per_class + 8);
  end
  clear_fetch_log();
  fetch_watch = 1;
  for (int i = 0; i < per_class; i++)
    for (int cls = 0; cls < 3; cls++) host.ring_sq(1 + cls * per_class + i);
  from_cycle = cycle + 8;
  wrr_wait_all();
  fetch_watch = 0;
  wrr_window(from_cycle, counts, total, end_cycle);
  $display("%s: AB %0d, weights %0d/%0d/%0d, %0d SQEs from %0d to %0d", name, ab, weights[0],
           weights[1], weights[2], total, from_cycle, end_cycle);
  expect_true(total >= 1000 && total >= 50 * sum, $sformatf(
              "%s: window of %0d SQEs only, %0d rounds wanted", name, total, rounds));
  wrr_check_shares(name, counts, total, weights, busy);
  wrr_check_bursts(name, ab, weights);
endtask

// ---------------------------------------------------------------------
// idle cycles of the arbiter
// ---------------------------------------------------------------------
// A work-vector change reaches the grant register in 3 cycles, and an SQ whose
// mask lifts the cycle after its fetch done reaches it 2 cycles after the lift.
// An SQ counts as grantable once that lag has passed with work and no grant in
// flight, the stops have been low for 3 cycles, and a tag and a fetch slot are
// open to its credit class. Credit returns are counted ARB_LAG cycles late,
// because the arbiter registers them before its grant stage sees them.
//
// A grantable admin or urgent SQ must be granted. A grantable SQ of a weighted
// class must be granted when its class has credit left in the round, or when
// every class with commands has a grantable SQ, because then either a class
// with credit has one or a new round starts. A class has commands while one
// of its SQs has work, or had it ARB_LAG cycles ago. The credit of the round
// is kept under two rules, without carry and with the rest of the round
// before carried up to 2 x (weight + 1), and a class counts as having credit
// only when both rules agree. A round is renewed when no class with commands
// has credit. Credit that a renewal or a refund gives counts after
// RENEW_LAG cycles, and the case of every class grantable only once it has
// held that long, which allows the arbiter one cycle to start a round.
localparam int ARB_LAG = 3;
localparam int LIFT_LAG = 2;
localparam int RENEW_LAG = 2;

bit idle_watch;
bit idle_watch_busy;
int unsigned idle_cycles;
int unsigned idle_busy_cycles;
int unsigned idle_grants;
int unsigned idle_watched;

// weighted class of a QPRIO, or -1 for urgent
function automatic int weighted_class(bit [1:0] prio);
  case (prio)
    QPRIO_HIGH: return CLS_HIGH;
    QPRIO_MEDIUM: return CLS_MEDIUM;
    QPRIO_LOW: return CLS_LOW;
    default: return -1;
  endcase
endfunction

`ifndef ND_GATE_LEVEL
// turn group of an SQ of the PF: the admin SQs, or each class under weighted
// round robin, or all the I/O SQs under round robin
function automatic int watch_group(int q, bit wrr);
  if (dut.qctx_sq_admin[q]) return 0;
  if (!wrr) return 1;
  return 1 + int'(dut.qctx_sq_class[CLS_W*q+:CLS_W]);
endfunction
`endif

`ifdef ND_GATE_LEVEL
task automatic arb_idle_watch(bit wrr);
  $fatal(1, "arb_idle_watch: needs the units of nd_top, not available on a netlist");
endtask
`else
task automatic arb_idle_watch(bit wrr);
  longint ready_since[NUM_Q];
  int ready_lag[NUM_Q];
  bit in_flight[NUM_Q];
  bit lift[NUM_Q];
  bit lifted[NUM_Q];
  bit work_before[NUM_Q];
  int slots_used[3] = '{0, 0, 0};
  int tags_used[3] = '{0, 0, 0};
  bit credit_ok[3];
  longint stop_all_since = -1;
  longint stop_io_since = -1;
  longint return_at[$];
  int return_slot[$];
  int return_cls[$];
  int return_tags[$];
  longint work_seen[NUM_Q];
  bit passed[NUM_Q];
  int group_last[8];
  bit group_busy[8];
  bit group_wait[8];
  bit [31:0] arb = firmware.arb_written;
  int weights[3];
  int credit[2][3];
  longint credit_since[2][3];
  longint all_ready_since = -1;
  for (int cls = 0; cls < 3; cls++) weights[cls] = arb[8*(3-cls)+:8];
  for (int rule = 0; rule < 2; rule++)
    for (int cls = 0; cls < 3; cls++) begin
      credit[rule][cls] = weights[cls] + 1;
      credit_since[rule][cls] = -RENEW_LAG;
    end
  idle_cycles = 0;
  idle_busy_cycles = 0;
  idle_grants = 0;
  idle_watched = 0;
  idle_watch_busy = 1;
  for (int q = 0; q < NUM_Q; q++) begin
    ready_since[q] = -1;
    ready_lag[q] = ARB_LAG;
    in_flight[q] = 0;
    lift[q] = 0;
    lifted[q] = 0;
    work_before[q] = 0;
    work_seen[q] = -ARB_LAG - 1;
    passed[q] = 0;
  end
  for (int g = 0; g < 8; g++) group_last[g] = NUM_Q - 1;
  while (idle_watch) begin
    longint now;
    bit grantable = 0;
    int example = -1;
    bit other_ready = 0;
    int other_example = -1;
    bit class_ready[3] = '{0, 0, 0};
    int class_example[3] = '{-1, -1, -1};
    bit class_commands[3] = '{0, 0, 0};
    bit all_ready;
    bit with_credit[2] = '{0, 0};
    @(posedge clk);
    now = longint'(cycle);
    idle_watched++;

    // a new FW_ARB starts a fresh round
    if (firmware.arb_written != arb) begin
      arb = firmware.arb_written;
      for (int cls = 0; cls < 3; cls++) weights[cls] = arb[8*(3-cls)+:8];
      for (int rule = 0; rule < 2; rule++)
      for (int cls = 0; cls < 3; cls++) begin
        credit[rule][cls] = weights[cls] + 1;
        credit_since[rule][cls] = now;
      end
    end

    // masks lifted by the done of the cycle before
    for (int q = 0; q < NUM_Q; q++) begin
      lifted[q] = lift[q];
      if (lift[q]) begin
        in_flight[q] = 0;
        lift[q] = 0;
      end
    end

    // credit returns that the grant stage can see by now
    while (return_at.size() > 0 && return_at[0] + ARB_LAG <= now) begin
      int cls = return_cls.pop_front();
      void'(return_at.pop_front());
      slots_used[cls] -= return_slot.pop_front();
      tags_used[cls] -= return_tags.pop_front();
    end

    // credit classes with a tag and a slot open, given the reserves left
    for (int cls = 0; cls < 3; cls++) begin
      int slots_free = FETCH_SLOTS - slots_used[0] - slots_used[1] - slots_used[2];
      int tags_free = NUM_TAGS - tags_used[0] - tags_used[1] - tags_used[2];
      int slot_left = 0;
      int tag_left = 0;
      if (cls != CRD_ADMIN) begin
        slot_left += (slots_used[CRD_ADMIN] < 1) ? 1 - slots_used[CRD_ADMIN] : 0;
        tag_left += (tags_used[CRD_ADMIN] < TAG_RESERVE) ? TAG_RESERVE - tags_used[CRD_ADMIN] : 0;
      end
      if (cls != CRD_URGENT && wrr) begin
        slot_left += (slots_used[CRD_URGENT] < 1) ? 1 - slots_used[CRD_URGENT] : 0;
        tag_left += (tags_used[CRD_URGENT] < TAG_RESERVE) ? TAG_RESERVE - tags_used[CRD_URGENT] : 0;
      end
      credit_ok[cls] = (slots_free - slot_left > 0) && (tags_free - tag_left > 0);
    end
    if (dut.ctl_stop_all) stop_all_since = -1;
    else if (stop_all_since < 0) stop_all_since = now;
    if (dut.ctl_stop_io) stop_io_since = -1;
    else if (stop_io_since < 0) stop_io_since = now;

    // A grant that goes past an SQ of its group while a fetch of the group is
    // in flight leaves that SQ's turn behind, and while such an SQ holds SQEs
    // the group waits until its fetches have ended (interface specification,
    // Arbitration between functions).
    for (int g = 0; g < 8; g++) begin
      group_busy[g] = 0;
      group_wait[g] = 0;
    end
    for (int q = 0; q < NUM_Q; q++) if (in_flight[q]) group_busy[watch_group(q, wrr)] = 1;
    for (int q = 0; q < NUM_Q; q++)
    if (passed[q] && dut.qctx_sq_work[q] && group_busy[watch_group(q, wrr)])
      group_wait[watch_group(q, wrr)] = 1;

    // SQs with work and no grant in flight, and which are grantable
    for (int q = 0; q < NUM_Q; q++) begin
      int cls;
      int weighted = (q == 0 || !wrr) ? -1 : weighted_class(dut.qctx_sq_class[CLS_W*q+:CLS_W]);
      bit work = dut.qctx_sq_work[q];
      bit had_work = work_before[q];
      work_before[q] = work;
      if (work) work_seen[q] = now;
      if (weighted >= 0 && now - work_seen[q] <= ARB_LAG) class_commands[weighted] = 1;
      if (!work || in_flight[q] || group_wait[watch_group(q, wrr)]) begin
        ready_since[q] = -1;
        continue;
      end
      if (ready_since[q] < 0) begin
        ready_since[q] = now;
        ready_lag[q]   = (lifted[q] && had_work) ? LIFT_LAG : ARB_LAG;
      end
      if (now - ready_since[q] < ready_lag[q]) continue;
      cls = (q == 0) ? CRD_ADMIN :
          (wrr && dut.qctx_sq_class[CLS_W*q+:CLS_W] == QPRIO_URGENT) ? CRD_URGENT : CRD_NORMAL;
      if (!credit_ok[cls]) continue;
      if (stop_all_since < 0 || now - stop_all_since < ARB_LAG) continue;
      if (q != 0 && (stop_io_since < 0 || now - stop_io_since < ARB_LAG)) continue;
      if (weighted < 0) begin
        if (!other_ready) other_example = q;
        other_ready = 1;
      end else begin
        if (!class_ready[weighted]) class_example[weighted] = q;
        class_ready[weighted] = 1;
      end
    end

    // rounds renewed under each rule
    for (int rule = 0; rule < 2; rule++) begin
      bit renew = 1;
      for (int cls = 0; cls < 3; cls++) if (class_commands[cls] && credit[rule][cls] > 0) renew = 0;
      if (renew)
        for (int cls = 0; cls < 3; cls++) begin
          int full = weights[cls] + 1;
          if (credit[rule][cls] <= 0) credit_since[rule][cls] = now;
          credit[rule][cls] = (rule == 0) ? full :
              (credit[rule][cls] + full > 2 * full) ? 2 * full : credit[rule][cls] + full;
        end
    end

    // whether the round asks for a grant
    all_ready = class_ready[0] || class_ready[1] || class_ready[2];
    for (int cls = 0; cls < 3; cls++) if (class_commands[cls] && !class_ready[cls]) all_ready = 0;
    if (!all_ready) all_ready_since = -1;
    else if (all_ready_since < 0) all_ready_since = now;
    for (int rule = 0; rule < 2; rule++)
    for (int cls = 0; cls < 3; cls++)
    if (class_ready[cls] && credit[rule][cls] > 0 && now - credit_since[rule][cls] >= RENEW_LAG)
      with_credit[rule] = 1;
    if (other_ready) begin
      grantable = 1;
      example   = other_example;
    end else if ((all_ready && now - all_ready_since >= RENEW_LAG - 1) ||
                 (with_credit[0] && with_credit[1])) begin
      grantable = 1;
      for (int cls = 2; cls >= 0; cls--) if (class_ready[cls]) example = class_example[cls];
    end
    if (grantable) idle_busy_cycles++;
    if (grantable && !dut.sqarb_gnt_valid) begin
      idle_cycles++;
      if (idle_cycles <= 10)
        fail($sformatf(
             "arbiter idle at %0d: SQ %0d has had work and no grant in flight since %0d",
             now,
             example,
             ready_since[example]
             ));
    end

    // grants, dones and credit returns of this cycle
    if (dut.sqarb_gnt_valid && dut.sqarb_gnt_ready) begin
      int q = dut.sqarb_gnt_qid;
      int g = watch_group(q, wrr);
      for (int s = (group_last[g] + 1) % NUM_Q; s != q; s = (s + 1) % NUM_Q)
      if (watch_group(s, wrr) == g) passed[s] = group_busy[g];
      for (int s = 0; s < NUM_Q; s++) if (watch_group(s, wrr) == g && !group_busy[g]) passed[s] = 0;
      passed[q] = 0;
      group_last[g] = q;
      in_flight[q] = 1;
      slots_used[dut.sqarb_gnt_cls]++;
      tags_used[dut.sqarb_gnt_cls] += dut.sqarb_gnt_burst;
      idle_grants++;
      if (wrr && q != 0 && dut.sqarb_gnt_cls == CRD_NORMAL)
        for (int rule = 0; rule < 2; rule++) begin
          int cls = weighted_class(dut.qctx_sq_class[CLS_W*q+:CLS_W]);
          credit[rule][cls] -= dut.sqarb_gnt_burst;
          if (credit[rule][cls] < 0) credit[rule][cls] = 0;
        end
    end
    if (dut.sqfetch_done_valid) begin
      int q = dut.sqfetch_done_qid;
      int cls = (q == 0 || !wrr) ? -1 : weighted_class(dut.qctx_sq_class[CLS_W*q+:CLS_W]);
      lift[q] = 1;
      if (cls >= 0 && dut.sqfetch_done_unused > 0)
        for (int rule = 0; rule < 2; rule++) begin
          if (credit[rule][cls] <= 0) credit_since[rule][cls] = now;
          credit[rule][cls] += dut.sqfetch_done_unused;
        end
    end
    if (dut.sqfetch_slot_free_valid) begin
      return_at.push_back(now);
      return_cls.push_back(dut.sqfetch_slot_free_cls);
      return_slot.push_back(1);
      return_tags.push_back(0);
    end
    if (dut.sqfetch_rfd_valid) begin
      return_at.push_back(now);
      return_cls.push_back(dut.sqfetch_rfd_cls);
      return_slot.push_back(0);
      return_tags.push_back(dut.sqfetch_rfd_cnt);
    end
    if (dut.tags_free_valid) begin
      return_at.push_back(now);
      return_cls.push_back(dut.tags_free_cls);
      return_slot.push_back(0);
      return_tags.push_back(1);
    end
  end
  idle_watch_busy = 0;
endtask
`endif

task automatic idle_watch_start(bit wrr);
  idle_watch = 1;
  fork
    arb_idle_watch(wrr);
  join_none
endtask

task automatic idle_watch_stop(string name);
  idle_watch = 0;
  wait (!idle_watch_busy);
  idle_watch_report(name);
endtask

task automatic idle_watch_report(string name);
  $display(
      "FIGURE %s: %0d cycles watched, %0d in which a grant was due, %0d grants, %0d idle cycles in which a grant was due",
      name, idle_watched, idle_busy_cycles, idle_grants, idle_cycles);
  if (idle_cycles > 10) fail($sformatf("%s: %0d idle cycles in all", name, idle_cycles));
  expect_true(idle_busy_cycles > 0, {name, ": no cycle in which a grant was due was seen"});
endtask

// ---------------------------------------------------------------------
// tests
// ---------------------------------------------------------------------
// AB = 3 and every weight 0. The high SQ gets one entry per doorbell, each
// rung once the one before has been fetched, against a low SQ that is full.
// Every fetch of either class reads at most 2 SQEs, one round's command and
// at most one carried from the round before. The high SQ asks for less than
// its share, so the low SQ must get at least its own share of the SQEs
// fetched while the high SQ trickles, and the arbiter may not idle.
task automatic test_wrr_ab3_trickle();
  int weights[3] = '{0, 0, 0};
  bit busy[3] = '{1, 0, 1};
  int high = 0;
  int low = 0;
  int high_fetches = 0;
  int stuck = 0;
  real low_share;
  real low_expected;
  nd_cmd c;
  max_cycles = 1_000_000;
  wrr_boot('{CLS_HIGH, CLS_LOW}, 1024);
  set_feature(FID_ARBITRATION, arb_value(3, 0, 0, 0));
  idle_watch_start(1);
  fill_sq(2, 1023);
  clear_fetch_log();
  fetch_watch = 1;
  host.ring_sq(2);
  repeat (50) @(posedge clk);
  model.watch_sq = 1;
  model.stat_sqe_ar.clear();
  for (int i = 0; i < 200; i++) begin
    int seen = fetch_sqes.exists(1) ? fetch_sqes[1] : 0;
    int waited = 0;
    c = host.new_cmd(1, 8'h00);
    host.build_rw(c, 0, 0, 0);
    host.submit(c, 0);
    host.ring_sq(1);
    while ((fetch_sqes.exists(
        1
    ) ? fetch_sqes[1] : 0) == seen && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 2000) stuck++;
  end
  wrr_wait_all();
  fetch_watch = 0;
  idle_watch_stop("wrr_ab3_trickle");
  expect_true(
      stuck == 0, $sformatf(
      "wrr_ab3_trickle: %0d high entries not fetched within 2000 cycles of their doorbell", stuck));
  foreach (fetch_order[i]) begin
    if (fetch_order[i] == 1) begin
      high += fetch_size[i];
      high_fetches++;
    end
    if (fetch_order[i] == 2 && high_fetches < 200) low += fetch_size[i];
  end
  $display("FIGURE wrr_ab3_trickle: %0d low SQEs while the high SQ took %0d one at a time", low,
           high);
  model.stat_sqe_ar.report();
  expect_true(high == 200, $sformatf("wrr_ab3_trickle: %0d high SQEs fetched of 200", high));
  low_share = (low + high == 0) ? 0.0 : real'(low) / (low + high);
  low_expected = wrr_expected(weights, busy, CLS_LOW);
  expect_true(low_share >= 0.95 * low_expected, $sformatf(
              "wrr_ab3_trickle: low share %0.4f while the high SQ trickled, at least %0.4f expected",
              low_share,
              low_expected
              ));
  wrr_check_bursts("wrr_ab3_trickle", 3, weights);
  settle();
endtask

// AB = 0: every SQE is one grant, eight SQs per class
task automatic test_wrr_ab0_weights();
  int combos [$] [3] = '{'{0, 0, 0}, '{3, 1, 0}, '{255, 3, 0}, '{0, 255, 1}, '{1, 0, 255}};
  int classes[$];
  max_cycles = 3_000_000;
  for (int cls = 0; cls < 3; cls++) for (int i = 0; i < 8; i++) classes.push_back(cls);
  wrr_boot(classes, 4096);
  foreach (combos[i]) wrr_measure("wrr_ab0_weights", 0, combos[i], 8);
  settle();
endtask

// AB = 7, a burst of 8, eight SQs per class
task automatic test_wrr_ab7_weights();
  int combos [$] [3] = '{'{0, 0, 0}, '{255, 1, 0}, '{3, 255, 0}, '{1, 3, 255}, '{255, 0, 3}};
  int classes[$];
  max_cycles = 3_000_000;
  for (int cls = 0; cls < 3; cls++) for (int i = 0; i < 8; i++) classes.push_back(cls);
  wrr_boot(classes, 4096);
  foreach (combos[i]) wrr_measure("wrr_ab7_weights", 7, combos[i], 8);
  settle();
endtask

// Weights 7, 3 and 1 at AB = 0 and AB = 3, four SQs per class. The medium SQs
// hold 4 x 80 + 2 SQEs, so the class runs dry two commands into a round. The
// shares are taken while all three classes have work, then for high and low
// alone from the last medium fetch on, and no cycle may be idle.
task automatic test_wrr_drain_midround();
  int weights[3] = '{7, 3, 1};
  int classes[$];
  int abs[2] = '{0, 3};
  max_cycles = 3_000_000;
  for (int cls = 0; cls < 3; cls++) for (int i = 0; i < 4; i++) classes.push_back(cls);
  wrr_boot(classes, 1024);
  settle();
  idle_watch_start(1);
  foreach (abs[a]) begin
    int counts[3];
    int total;
    u64 end_cycle;
    u64 medium_last = 0;
    u64 rung;
    int medium_total = 0;
    int high_low[3] = '{0, 0, 0};
    int pair_total = 0;
    bit all_busy[3] = '{1, 1, 1};
    bit two_busy[3] = '{1, 0, 1};
    set_feature(FID_ARBITRATION, arb_value(abs[a], weights[0], weights[1], weights[2]));
    wrr_fill.delete();
    for (int i = 0; i < 4; i++) begin
      wrr_fill_sq(1 + i, 700);
      wrr_fill_sq(5 + i, (i < 2) ? 81 : 80);
      wrr_fill_sq(9 + i, 200);
    end
    clear_fetch_log();
    fetch_watch = 1;
    for (int i = 0; i < 4; i++) for (int cls = 0; cls < 3; cls++) host.ring_sq(1 + cls * 4 + i);
    rung = cycle;
    wrr_wait_all();
    fetch_watch = 0;

    // all three classes, up to the last medium fetch
    foreach (fetch_order[i])
    if (wrr_class_of[fetch_order[i]] == CLS_MEDIUM) begin
      medium_last = fetch_cycle[i];
      medium_total += fetch_size[i];
    end
    expect_true(medium_total == 322, $sformatf(
                "wrr_drain_midround: %0d medium SQEs fetched of 322", medium_total));
    counts = '{0, 0, 0};
    total  = 0;
    foreach (fetch_order[i])
    if (fetch_cycle[i] >= rung + 8 && fetch_cycle[i] < medium_last) begin
      counts[wrr_class_of[fetch_order[i]]] += fetch_size[i];
      total += fetch_size[i];
    end
    $display("wrr_drain_midround: AB %0d, %0d SQEs while every class had work, medium dry at %0d",
             abs[a], total, medium_last);
    wrr_check_shares("wrr_drain_midround", counts, total, weights, all_busy);

    // high and low alone, up to the first of their SQs to run dry
    wrr_fill.delete();
    for (int i = 0; i < 4; i++) begin
      wrr_fill[1+i] = 700;
      wrr_fill[9+i] = 200;
    end
    wrr_window(medium_last + ARB_LAG + 8, high_low, pair_total, end_cycle);
    $display("wrr_drain_midround: AB %0d, %0d SQEs of high and low from %0d to %0d", abs[a],
             pair_total, medium_last, end_cycle);
    expect_true(pair_total >= 1000, $sformatf(
                "wrr_drain_midround: window of %0d SQEs after the medium class ran dry", pair_total
                ));
    wrr_check_shares("wrr_drain_midround", high_low, pair_total, weights, two_busy);
    wrr_check_bursts("wrr_drain_midround", abs[a], weights);
  end
  idle_watch_stop("wrr_drain_midround");
  settle();
endtask

// Traffic under which a round used to wait for a class whose SQs were all in
// flight: one full SQ per class at AB = 0 and 3, several SQs per class, a high
// SQ rung one entry at a time, an urgent SQ and admin commands among them, and
// a low SQ rung again once the controller is idle. The arbiter must offer a
// grant in every cycle in which an SQ is grantable.
task automatic test_wrr_no_idle();
  int classes[$] = '{CLS_HIGH, CLS_MEDIUM, CLS_LOW, CLS_HIGH, CLS_MEDIUM, CLS_LOW, -1};
  int abs[2] = '{0, 3};
  nd_cmd c;
  max_cycles = 2_000_000;
  wrr_boot(classes, 1024);
  host_mem.read_latency = 8;
  settle();
  idle_watch_start(1);

  // one full SQ per class
  foreach (abs[a]) begin
    int ab = abs[a];
    set_feature(FID_ARBITRATION, arb_value(ab, 3, 1, 0));
    for (int q = 1; q <= 3; q++) fill_sq(q, 300);
    for (int q = 1; q <= 3; q++) host.ring_sq(q);
    wrr_wait_all();
  end

  // two SQs per class, weights 7, 3 and 1
  set_feature(FID_ARBITRATION, arb_value(1, 7, 3, 1));
  for (int q = 1; q <= 6; q++) fill_sq(q, 200);
  for (int q = 1; q <= 6; q++) host.ring_sq(q);
  wrr_wait_all();

  // a high SQ rung one entry at a time against a full low SQ, with urgent
  // batches and admin commands in between
  set_feature(FID_ARBITRATION, arb_value(3, 0, 0, 0));
  fill_sq(3, 600);
  host.ring_sq(3);
  for (int i = 0; i < 120; i++) begin
    c = host.new_cmd(1, 8'h00);
    host.build_rw(c, 0, 0, 0);
    host.submit(c);
    repeat ($urandom_range(30, 2)) @(posedge clk);
    if (i % 20 == 10) begin
      fill_sq(7, 8);
      host.ring_sq(7);
      c = host.new_cmd(0, 8'h09);
      c.cdw10 = FID_ASYNC_CONFIG;
      host.submit(c);
    end
  end
  wrr_wait_all();

  // eight entries on a low SQ, then one more once the controller is idle
  for (int round = 0; round < 4; round++) begin
    fill_sq(3, 8);
    host.ring_sq(3);
    wrr_wait_all();
    repeat (300) @(posedge clk);
    c = host.new_cmd(3, 8'h00);
    host.build_rw(c, 0, 0, 0);
    host.submit(c);
    wrr_wait_all();
  end
  idle_watch_stop("wrr_no_idle");
  settle();
endtask

// CC.AMS = 1, AB = 3 and every weight 0. A low SQ gets 8 entries, which are
// fetched and completed, and once the controller is idle one more doorbell on
// the SQ must be fetched within the idle doorbell latency.
task automatic test_wrr_latency();
  nd_cmd c;
  wrr_boot('{CLS_LOW}, 64, 64);
  set_feature(FID_ARBITRATION, arb_value(3, 0, 0, 0));
  repeat (200) @(posedge clk);
  model.watch_sq = 1;
  model.stat_sqe_ar.clear();
  for (int round = 0; round < 4; round++) begin
    fill_sq(1, 8);
    host.ring_sq(1);
    wrr_wait_all();
    repeat (300) @(posedge clk);
    c = host.new_cmd(1, 8'h00);
    host.build_rw(c, 0, 0, 0);
    host.submit(c);
    wrr_wait_all();
    repeat (300) @(posedge clk);
  end
  settle();
  $display("wrr_latency figures:");
  model.report();
  expect_true(model.stat_sqe_ar.count == 8, $sformatf(
              "wrr_latency: %0d doorbells measured of 8", model.stat_sqe_ar.count));
  check_target(model.stat_sqe_ar);
endtask
