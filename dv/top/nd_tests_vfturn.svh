// Turns of the I/O SQs of a VF behind the PF's Flushes and the VF's admin SQ

// We check the rule of Arbitration between functions for the I/O SQs of one
// VF from the BAR0 and host read ports alone:
//
// * An SQ holds SQEs from the cycle in which a tail doorbell that gives it new
//   entries is accepted (the later of its AW and W handshakes) until the cycle
//   in which the SQE read that reaches its tail is accepted on AR.
// * A grant is one SQE read. A second read of the same SQ with the same ID,
//   accepted while the first is still unanswered, belongs to the same grant,
//   because the ID names the fetch slot.
// * A grant counts once against every other SQ of the group that holds SQEs,
//   and clears the counts against its own SQ. A second count against one SQ is
//   a broken turn.
// * A grant whose read comes less than VFTURN_LAG cycles after the doorbell
//   that gave an SQ its entries is not counted against that SQ, because the
//   arbiter may have made it before it saw the doorbell. The lag is the idle
//   doorbell-to-read target. No other source reads the host here and AR is
//   always ready, so every read follows its grant by the same pipeline.
localparam int VFTURN_LAG = 10;

// Grants of the others that an SQ with SQEs may see before its own. One per
// other SQ is the rule and a broken turn adds one, so more is starvation.
localparam int VFTURN_PASS_LIMIT = 4;

localparam int VFTURN_MIN_GRANTS = 50;  // per SQ, to show the SQs stayed busy
localparam int VFTURN_CYCLES = 12000;
localparam bit [7:0] FID_TEMPERATURE = 8'h04;

int vfturn_group[int];  // watched SQs by global QID
bit vfturn_watching;
bit vfturn_watch_busy;

// watch state, by global QID
int vfturn_tail[int];
int vfturn_next[int];  // next slot to read
u64 vfturn_rung[int];
u64 vfturn_last_grant[int];
int vfturn_last_id[int];
int vfturn_passed[int];  // grants of the others since its own
int vfturn_against[int][int];  // grants of the first SQ against the second
u64 vfturn_first[int][int];
int vfturn_reads_open[256];  // by fetch ID

int unsigned vfturn_grants[int];
int unsigned vfturn_sqes[int];
int unsigned vfturn_grant_total;
int unsigned vfturn_breaks;
int vfturn_worst_passed;
int vfturn_worst_sq;
u64 vfturn_worst_at;
int unsigned vfturn_admin_done;

function automatic bit vfturn_holds(int q);
  return vfturn_tail[q] != vfturn_next[q];
endfunction

function automatic int vfturn_held(int q);
  return (vfturn_tail[q] - vfturn_next[q] + sq_table[q].entries) % sq_table[q].entries;
endfunction

function automatic string vfturn_sq_name(int q);
  return $sformatf("VF %0d SQ %0d", sq_table[q].func, sq_table[q].local_qid);
endfunction

function automatic void vfturn_take_doorbell(bit [13:0] addr, int func, bit [31:0] data);
  int q;
  if (addr[13:12] != BAR_WIN_DB || addr[2]) return;
  q = host.global_sq(func, addr[11:3]);
  if (!vfturn_group.exists(q)) return;
  if (!vfturn_holds(q) && data[15:0] != vfturn_next[q]) begin
    vfturn_rung[q]   = cycle;
    vfturn_passed[q] = 0;
    foreach (vfturn_against[other])
    if (vfturn_against[other].exists(q)) vfturn_against[other][q] = 0;
  end
  vfturn_tail[q] = data[15:0];
endfunction

function automatic void vfturn_take_grant(int q, string name);
  bit broke = 0;
  vfturn_grants[q]++;
  vfturn_grant_total++;
  foreach (vfturn_group[other]) begin
    if (other == q || !vfturn_holds(other) || cycle < vfturn_rung[other] + VFTURN_LAG) continue;

    vfturn_passed[other]++;
    if (vfturn_passed[other] > vfturn_worst_passed) begin
      vfturn_worst_passed = vfturn_passed[other];
      vfturn_worst_sq = other;
      vfturn_worst_at = cycle;
    end

    if (!vfturn_against.exists(q) || !vfturn_against[q].exists(other)) vfturn_against[q][other] = 0;
    vfturn_against[q][other]++;
    if (vfturn_against[q][other] == 1) begin
      vfturn_first[q][other] = cycle;
    end else if (!broke) begin
      string granted = vfturn_sq_name(q);
      string waiting = vfturn_sq_name(other);
      int held = vfturn_held(other);
      broke = 1;
      vfturn_breaks++;
      if (vfturn_breaks <= 5)
        fail($sformatf(
             "%s: %s read SQEs at %0d and %0d while %s held %0d SQEs, rung at %0d, last granted at %0d",
             name,
             granted,
             vfturn_first[q][other],
             cycle,
             waiting,
             held,
             vfturn_rung[other],
             vfturn_last_grant[other]
             ));
    end
  end
  foreach (vfturn_against[other]) if (vfturn_against[other].exists(q)) vfturn_against[other][q] = 0;
  vfturn_passed[q] = 0;
  vfturn_last_grant[q] = cycle;
