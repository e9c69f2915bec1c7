// Cases raised in the review of the dispatch, arbitration and walker mends

// ---------------------------------------------------------------------
// host read address watch
// ---------------------------------------------------------------------
class nd_ar_record;
  u64 start;  // first cycle of ARVALID
  u64 accept;
  u64 addr;
  int beats;
endclass

bit review_ar_watch;
bit review_ar_busy;
int review_sq = -1;  // SQ whose SQE reads are timed per command
nd_ar_record review_list_reads[$];
u64 review_fetch_at[nd_cmd];  // first cycle of the SQE read of each command

task automatic review_watch_ar();
  bit waiting = 0;
  u64 start = 0;
  review_ar_busy = 1;
  while (review_ar_watch) begin
    @(posedge clk);
    if (host_arvalid && !waiting) begin
      waiting = 1;
      start   = cycle;
    end
    if (host_arvalid && host_arready) begin
      waiting = 0;
      if (host_arid[7:6] == RID_SRC_PTRWALK) begin
        nd_ar_record read = new();
        read.start  = start;
        read.accept = cycle;
        read.addr   = host_araddr;
        read.beats  = host_arlen + 1;
        review_list_reads.push_back(read);
      end else if (host_arid[7:6] == RID_SRC_SQFETCH && review_sq >= 0 && sq_of_fetch(
              host_araddr
          ) == review_sq) begin
        nd_queue q = sq_table[review_sq];
        int first = (host_araddr - q.base) / 64;
        for (int i = 0; i < (host_arlen + 1) / 2; i++) begin
          nd_cmd c = q.occupant[(first+i)%q.entries];
          if (c != null && !review_fetch_at.exists(c)) review_fetch_at[c] = start;
        end
      end
    end
  end
  review_ar_busy = 0;
endtask

task automatic review_watch_start();
  review_list_reads.delete();
  review_fetch_at.delete();
  review_ar_watch = 1;
  fork
    review_watch_ar();
  join_none
endtask

task automatic review_watch_stop();
  review_ar_watch = 0;
  wait (!review_ar_busy);
endtask

// ---------------------------------------------------------------------
// back end command port stalls
// ---------------------------------------------------------------------
// Reads, Writes and Flushes of random shape on four SQs while the back end
// drops be_cmd_ready for 200 to 3,000 cycles at a time, with back-pressure on
// H2D, D2H and the host write channel. The back end model fails on any H2D
// beat of a Write presented before its command handshake.
task automatic test_be_cmd_stall_mix();
  bit watching = 1;
  int unsigned write_waits = 0;
  u64 write_wait_longest = 0;
  u64 wait_start = 0;
  bit write_waiting = 0;
  max_cycles = 2_000_000;
  boot();
  create_io_queues(4, 64, 64);
  backend.cmd_stall_min = 200;
  backend.cmd_stall_max = 3000;
  backend.cmd_open_min  = 20;
  backend.cmd_open_max  = 400;
  backend.h2d_ready_pct = 60;
  backend.d2h_valid_pct = 70;
  host_mem.aw_ready_pct = 70;
  host_mem.w_ready_pct  = 70;

  // Writes left waiting at the command port
  fork
    while (watching) begin
      @(posedge clk);
      if (be_cmd_valid && be_cmd_write && !be_cmd_ready) begin
        if (!write_waiting) wait_start = cycle;
        write_waiting = 1;
      end else if (write_waiting) begin
        write_waiting = 0;
        if (cycle - wait_start >= 200) write_waits++;
        if (cycle - wait_start > write_wait_longest) write_wait_longest = cycle - wait_start;
      end
    end
  join_none

  traffic_stop = 0;
  for (int q = 1; q <= io_queues; q++)
  fork
    automatic int sqid = q;
    keep_depth(sqid, 8, OPC_ANY, 0, 1 << 30, 1);
  join_none
  repeat (80000) @(posedge clk);
  traffic_stop = 1;
  while (commands_open != 0 && cycle < max_cycles - 100000) @(posedge clk);
  backend.cmd_stall_max = 0;
  settle();
  watching = 0;
  wait fork;

  $display(
      "FIGURE be_cmd_stall_mix: %0d commands, %0d stall windows (longest %0d cycles), %0d Writes waited 200 cycles or more at the port (longest %0d), %0d H2D bytes",
      traffic_issued, backend.cmd_stalls, backend.cmd_stall_longest, write_waits,
      write_wait_longest, backend.h2d_bytes);
  expect_true(commands_open == 0, $sformatf(
              "be_cmd_stall_mix: %0d commands never completed", commands_open));
  expect_true(write_waits >= 5, $sformatf(
              "be_cmd_stall_mix: only %0d Writes waited through a stall", write_waits));
  expect_true(backend.writes_seen > 0 && backend.reads_seen > 0 && backend.flushes_seen > 0,
              "be_cmd_stall_mix: the mix lacks a Read, Write or Flush");
