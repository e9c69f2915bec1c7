// List reads held on AR by the host across the CQE of their command

localparam int AR_HOLD_COMMANDS = 24;
localparam int AR_HOLD_MIN = 800;
localparam int AR_HOLD_MAX = 2000;
localparam int AR_HOLD_SHOWN = 10;

// address of the descriptor that points to the segment at target, or all ones
function automatic u64 segment_pointer(nd_cmd c, u64 target);
  bit [127:0] desc = {c.prp2, c.prp1};
  for (int n = 0; n < 16; n++) begin
    u64 last;
    if (desc[127:124] != SGL_SEGMENT && desc[127:124] != SGL_LAST) return '1;
    last = desc[63:0] + desc[95:64] - 16;
    desc = {mem_rd64(last + 8), mem_rd64(last)};
    if (desc[63:0] == target) return last;
  end
  return '1;
endfunction

// One 1 KiB Read at a time on SQ 1, on the lists of list_after_cqe. Every list
// line comes back within 60 cycles, but once the line with the last data
// descriptor and the pointer to the first segment past the transfer is back,
// the host holds ARREADY low for 800 to 2,000 cycles. The read of that segment
// is then on AR while the data writes and the CQE go out.
task automatic test_list_after_cqe_ar_hold();
  string name = "list_after_cqe_ar_hold";
  nd_cmd all[$];
  u64 hold_start[$];
  u64 hold_end[$];
  int unsigned taken_late = 0;
  int unsigned held_commands = 0;
  int unsigned completed = 0;
  u64 lba = 64'h3F_0000;
  max_cycles = 1_000_000;
  host_mem.list_read_latency = 10;
  host_mem.list_read_jitter = 50;
  boot();
  host.create_pair(1, 16, 16);
  hold_watch_clear();
  hold_watch = 1;
  review_watch_start();

  for (int n = 0; n < AR_HOLD_COMMANDS; n++) begin
    nd_cmd c = host.new_cmd(1, 8'h02);
    u64 beyond[2];
    u64 pointer;
    int waited = 0;
    late_list_sgl(c, lba, 1024, 3 + n % 3, beyond);
    pointer = segment_pointer(c, beyond[0]);
    expect_true(pointer != '1 && pointer[5:0] == 6'h10, $sformatf(
                "%s: the pointer to the segment at 0x%0h of SQ 1 CID %0d is at 0x%0h",
                name,
                beyond[0],
                c.cid,
                pointer
                ));
    pointer = pointer & ~u64'(63);
    submit_held(c);
    all.push_back(c);

    // hold AR from the return of the pointer line
    while (!list_line_back.exists(
        pointer
    ) && !c.reaped && waited < 20000) begin
      @(posedge clk);
      waited++;
    end
    expect_true(list_line_back.exists(pointer), $sformatf(
                "%s: line 0x%0h of SQ 1 CID %0d was not read", name, pointer, c.cid));
    host_mem.ar_ready_pct = 0;
    hold_start.push_back(cycle);
    repeat ($urandom_range(AR_HOLD_MAX, AR_HOLD_MIN)) @(posedge clk);
    host_mem.ar_ready_pct = 100;
    hold_end.push_back(cycle);

    host.wait_cmd(c);
    repeat (200) @(posedge clk);
    lba += 256;
  end
  settle();
  review_watch_stop();
  hold_watch = 0;

  // every read of a list against the CQE address of its command
  foreach (all[k]) begin
    nd_cmd c = all[k];
    bit span[u64];
    bit held = 0;
    if (c.reaped) completed++;
    foreach (c.list_span[i]) span[c.list_span[i]] = 1;
    foreach (review_list_reads[r]) begin
      nd_ar_record read = review_list_reads[r];
      u64 last = read.addr + 32 * read.beats - 1;
      bit hit = 0;
      for (u64 line = read.addr & ~u64'(63); line <= last; line += 64)
      if (span.exists(line)) hit = 1;
      if (!hit) continue;
      if (read.start < hold_end[k] && read.accept >= hold_end[k]) held = 1;
      if (!c.cqe_seen || read.accept < c.cqe_start) continue;
      taken_late++;
      if (taken_late <= AR_HOLD_SHOWN)
        fail($sformatf(
             "%s: list read 0x%0h presented at %0d, taken at %0d, CQE address of SQ %0d CID %0d at %0d",
             name,
             read.addr,
             read.start,
             read.accept,
             c.sqid,
             c.cid,
             c.cqe_start
             ));
    end
    if (held) held_commands++;
  end

  $display(
      "FIGURE %s: %0d Reads, %0d with a list read on AR through the hold, %0d list reads taken after their CQE address",
      name, all.size(), held_commands, taken_late);
  expect_true(completed == AR_HOLD_COMMANDS, $sformatf(
              "%s: %0d of %0d Reads completed", name, completed, AR_HOLD_COMMANDS));
  expect_true(held_commands >= AR_HOLD_COMMANDS / 2, $sformatf(
              "%s: only %0d of %0d Reads had a list read on AR through the hold",
              name,
              held_commands,
              AR_HOLD_COMMANDS
              ));
  expect_true(taken_late == 0, $sformatf(
              "%s: %0d list reads taken after the CQE address of their command", name, taken_late));
endtask

task automatic run_listseg_test(string name, output bit found);
  found = 1;
  case (name)
    "list_after_cqe_ar_hold": test_list_after_cqe_ar_hold();
    default: found = 0;
  endcase
endtask