endfunction

function automatic void vfturn_take_read(u64 addr, int id, int sqes, string name);
  int q = sq_of_fetch(addr);
  int start;
  bit same_fetch;
  if (!vfturn_group.exists(q)) return;
  start = (addr - sq_table[q].base) / 64;
  same_fetch = vfturn_last_id[q] == id && vfturn_reads_open[id] > 0;
  if (!same_fetch) vfturn_take_grant(q, name);
  vfturn_last_id[q] = id;
  vfturn_sqes[q] += sqes;
  vfturn_next[q] = (start + sqes) % sq_table[q].entries;
endfunction

task automatic vfturn_watch(string name);
  bit [13:0] aw_addr[$];
  int aw_func[$];
  bit [31:0] w_data[$];
  vfturn_watch_busy = 1;
  vfturn_grant_total = 0;
  vfturn_breaks = 0;
  vfturn_worst_passed = 0;
  vfturn_worst_sq = -1;
  vfturn_worst_at = 0;
  vfturn_against.delete();
  vfturn_first.delete();
  vfturn_reads_open = '{default: 0};
  foreach (vfturn_group[q]) begin
    vfturn_tail[q] = host.sq_tail[q];
    vfturn_next[q] = host.sq_tail[q];
    vfturn_rung[q] = cycle;
    vfturn_last_grant[q] = 0;
    vfturn_last_id[q] = -1;
    vfturn_passed[q] = 0;
    vfturn_grants[q] = 0;
    vfturn_sqes[q] = 0;
  end
  while (vfturn_watching) begin
    @(posedge clk);

    // tail doorbells, address and data paired in order
    if (bar_awvalid && bar_awready) begin
      aw_addr.push_back(bar_awaddr);
      aw_func.push_back(bar_awuser);
    end
    if (bar_wvalid && bar_wready) w_data.push_back(bar_wdata);
    while (aw_addr.size() > 0 && w_data.size() > 0)
    vfturn_take_doorbell(aw_addr.pop_front(), aw_func.pop_front(), w_data.pop_front());

    // SQE reads and their answers
    if (host_rvalid && host_rready && host_rlast && host_rid[7:6] == RID_SRC_SQFETCH &&
        vfturn_reads_open[host_rid] > 0)
      vfturn_reads_open[host_rid]--;
    if (host_arvalid && host_arready && host_arid[7:6] == RID_SRC_SQFETCH) begin
      vfturn_take_read(host_araddr, host_arid, (host_arlen + 1) / 2, name);
      vfturn_reads_open[host_arid]++;
    end
  end
  vfturn_watch_busy = 0;
endtask

