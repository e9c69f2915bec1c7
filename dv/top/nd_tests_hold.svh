// Held SGL Reads in large numbers: every tag, controller reset and SQ deletion

localparam int HOLD_LIST_CYCLES = 8000;
localparam int HOLD_IDLE_MARGIN = 32;
localparam int HOLD_FIRST_LINE_IDS = 16;
localparam int HOLD_LINES_AHEAD = 62;

int hold_shapes[4] = '{RD_SEG_PAGE, RD_SEG_LINE, RD_SEG_QWORD7, RD_LAST_ONLY};
u64 hold_lba_next = 64'h0100_0000;

function automatic u64 hold_lba();
  hold_lba_next += 256;
  return hold_lba_next;
endfunction

// Cycles by which a drain or deletion must end when it finds count held Reads
// waiting for first lines read at list_cycles. Each group of 16 first-line
// reads gets its IDs within the first-line bound of the interface
// specification with L at its maximum, then takes one list read. The last
// 20,000 cycles cover the data, back end dones and host transactions left.
function automatic int unsigned hold_drain_bound(int count, int list_cycles);
  int groups = (count + HOLD_FIRST_LINE_IDS - 1) / HOLD_FIRST_LINE_IDS + 1;
  return groups * (list_cycles + 12 * (HOLD_LINES_AHEAD + 1) + 2 + 64) + 20000;
endfunction

// held Reads of 512 B to 4 KiB dealt at random over the listed SQs, one doorbell each
task automatic submit_spread(int count, int sqs[$], ref nd_cmd held[$]);
  int depth[int];
  foreach (sqs[i]) depth[sqs[i]] = 0;
  for (int i = 0; i < count; i++) begin
    nd_cmd c;
    int sqid = sqs[$urandom_range(sqs.size()-1, 0)];
    while (depth[sqid] >= host.sq_entries[sqid] - 1) sqid = sqs[$urandom_range(sqs.size()-1, 0)];
    c = sgl_read(sqid, hold_lba(), 512 * $urandom_range(8, 1), hold_shapes[i%4]);
    submit_held(c, 0);
    held.push_back(c);
    depth[sqid]++;
  end
  foreach (sqs[i]) if (depth[sqs[i]] > 0) host.ring_sq(sqs[i]);
endtask

// the fast-back-end mix on one SQ, kept at depth until traffic_stop
nd_cmd hold_mix[$];

task automatic hold_traffic(int sqid, int depth, bit wait_open);
  nd_cmd open[$];
  while (!traffic_stop) begin
    for (int k = open.size() - 1; k >= 0; k--) if (open[k].reaped) open.delete(k);
    if (open.size() < depth) begin
      nd_cmd c = fast_mix_cmd(sqid, hold_lba(), $urandom_range(RD_SHAPES + 2, 0));
      submit_held(c);
      hold_mix.push_back(c);
      open.push_back(c);
    end else begin
      @(posedge clk);
    end
  end
  if (wait_open) foreach (open[k]) host.wait_cmd(open[k], 400000);
endtask

