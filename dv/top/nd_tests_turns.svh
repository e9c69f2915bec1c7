// Turns of the SQs of one group at a function's tag quota, and weighted shares with one SQ per class

// An SQ counts as holding SQEs only TURN_LAG cycles after the doorbell that
// gave it entries, because a grant made before the doorbell was committed can
// still issue its read after it. This is the idle doorbell to read target.
localparam int TURN_LAG = 10;

// A grant split at a 512-byte block or at the ring end issues its second read
// at once. A read of the same SQ that continues at a block start within this
// many cycles, and stays within the burst, is taken as part of the same grant.
localparam int TURN_SPLIT_GAP = 8;

// A second grant against an SQ breaks its turn only when that SQ's last read
// is this old. Until then its own fetch may still hold it out of the arbiter.
localparam int TURN_MASK = 8;

int turn_group[int];  // group of each watched SQ, by global QID
int turn_burst;  // SQEs a grant reads at most (2^AB)
bit turn_watching;
bit turn_watch_busy;
bit turn_fill_stop;
int unsigned turn_keepers;

// state of the watch, by global QID
int turn_tail[int];
int turn_head[int];
u64 turn_holding_since[int];
u64 turn_waiting_since[int];
u64 turn_last_read[int];
int turn_grant_sqes[int];
int turn_count[int][int];  // grants of the first SQ since the second last had one
u64 turn_first[int][int];  // the first of those grants

int unsigned turn_grants;
int unsigned turn_breaks;
u64 turn_longest;
int turn_longest_sq;

function automatic bit turn_holds(int q);
  return turn_tail[q] != turn_head[q];
endfunction

function automatic void turn_note_wait(int q);
  if (!turn_holds(q) || cycle - turn_waiting_since[q] <= turn_longest) return;
  turn_longest = cycle - turn_waiting_since[q];
  turn_longest_sq = q;
endfunction

function automatic void turn_take_doorbell(bit [13:0] addr, int func, bit [31:0] data);
  int q;
  if (addr[13:12] != BAR_WIN_DB || addr[2]) return;
  q = host.global_sq(func, addr[11:3]);
  if (!turn_group.exists(q)) return;
  if (!turn_holds(q) && data[15:0] != turn_head[q]) begin
    turn_holding_since[q] = cycle;
    turn_waiting_since[q] = cycle;
    foreach (turn_count[other]) if (turn_count[other].exists(q)) turn_count[other][q] = 0;
  end
  turn_tail[q] = data[15:0];
endfunction

// A grant of SQ q that reads SQEs. Every other SQ of its group that holds SQEs
// has one more grant of q against it, and q's own count against the others
// starts again.
function automatic void turn_take_grant(int q, string name);
  bit broke = 0;
  turn_grants++;
  turn_note_wait(q);
  foreach (turn_group[other]) begin
    if (other == q || turn_group[other] != turn_group[q] || !turn_holds(other)) continue;
    if (cycle < turn_holding_since[other] + TURN_LAG) continue;
    if (!turn_count.exists(q) || !turn_count[q].exists(other)) turn_count[q][other] = 0;
    turn_count[q][other]++;
    if (turn_count[q][other] == 1) begin
      turn_first[q][other] = cycle;
    end else if (!broke && cycle - turn_last_read[other] >= TURN_MASK) begin
      broke = 1;
      turn_breaks++;
      if (turn_breaks <= 5)
        fail($sformatf(
             "%s: SQ %0d read SQEs at %0d and %0d while SQ %0d of its group held %0d SQEs, waiting since %0d",
             name,
             q,
             turn_first[q][other],
             cycle,
             other,
             (turn_tail[other] - turn_head[other] + sq_table[other].entries) % sq_table[other].entries,
             turn_waiting_since[other]
             ));
    end
  end
  foreach (turn_count[other]) if (turn_count[other].exists(q)) turn_count[other][q] = 0;
  turn_waiting_since[q] = cycle;
