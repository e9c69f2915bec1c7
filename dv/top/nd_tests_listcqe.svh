// CQEs released by the acceptance of a list read, meeting data responses and Flush messages

localparam int RELEASE_HOLD = 300;
localparam int RELEASE_BOUND = 8;
localparam int RELEASE_MESSAGES = 5;
localparam int RELEASE_SHOWN = 20;
localparam int RELEASE_DONE_FIRST = -17;
localparam int RELEASE_DONE_LAST = 5;
localparam int RELEASE_RESPONSE_LAST = 3;

// The test raises ARREADY just after a clock edge, the host model drives it at
// the next edge and the AR handshake is seen at the edge after that.
localparam int RELEASE_AR_LAG = 2;

int unsigned release_count;
int unsigned release_reads;
int unsigned release_late;
int unsigned release_late_meetings;
int unsigned release_off_plan;
int release_worst;
int release_prp_worst;
string release_worst_case;

// Three segments of two data blocks carry the 1 KiB, the third at byte 48 of
// a line so that its Segment descriptor lies in the next line. Two segments
// of one descriptor each follow past the transfer, and the first of them is
// returned in beyond.
function automatic void release_list_sgl(nd_cmd c, u64 slba, output u64 beyond);
  bit [127:0] descs[$];
  u64 places[$];
  u64 spare = take_region(PAGE);
  sgl_start(c, slba, 1024);
  data_blocks(c, 1024, 172, 0, descs);
  if (descs.size() != 6) fail($sformatf("list_release: %0d data blocks for 1 KiB", descs.size()));
  descs.push_back(sgl_make(SGL_DATA, spare, 512));
  descs.push_back(sgl_make(SGL_DATA, spare + 512, 512));

  places.push_back(segment_place(PLACE_PAGE));
  places.push_back(segment_place(PLACE_PAGE));
  places.push_back(take_region(PAGE) + 64 * $urandom_range(60, 0) + 48);
  places.push_back(segment_place(PLACE_PAGE));
  places.push_back(segment_place(PLACE_PAGE));
  beyond = places[3];

  for (int s = 0; s < 3; s++) begin
    sgl_put(places[s], descs[2*s]);
    sgl_put(places[s] + 16, descs[2*s+1]);
    sgl_put(places[s] + 32, sgl_make(SGL_SEGMENT, places[s+1], (s < 2) ? 48 : 32));
  end
  sgl_put(places[3], descs[6]);
  sgl_put(places[3] + 16, sgl_make(SGL_LAST, places[4], 16));
  sgl_put(places[4], descs[7]);
  sgl_in_sqe(c, sgl_make(SGL_SEGMENT, places[0], 48));
endfunction

// a cycle as T, T + n or T - n
function automatic string from_taken(u64 at, u64 taken);
  longint offset = longint'(at) - longint'(taken);
  if (offset == 0) return "T";
  return (offset > 0) ? $sformatf("T + %0d", offset) : $sformatf("T - %0d", -offset);
endfunction

function automatic bit all_written(nd_cmd c);
  return c.bytes_written == c.bytes && c.writes_open == 0 && be_done_cycle_by_lba.exists(c.slba);
endfunction

function automatic int held_data_responses();
  int held = 0;
  foreach (host_mem.b_queue[i])
  if (host_mem.b_queue[i].id == WID_WDMA && host_mem.b_queue[i].due == '1) held++;
  return held;
endfunction

// Data responses share one ID and leave in order, so the second is due one
// cycle after the first at least. A response or done due in cycle x is seen
// on the port in x + 1.
function automatic void release_set_dues(u64 taken, int first_response, int second_response,
                                         int tag_a, int tag_b, int done_offset);
  int index = 0;
  int offsets[2] = '{first_response, second_response};
  foreach (host_mem.b_queue[i])
  if (host_mem.b_queue[i].id == WID_WDMA && host_mem.b_queue[i].due == '1 && index < 2) begin
    host_mem.b_queue[i].due = u64'(longint'(taken) + offsets[index] - 1);
    index++;
  end
  set_done_due(tag_a, u64'(longint'(taken) + done_offset - 1));
  set_done_due(tag_b, u64'(longint'(taken) + done_offset - 1));
endfunction