// Set Features (Temperature Threshold) on the admin SQ of the function, depth
// of them in flight. Firmware takes the feature and changes nothing.
task automatic vfturn_keep_admin(int func, int depth);
  nd_cmd open[$];
  while (!turn_fill_stop) begin
    for (int i = open.size() - 1; i >= 0; i--)
    if (open[i].reaped) begin
      open.delete(i);
      vfturn_admin_done++;
    end
    if (open.size() < depth) begin
      nd_cmd c = host.new_cmd(0, 8'h09, func);
      c.cdw10 = FID_TEMPERATURE;
      c.cdw11 = 343;  // 70 C in kelvin
      host.submit(c);
      open.push_back(c);
    end else begin
      @(posedge clk);
    end
  end
endtask

// CC.AMS = 0 and AB as given. The PF keeps its pair of 64 entries full of
// Flushes at a TAG_QUOTA that leaves 200 to VF 1. VF 1 keeps three SQs of 16
// entries full of 512-byte PRP Reads, each SQ with a CQ of 256 entries, and
// admin_depth admin commands in flight. Back end dones come 20 to 200
// cycles late.
task automatic test_turn_vf_reads(string name, int ab, int admin_depth);
  localparam int VF = 1;
  localparam int VF_QUOTA = 200;
  int open_before;
  int unsigned cqes_before;
  int unsigned checked;
  string worst_name;
  int unsigned sqes = 0;
  int left = 0;
  int unsigned waited = 0;
  max_cycles = 1_000_000;

  boot();
  firmware.set_function_field(0, FW_FUNC_TAG_QUOTA, NUM_TAGS - 2 * TAG_RESERVE - VF_QUOTA);
  set_feature(FID_ARBITRATION, arb_value(ab, 0, 0, 0));
  bring_up_vf(VF, VF_QUOTA);
  host.create_pair(1, 64, 64);
  vfturn_group.delete();
  for (int q = 1; q <= 3; q++) begin
    host.create_cq(q, 256, q, 1, VF);
    host.create_sq(q, 16, q, 0, VF);
    vfturn_group[host.global_sq(VF, q)] = VF;
  end
  backend.min_latency = 20;
  backend.max_latency = 200;

  // The PF's Flush completions and the VF's data fill the host W channel, so
  // the CQE addresses queue behind them. The model's CQE bound assumes a
  // channel with room and is left to the tests that measure it.
  model.cqe_bound_check = 0;
  open_before = commands_open;
  cqes_before = model.cqes_checked;
  vfturn_admin_done = 0;
  vfturn_watching = 1;
  fork
    vfturn_watch(name);
  join_none

  // traffic
  turn_fill_stop = 0;
  fork
    turn_keep_full(0, 1, 8'h00, 0);
  join_none
  for (int q = 1; q <= 3; q++)
  fork
    automatic int sqid = q;
    turn_keep_full(VF, sqid, 8'h02, 512);
  join_none
  if (admin_depth > 0)
    fork
      vfturn_keep_admin(VF, admin_depth);
    join_none
  repeat (VFTURN_CYCLES) @(posedge clk);

  // drain
  turn_fill_stop = 1;
  wait (turn_keepers == 0);
  while (commands_open > open_before && waited < 200000) begin
    @(posedge clk);
    waited++;
  end
  vfturn_watching = 0;
  wait (!vfturn_watch_busy);
  model.cqe_bound_check = 1;

  // results
  foreach (vfturn_group[q]) begin
    string sq_name = vfturn_sq_name(q);
    left += vfturn_held(q);
    sqes += vfturn_sqes[q];
    $display("FIGURE %s: %s, %0d grants, %0d SQEs", name, sq_name, vfturn_grants[q],
             vfturn_sqes[q]);
    expect_true(
        vfturn_grants[q] >= VFTURN_MIN_GRANTS, $sformatf(
        "%s: %s had %0d grants, fewer than %0d", name, sq_name, vfturn_grants[q], VFTURN_MIN_GRANTS
        ));
  end
  $display(
      "FIGURE %s: %0d grants that read SQEs, %0d broke the turn, at most %0d grants past an SQ with SQEs, %0d admin commands done",
      name, vfturn_grant_total, vfturn_breaks, vfturn_worst_passed, vfturn_admin_done);
  expect_true(left == 0, $sformatf("%s: %0d SQEs never fetched", name, left));
  expect_true(commands_open == open_before, $sformatf(
              "%s: %0d commands still open 200,000 cycles after the SQs stopped filling",
              name,
              commands_open - open_before
              ));
  checked = model.cqes_checked - cqes_before;
  expect_true(checked >= sqes, $sformatf(
              "%s: %0d CQEs checked for %0d SQEs read", name, checked, sqes));
  expect_true(vfturn_admin_done > admin_depth || admin_depth == 0, $sformatf(
              "%s: %0d admin commands done", name, vfturn_admin_done));
  worst_name = (vfturn_worst_sq >= 0) ? vfturn_sq_name(vfturn_worst_sq) : "none";
  if (vfturn_worst_passed > VFTURN_PASS_LIMIT)
    fail($sformatf(
         "%s: %0d grants of its group went past %s at %0d while it held SQEs",
         name,
         vfturn_worst_passed,
         worst_name,
         vfturn_worst_at
         ));
  if (vfturn_breaks > 0)
    fail($sformatf(
         "%s: %0d of %0d grants broke the turn of their group",
         name,
         vfturn_breaks,
         vfturn_grant_total
         ));
  settle();
endtask

task automatic run_vfturn_test(string name, output bit found);
  found = 1;
  case (name)
    "turn_vf_reads": test_turn_vf_reads(name, 2, 2);
    "turn_vf_reads_ab0": test_turn_vf_reads(name, 0, 0);
    default: found = 0;
  endcase
endtask
