// Data-less ends: Reads whose data ends in a bit bucket, and firmware transfers

localparam int BUCKET_CQE_BOUND = 8;
localparam int BUCKET_SHOWN = 20;
localparam int BUCKET_RANDOM_SQS = 8;
localparam int BUCKET_RANDOM_COUNT = 40;
localparam int unsigned BUCKET_HOLD_CYCLES = 1000;

int unsigned bucket_meetings;
int unsigned bucket_reads;
int unsigned bucket_tail_reads;
int unsigned bucket_late;
int bucket_worst;
string bucket_worst_case;

// A 1 KiB Read whose SGL1 is a Last Segment of 32 bytes: a 512-byte data
// block on a 512-byte boundary, so one data write burst, then a 512-byte bit
// bucket. Without the bucket the Last Segment holds one 1 KiB data block.
function automatic nd_cmd bucket_read(int sqid, u64 slba, bit bucket);
  nd_cmd c = host.new_cmd(sqid, 8'h02);
  bit [127:0] descs[$];
  u64 page = host.alloc_page();
  c.alloc.push_back(page);
  sgl_start(c, slba, 1024);
  if (bucket) begin
    descs.push_back(sgl_make(SGL_DATA, page + 512 * $urandom_range(7, 0), 512));
    descs.push_back(sgl_make(SGL_BUCKET, 0, 512));
  end else begin
    descs.push_back(sgl_make(SGL_DATA, page + 512 * $urandom_range(6, 0), 1024));
  end
  sgl_link(c, descs, 2, PLACE_PAGE);
  return c;
endfunction

// The bound of a CQE address starts at the latest of the last data response,
// the cycle after a list read taken before the CQE address, and the first
// cycle without a data response from the pass point of a final bucket.
function automatic longint bucket_cqe_latency(nd_cmd c, output u64 from);
  from = c.last_b_cycle;
  foreach (c.list_taken[i])
  if (c.list_taken[i] < c.cqe_start && c.list_taken[i] + 1 > from) from = c.list_taken[i] + 1;
  if (model.bucket_passed(c) > from) from = model.bucket_passed(c);
  return longint'(c.cqe_start) - longint'(from);
endfunction

// a final bucket whose pass point came before the CQE address
function automatic bit bucket_timed(nd_cmd c);
  return model.ends_in_bucket(c) && model.bucket_pass.exists(c) &&
      model.bucket_pass[c] < c.cqe_start;
endfunction

task automatic bucket_count_clear();
  bucket_meetings = 0;
  bucket_reads = 0;
  bucket_tail_reads = 0;
  bucket_late = 0;
  bucket_worst = 0;
  bucket_worst_case = "";
endtask

task automatic bucket_pairs(int count);
  for (int q = 1; q <= count; q++) host.create_pair(q, 16, 16, 0);
  io_queues = count;
  while (!model.idle()) @(posedge clk);
  repeat (200) @(posedge clk);
  model.stat_cqe_aw.clear();
endtask

// ---------------------------------------------------------------------
// responses in consecutive cycles
// ---------------------------------------------------------------------
// One Read on each SQ, with or without a bucket as buckets[q - 1] says. Each
// Read comes to the back end as one packet per 512 bytes, and the host holds
// every data response until all the data writes are out, every done is in
// and every bucket has its pass point, which here is the end of its quiet
// window. The responses then come in consecutive cycles in issue order, so
// every bound starts at the Read's own last data response.
task automatic bucket_meeting(string name, int write_latency, bit buckets[$], ref u64 lba);
  nd_cmd reads[$];
  bit rung[int];
  int held = 0;
  int waited = 0;
  int worst = 0;
  int passed;
  u64 response;
  u64 first_b = '1;
  string took = "";
  string what;
  host_mem.write_latency = write_latency;
  backend.min_latency = 4;
  backend.max_latency = 4;
  backend.min_packet_beats = 16;
  backend.max_packet_beats = 16;

  foreach (buckets[i]) begin
    nd_cmd c = bucket_read(i + 1, lba + 8 * i, buckets[i]);
    host.submit(c, 0);
    reads.push_back(c);
  end
  foreach (reads[i])
    if (!rung.exists(reads[i].local_sqid)) begin
      host.ring_sq(reads[i].local_sqid);
      rung[reads[i].local_sqid] = 1;
    end

  // data written, dones in, buckets dropped
  while (waited < 5000) begin
    int ready = 0;
    foreach (reads[i])
    if (be_done_cycle_by_lba.exists(
            reads[i].slba
        ) && reads[i].bytes_written == data_bytes(
            reads[i]
        ) && reads[i].writes_open > 0)
      ready++;
    if (ready == reads.size()) break;
    @(posedge clk);
    waited++;
  end
  expect_true(waited < 5000, {name, ": the Reads' data and dones did not arrive"});
  waited = 0;
  do begin
    passed = 0;
    foreach (reads[i]) if (!buckets[i] || model.bucket_pass.exists(reads[i])) passed++;
    if (passed < reads.size()) @(posedge clk);
    waited++;
  end while (passed < reads.size() && waited < 2000);
  expect_true(passed == reads.size(), $sformatf(
              "%s: %0d of %0d Reads ending in a bucket without a pass point",
              name,
              reads.size() - passed,
              reads.size()
              ));

  response = cycle + 20;
  foreach (host_mem.b_queue[i])
    if (host_mem.b_queue[i].id == WID_WDMA) begin
      host_mem.b_queue[i].due = response + held;
      held++;
    end
  backend.min_packet_beats = 1;
  backend.max_packet_beats = 128;
  foreach (reads[i]) host.wait_cmd(reads[i], 20000);
  waited = 0;
  while (!model.idle() && waited < 2000) begin
    @(posedge clk);
    waited++;
  end

  // every Read against its own bound
  foreach (reads[i])
    if (reads[i].any_b && reads[i].last_b_cycle < first_b) first_b = reads[i].last_b_cycle;
  foreach (reads[i]) begin
    u64 from;
    longint latency = bucket_cqe_latency(reads[i], from);
    if (!reads[i].cqe_seen || !reads[i].any_b) latency = BUCKET_CQE_BOUND + 1;
    if (i == 0 || latency > worst) worst = latency;
    if (latency > BUCKET_CQE_BOUND) bucket_late++;
    bucket_reads++;
    if (buckets[i]) bucket_tail_reads++;
    took = {
      took,
      $sformatf(
          " SQ %0d%s %0d (B +%0d)",
          reads[i].local_sqid,
          buckets[i] ? " bucket" : "",
          latency,
          reads[i].last_b_cycle - first_b
      )
    };
  end
  what = $sformatf(
      "write latency %0d, %0d data responses from %0d, CQE addresses after their bound:%s",
      write_latency,
      held,
      first_b,
      took
  );
  bucket_meetings++;
  if (bucket_meetings == 1 || worst > bucket_worst) begin
    bucket_worst = worst;
    bucket_worst_case = what;
  end
  if (worst > BUCKET_CQE_BOUND && bucket_late <= BUCKET_SHOWN)
    $display("%s: late meeting, %s", name, what);
  lba += 256;
endtask

task automatic bucket_meeting_checks(string name, int unsigned bucket_timed_before);
  $display(
      "FIGURE %s: worst %0d cycles from a Read's last data B to its CQE address over %0d meetings (%0d Reads, %0d ending in a bucket), %0d over %0d",
      name, bucket_worst, bucket_meetings, bucket_reads, bucket_tail_reads, bucket_late,
      BUCKET_CQE_BOUND);
  $display("FIGURE %s worst case: %s", name, bucket_worst_case);
  expect_true(
      model.stat_cqe_aw.count == bucket_reads &&
                  model.bucket_reads_timed - bucket_timed_before == bucket_tail_reads,
      $sformatf(
      "%s: the model timed %0d CQE addresses of %0d Reads, %0d of %0d ending in a bucket",
      name,
      model.stat_cqe_aw.count,
      bucket_reads,
      model.bucket_reads_timed - bucket_timed_before,
      bucket_tail_reads
      ));
  expect_true(
      bucket_late == 0, $sformatf(
      "%s: %0d of %0d Reads over %0d cycles", name, bucket_late, bucket_reads, BUCKET_CQE_BOUND));
endtask

// Two pairs with interrupts off and a bucket Read on each SQ, four rounds at
// host write latencies of 1 and 3 cycles.
task automatic test_bucket_cqe_pair();
  localparam string NAME = "bucket_cqe_pair";
  int latencies[2] = '{1, 3};
  bit buckets[$] = '{1, 1};
  u64 lba = 64'h51_0000;
  int unsigned timed_before;
  max_cycles = 1_000_000;
  host_mem.hold_data_b = 1;
  boot();
  bucket_pairs(2);
  bucket_count_clear();
  timed_before = model.bucket_reads_timed;
  foreach (latencies[l])
    for (int round = 0; round < 4; round++) bucket_meeting(NAME, latencies[l], buckets, lba);
  host_mem.hold_data_b = 0;
  settle();
  model.report();
  bucket_meeting_checks(NAME, timed_before);
endtask

// Four pairs with interrupts off and one Read on each SQ, every mix of bucket
// Reads and 1 KiB Reads without a bucket that holds a bucket Read, at host
// write latencies of 1 and 3 cycles.
task automatic test_bucket_cqe_mix();
  localparam string NAME = "bucket_cqe_mix";
  int latencies[2] = '{1, 3};
  u64 lba = 64'h52_0000;
  int unsigned timed_before;
  max_cycles = 2_000_000;
  host_mem.hold_data_b = 1;
  boot();
  bucket_pairs(4);
  bucket_count_clear();
  timed_before = model.bucket_reads_timed;
  foreach (latencies[l])
    for (int mix = 1; mix < 16; mix++) begin
      bit buckets[$];
      for (int q = 0; q < 4; q++) buckets.push_back(mix[q]);
      bucket_meeting(NAME, latencies[l], buckets, lba);
    end
  host_mem.hold_data_b = 0;
  settle();
  model.report();
  bucket_meeting_checks(NAME, timed_before);
endtask

// ---------------------------------------------------------------------
// other responses held back
// ---------------------------------------------------------------------
// Read A on SQ 1 ends in a bucket and Read B on SQ 2 has a 1 KiB data block
// in SGL1. The back end sends their D2H data in 512-byte packets in turn, A's
// first, so A's bucket comes between B's two packets and the address of B's
// second write is A's pass point. The host answers A's data write at once
// and holds every later write response for 1,000 cycles. A's CQE address
// must meet its bound long before the held responses are given, since they
// belong to other commands.
task automatic test_bucket_cqe_hold();
  localparam string NAME = "bucket_cqe_hold";
  nd_cmd read_a;
  nd_cmd read_b;
  u64 page;
  u64 from;
  u64 released = '1;
  u64 pass_at = 0;
  string pass_note = "none";
  bit timed_a;
  longint latency;
  int waited = 0;
  int unsigned timed_before;
  bit answered = 0;
  bit built;
  max_cycles = 1_000_000;
  boot();
  bucket_pairs(2);
  timed_before = model.bucket_reads_timed;
  host_mem.write_latency = 1;
  backend.min_latency = 4;
  backend.max_latency = 4;
  backend.min_packet_beats = 16;
  backend.max_packet_beats = 16;
  backend.d2h_in_turn = 1;

  read_a = bucket_read(1, 64'h53_0000, 1);
  read_b = host.new_cmd(2, 8'h02);
  page = host.alloc_page();
  read_b.alloc.push_back(page);
  sgl_start(read_b, 64'h53_0100, 1024);
  sgl_in_sqe(read_b, sgl_make(SGL_DATA, page + 512 * $urandom_range(6, 0), 1024));
  backend.hold_lba[read_b.slba] = 1;
  host_mem.hold_data_b = 1;
  host.submit(read_a);
  host.submit(read_b);

  // B's packets wait until A's first has started
  while (!(backend.d2h_open != null && backend.d2h_open.slba == read_a.slba) && waited < 5000) begin
    @(posedge clk);
    waited++;
  end
  expect_true(waited < 5000, {NAME, ": Read A sent no D2H data"});
  backend.hold_lba.delete(read_b.slba);

  // A's data response at once, every later one 1,000 cycles after its write
  waited = 0;
  while (!(read_a.cqe_seen && read_b.cqe_seen) && waited < 20000) begin
    foreach (host_mem.b_queue[i])
    if (host_mem.b_queue[i].id == WID_WDMA && host_mem.b_queue[i].due == '1) begin
      if (!answered) host_mem.b_queue[i].due = cycle;
      else begin
        host_mem.b_queue[i].due = cycle + BUCKET_HOLD_CYCLES;
        if (host_mem.b_queue[i].due < released) released = host_mem.b_queue[i].due;
      end
      answered = 1;
    end
    if (answered) host_mem.write_latency = BUCKET_HOLD_CYCLES;
    @(posedge clk);
    waited++;
  end
  host.wait_cmd(read_a, 20000);
  host.wait_cmd(read_b, 20000);
  host_mem.hold_data_b = 0;
  host_mem.write_latency = 20;
  backend.d2h_in_turn = 0;
  backend.min_packet_beats = 1;
  backend.max_packet_beats = 128;
  settle();
  model.report();

  latency = bucket_cqe_latency(read_a, from);
  timed_a = bucket_timed(read_a);
  if (model.bucket_pass.exists(read_a)) begin
    pass_at   = model.bucket_pass[read_a];
    pass_note = $sformatf("at %0d", pass_at);
    if (model.bucket_pass_quiet.exists(read_a)) pass_note = "after a quiet window";
  end
  $display(
      "FIGURE %s: Read A data B at %0d, last D2H beat at %0d, pass point at %0d, CQE address at %0d, %0d cycles from its bound at %0d; held responses given from %0d",
      NAME, read_a.last_b_cycle, be_d2h_end_by_lba[read_a.slba], pass_at, read_a.cqe_start,
      latency, from, released);
  // A's bucket between B's packets, A's response alone answered at once
  built = read_a.any_b && read_b.any_b && released != '1 && read_a.last_b_cycle < released &&
      read_b.last_b_cycle >= released && be_d2h_end_by_lba.exists(read_a.slba) &&
      be_d2h_end_by_lba.exists(read_b.slba) &&
      be_d2h_end_by_lba[read_a.slba] < be_d2h_end_by_lba[read_b.slba] &&
      model.bucket_pass.exists(read_a) && !model.bucket_pass_quiet.exists(read_a);
  expect_true(built, $sformatf(
              "%s: the case was not built (data B of A at %0d and of B at %0d, held responses from %0d, pass point of A %0s)",
              NAME,
              read_a.last_b_cycle,
              read_b.last_b_cycle,
              released,
              pass_note
              ));
  // the model times A only when its pass point comes before its CQE address
  expect_true(model.bucket_reads_timed - timed_before == timed_a, $sformatf(
              "%s: the model timed %0d CQE addresses of Reads ending in a bucket, %0d expected",
              NAME,
              model.bucket_reads_timed - timed_before,
              timed_a
              ));
  expect_true(read_a.cqe_seen && latency <= BUCKET_CQE_BOUND && read_a.cqe_start < released,
              $sformatf(
              "%s: CQE address of Read A %0d cycles from its bound, at %0d with held responses given from %0d",
              NAME,
              latency,
              read_a.cqe_start,
              released
              ));
endtask

// ---------------------------------------------------------------------
// random traffic
// ---------------------------------------------------------------------
// An SGL of data blocks and bit buckets in one to three segments. A Read's
// buckets take their share of the transfer, and it ends in one when tail is
// set. A Write skips its buckets, so they come on top of its blocks.
function automatic void bucket_random_sgl(nd_cmd c, u64 slba, int unsigned bytes, bit tail);
  bit [127:0] descs[$];
  int unsigned left = bytes;
  bit is_read = (c.opcode == 8'h02);
  int places[3] = '{PLACE_PAGE, PLACE_LINE, PLACE_CROSS};
  sgl_start(c, slba, bytes);
  while (left > 0) begin
    int unsigned piece = 4 * $urandom_range(512, 16);
    bit bucket;
    if (piece > left) piece = left;
    bucket = is_read && descs.size() > 0 && $urandom_range(2, 0) == 0;
    if (is_read && piece == left) bucket = tail;
    if (!is_read && $urandom_range(3, 0) == 0)
      descs.push_back(sgl_make(SGL_BUCKET, 0, 4 * $urandom_range(128, 1)));
    if (bucket) descs.push_back(sgl_make(SGL_BUCKET, 0, piece));
    else data_blocks(c, piece, piece, $urandom_range(3, 0) == 0 && piece >= 8, descs);
    left -= piece;
  end
  if (!is_read && $urandom_range(3, 0) == 0)
    descs.push_back(sgl_make(SGL_BUCKET, 0, 4 * $urandom_range(128, 1)));
  sgl_link(c, descs, $urandom_range(descs.size(), (descs.size() + 2) / 3), places[$urandom_range(
           2, 0)]);
endfunction

task automatic bucket_random_queue(int sqid, ref nd_cmd all[$]);
  nd_cmd open[$];
  int unsigned issued = 0;
  while (issued < BUCKET_RANDOM_COUNT) begin
    for (int i = open.size() - 1; i >= 0; i--) if (open[i].reaped) open.delete(i);
    if (open.size() < 4) begin
      int draw = $urandom_range(9, 0);
      bit [7:0] op = (draw == 0) ? 8'h00 : (draw < 7) ? 8'h02 : 8'h01;
      int unsigned bytes = 512 * $urandom_range(16, 1);
      nd_cmd c = host.new_cmd(sqid, op);
      if (op == 8'h00) host.build_rw(c, random_lba(), 0, 0);
      else if ($urandom_range(4, 0) < 2) host.build_rw(c, random_lba(), bytes, random_offset());
      else bucket_random_sgl(c, random_lba(), bytes, $urandom_range(1, 0));
      host.submit(c);
      open.push_back(c);
      all.push_back(c);
      issued++;
    end else begin
      @(posedge clk);
    end
  end
endtask

// Eight pairs, each CQ with interrupts on or off at random, PRP and SGL Reads
// and Writes with buckets and Flushes, four deep on each SQ. The host takes
// every write at once and every CQ has room, so the model's bound holds for
// every CQE whose last event is a data response or the pass point of a
// bucket. The test counts the bucket Reads itself as well.
task automatic test_bucket_cqe_random();
  localparam string NAME = "bucket_cqe_random";
  nd_cmd all[$];
  int unsigned timed_before;
  int unsigned tails = 0;
  int unsigned counted = 0;
  int unsigned late = 0;
  int unsigned interrupts = 0;
  int worst = 0;
  string worst_case = "none";
  max_cycles = 3_000_000;
  boot();
  for (int q = 1; q <= BUCKET_RANDOM_SQS; q++) begin
    bit ien = $urandom_range(1, 0);
    host.create_pair(q, 16, 64, ien);
    interrupts += ien;
  end
  io_queues = BUCKET_RANDOM_SQS;
  while (!model.idle()) @(posedge clk);
  repeat (200) @(posedge clk);
  model.stat_cqe_aw.clear();
  timed_before = model.bucket_reads_timed;
  host_mem.read_latency = $urandom_range(200, 20);
  host_mem.write_latency = $urandom_range(40, 1);
  backend.max_packet_beats = $urandom_range(128, 4);
  backend.d2h_window = $urandom_range(1, 0) ? NUM_TAGS : $urandom_range(8, 1);

  for (int q = 1; q <= BUCKET_RANDOM_SQS; q++)
  fork
    automatic int sqid = q;
    bucket_random_queue(sqid, all);
  join_none
  wait fork;
  foreach (all[i]) host.wait_cmd(all[i], 100000);
  settle();
  model.report();

  // Reads that end in a bucket, timed where the pass point came before the
  // CQE address and the done before the start of the bound
  foreach (all[i]) begin
    nd_cmd c = all[i];
    u64 from;
    u64 data_end;
    longint latency;
    if (!model.ends_in_bucket(c)) continue;
    tails++;
    if (!bucket_timed(c) || c.got_status != 0) continue;
    latency  = bucket_cqe_latency(c, from);
    data_end = c.last_b_cycle;
    if (model.bucket_passed(c) > data_end) data_end = model.bucket_passed(c);
    if (be_done_cycle_by_lba[c.slba] >= data_end) continue;
    counted++;
    if (latency > worst || counted == 1) begin
      worst = latency;
      worst_case = $sformatf(
          "SQ %0d CID %0d, data B at %0d, last D2H beat at %0d, pass point at %0d, CQE address at %0d",
          c.sqid,
          c.cid,
          c.last_b_cycle,
          be_d2h_end_by_lba[c.slba],
          model.bucket_pass[c],
          c.cqe_start
      );
    end
    if (latency > BUCKET_CQE_BOUND) late++;
  end
  $display(
      "FIGURE %s: %0d commands, %0d CQs with interrupts, %0d Reads ending in a bucket, %0d timed by the test and %0d by the model, worst %0d cycles (%s), %0d over %0d",
      NAME, all.size(), interrupts, tails, counted, model.bucket_reads_timed - timed_before, worst,
      worst_case, late, BUCKET_CQE_BOUND);
  $display(
      "random: write latency %0d, read latency %0d, D2H window %0d, packets of up to %0d beats",
      host_mem.write_latency, host_mem.read_latency, backend.d2h_window, backend.max_packet_beats);
  foreach (all[i])
    expect_true(all[i].reaped && all[i].got_status == all[i].exp_status, $sformatf(
                "%s: SQ %0d CID %0d status %h, the model predicts %h",
                NAME,
                all[i].sqid,
                all[i].cid,
                all[i].got_status,
                all[i].exp_status
                ));
  expect_true(counted >= 20 && model.bucket_reads_timed - timed_before == counted, $sformatf(
              "%s: %0d Reads ending in a bucket timed by the test and %0d by the model, at least 20 needed",
              NAME,
              counted,
              model.bucket_reads_timed - timed_before
              ));
  expect_true(late == 0, $sformatf(
              "%s: %0d of %0d Reads ending in a bucket over %0d cycles",
              NAME,
              late,
              counted,
              BUCKET_CQE_BOUND
              ));
endtask

// ---------------------------------------------------------------------
// a list read held behind another read address
// ---------------------------------------------------------------------
localparam int AR_HOLD_FIRST_LINE = 300;
localparam int AR_HOLD_CYCLES = 600;

// Read A on SQ 1 is 1 KiB with a Segment in SGL1: a 512-byte data block, then
// a Last Segment on another page with a 512-byte bucket. Read C on SQ 2 is
// 512 bytes in PRP1, and the back end holds its data until A's last D2H beat.
// The host answers A's first list line after 300 cycles. Just before that, a
// Flush on SQ 2 puts an SQE fetch on AR, and the host holds every read
// address from then until 600 cycles after A's last D2H beat. The read of the
// bucket's line waits behind the SQE fetch, so A's window is not quiet and
// its pass point is the address of C's first data write, which comes only
// once the block has passed over the bucket.
task automatic test_bucket_cqe_ar_hold();
  localparam string NAME = "bucket_cqe_ar_hold";
  nd_cmd read;
  nd_cmd later;
  nd_cmd flush;
  bit [127:0] descs[$];
  u64 page;
  u64 first_taken = 0;
  u64 sqe_ar = 0;
  u64 second_taken = 0;
  u64 later_aw = 0;
  u64 last_beat;
  u64 pass_at = 0;
  u64 from;
  longint latency;
  int unsigned timed_before;
  bit ended = 0;
  bit built;
  max_cycles = 200_000;
  boot();
  bucket_pairs(2);
  timed_before = model.bucket_reads_timed;
  host_mem.write_latency = 1;

  read = host.new_cmd(1, 8'h02);
  page = host.alloc_page();
  read.alloc.push_back(page);
  sgl_start(read, 64'h54_0000, 1024);
  descs.push_back(sgl_make(SGL_DATA, page, 512));
  descs.push_back(sgl_make(SGL_BUCKET, 0, 512));
  sgl_link(read, descs, 1, PLACE_PAGE);
  host_mem.list_line_latency[read.prp1&~u64'(63)] = AR_HOLD_FIRST_LINE;
  later = host.new_cmd(2, 8'h02);
  host.build_rw(later, 64'h54_0800, 512, 0);
  backend.hold_lba[later.slba] = 1;
  flush = host.new_cmd(2, 8'h00);
  host.build_rw(flush, 64'h54_1000, 0, 0);
  fork
    begin
      while (later_aw == 0) begin
        @(posedge clk);
        if (host_arvalid && host_arready && host_arid[7:6] == RID_SRC_PTRWALK) begin
          if (first_taken == 0) first_taken = cycle;
          else if (second_taken == 0) second_taken = cycle;
        end
        if (host_arvalid && host_arid[7:6] == RID_SRC_SQFETCH && first_taken != 0 && sqe_ar == 0)
          sqe_ar = cycle;
        if (host_awvalid && host_awid == WID_WDMA && host_awaddr >= later.prp1 &&
            host_awaddr < later.prp1 + 512)
          later_aw = cycle;
      end
    end
  join_none
  host.submit(read);
  host.submit(later);
  while (first_taken == 0 && cycle < max_cycles / 2) @(posedge clk);

  // the SQE fetch of the Flush held on AR from before the first line returns
  while (cycle < first_taken + AR_HOLD_FIRST_LINE - 60) @(posedge clk);
  host_mem.ar_ready_pct = 0;
  host.submit(flush);
  while (!ended && cycle < first_taken + 10 * AR_HOLD_CYCLES) begin
    @(posedge clk);
    ended = be_d2h_end_by_lba.exists(read.slba);
  end
  last_beat = be_d2h_end_by_lba.exists(read.slba) ? be_d2h_end_by_lba[read.slba] : cycle;
  backend.hold_lba.delete(later.slba);
  while (cycle < last_beat + AR_HOLD_CYCLES) @(posedge clk);
  host_mem.ar_ready_pct = 100;
  host.wait_cmd(read);
  host.wait_cmd(later);
  host.wait_cmd(flush);
  settle();
  model.report();

  latency = bucket_cqe_latency(read, from);
  if (model.bucket_pass.exists(read)) pass_at = model.bucket_pass[read];
  $display(
      "FIGURE %s: first line taken at %0d, SQE fetch on AR from %0d, last D2H beat at %0d, read of the bucket's line taken at %0d, data B at %0d, Read C's first data address at %0d, pass point at %0d, CQE address at %0d, %0d cycles from its bound at %0d",
      NAME, first_taken, sqe_ar, last_beat, second_taken, read.last_b_cycle, later_aw, pass_at,
      read.cqe_start, latency, from);
  // the SQE fetch held over the whole window, so the pass point is C's address
  built = sqe_ar != 0 && sqe_ar < first_taken + AR_HOLD_FIRST_LINE && second_taken > sqe_ar &&
      second_taken >= last_beat + AR_HOLD_CYCLES && model.bucket_pass.exists(read) &&
      !model.bucket_pass_quiet.exists(read) && pass_at == later_aw && pass_at > second_taken;
  expect_true(built, $sformatf("%s: the case was not built", NAME));
  expect_true(read.cqe_seen && read.cqe_start > second_taken, $sformatf(
              "%s: CQE address at %0d, before the host took the list read at %0d",
              NAME,
              read.cqe_start,
              second_taken
              ));
  expect_true(read.cqe_seen && latency <= BUCKET_CQE_BOUND, $sformatf(
              "%s: CQE address %0d cycles from the bound at %0d", NAME, latency, from));
  // the model times A only when its pass point comes before its CQE address
  expect_true(model.bucket_reads_timed - timed_before == bucket_timed(read), $sformatf(
              "%s: the model timed %0d CQE addresses of Reads ending in a bucket, %0d expected",
              NAME,
              model.bucket_reads_timed - timed_before,
              bucket_timed(
                  read
              )
              ));
endtask

// ---------------------------------------------------------------------
// two firmware transfers on one tag
// ---------------------------------------------------------------------
localparam int SAME_TAG_BYTES = 1024;
localparam int SAME_TAG_HOLD = 1000;
localparam int SAME_TAG_TIMEOUT = 20000;

// Firmware holds an Identify and starts T1, 1 KiB device-to-host into the
// command's PRP page, whose write responses the host gives 1,000 cycles
// late. It starts T2 on the same tag at once, with one Bit Bucket of 1 KiB
// as its SGL, so T2 writes nothing. Both ends must be counted, neither
// before T1's last data response, and the CQE must follow.
task automatic test_fw_xfer_same_tag();
  localparam string NAME = "fw_xfer_same_tag";
  nd_cmd c;
  int tag;
  int unsigned polls = 0;
  u64 t1_started;
  u64 t2_started;
  u64 unchanged_at = 0;
  u64 first_end = 0;
  u64 second_end = 0;
  bit [31:0] value;
  bit [31:0] previous;
  bit [31:0] entry;
  bit [31:0] sqe[16];
  bit [127:0] bucket = sgl_make(SGL_BUCKET, 0, SAME_TAG_BYTES);
  logic [15:0] addrs[$];
  logic [31:0] datas[$];
  max_cycles = 200_000;
  boot();

  // the test serves the mailbox from here on
  firmware.enabled = 0;
  repeat (600) @(posedge clk);
  c = host.new_cmd(0, 8'h06);
  c.cdw10 = 1;
  c.kind = DATA_IDENT;
  c.bytes = SAME_TAG_BYTES;
  host.build_prp(c, 0);
  host.submit(c);
  do begin
    repeat (8) @(posedge clk);
    firmware.read(FW_MB_STATUS, value);
  end while (value[5:0] == 0 && cycle < SAME_TAG_TIMEOUT);
  expect_true(value[5:0] == 1, $sformatf("%s: %0d mailbox entries, expected 1", NAME, value[5:0]));
  firmware.read(FW_MB_ENTRY, entry);
  for (int i = 0; i < 16; i++) firmware.read(16'(FW_MB_SQE + 4 * i), sqe[i]);
  firmware.write(FW_MB_POP, 1);
  tag = entry[FW_MB_TAG_LSB+:10];
  expect_true(sqe[0][31:16] == c.cid, $sformatf(
              "%s: mailbox holds CID %0d, expected %0d", NAME, sqe[0][31:16], c.cid));
  for (int offset = 0; offset < SAME_TAG_BYTES; offset += 4) begin
    bit [31:0] word;
    for (int b = 0; b < 4; b++) word[8*b+:8] = pattern_byte(SALT_IDENT + 1, offset + b);
    addrs.push_back(16'(FW_BUF_BASE + offset));
    datas.push_back(word);
  end
  firmware.bus.write_burst(addrs, datas);

  // T1 into the PRP page, T2 into the bucket
  host_mem.write_latency = SAME_TAG_HOLD;
  firmware.read(FW_XFER_STATUS, previous);
  addrs = '{
      FW_XFER_TAG,
      FW_XFER_CTRL,
      FW_XFER_LEN,
      FW_XFER_OFF,
      FW_XFER_DPTR0,
      FW_XFER_DPTR1,
      FW_XFER_DPTR2,
      FW_XFER_DPTR3,
      FW_XFER_START
  };
  datas = '{tag, 1, SAME_TAG_BYTES, 0, sqe[6], sqe[7], sqe[8], sqe[9], 1};
  firmware.bus.write_burst(addrs, datas);
  t1_started = cycle;
  datas = '{
      tag,
      32'h1 | (32'h1 << FW_XFER_PSDT_LSB),
      SAME_TAG_BYTES,
      0,
      bucket[31:0],
      bucket[63:32],
      bucket[95:64],
      bucket[127:96],
      1
  };
  firmware.bus.write_burst(addrs, datas);
  t2_started = cycle;
  fork
    begin
      bit answered = 0;
      while (!answered && cycle < t2_started + SAME_TAG_TIMEOUT) begin
        @(posedge clk);
        answered = c.any_b && c.writes_open == 0;
      end
      host_mem.write_latency = 20;
    end
  join_none

  // both ends counted, the first no earlier than T1's last data response
  forever begin
    u64 issued;
    repeat (8) @(posedge clk);
    issued = cycle;
    firmware.read(FW_XFER_STATUS, value);
    polls++;
    if (first_end == 0 && value[15:0] != previous[15:0]) first_end = issued;
    if (value[15:0] == 16'(previous[15:0] + 2)) begin
      second_end = issued;
      break;
    end
    if (first_end == 0) unchanged_at = issued;
    if (cycle > t2_started + SAME_TAG_TIMEOUT) break;
  end
  $display(
      "FIGURE %s: tag %0d, T1 started by %0d, T2 by %0d, T1's last data B at %0d, status unchanged at %0d, one end seen by %0d, two by %0d (%0d polls)",
      NAME, tag, t1_started, t2_started, c.last_b_cycle, unchanged_at, first_end, second_end,
      polls);
  expect_true(c.any_b && c.bytes_written == SAME_TAG_BYTES, $sformatf(
              "%s: T1 wrote %0d of %0d bytes", NAME, c.bytes_written, SAME_TAG_BYTES));
  expect_true(c.last_b_cycle > t2_started + SAME_TAG_HOLD / 2, $sformatf(
              "%s: T1's last data B at %0d did not wait long after T2 started at %0d",
              NAME,
              c.last_b_cycle,
              t2_started
              ));
  expect_true(second_end != 0, $sformatf(
              "%s: %0d of 2 transfer ends counted %0d cycles after T2 started",
              NAME,
              16'(value[15:0] - previous[15:0]),
              SAME_TAG_TIMEOUT
              ));
  expect_true(first_end == 0 || first_end >= c.last_b_cycle, $sformatf(
              "%s: a transfer end counted by the read at %0d, before T1's last data B at %0d",
              NAME,
              first_end,
              c.last_b_cycle
              ));
  expect_true(!value[FW_XFER_ERR_BIT], $sformatf("%s: FW_XFER_STATUS %h has ERR", NAME, value));
  firmware.read(FW_XFER_LAST, value);
  expect_true(value[9:0] == tag && !value[FW_XFER_LAST_ERR_BIT] && value[FW_XFER_LAST_D2H_BIT],
              $sformatf(
              "%s: FW_XFER_LAST %h, expected tag %0d, device to host, no error", NAME, value, tag));

  firmware.post(tag, 15'h0000);
  firmware.enabled = 1;
  host.wait_cmd(c);
  settle();
  model.report();
endtask

task automatic run_bucketcqe_test(string name, output bit found);
  found = 1;
  case (name)
    "bucket_cqe_pair": test_bucket_cqe_pair();
    "bucket_cqe_mix": test_bucket_cqe_mix();
    "bucket_cqe_hold": test_bucket_cqe_hold();
    "bucket_cqe_random": test_bucket_cqe_random();
    "fw_xfer_same_tag": test_fw_xfer_same_tag();
    "bucket_cqe_ar_hold": test_bucket_cqe_ar_hold();
    default: found = 0;
  endcase
endtask