// One meeting. Read A on SQ 1 walks the lists of release_list_sgl while two
// 512-byte PRP Reads on SQs 2 and 3 and two Flushes on SQs 4 and 5 wait at
// the back end. From the acceptance of the read of the line that points past
// the transfer, the host holds ARREADY low until 300 cycles after that line
// came back, so the read of the next segment waits on AR. A's data writes get
// their responses during the hold. The PRP Reads then write their data with
// the responses held. ARREADY rises so that the host takes A's list read in
// cycle T, and the PRP responses come at T + first_response and
// T + second_response, the Flush dones at T + done_offset and the cycle after.
task automatic list_release(string name, int write_latency, int first_response, int second_response,
                            int done_offset, ref u64 lba);
  nd_cmd list_read;
  nd_cmd prp_reads[2];
  nd_cmd flush_a;
  nd_cmd flush_b;
  int tag_a;
  int tag_b;
  int waited;
  u64 beyond;
  u64 pointer_line;
  u64 released;
  u64 planned;
  u64 taken = '1;
  u64 taken_start = '1;
  int messages_before = model.msix_checked;
  int timed_before = model.stat_msix_aw.count + model.stat_msix_burst.count;
  int late_before = model.msix_late;
  int unsigned late_before_meeting = release_late;
  int list_latency;
  int latencies[$];
  int worst_prp = 0;
  int early;
  bit off_plan = 0;
  u64 response_at[2];
  u64 done_at[2];
  string list_b;
  string first_b;
  string second_b;
  string first_done;
  string second_done;
  string what;
  host_mem.write_latency = write_latency;
  backend.min_latency = 4;
  backend.max_latency = 4;
  hold_watch_clear();
  review_list_reads.delete();

  // PRP Reads at the back end with their data held
  foreach (prp_reads[i]) begin
    prp_reads[i] = host.new_cmd(2 + i, 8'h02);
    host.build_rw(prp_reads[i], lba + 8 * (i + 1), 512, 0);
    backend.hold_lba[prp_reads[i].slba] = 1;
    host.submit(prp_reads[i]);
  end
  for (waited = 0; waited < 2000; waited++) begin
    if (at_backend(prp_reads[0]) && at_backend(prp_reads[1])) break;
    @(posedge clk);
  end
  expect_true(waited < 2000, {name, ": the PRP Reads did not reach the back end"});

  // Flushes whose dones wait for the test
  backend.min_latency = MEET_DONE_FAR;
  backend.max_latency = MEET_DONE_FAR;
  flush_to_backend(4, -1, flush_a, tag_a);
  flush_to_backend(5, tag_a, flush_b, tag_b);
  backend.min_latency = 4;
  backend.max_latency = 4;

  // A, with AR held from the read of its last data line
  list_read = host.new_cmd(1, 8'h02);
  release_list_sgl(list_read, lba, beyond);
  pointer_line = segment_pointer(list_read, beyond) & ~u64'(63);
  submit_held(list_read);
  for (waited = 0; waited < 5000; waited++) begin
    if (list_line_asked.exists(pointer_line)) break;
    @(posedge clk);
  end
  host_mem.ar_ready_pct = 0;
  expect_true(waited < 5000, $sformatf(
              "%s: line 0x%0h of SQ 1 CID %0d was not read", name, pointer_line, list_read.cid));
  for (waited = 0; waited < 5000; waited++) begin
    if (list_line_back.exists(pointer_line)) break;
    @(posedge clk);
  end
  released = list_line_back.exists(pointer_line) ? list_line_back[pointer_line] + RELEASE_HOLD :
      cycle + RELEASE_HOLD;
  planned = released + RELEASE_AR_LAG;

  // A's data answered, then the PRP data written with the responses held
  while (!all_written(list_read) && cycle + 100 < released) @(posedge clk);
  expect_true(all_written(list_read), $sformatf(
              "%s: A wrote %0d of 1024 bytes, %0d responses open, 100 cycles before the release",
              name,
              list_read.bytes_written,
              list_read.writes_open
              ));
  host_mem.hold_data_b = 1;
  foreach (prp_reads[i]) backend.hold_lba.delete(prp_reads[i].slba);
  while (held_data_responses() < 2 && longint'(cycle) + 20 < longint'(planned) + done_offset)
    @(posedge clk);
  expect_true(held_data_responses() == 2, $sformatf(
              "%s: %0d PRP data responses held before the Flush dones", name, held_data_responses()
              ));
  release_set_dues(planned, first_response, second_response, tag_a, tag_b, done_offset);

  while (cycle < released) @(posedge clk);
  #0.5 host_mem.ar_ready_pct = 100;
  host_mem.hold_data_b = 0;

  host.wait_cmd(list_read, 20000);
  foreach (prp_reads[i]) host.wait_cmd(prp_reads[i], 20000);
  host.wait_cmd(flush_a, 20000);
  host.wait_cmd(flush_b, 20000);
  waited = 0;
  while (!model.idle() && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  repeat (20) @(posedge clk);

  // the list read of A that waited on AR through the hold
  foreach (review_list_reads[r]) begin
    nd_ar_record read = review_list_reads[r];
    if (taken != '1 || read.start >= released || read.accept < released) continue;
    if (!span_holds(list_read, read.addr & ~u64'(63))) continue;
    taken = read.accept;
    taken_start = read.start;
  end
  if (taken == '1) begin
    fail($sformatf(
         "%s: no list read of SQ 1 CID %0d waited on AR through the hold", name, list_read.cid));
    lba += 256;
    return;
  end
  expect_true(list_read.last_b_cycle < taken, $sformatf(
              "%s: A's last data response at %0d, after its list read was taken at %0d",
              name,
              list_read.last_b_cycle,
              taken
              ));

  // CQE addresses against their bounds
  list_latency = longint'(list_read.cqe_start) - longint'(taken + 1);
  if (list_latency < 0)
    fail($sformatf(
         "%s: A's CQE address at %0d, before the host took its list read at %0d",
         name,
         list_read.cqe_start,
         taken
         ));
  latencies = {list_latency};
  foreach (prp_reads[i])
    latencies.push_back(longint'(prp_reads[i].cqe_start) - longint'(prp_reads[i].last_b_cycle));
  foreach (latencies[i]) begin
    if (latencies[i] > RELEASE_BOUND) release_late++;
    if (i > 0 && latencies[i] > worst_prp) worst_prp = latencies[i];
  end
  if (list_read.cqe_seen) release_reads++;
  foreach (prp_reads[i]) if (prp_reads[i].cqe_seen) release_reads++;

  // the cycles reached, with the PRP responses in the order they came
  early = (prp_reads[0].last_b_cycle <= prp_reads[1].last_b_cycle) ? 0 : 1;
  response_at[0] = prp_reads[early].last_b_cycle;
  response_at[1] = prp_reads[1-early].last_b_cycle;
  done_at[0] = backend.done_cycle_by_tag[tag_a];
  done_at[1] = backend.done_cycle_by_tag[tag_b];
  if (done_at[1] < done_at[0]) done_at = '{done_at[1], done_at[0]};
  if (!(taken == planned && response_at[0] == u64'(longint'(taken) + first_response) &&
        response_at[1] == u64'(longint'(taken) + second_response) &&
        done_at[0] == u64'(longint'(taken) + done_offset)))
    off_plan = 1;

  list_b = from_taken(list_read.last_b_cycle, taken);
  first_b = from_taken(response_at[0], taken);
  second_b = from_taken(response_at[1], taken);
  first_done = from_taken(done_at[0], taken);
  second_done = from_taken(done_at[1], taken);
  what = $sformatf(
      "write latency %0d, A's list read presented at %0d and taken at T = %0d, A's last data B at %s, PRP data B of SQ %0d at %s and of SQ %0d at %s, Flush dones at %s and %s; CQE addresses: A at T + 1 + %0d, SQ %0d %0d and SQ %0d %0d after their B",
      write_latency,
      taken_start,
      taken,
      list_b,
      prp_reads[early].sqid,
      first_b,
      prp_reads[1-early].sqid,
      second_b,
      first_done,
      second_done,
      list_latency,
      prp_reads[early].sqid,
      latencies[1+early],
      prp_reads[1-early].sqid,
      latencies[2-early]
  );
  release_count++;
  if (release_count == 1 || list_latency > release_worst) begin
    release_worst = list_latency;
    release_worst_case = what;
  end
  if (release_count == 1 || worst_prp > release_prp_worst) release_prp_worst = worst_prp;
  if (release_late > late_before_meeting) release_late_meetings++;
  if (release_late > late_before_meeting && release_late_meetings <= RELEASE_SHOWN)
    fail({name, ": CQE address over its bound, ", what});
  else $display("%s: %s", name, what);
  if (off_plan) begin
    release_off_plan++;
    $display(
        "%s: off the plan of the list read taken at %0d, the PRP responses %0d and %0d cycles after it and the Flush dones %0d cycles from it",
        name, planned, first_response, second_response, done_offset);
  end

  if (model.msix_checked - messages_before != RELEASE_MESSAGES ||
      model.stat_msix_aw.count + model.stat_msix_burst.count - timed_before != RELEASE_MESSAGES)
    $display(
        "%s: %0d MSI-X seen and %0d timed in: %s",
        name,
        model.msix_checked - messages_before,
        model.stat_msix_aw.count + model.stat_msix_burst.count - timed_before,
        what
    );
  if (model.msix_late != late_before) $display("%s: MSI-X over its bound in: %s", name, what);
  lba += 256;
endtask

task automatic release_start(ref u64 lba);
  max_cycles = 2_000_000;
  host_mem.read_latency = 8;
  boot();
  create_io_queues(5, 16, 16);

  // one packet, and so one data write, per PRP Read
  backend.min_packet_beats = 16;
  backend.max_packet_beats = 16;

  // the host answers data writes first, so their responses come in the planned cycles
  host_mem.priority_b_id = WID_WDMA;
  hold_watch = 1;
  review_watch_start();
  while (!model.idle()) @(posedge clk);
  repeat (200) @(posedge clk);
  model.stat_cqe_aw.clear();
  model.stat_msix_aw.clear();
  model.stat_msix_burst.clear();
  release_count = 0;
  release_reads = 0;
  release_late = 0;
  release_late_meetings = 0;
  release_off_plan = 0;
  release_worst = 0;
  release_prp_worst = 0;
  release_worst_case = "";
  lba = 64'h44_0000;
endtask

task automatic release_stop(string name, int unsigned messages, int unsigned messages_late);
  int unsigned timed = model.stat_msix_aw.count + model.stat_msix_burst.count;
  host_mem.priority_b_id = -1;
  backend.min_packet_beats = 1;
  backend.max_packet_beats = 128;
  hold_watch = 0;
  review_watch_stop();
  hold_watch_check(name);
  model.report();
  $display(
      "FIGURE %s: worst %0d cycles from T + 1 to A's CQE address over %0d meetings (bound %0d), worst %0d from a PRP Read's data B to its CQE address, %0d of %0d CQE addresses over their bound, %0d meetings off the planned cycles",
      name, release_worst, release_count, RELEASE_BOUND, release_prp_worst, release_late,
      release_reads, release_off_plan);
  $display("FIGURE %s worst case: %s", name, release_worst_case);
  $display(
      "FIGURE %s: %0d MSI-X, worst %0d cycles at the idle and paced bounds (%0d timed), worst %0d in faster bursts (%0d timed, bound up to %0d), %0d past their bound",
      name, messages, model.stat_msix_aw.max_value, model.stat_msix_aw.count,
      model.stat_msix_burst.max_value, model.stat_msix_burst.count, model.stat_msix_burst.target,
      messages_late);

  // the meetings as planned, and sample counts
  expect_true(
      release_off_plan == 0, $sformatf(
      "%s: %0d of %0d meetings off their planned cycles", name, release_off_plan, release_count));
  expect_true(release_reads == 3 * release_count, $sformatf(
              "%s: %0d CQE addresses timed for %0d Reads", name, release_reads, 3 * release_count));
  expect_true(model.stat_cqe_aw.count >= 2 * release_count, $sformatf(
              "%s: the model timed %0d CQE addresses, %0d PRP Reads",
              name,
              model.stat_cqe_aw.count,
              2 * release_count
              ));
  expect_true(messages == RELEASE_MESSAGES * release_count && timed == messages, $sformatf(
              "%s: %0d MSI-X seen and %0d timed, %0d expected",
              name,
              messages,
              timed,
              RELEASE_MESSAGES * release_count
              ));

  expect_true(release_late == 0, $sformatf(
              "%s: %0d of %0d CQE addresses over %0d cycles",
              name,
              release_late,
              release_reads,
              RELEASE_BOUND
              ));
  expect_true(messages_late == 0, $sformatf(
              "%s: %0d of %0d MSI-X over their bound", name, messages_late, messages));
endtask

// A's list read taken at T, the PRP responses at T and T + 1, the Flush dones
// at T - 7, host write latency 1
task automatic test_list_release_meeting();
  string name = "list_release_meeting";
  u64 lba;
  int unsigned messages_before;
  int unsigned late_before;
  release_start(lba);
  messages_before = model.msix_checked;
  late_before = model.msix_late;
  list_release(name, 1, 0, 1, -7, lba);
  settle();
  release_stop(name, model.msix_checked - messages_before, model.msix_late - late_before);
endtask

// The PRP responses in consecutive cycles from T, T + 1, T + 2 or T + 3, the
// Flush dones from T - 17 to T + 5, host write latency 1 and 3
task automatic test_list_release_sweep();
  string name = "list_release_sweep";
  int latencies[2] = '{1, 3};
  u64 lba;
  int unsigned messages_before;
  int unsigned late_before;
  release_start(lba);
  messages_before = model.msix_checked;
  late_before = model.msix_late;
  foreach (latencies[l])
    for (int first = 0; first <= RELEASE_RESPONSE_LAST; first++)
      for (int done = RELEASE_DONE_FIRST; done <= RELEASE_DONE_LAST; done++)
        list_release(name, latencies[l], first, first + 1, done, lba);
  settle();
  release_stop(name, model.msix_checked - messages_before, model.msix_late - late_before);
endtask

task automatic run_listcqe_test(string name, output bit found);
  found = 1;
  case (name)
    "list_release_meeting": test_list_release_meeting();
    "list_release_sweep": test_list_release_sweep();
    default: found = 0;
  endcase
endtask