function automatic int held_without_lines(nd_cmd held[$]);
  int count = 0;
  foreach (held[i]) if (first_lines_back(held[i]) == '1) count++;
  return count;
endfunction

task automatic check_completed(string name, nd_cmd list[$]);
  foreach (list[i]) begin
    string who = $sformatf("SQ %0d CID %0d", list[i].sqid, list[i].cid);
    expect_true(
        list[i].reaped && list[i].got_status == list[i].exp_status, $sformatf(
        "%s: %s status %h, the model predicts %h", name, who, list[i].got_status, list[i].exp_status
        ));
    if (list[i].kind == DATA_READ && list[i].exp_status == 0)
      expect_true(list[i].bytes_written == data_bytes(list[i]), $sformatf(
                  "%s: %s wrote %0d data bytes, its buffer holds %0d",
                  name,
                  who,
                  list[i].bytes_written,
                  data_bytes(
                      list[i]
                  )
                  ));
  end
endtask

// ---------------------------------------------------------------------
// every tag taken by held Reads
// ---------------------------------------------------------------------
// The I/O tags are counted first with PRP Reads that the back end holds.
// Held Reads for every one of them are then dealt over 15 SQs with list reads
// of 8,000 cycles, and all of them must hold their tags before the first list
// line comes back. In a second round three tags are left free, and a Flush, a
// Write and a PRP Read rung on SQ 2 must reach the back end within their idle
// times and before any list line is back.
task automatic test_sgl_hold_all();
  string names[3] = '{"Flush", "Write", "PRP Read"};
  int sqs[$];
  u64 idle_took[3];
  u64 lba = 64'h00F0_0000;
  int unsigned pool;
  max_cycles = 3_000_000;
  backend.min_latency = 0;
  backend.max_latency = 0;
  backend.d2h_window = NUM_TAGS;
  host_mem.read_latency = 40;
  host_mem.write_latency = 40;
  boot();
  create_io_queues(16, 128, 128);
  for (int q = 1; q <= io_queues; q++) if (q != 2) sqs.push_back(q);
  hold_watch_clear();
  hold_watch  = 1;
  plain_watch = 1;
  fork
    plain_watch_run();
  join_none

  // idle figures of the three commands
  plain_dispatch(lba, idle_took);
  settle();

  // I/O tags
  backend.hold = 1;
  fill_tags(FILL_READS, pool);
  backend.hold = 0;
  settle(400000);
  $display("sgl_hold_all: %0d of %0d tags open to I/O", pool, NUM_TAGS);

  for (int round = 0; round < 2; round++) begin
    nd_cmd held[$];
    u64 took[3];
    u64 rung = cycle;
    u64 first_back = '1;
    int count = (round == 0) ? pool : pool - 3;
    int unsigned held_before = tags_held();
    int unsigned reached = 0;
    u64 line_to_command = 0;
    int waited = 0;
    hold_watch_clear();
    host_mem.list_read_latency = HOLD_LIST_CYCLES;
    submit_spread(count, sqs, held);
    while (tags_held() - held_before < count && list_line_back.num() == 0 &&
           waited < HOLD_LIST_CYCLES + 1000) begin
      @(posedge clk);
      waited++;
    end
    reached = tags_held() - held_before;
    $display(
        "FIGURE sgl_hold_all: %0d of %0d held Reads holding tags %0d cycles after the first doorbell, %0d list lines back",
        reached, count, cycle - rung, list_line_back.num());
    expect_true(reached == count && list_line_back.num() == 0, $sformatf(
                "sgl_hold_all: %0d of %0d held Reads held tags before the first list line came back",
                reached,
                count
                ));

    if (round == 1) begin
      repeat (200) @(posedge clk);
      plain_dispatch(lba, took, 5 * HOLD_LIST_CYCLES);
      foreach (held[i]) begin
        u64 back = first_lines_back(held[i]);
        if (back < first_back) first_back = back;
      end
      foreach (took[k]) begin
        string when = (took[k] == '1) ? $sformatf(
            "not within %0d cycles", 5 * HOLD_LIST_CYCLES
        ) : $sformatf(
            "%0d cycles", took[k]
        );
        $display(
            "FIGURE sgl_hold_all: %s with %0d held Reads at the back end %s after its doorbell, %0d on an idle controller",
            names[k], count, when, idle_took[k]);
        expect_true(
            k < plain_sent_at.size() && plain_sent_at[k] < first_back &&
                        took[k] <= idle_took[k] + HOLD_IDLE_MARGIN,
            $sformatf(
            "sgl_hold_all: %s behind %0d held Reads at the back end %s after its doorbell (idle %0d), first list line back at %0d",
            names[k],
            count,
            when,
            idle_took[k],
            first_back
            ));
      end
    end

    // the lines asked for from here on come back at once
    host_mem.list_read_latency = -1;
    foreach (held[i]) host.wait_cmd(held[i], 1_000_000);
    settle(400000);
    expect_true(hold_sent == count, $sformatf(
                "sgl_hold_all: %0d of %0d held Reads seen at the back end", hold_sent, count));
    foreach (held[i]) begin
      u64 back = first_lines_back(held[i]);
      if (back != '1 && hold_sent_at.exists(
              held[i].slba
          ) && hold_sent_at[held[i].slba] - back > line_to_command)
        line_to_command = hold_sent_at[held[i].slba] - back;
    end
    $display(
        "FIGURE sgl_hold_all: %0d held Reads, at most %0d cycles from first lines to the back end",
        count, line_to_command);
    check_completed("sgl_hold_all", held);
    hold_watch_check("sgl_hold_all");
  end
  plain_watch = 0;
  hold_watch  = 0;