endfunction

function automatic void turn_take_read(u64 addr, int sqes, string name);
  int q = sq_of_fetch(addr);
  int start;
  bit same_grant;
  if (!turn_group.exists(q)) return;
  start = (addr - sq_table[q].base) / 64;
  same_grant = start % 8 == 0 && cycle - turn_last_read[q] <= TURN_SPLIT_GAP &&
      turn_grant_sqes[q] + sqes <= turn_burst;
  if (same_grant) begin
    turn_grant_sqes[q] += sqes;
  end else begin
    turn_take_grant(q, name);
    turn_grant_sqes[q] = sqes;
  end
  turn_last_read[q] = cycle;
  turn_head[q] = (start + sqes) % sq_table[q].entries;
endfunction

task automatic turn_watch(string name);
  bit [13:0] aw_addr[$];
  int aw_func[$];
  bit [31:0] w_data[$];
  turn_watch_busy = 1;
  turn_grants = 0;
  turn_breaks = 0;
  turn_longest = 0;
  turn_longest_sq = -1;
  turn_count.delete();
  turn_first.delete();
  foreach (turn_group[q]) begin
    turn_tail[q] = host.sq_tail[q];
    turn_head[q] = host.sq_tail[q];
    turn_holding_since[q] = cycle;
    turn_waiting_since[q] = cycle;
    turn_last_read[q] = 0;
    turn_grant_sqes[q] = 0;
  end
  while (turn_watching) begin
    @(posedge clk);

    // tail doorbells, address and data paired in order
    if (bar_awvalid && bar_awready) begin
      aw_addr.push_back(bar_awaddr);
      aw_func.push_back(bar_awuser);
    end
    if (bar_wvalid && bar_wready) w_data.push_back(bar_wdata);
    while (aw_addr.size() > 0 && w_data.size() > 0)
    turn_take_doorbell(aw_addr.pop_front(), aw_func.pop_front(), w_data.pop_front());

    if (host_arvalid && host_arready && host_arid[7:6] == RID_SRC_SQFETCH)
      turn_take_read(host_araddr, (host_arlen + 1) / 2, name);
  end
  foreach (turn_group[q]) turn_note_wait(q);
  turn_watch_busy = 0;
endtask

