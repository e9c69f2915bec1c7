// SGL Reads held until their first list line: fast back end, list errors, disable, full hold

task automatic hold_watch_check(string name);
  expect_true(hold_early == 0, $sformatf(
              "%s: %0d held Reads reached the back end before their first lines", name, hold_early
              ));
endtask

// ---------------------------------------------------------------------
// SGL Reads of every shape
// ---------------------------------------------------------------------
// Blocks and bit buckets that add up to bytes. Buckets are dword multiples.
function automatic void read_pieces(nd_cmd c, int unsigned bytes, bit buckets,
                                    ref bit [127:0] descs[$]);
  int unsigned left = bytes;
  while (left > 0) begin
    int unsigned piece = 4 * $urandom_range(1024, 16);
    if (piece > left) piece = left;
    if (buckets && $urandom_range(2, 0) == 0) descs.push_back(sgl_make(SGL_BUCKET, 0, piece));
    else data_blocks(c, piece, piece, $urandom_range(3, 0) == 0 && piece >= 8, descs);
    left -= piece;
  end
endfunction

function automatic nd_cmd sgl_read(int sqid, u64 slba, int unsigned bytes, int shape);
  nd_cmd c = host.new_cmd(sqid, 8'h02);
  bit [127:0] descs[$];
  int places[4] = '{PLACE_PAGE, PLACE_LINE, PLACE_QWORD_LINE, PLACE_CROSS};
  sgl_start(c, slba, bytes);
  case (shape)
    RD_SQE_BLOCK:
    sgl_in_sqe(c, sgl_make(SGL_DATA, take_region(bytes + PAGE) + 4 * $urandom_range(1023, 0), bytes
               ));
    RD_SQE_BUCKET: sgl_in_sqe(c, sgl_make(SGL_BUCKET, 0, bytes));
    RD_LAST_ONLY: begin
      read_pieces(c, bytes, 0, descs);
      sgl_link(c, descs, descs.size(), $urandom_range(1, 0) ? PLACE_QWORD_LINE : PLACE_LINE);
    end
    RD_BUCKETS: begin
      read_pieces(c, bytes, 1, descs);
      sgl_link(c, descs, $urandom_range(6, 2), $urandom_range(4, 0) ? places[$urandom_range(3, 0
               )] : PLACE_QWORD_CROSS);
    end
    default: begin
      read_pieces(c, bytes, 0, descs);
      sgl_link(c, descs, $urandom_range(6, 2), places[shape]);
    end
  endcase
  return c;
endfunction

// transfers of 512 B to 64 KiB, one in ten of 128 KiB
function automatic int unsigned sgl_read_bytes();
  if ($urandom_range(9, 0) == 0) return 131072;
  return 512 * $urandom_range(128, 1);
endfunction

// one command of the fast-back-end mix: SGL Reads of every shape, and PRP
// Reads, Writes and Flushes that are never held
function automatic nd_cmd fast_mix_cmd(int sqid, u64 slba, int draw);
  nd_cmd c;
  if (draw < RD_SHAPES) return sgl_read(sqid, slba, sgl_read_bytes(), draw);
  case (draw - RD_SHAPES)
    0: c = host.new_cmd(sqid, 8'h00);
    1: c = host.new_cmd(sqid, 8'h01);
    default: c = host.new_cmd(sqid, 8'h02);
  endcase
  host.build_rw(c, slba, 512 * $urandom_range(16, 1), 4 * $urandom_range(1023, 0));
  return c;
endfunction

task automatic submit_held(nd_cmd c, bit ring = 1);
  host.submit(c, 0);
  hold_note(c);
  if (ring) host.ring_sq(c.sqid);
endtask

// SGL Reads with the back end sending D2H data as soon as it may, first at
// 1 us host latency with every shape, then with the back end taking one
// command in four cycles while the SQs hold held and other commands mixed.
task automatic test_sgl_read_fast();
  nd_cmd all[$];
  int shape_count[RD_SHAPES];
  u64 expect_bytes = 0;
  int unsigned bytes_before;
  int unsigned qword7 = 0;
  max_cycles = 2_000_000;
  backend.min_latency = 0;
  backend.max_latency = 0;
  backend.d2h_window = NUM_TAGS;
  backend.min_packet_beats = 1;
  backend.max_packet_beats = 128;
  boot();
  create_io_queues(4, 64, 64);
  hold_watch_clear();
  hold_watch = 1;
  bytes_before = model.data_bytes_checked;

  // every shape at 1 us, eight deep on each queue
  host_mem.read_latency = 480;
  host_mem.write_latency = 100;
  for (int q = 1; q <= io_queues; q++)
  fork
    automatic int sqid = q;
    begin
      nd_cmd open[$];
      u64 lba = 64'h1000_0000 + (u64'(sqid) << 20);
      for (int i = 0; i < 3 * RD_SHAPES; i++) begin
        nd_cmd c = sgl_read(sqid, lba, sgl_read_bytes(), i % RD_SHAPES);
        while (open.size() >= 8) begin
          for (int k = open.size() - 1; k >= 0; k--) if (open[k].reaped) open.delete(k);
          @(posedge clk);
        end
        submit_held(c);
        open.push_back(c);
        all.push_back(c);
        shape_count[i%RD_SHAPES]++;
        lba += 256;
      end
    end
  join_none
  wait fork;

  // a back end that takes one command in four cycles, with SQEs arriving
  // faster than that
  foreach (all[i]) host.wait_cmd(all[i], 400000);
  host_mem.read_latency  = 40;
  host_mem.write_latency = 40;
  backend.cmd_ready_pct  = 25;
  for (int q = 1; q <= io_queues; q++) begin
    u64 lba = 64'h2000_0000 + (u64'(q) << 20);
    for (int i = 0; i < 56; i++) begin
      int draw = (i % 2) ? $urandom_range(
          RD_SHAPES + 2, RD_SHAPES
      ) : $urandom_range(
          RD_SHAPES - 1, 0
      );
      nd_cmd c = fast_mix_cmd(q, lba, draw);
      submit_held(c, 0);
      all.push_back(c);
      if (draw < RD_SHAPES) shape_count[draw]++;
      lba += 256;
    end
  end
  for (int q = 1; q <= io_queues; q++) host.ring_sq(q);
  foreach (all[i]) host.wait_cmd(all[i], 400000);
  backend.cmd_ready_pct = 100;
  settle();
  hold_watch = 0;

  foreach (all[i]) begin
    if (all[i].kind == DATA_READ) expect_bytes += data_bytes(all[i]);
    if (is_held_read(all[i]) && all[i].prp1[5:3] == 3'b111) qword7++;
    expect_true(all[i].exp_status == 0 && all[i].got_status == 0, $sformatf(
                "sgl_read_fast: SQ %0d CID %0d status %h, the model predicts %h",
                all[i].sqid,
                all[i].cid,
                all[i].got_status,
                all[i].exp_status
                ));
  end
  $display(
      "sgl_read_fast: %0d commands, %0d held Reads (%0d with SGL1 in the last qword of a line), %0d data bytes",
      all.size(), hold_by_lba.num(), qword7, expect_bytes);
  $display(
      "FIGURE held Reads: %0d at the back end, %0d before their first lines, at most %0d other commands in a row while one was ready",
      hold_sent, hold_early, hold_run_max);
  expect_true(
      hold_sent == hold_by_lba.num(), $sformatf(
      "sgl_read_fast: %0d of %0d held Reads seen at the back end", hold_sent, hold_by_lba.num()));
  expect_true(qword7 > 0, "sgl_read_fast: no SGL1 in the last qword of a line");
  hold_watch_check("sgl_read_fast");
  expect_true(model.data_bytes_checked - bytes_before == expect_bytes, $sformatf(
              "sgl_read_fast: %0d data bytes written, the commands describe %0d",
              model.data_bytes_checked - bytes_before,
              expect_bytes
              ));
endtask

// ---------------------------------------------------------------------
// list errors
// ---------------------------------------------------------------------
// SGL Reads whose first list fetch fails, beside good traffic on both queues
task automatic test_sgl_read_list_slverr();
  nd_cmd failed[$];
  nd_cmd good[$];
  bit [31:0] csts;
  int polls = 0;
  u64 lba = 64'hB0_0000;
  max_cycles = 1_000_000;
  backend.min_latency = 0;
  backend.max_latency = 0;
  backend.d2h_window = NUM_TAGS;
  host_mem.read_latency = 200;
  boot();
  create_io_queues(2, 32, 32);
  hold_watch_clear();
  hold_watch   = 1;

  // the good traffic runs on both queues throughout
  traffic_stop = 0;
  for (int q = 1; q <= io_queues; q++)
  fork
    automatic int sqid = q;
    begin
      nd_cmd open[$];
      u64 next = 64'h1000_0000 + (u64'(sqid) << 20);
      while (!traffic_stop) begin
        for (int k = open.size() - 1; k >= 0; k--) if (open[k].reaped) open.delete(k);
        if (open.size() < 4) begin
          nd_cmd c = fast_mix_cmd(sqid, next, $urandom_range(RD_SHAPES + 2, 0));
          submit_held(c);
          good.push_back(c);
          open.push_back(c);
          next += 256;
        end else begin
          @(posedge clk);
        end
      end
      foreach (open[k]) host.wait_cmd(open[k], 400000);
    end
  join_none

  for (int i = 0; i < 8; i++) begin
    nd_cmd c;
    u64 lines[$];
    bit [1:0] resp = (i % 2) ? 2'b11 : 2'b10;
    int shape = (i < 2) ? RD_SEG_PAGE : (i < 4) ? RD_LAST_ONLY : RD_SEG_QWORD7;
    c = sgl_read(1 + i % 2, lba, 512 * $urandom_range(64, 1), shape);
    first_lines(c, lines);
    // from the sixth on, only the line with the upper half of the first descriptor fails
    if (i >= 6) add_err_range(lines[1], 64, 1, 0, resp);
    else add_err_range(lines[0], 64, 1, 0, resp);
    submit_held(c);
    failed.push_back(c);
    lba += 256;
    repeat ($urandom_range(400, 0)) @(posedge clk);
  end
  foreach (failed[i]) host.wait_cmd(failed[i], 200000);
  traffic_stop = 1;
  wait fork;
  settle();
  hold_watch = 0;
  wait_events();

  foreach (failed[i]) begin
    expect_true(failed[i].exp_status == ST_XFER && failed[i].got_status == ST_XFER, $sformatf(
                "sgl_read_list_slverr: SQ %0d CID %0d status %h, expected %h (model %h)",
                failed[i].sqid,
                failed[i].cid,
                failed[i].got_status,
                ST_XFER,
                failed[i].exp_status
                ));
    expect_true(failed[i].bytes_written == 0, $sformatf(
                "sgl_read_list_slverr: SQ %0d CID %0d wrote %0d data bytes",
                failed[i].sqid,
                failed[i].cid,
                failed[i].bytes_written
                ));
    expect_true(
        cmd_error_event(failed[i], ST_XFER), $sformatf(
        "sgl_read_list_slverr: no error event for SQ %0d CID %0d", failed[i].sqid, failed[i].cid));
  end
  foreach (good[i])
    expect_true(good[i].got_status == 0, $sformatf(
                "sgl_read_list_slverr: good SQ %0d CID %0d status %h",
                good[i].sqid,
                good[i].cid,
                good[i].got_status
                ));
  $display("sgl_read_list_slverr: %0d failing Reads, %0d good commands beside them", failed.size(),
           good.size());
  hold_watch_check("sgl_read_list_slverr");
  err_ranges.delete();

  // A controller reset waits for every tag, so it ends only if the failed
  // Reads gave theirs back.
  host.reaper_on = 0;
  host.bar_write(BAR_CC, host.cc_value & ~32'h1);
  do begin
    repeat (64) @(posedge clk);
    host.bar_read(BAR_CSTS, csts);
    polls++;
  end while (csts[CSTS_RDY_BIT] && polls < 2000);
  expect_true(!csts[CSTS_RDY_BIT], "sgl_read_list_slverr: CSTS.RDY still set, a tag was not freed");
endtask

// ---------------------------------------------------------------------
// controller reset with held Reads
// ---------------------------------------------------------------------
// CC.EN cleared while SGL Reads wait 6,000 cycles for their first list lines.
// They reach the back end after the clear, their data is discarded, and
// CSTS.RDY falls only after their lines, their back end done and every host
// transaction have finished.
task automatic test_sgl_read_cc_disable();
  nd_cmd held[$];
  nd_cmd after[$];
  nd_cmd c;
  bit [31:0] csts;
  int polls = 0;
  u64 disabled_at;
  u64 ready_low_at;
  u64 lba = 64'hD0_0000;
  int shapes[4] = '{RD_SEG_PAGE, RD_SEG_LINE, RD_SEG_QWORD7, RD_LAST_ONLY};
  max_cycles = 1_000_000;
  backend.min_latency = 0;
  backend.max_latency = 0;
  backend.d2h_window = NUM_TAGS;
  host_mem.read_latency = 40;
  host_mem.write_latency = 40;
  host_mem.list_read_latency = 6000;
  boot();
  create_io_queues(3, 32, 32);
  hold_watch_clear();
  hold_watch = 1;

  for (int q = 1; q <= io_queues; q++) begin
    for (int i = 0; i < 4; i++) begin
      c = sgl_read(q, lba, 512 * $urandom_range(64, 1), shapes[i]);
      submit_held(c, 0);
      held.push_back(c);
      lba += 256;
    end
    for (int i = 0; i < 3; i++) begin
      c = host.new_cmd(q, (i == 2) ? 8'h01 : 8'h02);
      host.build_rw(c, lba, 16384, 0);
      host.submit(c, 0);
      lba += 256;
    end
    host.ring_sq(q);
  end
  while (!first_lines_asked(
      held
  ) && polls < 4000) begin
    @(posedge clk);
    polls++;
  end
  expect_true(polls < 4000, "sgl_read_cc_disable: the first list lines were never asked for");
  repeat (100) @(posedge clk);

  foreach (commands[k]) commands[k].lost = 1;
  host.reaper_on = 0;
  model.cqe_forbidden_after = cycle + 16;
  model.forget_interrupts();
  disabled_at = cycle;
  host.bar_write(BAR_CC, host.cc_value & ~32'h1);
  polls = 0;
  do begin
    repeat (64) @(posedge clk);
    host.bar_read(BAR_CSTS, csts);
    polls++;
  end while (csts[CSTS_RDY_BIT] && polls < 4000);
  ready_low_at = cycle;
  expect_true(!csts[CSTS_RDY_BIT], "sgl_read_cc_disable: CSTS.RDY still set");
  expect_true(backend.open_count() == 0,
              "sgl_read_cc_disable: RDY cleared with back end tags open");
  expect_true(host_mem.reads.size() == 0 && host_mem.aw_queue.size() == 0,
              "sgl_read_cc_disable: RDY cleared with host transactions open");
  foreach (held[i]) begin
    u64 back = first_lines_back(held[i]);
    string who = $sformatf("SQ %0d CID %0d", held[i].sqid, held[i].cid);
    expect_true(back != '1 && back > disabled_at && back < ready_low_at, $sformatf(
                "sgl_read_cc_disable: %s first lines back at %0d, disabled at %0d, RDY low by %0d",
                who,
                back,
                disabled_at,
                ready_low_at
                ));
    expect_true(hold_sent_at.exists(held[i].slba) && hold_sent_at[held[i].slba] > disabled_at,
                $sformatf("sgl_read_cc_disable: %s not sent to the back end after the clear", who));
    expect_true(held[i].bytes_written == 0, $sformatf(
                "sgl_read_cc_disable: %s wrote %0d data bytes", who, held[i].bytes_written));
  end
  $display(
      "sgl_read_cc_disable: EN cleared at %0d, RDY read 0 at %0d, %0d held Reads at the back end",
      disabled_at, ready_low_at, hold_sent);
  hold_watch_check("sgl_read_cc_disable");

  // enabled again, the same shapes complete
  model.cqe_forbidden_after = '1;
  forget_all();
  host.forget();
  hold_watch_clear();
  host.reaper_on = 1;
  host_mem.list_read_latency = -1;
  host.enable(32, 0, 0);
  create_io_queues(2, 32, 32);
  for (int i = 0; i < 16; i++) begin
    c = (i % 4 == 3) ? fast_mix_cmd(1 + i % 2, lba, RD_SHAPES + 1) :
        sgl_read(1 + i % 2, lba, 512 * $urandom_range(64, 1), shapes[i%4]);
    submit_held(c);
    after.push_back(c);
    lba += 256;
  end
  foreach (after[i]) host.wait_cmd(after[i]);
  settle();
  hold_watch = 0;
  hold_watch_check("sgl_read_cc_disable");
  foreach (after[i])
    expect_true(after[i].got_status == 0, $sformatf(
                "sgl_read_cc_disable: SQ %0d CID %0d status %h after the enable",
                after[i].sqid,
                after[i].cid,
                after[i].got_status
                ));
endtask

// ---------------------------------------------------------------------
// more held Reads than hold entries
// ---------------------------------------------------------------------
// Twelve Reads more than the hold entries, on one SQ with list reads of 3,000
// cycles, and among the later ones SGL1s that fail at load (a Last Segment of
// length 0, and a Segment at an address that is not qword aligned), which wait
// for an entry like any other. A controller reset at the end waits for every
// tag, so a Read left in an entry shows as a hang.
task automatic test_sgl_hold_full();
  int entries = (NUM_TAGS < 32) ? NUM_TAGS : 32;
  int count = entries + 12;
  int shapes[4] = '{RD_SEG_PAGE, RD_SEG_LINE, RD_SEG_QWORD7, RD_LAST_ONLY};
  nd_cmd list[$];
  bit [14:0] expected[$];
  nd_cmd c;
  bit [31:0] csts;
  int polls = 0;
  u64 lba = 64'hE0_0000;
  max_cycles = 1_000_000;
  backend.min_latency = 0;
  backend.max_latency = 0;
  backend.d2h_window = NUM_TAGS;
  host_mem.read_latency = 20;
  host_mem.list_read_latency = 3000;
  boot();
  create_io_queues(2, 128, 128);
  hold_watch_clear();
  hold_watch = 1;

  for (int i = 0; i < count; i++) begin
    if (i == entries + 2) begin
      c = host.new_cmd(1, 8'h02);
      sgl_start(c, lba, 4096);
      sgl_in_sqe(c, sgl_make(SGL_LAST, segment_place(PLACE_PAGE), 0));
      expected.push_back(ST_SGL_COUNT);
    end else if (i == entries + 6) begin
      c = host.new_cmd(1, 8'h02);
      sgl_start(c, lba, 4096);
      sgl_in_sqe(c, sgl_make(SGL_SEGMENT, segment_place(PLACE_PAGE) + 4, 32));
      expected.push_back(ST_SGL_COUNT);
    end else begin
      c = sgl_read(1, lba, 512 * $urandom_range(32, 1), shapes[i%4]);
      expected.push_back(0);
    end
    submit_held(c, 0);
    list.push_back(c);
    lba += 256;
  end
  host.ring_sq(1);

  // PRP Reads and Flushes that dispatch behind the held ones
  for (int i = 0; i < 6; i++) begin
    c = host.new_cmd(io_queues, (i % 3 == 2) ? 8'h00 : 8'h02);
    host.build_rw(c, lba, 4096, 0);
    host.submit(c, 0);
    list.push_back(c);
    expected.push_back(0);
    lba += 256;
  end
  host.ring_sq(io_queues);

  foreach (list[i]) host.wait_cmd(list[i], 100000);
  settle();
  hold_watch = 0;
  foreach (list[i])
    expect_true(list[i].exp_status == expected[i] && list[i].got_status == expected[i], $sformatf(
                "sgl_hold_full: command %0d (SQ %0d CID %0d) status %h, expected %h (model %h)",
                i,
                list[i].sqid,
                list[i].cid,
                list[i].got_status,
                expected[i],
                list[i].exp_status
                ));
  $display("sgl_hold_full: %0d held Reads for %0d entries, %0d at the back end after their lines",
           hold_by_lba.num() + hold_bad_lba.num(), entries, hold_sent - hold_early);
  hold_watch_check("sgl_hold_full");

  host.reaper_on = 0;
  host.bar_write(BAR_CC, host.cc_value & ~32'h1);
  do begin
    repeat (64) @(posedge clk);
    host.bar_read(BAR_CSTS, csts);
    polls++;
  end while (csts[CSTS_RDY_BIT] && polls < 2000);
  expect_true(!csts[CSTS_RDY_BIT], "sgl_hold_full: CSTS.RDY still set, a tag was not freed");
endtask

// ---------------------------------------------------------------------
// dispatch behind held Reads
// ---------------------------------------------------------------------
bit plain_watch;
u64 plain_sent_at[$];  // back end command cycles of commands that are not held

task automatic plain_watch_run();
  while (plain_watch) begin
    bit held;
    @(posedge clk);
    held = hold_by_lba.exists(be_cmd_slba) || hold_bad_lba.exists(be_cmd_slba);
    if (be_cmd_valid && be_cmd_ready && !held) plain_sent_at.push_back(cycle);
  end
endtask

function automatic int fetched_from(int sqid);
  return fetch_sqes.exists(sqid) ? fetch_sqes[sqid] : 0;
endfunction

// A Flush, a Write and a PRP Read on SQ 2 with one doorbell, and the cycles
// from that doorbell to each of them at the back end
task automatic plain_dispatch(ref u64 lba, output u64 took[3], input int limit = 20000);
  bit [7:0] ops[3] = '{8'h00, 8'h01, 8'h02};
  nd_cmd plain[$];
  u64 rung;
  int waited = 0;
  plain_sent_at.delete();
  foreach (ops[k]) begin
    nd_cmd c = host.new_cmd(2, ops[k]);
    host.build_rw(c, (ops[k] == 8'h00) ? 0 : lba, (ops[k] == 8'h00) ? 0 : 4096, 0);
    host.submit(c, 0);
    plain.push_back(c);
    lba += 256;
  end
  rung = cycle;
  host.ring_sq(2);
  while (plain_sent_at.size() < 3 && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  foreach (took[k]) took[k] = (k < plain_sent_at.size()) ? plain_sent_at[k] - rung : '1;
  foreach (plain[k]) host.wait_cmd(plain[k], 100000);
endtask

// SGL Reads on SQ 1 fill every hold entry while their list reads take 3,000
// cycles, and then a Flush, a Write and a PRP Read are rung on SQ 2. They are
// never held, so none of them may wait for a list read: each must reach the
// back end before any held Read has its first lines. Their times on an idle
// controller are printed beside them. The second round has one held Read
// more than the entries.
task automatic test_sgl_hold_dispatch();
  int entries = (NUM_TAGS < 32) ? NUM_TAGS : 32;
  int extra[2] = '{0, 1};
  int shapes[4] = '{RD_SEG_PAGE, RD_SEG_LINE, RD_SEG_QWORD7, RD_LAST_ONLY};
  string names[3] = '{"Flush", "Write", "PRP Read"};
  u64 idle_took[3];
  u64 lba = 64'hF0_0000;
  max_cycles = 1_000_000;
  backend.min_latency = 0;
  backend.max_latency = 0;
  backend.d2h_window = NUM_TAGS;
  host_mem.read_latency = 40;
  host_mem.write_latency = 40;
  host_mem.list_read_latency = 3000;
  boot();
  create_io_queues(2, 128, 128);
  hold_watch_clear();
  hold_watch  = 1;
  plain_watch = 1;
  fork
    plain_watch_run();
  join_none

  // the same three commands on an idle controller
  plain_dispatch(lba, idle_took);
  settle();

  foreach (extra[e]) begin
    nd_cmd held[$];
    u64 took[3];
    u64 first_back = '1;
    int count = entries + extra[e];
    int waited = 0;
    for (int i = 0; i < count; i++) begin
      nd_cmd c = sgl_read(1, lba, 512 * $urandom_range(32, 1), shapes[i%4]);
      submit_held(c, 0);
      held.push_back(c);
      lba += 256;
    end
    clear_fetch_log();
    fetch_watch = 1;
    host.ring_sq(1);
    while (fetched_from(
        1
    ) < count && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    fetch_watch = 0;
    expect_true(waited < 2000, $sformatf("sgl_hold_dispatch: %0d held Reads not fetched", count));
    repeat (200) @(posedge clk);

    plain_dispatch(lba, took);
    foreach (held[i]) begin
      u64 back = first_lines_back(held[i]);
      if (back < first_back) first_back = back;
    end
    foreach (took[k]) begin
      $display(
          "FIGURE sgl_hold_dispatch: %s with %0d held Reads for %0d entries at the back end %0d cycles after its doorbell, %0d on an idle controller",
          names[k], count, entries, took[k], idle_took[k]);
      expect_true(k < plain_sent_at.size() && plain_sent_at[k] < first_back, $sformatf(
                  "sgl_hold_dispatch: %s behind %0d held Reads at the back end %0d cycles after its doorbell, after a first list line came back at %0d",
                  names[k],
                  count,
                  took[k],
                  first_back
                  ));
    end
    foreach (held[i]) host.wait_cmd(held[i], 100000);
    settle();
  end
  plain_watch = 0;
  hold_watch  = 0;
  hold_watch_check("sgl_hold_dispatch");
endtask

// One 128 KiB Write after idle whose SGL is eleven Segments of three 4 KiB
// blocks, each Segment at the start of its own page. nd_rdma starts it as
// soon as its pointer is loaded, so nothing of its list is read ahead, and
// the requirements still ask that its data never wait on a list fetch.
task automatic test_sgl_write_cold();
  nd_cmd c;
  bit [127:0] descs[$];
  max_cycles = 400_000;
  host_mem.read_latency = 480;
  host_mem.write_latency = 480;
  backend.min_packet_beats = 128;
  backend.max_packet_beats = 128;
  boot();
  host.create_pair(1, 16, 16);
  list_waits = 0;
  list_chain_waits = 0;
  list_wait_log.delete();
  list_wait_cycles = 0;
  list_later_lines = 0;
  list_answers = 0;
  list_answer_cycles = 0;
  list_answer_max = 0;
  list_first_waits = 0;
  list_first_cmd = null;
  list_watch = 1;

  c = host.new_cmd(1, 8'h01);
  sgl_start(c, random_lba(), 131072);
  data_blocks(c, 131072, PAGE, 0, descs);
  sgl_link(c, descs, 3, PLACE_PAGE);
  host.submit(c);
  settle(200_000);
  list_watch = 0;

  $display(
      "FIGURE cold SGL Write: %0d segment requests waited %0d cycles on a list line (%0d chain-limited), %0d answers",
      list_waits, list_wait_cycles, list_chain_waits, list_answers);
  if (list_answers == 0) fail("sgl_write_cold: no segment answer was seen");
  if (!c.cqe_seen) fail("sgl_write_cold: the Write did not complete");
  if (list_waits != 0)
    fail($sformatf("sgl_write_cold: %0d segment requests waited on a list line", list_waits));
endtask
