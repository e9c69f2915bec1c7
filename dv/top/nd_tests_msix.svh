// MSI-X bounds under Flush bursts, and CQE addresses where three data responses meet two messages

// ---------------------------------------------------------------------
// MSI-X under bursts of Flush completions
// ---------------------------------------------------------------------
localparam int MSIX_FLUSH_CYCLES = 12000;
localparam int unsigned MSIX_FLUSH_DRAIN = 200000;

// The setup of turn_flush_rr with interrupts on. Round robin at AB = 2, one
// AER held by firmware, and one SQ of 1,024 entries per vector kept full of
// Flushes. CQ q is on vector q and coalescing stays off, so the model times
// every message against its bound.
task automatic test_msix_flush(string name, int vectors, int min_done, int max_done,
                               int write_latency);
  nd_cmd aer;
  int open_before;
  int unsigned cqes_before;
  int unsigned messages_before;
  int unsigned late_before;
  int unsigned waited = 0;
  max_cycles = 1_000_000;
  boot();
  set_feature(FID_ARBITRATION, arb_value(2, 0, 0, 0));
  aer = host.new_cmd(0, 8'h0C);
  host.submit(aer);
  while (firmware.aer_held.size() != 1) @(posedge clk);
  for (int q = 1; q <= vectors; q++) begin
    host.create_cq(q, 1024, q, 1);
    host.create_sq(q, 1024, q);
  end
  io_queues = vectors;
  while (!model.idle()) @(posedge clk);
  repeat (200) @(posedge clk);

  // timing starts once the admin traffic has gone
  host_mem.write_latency = write_latency;
  backend.min_latency = min_done;
  backend.max_latency = max_done;
  model.stat_msix_aw.clear();
  model.stat_msix_burst.clear();
  cqes_before = model.cqes_checked;
  messages_before = model.msix_checked;
  late_before = model.msix_late;
  open_before = commands_open;

  turn_fill_stop = 0;
  for (int q = 1; q <= vectors; q++)
  fork
    automatic int sqid = q;
    turn_keep_full(0, sqid, 8'h00, 0);
  join_none
  repeat (MSIX_FLUSH_CYCLES) @(posedge clk);
  turn_fill_stop = 1;
  wait (turn_keepers == 0);
  while (commands_open > open_before && waited < MSIX_FLUSH_DRAIN) begin
    @(posedge clk);
    waited++;
  end
  expect_true(commands_open == open_before, $sformatf(
              "%s: %0d commands still open %0d cycles after the SQs stopped filling",
              name,
              commands_open - open_before,
              MSIX_FLUSH_DRAIN
              ));

  firmware.post(firmware.aer_held.pop_front(), 15'h0000);
  host.wait_cmd(aer);
  settle();
  model.report();
  $display(
      "FIGURE %s: %0d vectors, dones %0d to %0d cycles, host write latency %0d, %0d CQEs, %0d MSI-X, worst %0d cycles at the idle and paced bounds (%0d timed), worst %0d in faster bursts (%0d timed, bound up to %0d), %0d past their bound",
      name, vectors, min_done, max_done, write_latency, model.cqes_checked - cqes_before,
      model.msix_checked - messages_before, model.stat_msix_aw.max_value, model.stat_msix_aw.count,
      model.stat_msix_burst.max_value, model.stat_msix_burst.count, model.stat_msix_burst.target,
      model.msix_late - late_before);
  expect_true(
      model.stat_msix_aw.count + model.stat_msix_burst.count >= 1000, $sformatf(
      "%s: only %0d messages timed", name, model.stat_msix_aw.count + model.stat_msix_burst.count));
endtask

// ---------------------------------------------------------------------
// three data responses in a row against two messages
// ---------------------------------------------------------------------
// Three 512-byte Reads have their data responses held and then released in
// consecutive cycles, while two Flushes on other vectors get their dones from
// 14 cycles before to 4 after the first release. In cqe_meeting_three the
// Reads sit on SQ 1 alone, or on SQs 1, 4 and 5 so that each has a CQ and
// vector of its own.
localparam int TRIO_READS = 3;
localparam int TRIO_FIRST = -14;
localparam int TRIO_LAST = 4;
localparam int TRIO_SHOWN = 20;
localparam int TRIO_CQE_BOUND = 8;

int unsigned trio_count;
int unsigned trio_reads;
int unsigned trio_in_a_row;
int unsigned trio_late;
int unsigned trio_at_nine;
int trio_worst;
string trio_worst_case;

// SQs 1, 4 and 5 as "SQs 1, 4 and 5", and 1, 1 and 1 as "SQ 1"
function automatic string trio_sq_names(int read_sqs[TRIO_READS]);
  int distinct[$];
  string names = "SQs";
  foreach (read_sqs[i]) begin
    bit seen;
    seen = 0;
    foreach (distinct[j]) if (distinct[j] == read_sqs[i]) seen = 1;
    if (!seen) distinct.push_back(read_sqs[i]);
  end
  if (distinct.size() == 1) return $sformatf("SQ %0d", distinct[0]);
  foreach (distinct[i]) begin
    string separator;
    separator = (i == 0) ? " " : (i == distinct.size() - 1) ? " and " : ", ";
    names = {names, separator, $sformatf("%0d", distinct[i])};
  end
  return names;
endfunction

task automatic cqe_trio_meeting(string name, int write_latency, int read_sqs[TRIO_READS],
                                int flush_sqs[2], int offset_a, int offset_b, ref u64 lba);
  bit rung[int];
  nd_cmd reads[TRIO_READS];
  nd_cmd flush_a;
  nd_cmd flush_b;
  int tag_a;
  int tag_b;
  int held = 0;
  int waited = 0;
  int worst = 0;
  u64 response;
  u64 first_b;
  u64 last_b;
  string took = "";
  string sq_names = trio_sq_names(read_sqs);
  string what;
  host_mem.write_latency = write_latency;
  backend.min_latency = 4;
  backend.max_latency = 4;

  // one packet, and so one data write, per Read
  backend.min_packet_beats = 16;
  backend.max_packet_beats = 16;

  // the Reads with data written, responses held and dones given
  foreach (reads[i]) begin
    reads[i] = host.new_cmd(read_sqs[i], 8'h02);
    host.build_rw(reads[i], lba + 8 * i, 512, 0);
    host.submit(reads[i], 0);
  end
  foreach (read_sqs[i])
    if (!rung.exists(read_sqs[i])) begin
      host.ring_sq(read_sqs[i]);
      rung[read_sqs[i]] = 1;
    end
  while (waited < 5000) begin
    int ready = 0;
    foreach (reads[i])
    if (be_done_cycle_by_lba.exists(reads[i].slba) && reads[i].writes_open > 0) ready++;
    if (ready == TRIO_READS) break;
    @(posedge clk);
    waited++;
  end
  expect_true(waited < 5000, {name, ": the Reads' data and dones did not arrive"});

  backend.min_latency = MEET_DONE_FAR;
  backend.max_latency = MEET_DONE_FAR;
  flush_to_backend(flush_sqs[0], -1, flush_a, tag_a);
  flush_to_backend(flush_sqs[1], tag_a, flush_b, tag_b);
  backend.min_latency = 4;
  backend.max_latency = 60;

  // Data responses share one ID and leave in order, so the held ones are
  // released one cycle apart. Dones are due a cycle late, as in cqe_meeting.
  response = cycle + 20;
  foreach (host_mem.b_queue[i])
    if (host_mem.b_queue[i].id == WID_WDMA) begin
      host_mem.b_queue[i].due = response + held;
      held++;
    end
  expect_true(held == TRIO_READS, $sformatf(
              "%s: %0d data responses held for %0d Reads", name, held, TRIO_READS));
  set_done_due(tag_a, u64'(longint'(response) + offset_a + 1));
  set_done_due(tag_b, u64'(longint'(response) + offset_b + 1));
  backend.min_packet_beats = 1;
  backend.max_packet_beats = 128;
  foreach (reads[i]) host.wait_cmd(reads[i], 20000);
  host.wait_cmd(flush_a, 20000);
  host.wait_cmd(flush_b, 20000);
  waited = 0;
  while (!model.idle() && waited < 2000) begin
    @(posedge clk);
    waited++;
  end

  // every Read against its own last data response
  first_b = reads[0].last_b_cycle;
  last_b  = reads[0].last_b_cycle;
  foreach (reads[i]) begin
    if (reads[i].last_b_cycle < first_b) first_b = reads[i].last_b_cycle;
    if (reads[i].last_b_cycle > last_b) last_b = reads[i].last_b_cycle;
  end
  if (last_b == first_b + TRIO_READS - 1) trio_in_a_row++;
  foreach (reads[i]) begin
    int latency = longint'(reads[i].cqe_start) - longint'(reads[i].last_b_cycle);
    if (i == 0 || latency > worst) worst = latency;
    if (latency == 9) trio_at_nine++;
    if (latency > TRIO_CQE_BOUND) trio_late++;
    trio_reads++;
    took = {took, $sformatf(" %0d (B +%0d)", latency, reads[i].last_b_cycle - first_b)};
  end
  what = $sformatf(
      "write latency %0d, Reads on %s, first data B at %0d, Flush A done %0d and Flush B done %0d cycles from it, CQE addresses after their data B:%s",
      write_latency,
      sq_names,
      first_b,
      longint'(backend.done_cycle_by_tag[tag_a]) - longint'(first_b),
      longint'(backend.done_cycle_by_tag[tag_b]) - longint'(first_b),
      took
  );
  trio_count++;
  if (trio_count == 1 || worst > trio_worst) begin
    trio_worst = worst;
    trio_worst_case = what;
  end
  if (worst > TRIO_CQE_BOUND && trio_late <= TRIO_SHOWN) fail({name, ": ", what});
  lba += 256;
endtask

task automatic test_cqe_meeting_three();
  int latencies[2] = '{1, 3};
  int read_sets[2][TRIO_READS] = '{'{1, 1, 1}, '{1, 4, 5}};
  int flush_sqs[2] = '{2, 3};
  u64 lba = 64'h3E_0000;
  max_cycles = 4_000_000;
  host_mem.hold_data_b = 1;
  boot();
  create_io_queues(5, 16, 16);
  model.stat_cqe_aw.clear();
  trio_count = 0;
  trio_reads = 0;
  trio_in_a_row = 0;
  trio_late = 0;
  trio_at_nine = 0;
  foreach (latencies[l])
    for (int spread = 0; spread <= 1; spread++)
      for (int a = TRIO_FIRST; a <= TRIO_LAST; a++)
        for (int b = TRIO_FIRST; b <= TRIO_LAST; b++)
          cqe_trio_meeting("cqe_meeting_three", latencies[l], read_sets[spread], flush_sqs, a, b,
                           lba);
  host_mem.hold_data_b = 0;
  settle();
  model.report();
  $display(
      "FIGURE cqe_meeting_three: worst %0d cycles from a Read's last data B to its CQE address over %0d meetings (%0d Reads, %0d meetings with the three responses in consecutive cycles), %0d at 9, %0d over %0d",
      trio_worst, trio_count, trio_reads, trio_in_a_row, trio_at_nine, trio_late, TRIO_CQE_BOUND);
  $display("FIGURE cqe_meeting_three worst case: %s", trio_worst_case);
  expect_true(model.stat_cqe_aw.count == trio_reads, $sformatf(
              "cqe_meeting_three: the model timed %0d CQE addresses of %0d Reads",
              model.stat_cqe_aw.count,
              trio_reads
              ));
  expect_true(
      trio_late == 0, $sformatf(
      "cqe_meeting_three: %0d of %0d Reads over %0d cycles", trio_late, trio_reads, TRIO_CQE_BOUND
      ));
endtask

task automatic run_msix_test(string name, output bit found);
  found = 1;
  case (name)
    "msix_flush_rr": test_msix_flush(name, 3, 1500, 2500, 0);
    "msix_flush_rr_two": test_msix_flush(name, 2, 1500, 2500, 0);
    "msix_flush_rr_four": test_msix_flush(name, 4, 1500, 2500, 0);
    "msix_flush_rr_short": test_msix_flush(name, 3, 100, 400, 0);
    "msix_flush_rr_slow_b": test_msix_flush(name, 3, 1500, 2500, 3);
    "msix_flush_rr_two_b20": test_msix_flush(name, 2, 1500, 2500, 20);
    "cqe_meeting_three": test_cqe_meeting_three();
    default: found = 0;
  endcase
endtask
