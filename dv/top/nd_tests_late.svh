// List reads after the CQE, and CQE addresses where completions meet

// ---------------------------------------------------------------------
// list reads after the CQE
// ---------------------------------------------------------------------
localparam int LATE_ROUNDS = 6;
localparam int LATE_SLOW_LINE = 1500;

// Segments of two data blocks carry the transfer, the last of them at byte 48
// of a line so that its Segment descriptor lies in the next line. Two more
// segments hold only descriptors past the transfer length. The first lines of
// those two are returned in beyond.
function automatic void late_list_sgl(nd_cmd c, u64 slba, int unsigned bytes, int segments,
                                      output u64 beyond[2]);
  bit [127:0] descs[$];
  u64 places[$];
  u64 spare = take_region(PAGE);
  int unsigned piece = 4 * ((bytes / 4 + 2 * segments - 1) / (2 * segments));
  sgl_start(c, slba, bytes);
  data_blocks(c, bytes, piece, 0, descs);
  if (descs.size() != 2 * segments)
    fail($sformatf("list_after_cqe: %0d blocks for %0d segments", descs.size(), segments));
  for (int i = 0; i < 4; i++) descs.push_back(sgl_make(SGL_DATA, spare + 512 * i, 512));

  for (int s = 0; s < segments - 1; s++)
  places.push_back(segment_place($urandom_range(1, 0) ? PLACE_PAGE : PLACE_LINE));
  places.push_back(take_region(PAGE) + 64 * $urandom_range(60, 0) + 48);
  places.push_back(segment_place(PLACE_PAGE));
  places.push_back(segment_place(PLACE_PAGE));
  beyond[0] = places[segments];
  beyond[1] = places[segments+1];

  foreach (places[s]) begin
    sgl_put(places[s], descs[2*s]);
    sgl_put(places[s] + 16, descs[2*s+1]);
    if (s < places.size() - 1)
      sgl_put(places[s] + 32, sgl_make(
              (s == places.size() - 2) ? SGL_LAST : SGL_SEGMENT,
              places[s+1],
              (s == places.size() - 2) ? 32 : 48
              ));
  end
  sgl_in_sqe(c, sgl_make(SGL_SEGMENT, places[0], 48));
endfunction

function automatic bit span_holds(nd_cmd c, u64 line);
  foreach (c.list_span[i]) if (c.list_span[i] == line) return 1;
  return 0;
endfunction