endtask

// ---------------------------------------------------------------------
// controller reset with many held Reads
// ---------------------------------------------------------------------
// SQ 1 holds 96 Reads (40 at small builds) whose list reads take 3,000
// cycles, beside the fast-back-end mix on SQs 2 to 4, and CC.EN is cleared
// while most of them wait for first lines. The drain must end within
// hold_drain_bound with nothing open, and a new enable must give I/O as many
// tags as before, with traffic on SQ 1 from the cycle it is created.
task automatic test_sgl_hold_ccen();
  int list_cycles = 3000;
  int count = (NUM_TAGS >= 256) ? 96 : 40;
  nd_cmd held[$];
  nd_cmd traffic[$];
  nd_cmd after[$];
  bit [31:0] csts;
  int unsigned io_held;
  int unsigned io_again;
  int unsigned bound;
  int waiting;
  int open_at_clear = 0;
  int sent_after = 0;
  int polls = 0;
  int sqs[$] = '{1};
  u64 disabled_at;
  u64 ready_low_at;
  max_cycles = 3_000_000;
  backend.min_latency = 0;
  backend.max_latency = 0;
  backend.d2h_window = NUM_TAGS;
  host_mem.read_latency = 40;
  host_mem.write_latency = 40;
  boot();
  create_io_queues(16, 128, 128);
  backend.hold = 1;
  fill_tags(FILL_READS, io_held);
  backend.hold = 0;
  settle(400000);
  hold_watch_clear();
  hold_watch = 1;

  // the mix first, then the held Reads among it
  host_mem.list_read_latency = list_cycles;
  hold_mix.delete();
  traffic_stop = 0;
  for (int q = 2; q <= 4; q++)
  fork
    automatic int sqid = q;
    hold_traffic(sqid, 4, 0);
  join_none
  repeat (1500) @(posedge clk);
  submit_spread(count, sqs, held);
  while (!first_lines_asked(
      held
  ) && polls < 4000) begin
    @(posedge clk);
    polls++;
  end
  repeat (200) @(posedge clk);
  traffic_stop = 1;
  wait fork;
  traffic = hold_mix;

  foreach (traffic[i]) if (!traffic[i].reaped) open_at_clear++;
  waiting = held_without_lines(held);
  bound   = hold_drain_bound(count + open_at_clear, list_cycles);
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
  end while (csts[CSTS_RDY_BIT] && cycle - disabled_at < 2 * bound);
  ready_low_at = cycle;
  foreach (held[i])
    if (hold_sent_at.exists(held[i].slba) && hold_sent_at[held[i].slba] > disabled_at) begin
      sent_after++;
      expect_true(held[i].bytes_written == 0, $sformatf(
                  "sgl_hold_ccen: SQ 1 CID %0d sent to the back end after the clear wrote %0d data bytes",
                  held[i].cid,
                  held[i].bytes_written
                  ));
    end
  $display(
      "FIGURE sgl_hold_ccen: CC.EN cleared with %0d of %0d held Reads waiting for first lines and %0d other commands open, RDY read 0 after %0d cycles (bound %0d), %0d held Reads sent after the clear",
      waiting, count, open_at_clear, ready_low_at - disabled_at, bound, sent_after);
  expect_true(!csts[CSTS_RDY_BIT] && ready_low_at - disabled_at <= bound, $sformatf(
              "sgl_hold_ccen: CSTS.RDY %0d after %0d cycles, bound %0d",
              csts[CSTS_RDY_BIT],
              ready_low_at - disabled_at,
              bound
              ));
  expect_true(waiting > 32, $sformatf(
              "sgl_hold_ccen: only %0d held Reads waited for first lines at the clear", waiting));
  expect_true(backend.open_count() == 0 && mon_be_open == 0,
              "sgl_hold_ccen: RDY cleared with back end tags open");
  expect_true(host_open() == 0 && host_mem.reads.size() == 0 && host_mem.aw_queue.size() == 0,
              "sgl_hold_ccen: RDY cleared with host transactions open");
  hold_watch_check("sgl_hold_ccen");

  // enabled again, with traffic on SQ 1 as soon as it exists
  model.cqe_forbidden_after = '1;
  forget_all();
  host.forget();
  hold_watch_clear();
  host.reaper_on = 1;
  host_mem.list_read_latency = -1;
  host.enable(32, 0, 0);
  mon_sqes_fetched = 0;
  mon_cqe_aws = 0;
  host.create_pair(1, 128, 128);
  hold_mix.delete();
  traffic_stop = 0;
  fork
    hold_traffic(1, 8, 1);
  join_none
  for (int q = 2; q <= 16; q++) host.create_pair(q, 128, 128);
  io_queues = 16;
  for (int q = 2; q <= 4; q++)
  fork
    automatic int sqid = q;
    hold_traffic(sqid, 8, 1);
  join_none
  repeat (6000) @(posedge clk);
  traffic_stop = 1;
  wait fork;
  after = hold_mix;
  settle(400000);
  check_completed("sgl_hold_ccen", after);

  // every tag came back
  backend.hold = 1;
  fill_tags(FILL_READS, io_again);
  $display("sgl_hold_ccen: %0d commands after the enable, %0d tags open to I/O, %0d before",
           after.size(), io_again, io_held);
  expect_true(io_again == io_held, $sformatf(
              "sgl_hold_ccen: %0d tags held after the new enable, %0d before", io_again, io_held));
  backend.hold = 0;
  settle(400000);
  hold_watch = 0;
  hold_watch_check("sgl_hold_ccen");