endtask

// ---------------------------------------------------------------------
// firmware transfer behind a held Write
// ---------------------------------------------------------------------
// The back end leaves a 4 KiB Write at the command port for 2,000 cycles.
// Meanwhile a Write to an inactive namespace reaches the mailbox, and the
// test, acting as firmware, moves its 4 KiB to the buffer with a
// host-to-device transfer. The transfer may finish only after the handshake
// of the held Write, and the buffer must then hold the host's bytes.
localparam int XFER_HOLD = 2000;
localparam int XFER_TIMEOUT = 20000;

task automatic test_fw_xfer_behind_write();
  nd_cmd held;
  nd_cmd fw_cmd;
  int held_tag;
  int fw_tag;
  u64 presented;
  u64 handshake = 0;
  u64 started;
  u64 unchanged_at = 0;
  u64 finished = 0;
  int unsigned mismatches = 0;
  int unsigned polls = 0;
  bit [31:0] value;
  bit [31:0] previous;
  bit [31:0] entry;
  bit [31:0] sqe[16];
  boot();
  host.create_pair(1, 16, 16);
  host.create_pair(2, 16, 16);

  // the test serves the mailbox from here on
  firmware.enabled = 0;
  repeat (600) @(posedge clk);

  backend.cmd_ready_pct = 0;
  host.io(1, 8'h01, 64'h7_9000, 4096, 0, 1, held);
  while (!(be_cmd_valid && be_cmd_write)) @(posedge clk);
  presented = cycle;
  held_tag  = be_cmd_tag;
  fork
    begin
      while (cycle < presented + XFER_HOLD) @(posedge clk);
      backend.cmd_ready_pct = 100;
    end
    while (handshake == 0) begin
      @(posedge clk);
      if (be_cmd_valid && be_cmd_ready && be_cmd_tag == held_tag) handshake = cycle;
    end
  join_none

  fw_cmd = host.new_cmd(2, 8'h01);
  fw_cmd.nsid = 40;
  host.build_rw(fw_cmd, 64'h7_A000, 4096, 0);
  fw_cmd.to_firmware = 1;
  host.submit(fw_cmd);

  do begin
    repeat (8) @(posedge clk);
    firmware.read(FW_MB_STATUS, value);
  end while (value[5:0] == 0 && cycle < presented + XFER_HOLD / 2);
  expect_true(value[5:0] == 1, $sformatf(
              "fw_xfer_behind_write: %0d mailbox entries, expected 1", value[5:0]));
  firmware.read(FW_MB_ENTRY, entry);
  for (int i = 0; i < 16; i++) firmware.read(FW_MB_SQE + 4 * i, sqe[i]);
  firmware.write(FW_MB_POP, 1);
  fw_tag = entry[FW_MB_TAG_LSB+:10];
  expect_true(sqe[0][31:16] == fw_cmd.cid, $sformatf(
              "fw_xfer_behind_write: mailbox holds CID %0d, expected %0d", sqe[0][31:16], fw_cmd.cid
              ));

  // host-to-device transfer of the whole buffer
  firmware.read(FW_XFER_STATUS, previous);
  firmware.write(FW_XFER_TAG, fw_tag);
  firmware.write(FW_XFER_CTRL, 0);
  firmware.write(FW_XFER_LEN, 4096);
  firmware.write(FW_XFER_OFF, 0);
  for (int i = 0; i < 4; i++) firmware.write(16'(FW_XFER_DPTR0 + 4 * i), sqe[6+i]);
  firmware.write(FW_XFER_START, 1);
  started = cycle;
  expect_true(handshake == 0,
              "fw_xfer_behind_write: the held Write was taken before the transfer started");

  forever begin
    u64 issued;
    repeat (8) @(posedge clk);
    issued = cycle;
    firmware.read(FW_XFER_STATUS, value);
    polls++;
    if (value[15:0] != previous[15:0]) begin
      finished = cycle;
      break;
    end
    unchanged_at = issued;
    if (cycle > presented + XFER_HOLD + XFER_TIMEOUT) break;
  end

  $display(
      "FIGURE fw_xfer_behind_write: Write tag %0d presented at %0d, taken at %0d; transfer of tag %0d started at %0d, seen unfinished at %0d, finished by %0d (%0d polls)",
      held_tag, presented, handshake, fw_tag, started, unchanged_at, finished, polls);
  expect_true(handshake != 0, "fw_xfer_behind_write: the held Write was never taken");
  expect_true(finished != 0, $sformatf(
              "fw_xfer_behind_write: the transfer had not finished %0d cycles after the release",
              XFER_TIMEOUT
              ));
  if (finished != 0) begin
    expect_true(finished > handshake, $sformatf(
                "fw_xfer_behind_write: transfer finished by %0d, before the Write's handshake at %0d",
                finished,
                handshake
                ));
    firmware.read(FW_XFER_LAST, value);
    expect_true(
        value[9:0] == fw_tag && !value[FW_XFER_LAST_ERR_BIT] && !value[FW_XFER_LAST_D2H_BIT],
        $sformatf(
        "fw_xfer_behind_write: FW_XFER_LAST %h, expected tag %0d without error", value, fw_tag));
    for (int offset = 0; offset < 4096; offset += 4) begin
      bit [31:0] want;
      firmware.read(16'(FW_BUF_BASE + offset), value);
      for (int b = 0; b < 4; b++) want[8*b+:8] = mem_rd8(fw_cmd.prp1 + offset + b);
      if (value != want) begin
        mismatches++;
        if (mismatches <= 4)
          fail($sformatf(
               "fw_xfer_behind_write: buffer word at %0d is %h, host memory holds %h",
               offset,
               value,
               want
               ));
      end
    end
    expect_true(mismatches == 0, $sformatf(
                "fw_xfer_behind_write: %0d of 1024 buffer words differ", mismatches));
  end

  firmware.post(fw_tag, 15'h0000);
  firmware.enabled = 1;
  host.wait_cmd(held);
  host.wait_cmd(fw_cmd);
  settle();
endtask

// ---------------------------------------------------------------------
// urgent fetch near the PF's quota
// ---------------------------------------------------------------------
// CC.AMS = 1, AB = 3 and weights 7 so that fetches read 8 SQEs, and the PF's
// TAG_QUOTA at reset. Six SQs of the three weighted classes stay full of Flushes whose dones come 3,000 to 5,000 cycles late,
// so the PF sits near its limit for normal SQs. The PF's tags are counted as
// SQEs fetched less CQEs written. The urgent SQ is rung with one Flush at a
// time, whose done the test hands out at once so that the urgent room stays
// free. Admin commands come now and then.
localparam int URGENT_RINGS = 200;
localparam int URGENT_TARGET = 24;
localparam int URGENT_NEAR = 80;
localparam u64 URGENT_LBA = 64'h55_0000;

function automatic int pf_tags_held();
  return model.sqes_fetched - model.cqes_checked;
endfunction

// The watch process below shares these with the test, so they sit outside the
// task: the coverage simulator cannot write a task variable that a forked
// process has taken.
bit urgent_lba[u64];
int unsigned urgent_sped;
bit urgent_watching;

task automatic test_urgent_quota_latency();
  int bounds[5] = '{10, 16, 20, 24, 32};
  int buckets[6] = '{0, 0, 0, 0, 0, 0};
  int unsigned near_rings = 0;
  int unsigned held_min = NUM_TAGS;
  longint held_sum = 0;
  int unsigned waited;
  nd_cmd c;
  max_cycles = 3_000_000;
  urgent_sped = 0;
  urgent_watching = 1;
  urgent_lba.delete();
  wrr_boot('{-1, CLS_HIGH, CLS_HIGH, CLS_MEDIUM, CLS_MEDIUM, CLS_LOW, CLS_LOW}, 256);
  set_feature(FID_ARBITRATION, arb_value(3, 7, 7, 7));
  backend.min_latency = 3000;
  backend.max_latency = 5000;

  // the done of each urgent Flush is due at once
  fork
    while (urgent_watching) begin
      @(posedge clk);
      if (be_cmd_valid && be_cmd_ready && be_cmd_flush && urgent_lba.exists(be_cmd_slba)) begin
        automatic int tag = be_cmd_tag;
        #0.1;
        set_done_due(tag, cycle);
        urgent_sped++;
      end
    end
  join_none

  turn_fill_stop = 0;
  for (int q = 2; q <= 7; q++)
  fork
    automatic int sqid = q;
    turn_keep_full(0, sqid, 8'h00, 0);
  join_none
  waited = 0;
  while (pf_tags_held() < NUM_TAGS - URGENT_NEAR && waited < 100000) begin
    @(posedge clk);
    waited++;
  end
  expect_true(waited < 100000, $sformatf(
              "urgent_quota_latency: the PF holds %0d tags only", pf_tags_held()));

  model.watch_sq = 1;
  model.stat_sqe_ar.clear();
  model.stat_sqe_ar.target = URGENT_TARGET;
  for (int ring = 0; ring < URGENT_RINGS; ring++) begin
    longint sum_before = model.stat_sqe_ar.sum;
    int unsigned count = model.stat_sqe_ar.count;
    longint took;
    int held;
    int bucket = 0;
    repeat ($urandom_range(400, 150)) @(posedge clk);
    if (ring % 4 == 0) begin
      nd_cmd admin = host.new_cmd(0, 8'h09);
      admin.cdw10 = FID_ASYNC_CONFIG;
      host.submit(admin, 0);
      host.ring_sq(0);
    end
    held = pf_tags_held();
    if (held >= NUM_TAGS - URGENT_NEAR) near_rings++;
    if (held < held_min) held_min = held;
    held_sum += held;
    c = host.new_cmd(1, 8'h00);
    host.build_rw(c, URGENT_LBA + ring, 0, 0);
    urgent_lba[c.slba] = 1;
    host.submit(c);
    waited = 0;
    while (model.stat_sqe_ar.count == count && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    if (model.stat_sqe_ar.count == count) begin
      fail($sformatf("urgent_quota_latency: urgent doorbell %0d not fetched", ring));
      continue;
    end
    took = model.stat_sqe_ar.sum - sum_before;
    while (bucket < 5 && took > bounds[bucket]) bucket++;
    buckets[bucket]++;
  end

  turn_fill_stop = 1;
  wait (turn_keepers == 0);
  foreach (backend.done_queue[i]) backend.done_queue[i].due = cycle;
  backend.min_latency = 4;
  backend.max_latency = 60;
  settle(400000);
  urgent_watching = 0;
  wait fork;

  model.stat_sqe_ar.report();
  $display(
      "FIGURE urgent_quota_latency: doorbell to SQE read, up to 10: %0d, 11-16: %0d, 17-20: %0d, 21-24: %0d, 25-32: %0d, over 32: %0d",
      buckets[0], buckets[1], buckets[2], buckets[3], buckets[4], buckets[5]);
  $display(
      "FIGURE urgent_quota_latency: the PF held %0d or more tags at %0d of %0d rings (least %0d, mean %0.1f), %0d urgent dones sped",
      NUM_TAGS - URGENT_NEAR, near_rings, URGENT_RINGS, held_min, real'(held_sum) / URGENT_RINGS,
      urgent_sped);
  expect_true(model.stat_sqe_ar.count == URGENT_RINGS, $sformatf(
              "urgent_quota_latency: %0d of %0d urgent doorbells timed",
              model.stat_sqe_ar.count,
              URGENT_RINGS
              ));
  expect_true(near_rings >= URGENT_RINGS / 2, $sformatf(
              "urgent_quota_latency: the PF was near its quota at %0d rings only", near_rings));
  if (model.stat_sqe_ar.max_value > URGENT_TARGET)
    fail($sformatf(
         "target missed: urgent SQE AR %0d cycles after its doorbell near the quota, target %0d",
         model.stat_sqe_ar.max_value,
         URGENT_TARGET
         ));
endtask

// ---------------------------------------------------------------------
// list reads under AR back-pressure
// ---------------------------------------------------------------------
// SGL Reads and Writes whose lists run on past the transfer, two at a time on
// SQs 1 and 2, while 4 KiB Reads keep the host write channel busy on SQ 3 and
// the host holds AR ready low for up to 2,000 cycles at a time. No list read
// may be accepted once the CQE of its command has been issued.
localparam int AR_STALL_ROUNDS = 24;

task automatic test_list_after_cqe_ar_stall();
  bit stalling = 1;
  int unsigned windows = 0;
  nd_cmd all[$];
  int unsigned accepted_late = 0;
  int unsigned presented_late = 0;
  u64 latest = 0;
  u64 lba = 64'h3E_0000;
  max_cycles = 2_000_000;
  host_mem.list_read_latency = 10;
  host_mem.list_read_jitter = 50;
  boot();
  create_io_queues(3, 32, 32);
  review_watch_start();

  fork
    while (stalling) begin
      host_mem.ar_ready_pct = 100;
      repeat ($urandom_range(600, 100)) @(posedge clk);
      host_mem.ar_ready_pct = 0;
      windows++;
      repeat ($urandom_range(2000, 200)) @(posedge clk);
    end
  join_none
  traffic_stop = 0;
  fork
    keep_depth(3, 8, 8'h02, 4096, 1 << 30);
  join_none

  for (int round = 0; round < AR_STALL_ROUNDS; round++) begin
    nd_cmd pair[2];
    for (int i = 0; i < 2; i++) begin
      u64 beyond[2];
      bit [7:0] opcode = (round % 3 == 2 && i == 1) ? 8'h01 : 8'h02;
      pair[i] = host.new_cmd(1 + i, opcode);
      late_list_sgl(pair[i], lba, (round % 2) ? 2048 : 1024, 3 + round % 3, beyond);
      lba += 256;
      host.submit(pair[i]);
      all.push_back(pair[i]);
    end
    foreach (pair[i]) host.wait_cmd(pair[i]);
  end

  traffic_stop = 1;
  stalling = 0;
  host_mem.ar_ready_pct = 100;
  settle();
  review_watch_stop();
  wait fork;

  foreach (all[k]) begin
    nd_cmd c = all[k];
    bit span[u64];
    foreach (c.list_span[i]) span[c.list_span[i]] = 1;
    foreach (review_list_reads[r]) begin
      nd_ar_record read = review_list_reads[r];
      u64 last = read.addr + 32 * read.beats - 1;
      bit hit = 0;
      if (!c.cqe_seen || read.accept <= c.cqe_start) continue;
      for (u64 line = read.addr & ~u64'(63); line <= last; line += 64)
      if (span.exists(line) && late_list_line(c, line)) hit = 1;
      if (!hit) continue;
      accepted_late++;
      if (read.start > c.cqe_start) presented_late++;
      if (read.accept - c.cqe_start > latest) latest = read.accept - c.cqe_start;
      if (accepted_late <= 10)
        fail($sformatf(
             "list_after_cqe_ar_stall: list read 0x%0h presented at %0d, accepted at %0d, after the CQE address of SQ %0d CID %0d at %0d",
             read.addr,
             read.start,
             read.accept,
             c.sqid,
             c.cid,
             c.cqe_start
             ));
    end
  end
  $display(
      "FIGURE list_after_cqe_ar_stall: %0d SGL commands, %0d list reads, %0d AR stall windows; %0d list reads accepted after their CQE address (%0d presented after it), latest %0d cycles after",
      all.size(), review_list_reads.size(), windows, accepted_late, presented_late, latest);
  expect_true(accepted_late == 0, $sformatf(
              "list_after_cqe_ar_stall: %0d list reads accepted after the CQE of their command",
              accepted_late
              ));
  expect_true(late_list_reads == 0, $sformatf(
              "list_after_cqe_ar_stall: the list monitor flagged %0d reads", late_list_reads));
endtask

// ---------------------------------------------------------------------
// abort requests meeting tag frees
// ---------------------------------------------------------------------
// SQ 1 keeps 48 commands in flight (fewer in a small build), Flushes and
// 512-byte Reads with dones 4 to 40 cycles late, so tags are freed and taken
// again around every abort request of SQ 1. A command may be aborted by a
// request only if its SQE read started before BUSY read 0 and its CQE came
// after the request was written. Every other command ends with its own status.
localparam int ABORT_ROUNDS = 40;

nd_cmd abort_cmds[$];
bit abort_keeping;

task automatic abort_keep_busy(int depth);
  nd_cmd inflight[$];
  abort_keeping = 1;
  while (!traffic_stop) begin
    for (int i = inflight.size() - 1; i >= 0; i--) if (inflight[i].reaped) inflight.delete(i);
    if (inflight.size() < depth) begin
      nd_cmd c = host.new_cmd(1, $urandom_range(1, 0) ? 8'h02 : 8'h00);
      host.build_rw(c, random_lba(), 512, 0);
      c.abort_ok   = 1;
      c.partial_ok = 1;
      host.submit(c);
      inflight.push_back(c);
      abort_cmds.push_back(c);
    end else begin
      @(posedge clk);
    end
  end
  abort_keeping = 0;
endtask

task automatic test_abort_meets_free();
  u64 requested[ABORT_ROUNDS];
  u64 cleared[ABORT_ROUNDS];
  int depth = (NUM_TAGS - 16 < 48) ? NUM_TAGS - 16 : 48;
  int unsigned checked = 0;
  int unsigned own = 0;
  int unsigned wrong = 0;
  int unsigned aborted = 0;
  bit [31:0] status;
  max_cycles = 2_000_000;
  boot();
  host.create_pair(1, 64, 64);
  backend.min_latency = 4;
  backend.max_latency = 40;
  abort_cmds.delete();
  review_sq = 1;
  review_watch_start();
  traffic_stop = 0;
  fork
    abort_keep_busy(depth);
  join_none
  repeat (1000) @(posedge clk);

  for (int round = 0; round < ABORT_ROUNDS; round++) begin
    repeat ($urandom_range(600, 100)) @(posedge clk);
    requested[round] = cycle;
    firmware.write(FW_ABORT_REQ, 32'h0000_0001);
    do firmware.read(FW_ABORT_STATUS, status); while (status[FW_ABORT_BUSY_BIT]);
    cleared[round] = cycle;
  end

  traffic_stop = 1;
  wait (!abort_keeping);
  settle();
  review_watch_stop();
  review_sq = -1;

  foreach (abort_cmds[k]) begin
    nd_cmd c = abort_cmds[k];
    bit may_abort = 0;
    if (c.got_status == 15'h0007) aborted++;
    if (!review_fetch_at.exists(c) || !c.cqe_seen) continue;
    for (int r = 0; r < ABORT_ROUNDS; r++)
    if (review_fetch_at[c] <= cleared[r] && c.cqe_start >= requested[r]) may_abort = 1;
    if (may_abort) continue;
    checked++;
    if (c.got_status == c.exp_status) begin
      own++;
    end else begin
      wrong++;
      if (wrong <= 10)
        fail($sformatf(
             "abort_meets_free: SQ 1 CID %0d, SQE read at %0d, CQE at %0d, status %h, expected %h",
             c.cid,
             review_fetch_at[c],
             c.cqe_start,
             c.got_status,
             c.exp_status
             ));
    end
  end
  $display(
      "FIGURE abort_meets_free: %0d commands on SQ 1 over %0d abort requests, %0d ended with 07h; %0d fetched after BUSY read 0 and not open at a later request, %0d of them with their own status",
      abort_cmds.size(), ABORT_ROUNDS, aborted, checked, own);
  expect_true(checked >= 100, $sformatf(
              "abort_meets_free: only %0d commands fetched after BUSY read 0", checked));
  expect_true(aborted > 0, "abort_meets_free: no command was aborted");
  expect_true(
      wrong == 0, $sformatf(
      "abort_meets_free: %0d commands fetched after BUSY read 0 ended with another status", wrong));
endtask

task automatic run_review_test(string name, output bit found);
  found = 1;
  case (name)
    "be_cmd_stall_mix": test_be_cmd_stall_mix();
    "fw_xfer_behind_write": test_fw_xfer_behind_write();
    "urgent_quota_latency": test_urgent_quota_latency();
    "list_after_cqe_ar_stall": test_list_after_cqe_ar_stall();
    "abort_meets_free": test_abort_meets_free();
    default: found = 0;
  endcase
endtask