// Refill the SQ to its size every 16 cycles, with one doorbell per refill
task automatic turn_keep_full(int func, int sqid, bit [7:0] opcode, int unsigned bytes);
  int q = host.global_sq(func, sqid);
  turn_keepers++;
  while (!turn_fill_stop) begin
    int size = host.sq_entries[q];
    int room = size - 1 - (host.sq_tail[q] - host.sq_head[q] + size) % size;
    if (room > 0) begin
      for (int i = 0; i < room; i++) begin
        nd_cmd c = host.new_cmd(sqid, opcode, func);
        host.build_rw(c, (opcode == 8'h00) ? 0 : random_lba(), bytes, 0);
        host.submit(c, 0);
      end
      host.ring_sq(sqid, func);
    end
    repeat (16) @(posedge clk);
  end
  turn_keepers--;
endtask

// Keeps every watched SQ full for the given cycles, then lets them drain.
// Every SQE must be fetched and completed, and no grant may break the turn.
task automatic turn_run(string name, bit [7:0] opcode, int unsigned bytes, int cycles, int ab,
                        int unsigned drain_timeout = 200000);
  int open_before = commands_open;
  int unsigned waited = 0;
  int left = 0;
  turn_burst = (ab >= 3) ? 8 : (1 << ab);
  turn_watching = 1;
  fork
    turn_watch(name);
  join_none
  turn_fill_stop = 0;
  foreach (turn_group[q]) begin
    fork
      automatic int func = sq_table[q].func;
      automatic int sqid = sq_table[q].local_qid;
      turn_keep_full(func, sqid, opcode, bytes);
    join_none
  end
  repeat (cycles) @(posedge clk);
  turn_fill_stop = 1;
  wait (turn_keepers == 0);
  while (commands_open > open_before && waited < drain_timeout) begin
    @(posedge clk);
    waited++;
  end
  turn_watching = 0;
  wait (!turn_watch_busy);
  foreach (turn_group[q])
    left += (turn_tail[q] - turn_head[q] + sq_table[q].entries) % sq_table[q].entries;
  $display(
      "FIGURE %s: %0d grants that read SQEs, %0d of them a second grant while another SQ of the group held SQEs, longest wait of an SQ with SQEs %0d cycles (SQ %0d)",
      name, turn_grants, turn_breaks, turn_longest, turn_longest_sq);
  expect_true(left == 0, $sformatf("%s: %0d SQEs never fetched", name, left));
  expect_true(commands_open == open_before, $sformatf(
              "%s: %0d commands still open %0d cycles after the SQs stopped filling",
              name,
              commands_open - open_before,
              drain_timeout
              ));
  expect_true(turn_grants > 0, {name, ": no SQE read seen"});
  if (turn_breaks > 0)
    fail($sformatf(
         "%s: %0d of %0d grants broke the turn of their group", name, turn_breaks, turn_grants));
endtask

// ---------------------------------------------------------------------
// tests
// ---------------------------------------------------------------------
// Round robin with AB = 2 and the PF's TAG_QUOTA at reset, one Asynchronous
// Event Request kept by firmware. Three SQs of 1,024 entries stay full of
// Flushes whose dones come 1,500 to 2,500 cycles late, so the PF sits at its
// I/O limit. The CQs raise no interrupts here, so that the test measures the
// fetch turns alone.
task automatic test_turn_flush_rr();
  nd_cmd aer;
  max_cycles = 1_000_000;
  boot();
  set_feature(FID_ARBITRATION, arb_value(2, 0, 0, 0));
  aer = host.new_cmd(0, 8'h0C);
  host.submit(aer);
  while (firmware.aer_held.size() != 1) @(posedge clk);
  turn_group.delete();
  for (int q = 1; q <= 3; q++) begin
    host.create_cq(q, 1024, q, 0);
    host.create_sq(q, 1024, q);
    turn_group[q] = 0;
  end
  backend.min_latency = 1500;
  backend.max_latency = 2500;
  turn_run("turn_flush_rr", 8'h00, 0, 12000, 2);
  firmware.post(firmware.aer_held.pop_front(), 15'h0000);
  host.wait_cmd(aer);
  settle();
endtask

// The PF's TAG_QUOTA written to 200, three SQs of 256 entries full of 512-byte
// Reads, dones 20 to 200 cycles after each command, under round robin or with
// every SQ in the medium class
task automatic test_turn_quota(bit wrr);
  string name = wrr ? "turn_quota_wrr" : "turn_quota_rr";
  max_cycles = 1_000_000;
  if (wrr) begin
    wrr_boot('{CLS_MEDIUM, CLS_MEDIUM, CLS_MEDIUM}, 256);
  end else begin
    boot();
    for (int q = 1; q <= 3; q++) begin
      host.create_cq(q, 256, q, 0);
      host.create_sq(q, 256, q);
    end
    io_queues = 3;
  end
  firmware.set_function_field(0, FW_FUNC_TAG_QUOTA, 200);
  set_feature(FID_ARBITRATION, arb_value(2, 0, 0, 0));
  turn_group.delete();
  for (int q = 1; q <= 3; q++) turn_group[q] = 0;
  backend.min_latency = 20;
  backend.max_latency = 200;
  turn_run(name, 8'h02, 512, 12000, 2);
  settle();
endtask

// 32 VFs at a TAG_QUOTA of 20, each with two I/O SQs of 8 entries full of
// Flushes. The I/O SQs of each VF form a group.
task automatic test_turn_quota_vf();
  localparam int QUOTA = 20;
  int vfs = (NUM_IOQ + 1 - VF_FIRST_PAIR) / 3;
  max_cycles = 3_000_000;
  if (vfs > NUM_VF) vfs = NUM_VF;
  expect_true(vfs == 32, $sformatf("turn_quota_vf: room for %0d VFs of three pairs only", vfs));
  boot();
  firmware.set_function_field(0, FW_FUNC_TAG_QUOTA, NUM_TAGS - 2 * TAG_RESERVE - QUOTA * vfs);
  set_feature(FID_ARBITRATION, arb_value(2, 0, 0, 0));
  for (int f = 1; f <= vfs; f++) begin
    int base = VF_FIRST_PAIR + 3 * (f - 1);
    firmware.set_function(f, base, 3, base, 3, QUOTA, VF_NAMESPACES, 1);
    host.enable(16, 0, 1, f);
  end
  turn_group.delete();
  for (int f = 1; f <= vfs; f++)
    for (int q = 1; q <= 2; q++) begin
      host.create_pair(q, 8, 16, 1, f);
      turn_group[host.global_sq(f, q)] = f;
    end
  backend.min_latency = 1500;
  backend.max_latency = 2500;
  turn_run("turn_quota_vf", 8'h00, 0, 15000, 2);
  settle();
endtask

// CC.AMS = 1, AB = 0 and weights 7/3/1, one SQ of 256 entries per class kept
// full of 512-byte Reads with host reads answered in 20 to 40 cycles. Over at
// least 1,000 SQEs the classes get 8/14, 4/14 and 2/14 within 5%.
task automatic test_wrr_shares_one();
  int weights[3] = '{7, 3, 1};
  bit busy[3] = '{1, 1, 1};
  int counts[3] = '{0, 0, 0};
  int total = 0;
  int seen = 0;
  u64 from_cycle;
  u64 to_cycle = 0;
  int open_before;
  max_cycles = 1_000_000;
  wrr_boot('{CLS_HIGH, CLS_MEDIUM, CLS_LOW}, 256);
  set_feature(FID_ARBITRATION, arb_value(0, weights[0], weights[1], weights[2]));
  host_mem.read_latency = 20;
  host_mem.read_jitter  = 20;
  settle();
  open_before = commands_open;
  clear_fetch_log();
  fetch_watch = 1;
  turn_fill_stop = 0;
  for (int q = 1; q <= 3; q++)
  fork
    automatic int sqid = q;
    turn_keep_full(0, sqid, 8'h02, 512);
  join_none
  from_cycle = cycle + 200;
  while (total < 1100 && cycle < from_cycle + 100000) begin
    @(posedge clk);
    for (; seen < fetch_order.size(); seen++) begin
      if (fetch_cycle[seen] < from_cycle) continue;
      counts[wrr_class_of[fetch_order[seen]]] += fetch_size[seen];
      total += fetch_size[seen];
      to_cycle = fetch_cycle[seen];
    end
  end
  turn_fill_stop = 1;
  wait (turn_keepers == 0);
  while (commands_open > open_before) @(posedge clk);
  fetch_watch = 0;
  $display("FIGURE wrr_shares_one: high %0d, medium %0d, low %0d of %0d SQEs from %0d to %0d",
           counts[0], counts[1], counts[2], total, from_cycle, to_cycle);
  expect_true(total >= 1000, $sformatf("wrr_shares_one: window of %0d SQEs only", total));
  wrr_check_shares("wrr_shares_one", counts, total, weights, busy);
  wrr_check_bursts("wrr_shares_one", 0, weights);
  host_mem.read_jitter = 0;
  settle();
endtask

task automatic run_turn_test(string name, output bit found);
  found = 1;
  case (name)
    "turn_flush_rr": test_turn_flush_rr();
    "turn_quota_rr": test_turn_quota(0);
    "turn_quota_wrr": test_turn_quota(1);
    "turn_quota_vf": test_turn_quota_vf();
    "wrr_shares_one": test_wrr_shares_one();
    default: found = 0;
  endcase
endtask