endtask

// ---------------------------------------------------------------------
// SQ deletion with many held Reads
// ---------------------------------------------------------------------
// SQ 1 holds 96 Reads (40 at small builds) whose list reads take 4,000 cycles,
// beside the fast-back-end mix on SQs 2 to 4, when firmware deletes SQ 1. The
// SQEs of SQ 1 that were fetched end with 0 or 08h, exactly once and in fetch
// order, and those never fetched post nothing. A held Read that reaches the
// back end after the deletion started ends with 08h and no data. The mix
// completes as the model predicts, and a new pair 1 runs afterwards.
task automatic test_sgl_hold_sqdel();
  int list_cycles = 4000;
  int count = (NUM_TAGS >= 256) ? 96 : 40;
  nd_cmd held[$];
  nd_cmd traffic[$];
  nd_cmd after[$];
  bit [14:0] status;
  int sqs[$] = '{1};
  int unsigned bound;
  int waiting;
  int fetched;
  int aborted = 0;
  int sent_after = 0;
  int polls = 0;
  u64 del_asked;
  u64 del_start = 0;
  u64 del_end;
  max_cycles = 3_000_000;
  backend.min_latency = 0;
  backend.max_latency = 0;
  backend.d2h_window = NUM_TAGS;
  host_mem.read_latency = 40;
  host_mem.write_latency = 40;
  boot();
  create_io_queues(4, 128, 128);
  hold_watch_clear();
  hold_watch = 1;
  clear_fetch_log();
  fetch_watch = 1;

  host_mem.list_read_latency = list_cycles;
  hold_mix.delete();
  traffic_stop = 0;
  for (int q = 2; q <= 4; q++)
  fork
    automatic int sqid = q;
    hold_traffic(sqid, 4, 1);
  join_none
  repeat (1500) @(posedge clk);
  submit_spread(count, sqs, held);
  foreach (held[i]) held[i].abort_ok = 1;
  while ((!first_lines_asked(
      held
  ) || fetched_from(
      1
  ) < count) && polls < 2000) begin
    @(posedge clk);
    polls++;
  end
  repeat (200) @(posedge clk);

  waiting = held_without_lines(held);
  bound   = hold_drain_bound(count + 12, list_cycles);
  fork
    begin
      wait (firmware.deletion_running);
      del_start = cycle;
    end
  join_none
  del_asked = cycle;
  host.delete_sq(1, status);
  del_end = cycle;
  fetch_watch = 0;
  fetched = fetched_from(1);
  $display(
      "FIGURE sgl_hold_sqdel: SQ 1 deleted with %0d of %0d held Reads fetched and %0d waiting for first lines, firmware request %0d cycles and completion %0d cycles after the admin doorbell (bound %0d)",
      fetched, count, waiting, del_start - del_asked, del_end - del_asked, bound);
  expect_true(status == 0, $sformatf("sgl_hold_sqdel: Delete I/O SQ status %h", status));
  expect_true(del_start != 0 && del_end - del_asked <= bound, $sformatf(
              "sgl_hold_sqdel: Delete I/O SQ took %0d cycles, bound %0d", del_end - del_asked, bound
              ));
  expect_true(waiting > 32, $sformatf(
              "sgl_hold_sqdel: only %0d held Reads waited for first lines at the deletion", waiting
              ));

  // SQ 1: the fetched SQEs complete, the rest never do
  foreach (held[i]) begin
    string who = $sformatf("SQ 1 CID %0d", held[i].cid);
    if (i < fetched) begin
      bit late = hold_sent_at.exists(held[i].slba) && hold_sent_at[held[i].slba] > del_start;
      host.wait_cmd(held[i], 100000);
      if (held[i].got_status == 15'h0008) aborted++;
      if (late) sent_after++;
      if (held[i].got_status == 0)
        expect_true(!late && held[i].bytes_written == data_bytes(held[i]), $sformatf(
                    "sgl_hold_sqdel: %s status 0 with %0d of %0d data bytes, at the back end %s",
                    who,
                    held[i].bytes_written,
                    data_bytes(
                        held[i]
                    ),
                    late ? "after the deletion started" : "before the deletion"
                    ));
      else
        expect_true(held[i].got_status == 15'h0008 && (!late || held[i].bytes_written == 0),
                    $sformatf(
                    "sgl_hold_sqdel: %s status %h with %0d data bytes, expected 0 or 08h",
                    who,
                    held[i].got_status,
                    held[i].bytes_written
                    ));
    end else begin
      expect_true(!held[i].cqe_seen, $sformatf(
                  "sgl_hold_sqdel: %s was never fetched but completed", who));
      held[i].lost = 1;
      if (!held[i].reaped) host.retire(held[i]);
    end
  end
  $display(
      "sgl_hold_sqdel: %0d of SQ 1 ended with 08h, %0d sent to the back end after the deletion started",
      aborted, sent_after);

  // the mix goes on beside a new pair 1
  host.delete_cq(1, status);
  expect_true(status == 0, $sformatf("sgl_hold_sqdel: Delete I/O CQ status %h", status));
  traffic = hold_mix;
  hold_mix.delete();
  host.create_pair(1, 64, 64);
  fork
    hold_traffic(1, 8, 1);
  join_none
  repeat (4000) @(posedge clk);
  traffic_stop = 1;
  wait fork;
  foreach (hold_mix[i])
    if (hold_mix[i].sqid == 1) after.push_back(hold_mix[i]);
    else traffic.push_back(hold_mix[i]);
  settle(400000);
  host_mem.list_read_latency = -1;
  hold_watch = 0;
  check_completed("sgl_hold_sqdel", traffic);
  check_completed("sgl_hold_sqdel", after);
  $display("sgl_hold_sqdel: %0d commands on SQs 2 to 4, %0d on the new SQ 1", traffic.size(),
           after.size());
  hold_watch_check("sgl_hold_sqdel");
endtask
