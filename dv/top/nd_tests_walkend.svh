// Ends of walks while every I/O tag holds a Read waiting for its first line

localparam int WALK_END_SQS = 8;
localparam int WALK_END_SQ_ENTRIES = 130;
localparam int WALK_END_LIST_CYCLES = 6000;

// Eight SQs of 130 entries are filled with 512-byte SGL Reads before a
// single doorbell each, and every list line asked for in that phase comes
// back 6,000 cycles after its read. The I/O tags (NUM_TAGS - R by the
// interface specification, section Back end command) must all hold such a
// Read before the first line is back. The later lines come back at the
// normal latency, and every Read must complete with the status and data the
// model predicts while the walks of other tags end around it.
task automatic test_walk_end_all_tags();
  localparam string NAME = "walk_end_all_tags";
  int unsigned pool = NUM_TAGS - ((NUM_TAGS / 128 > 1) ? NUM_TAGS / 128 : 1);
  nd_cmd held[$];
  int unsigned reached;
  int waited = 0;
  u64 rung;
  max_cycles = 3_000_000;
  backend.min_latency = 0;
  backend.max_latency = 0;
  backend.d2h_window = NUM_TAGS;
  host_mem.read_latency = 40;
  host_mem.write_latency = 40;
  boot();
  create_io_queues(WALK_END_SQS, WALK_END_SQ_ENTRIES, WALK_END_SQ_ENTRIES);
  hold_watch_clear();
  hold_watch = 1;

  // every slot of every SQ, one doorbell per SQ
  host_mem.list_read_latency = WALK_END_LIST_CYCLES;
  for (int q = 1; q <= io_queues; q++) begin
    for (int i = 0; i < WALK_END_SQ_ENTRIES - 1; i++) begin
      nd_cmd c = sgl_read(q, hold_lba(), 512, hold_shapes[(q+i)%4]);
      submit_held(c, 0);
      held.push_back(c);
    end
  end
  rung = cycle;
  for (int q = 1; q <= io_queues; q++) host.ring_sq(q);

  // every I/O tag taken before the first line is back
  while (tags_held() < pool && list_line_back.num() == 0 &&
         waited < WALK_END_LIST_CYCLES + 1000) begin
    @(posedge clk);
    waited++;
  end
  reached = tags_held();
  $display(
      "FIGURE %s: %0d of %0d I/O tags held %0d cycles after the doorbells, %0d list lines back",
      NAME, reached, pool, cycle - rung, list_line_back.num());
  expect_true(
      reached == pool && list_line_back.num() == 0, $sformatf(
      "%s: %0d of %0d I/O tags held Reads before the first list line came back", NAME, reached, pool
      ));

  // the lines asked for from here on come back at once
  host_mem.list_read_latency = -1;
  foreach (held[i]) host.wait_cmd(held[i], 1_000_000);
  settle(400000);
  expect_true(hold_sent == held.size(), $sformatf(
              "%s: %0d of %0d held Reads seen at the back end", NAME, hold_sent, held.size()));
  check_completed(NAME, held);
  hold_watch_check(NAME);
  hold_watch = 0;
endtask

task automatic run_walkend_test(string name, output bit found);
  found = 1;
  case (name)
    "walk_end_all_tags": test_walk_end_all_tags();
    default: found = 0;
  endcase
endtask