// One command at a time on SQ 1. The line of the first segment past the
// transfer comes back 1,500 cycles after its read, long after the CQE, and
// every other list line after 10 to 60 cycles. The port monitor flags any
// read of the list issued after the CQE.
task automatic test_list_after_cqe(bit [7:0] opcode, int unsigned bytes);
  string name = $sformatf(
      "list_after_cqe %s of %0d bytes", (opcode == 8'h01) ? "Write" : "Read", bytes
  );
  u64 lba = 64'h3A_0000;
  int slow_read = 0;
  int late_before;
  max_cycles = 400_000;
  host_mem.list_read_latency = 10;
  host_mem.list_read_jitter = 50;
  boot();
  host.create_pair(1, 16, 16);
  hold_watch_clear();
  hold_watch = 1;

  for (int round = 0; round < LATE_ROUNDS; round++) begin
    nd_cmd c = host.new_cmd(1, opcode);
    u64 beyond[2];
    u64 slow;
    late_before = late_list_reads;
    late_list_sgl(c, lba, bytes, 3 + round % 3, beyond);
    slow = beyond[0] & ~u64'(63);
    host_mem.list_line_latency[slow] = LATE_SLOW_LINE;
    submit_held(c);
    host.wait_cmd(c);

    // the slow line returns well after the CQE, and then the list must stay untouched
    repeat (LATE_SLOW_LINE + 500) @(posedge clk);
    expect_true(span_holds(c, beyond[1] & ~u64'(63)), $sformatf(
                "%s: the list span of SQ %0d CID %0d misses its last segment at 0x%0h",
                name,
                c.sqid,
                c.cid,
                beyond[1]
                ));
    if (list_line_asked.exists(slow)) slow_read++;
    $display(
        "%s, round %0d: %0d segments, CQE address at %0d, slow line 0x%0h %s, %0d list reads after the CQE",
        name, round, 3 + round % 3, c.cqe_start, slow, !list_line_asked.exists(slow
        ) ? "not read" : list_line_back.exists(slow) ? $sformatf
        ("back at %0d", list_line_back[slow]) : "not back", late_list_reads - late_before);
    lba += 256;
  end
  settle();
  hold_watch = 0;
  hold_watch_check(name);
  $display(
      "FIGURE %s: %0d list reads after the CQE of their command (latest %0d cycles after it), slow line read in %0d of %0d rounds",
      name, late_list_reads, late_list_worst, slow_read, LATE_ROUNDS);
  expect_true(late_list_reads == 0, $sformatf(
              "%s: %0d list reads issued after the CQE of their command", name, late_list_reads));
endtask

// ---------------------------------------------------------------------
// CQE addresses where completions meet
// ---------------------------------------------------------------------
// Each meeting has a 512-byte Read on SQ 1 whose data response is held and two
// Flushes on SQ 2 and SQ 3 whose dones are placed around that response. Every
// CQ has a vector of its own and coalescing is off.
localparam int MEET_FIRST = -14;
localparam int MEET_LAST = 4;
localparam int MEET_SHOWN = 20;
localparam int unsigned MEET_DONE_FAR = 1_000_000;

int unsigned meet_count;
int unsigned meet_late;
int unsigned meet_at_nine;
int meet_worst;
string meet_worst_case;

function automatic int flush_tag_waiting(int other);
  foreach (backend.done_queue[i])
  if (backend.done_queue[i].due >= cycle + MEET_DONE_FAR / 2 && backend.done_queue[i].tag != other)
    return backend.done_queue[i].tag;
  return -1;
endfunction

function automatic void set_done_due(int tag, u64 due);
  foreach (backend.done_queue[i])
  if (backend.done_queue[i].tag == tag) backend.done_queue[i].due = due;
endfunction

task automatic flush_to_backend(int sqid, int other, output nd_cmd c, output int tag);
  int waited = 0;
  c = host.new_cmd(sqid, 8'h00);
  host.build_rw(c, 0, 0, 0);
  host.submit(c);
  tag = -1;
  while (tag < 0 && waited < 2000) begin
    @(posedge clk);
    tag = flush_tag_waiting(other);
    waited++;
  end
  expect_true(tag >= 0, $sformatf("cqe_meeting: Flush on SQ %0d not at the back end", sqid));
endtask

task automatic cqe_meeting(int write_latency, int offset_a, int offset_b, ref u64 lba);
  nd_cmd read_cmd;
  nd_cmd flush_a;
  nd_cmd flush_b;
  int tag_a;
  int tag_b;
  int waited = 0;
  u64 response;
  int took;
  string what;
  host_mem.write_latency = write_latency;
  backend.min_latency = 4;
  backend.max_latency = 4;

  // the Read's data written, its response held and its done given
  read_cmd = host.new_cmd(1, 8'h02);
  host.build_rw(read_cmd, lba, 512, 0);
  host.submit(read_cmd);
  while (!(be_done_cycle_by_lba.exists(
      lba
  ) && read_cmd.writes_open > 0) && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  expect_true(waited < 5000, "cqe_meeting: the Read's data and done did not arrive");

  backend.min_latency = MEET_DONE_FAR;
  backend.max_latency = MEET_DONE_FAR;
  flush_to_backend(2, -1, flush_a, tag_a);
  flush_to_backend(3, tag_a, flush_b, tag_b);
  backend.min_latency = 4;
  backend.max_latency = 60;

  // The back end model hands out a done one cycle sooner after its due cycle
  // than the host memory gives a write response, so the dones are due a cycle
  // later to meet the response at the offsets.
  response = cycle + 20;
  foreach (host_mem.b_queue[i])
    if (host_mem.b_queue[i].id == WID_WDMA) host_mem.b_queue[i].due = response;
  set_done_due(tag_a, u64'(longint'(response) + offset_a + 1));
  set_done_due(tag_b, u64'(longint'(response) + offset_b + 1));
  host.wait_cmd(read_cmd, 20000);
  host.wait_cmd(flush_a, 20000);
  host.wait_cmd(flush_b, 20000);
  waited = 0;
  while (!model.idle() && waited < 2000) begin
    @(posedge clk);
    waited++;
  end

  took = longint'(read_cmd.cqe_start) - longint'(read_cmd.last_b_cycle);
  what = $sformatf(
      "write latency %0d, Read B at %0d, Flush A done %0d and Flush B done %0d cycles from it, Read CQE address %0d after it",
      write_latency,
      read_cmd.last_b_cycle,
      longint'(backend.done_cycle_by_tag[tag_a]) - longint'(read_cmd.last_b_cycle),
      longint'(backend.done_cycle_by_tag[tag_b]) - longint'(read_cmd.last_b_cycle),
      took
  );
  meet_count++;
  if (took == 9) meet_at_nine++;
  if (meet_count == 1 || took > meet_worst) begin
    meet_worst = took;
    meet_worst_case = what;
  end
  if (took > model.stat_cqe_aw.target) begin
    meet_late++;
    if (meet_late <= MEET_SHOWN) fail({"cqe_meeting: ", what});
  end
  lba += 256;
endtask

// Flush dones from 14 cycles before to 4 after the Read's data response, at
// host write latencies of 1, 3 and 6 cycles
task automatic test_cqe_meeting();
  int latencies[3] = '{1, 3, 6};
  u64 lba = 64'h3C_0000;
  max_cycles = 3_000_000;
  host_mem.hold_data_b = 1;
  boot();
  create_io_queues(4, 16, 16);
  model.stat_cqe_aw.clear();
  model.stat_msix_aw.clear();
  model.stat_msix_burst.clear();
  meet_count = 0;
  meet_late = 0;
  meet_at_nine = 0;
  foreach (latencies[l])
    for (int a = MEET_FIRST; a <= MEET_LAST; a++)
      for (int b = MEET_FIRST; b <= MEET_LAST; b++) cqe_meeting(latencies[l], a, b, lba);
  host_mem.hold_data_b = 0;
  settle();
  model.report();
  $display(
      "FIGURE cqe_meeting: worst %0d cycles from the Read's data B to its CQE address over %0d meetings, %0d at 9, %0d over %0d",
      meet_worst, meet_count, meet_at_nine, meet_late, model.stat_cqe_aw.target);
  $display("FIGURE cqe_meeting worst case: %s", meet_worst_case);
  expect_true(model.stat_cqe_aw.count == meet_count, $sformatf(
              "cqe_meeting: the model timed %0d CQE addresses of %0d Reads",
              model.stat_cqe_aw.count,
              meet_count
              ));
  expect_true(meet_late == 0, $sformatf(
              "cqe_meeting: %0d of %0d meetings over %0d cycles",
              meet_late,
              meet_count,
              model.stat_cqe_aw.target
              ));
endtask

task automatic run_late_test(string name, output bit found);
  found = 1;
  case (name)
    "list_after_cqe_read": test_list_after_cqe(8'h02, 1024);
    "list_after_cqe_write": test_list_after_cqe(8'h01, 1024);
    "list_after_cqe_held": test_list_after_cqe(8'h02, 2048);
    "cqe_meeting": test_cqe_meeting();
    default: found = 0;
  endcase
endtask
