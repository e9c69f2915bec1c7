// Held Reads of the pointer walker test, included in tb

// Held loads wait here, by tag, until their report moves them to a port.
cmd_t held[int];
int hold_pct;
int first_reads_max;
int loads_on_full_ids;
int reports_seen;
int reports_at_once;
int reports_on_error;
int reports_two_lines;
int held_max;
int looks_at_held;
int late_claims;

localparam int FIRST_CAP = 16;
localparam int REPORT_LATE = 64;

// The lines of the first descriptor, as the rule gives them: one, or two
// when the segment starts in the last qword of a line, and none when the
// walk fails at load.
function automatic void plan_first(cmd_t c);
  bit [3:0] dtype = c.dptr[127:124];
  bit [3:0] subtype = c.dptr[123:120];
  bit [31:0] seg_len = c.dptr[95:64];
  u64 seg_addr = c.dptr[63:0];
  c.first_line.delete();
  c.first_ar.delete();
  c.first_done.delete();
  c.first_err.delete();
  c.at_once = 1;
  if ((dtype == T_SEG || dtype == T_LAST) && subtype == 0 && seg_len != 0 &&
        seg_len[3:0] == 0 && seg_addr[2:0] == 0 && c.len != 0) begin
    c.at_once = 0;
    c.first_line.push_back(seg_addr & ~64'd63);
    if (seg_addr[5:3] == 3'd7) c.first_line.push_back((seg_addr & ~64'd63) + 64);
  end
  foreach (c.first_line[i]) begin
    c.first_ar.push_back(0);
    c.first_done.push_back(0);
    c.first_err.push_back(0);
  end
endfunction

// an SGL Read as nd_tags holds it, its segments on lines of their own
function automatic cmd_t make_held(int unsigned len, int unsigned bucket_pct,
                                   int unsigned max_block, int qword, sgl_fault_e fault);
  cmd_t c;
  fresh_lines = 1;
  fresh_qword = qword;
  c = make_sgl(len, 0, bucket_pct, max_block, 0, fault);
  fresh_lines = 0;
  fresh_qword = -1;
  c.hold = (c.dptr[127:124] == T_SEG || c.dptr[127:124] == T_LAST);
  if (c.hold) plan_first(c);
  return c;
endfunction

// one Last Segment of data blocks, at the given qword of a line or anywhere
function automatic cmd_t make_held_last(int qword, int count);
  cmd_t c = new();
  u64 seg;
  u64 a;
  int unsigned bytes;
  fresh_lines = 1;
  fresh_qword = qword;
  seg = alloc_seg(16 * count);
  fresh_lines = 0;
  fresh_qword = -1;
  c.len = 0;
  for (int k = 0; k < count; k++) begin
    bytes = 4 * $urandom_range(1, 512);
    a = alloc_bytes(bytes);
    wr_desc(seg + 16 * k, desc(T_DATA, 0, bytes, a));
    c.add_region(a, bytes);
    c.len += bytes;
  end
  c.sgl = 1;
  c.dptr = desc(T_LAST, 0, 16 * count, seg);
  c.hold = 1;
  c.expect_sc = SC_OK;
  c.check_sc = 1;
  plan_first(c);
  return c;
endfunction

// a held Read whose SGL1 fails at load
function automatic cmd_t make_held_bad(bit [127:0] sgl1, bit [7:0] sc);
  cmd_t c = new();
  c.sgl = 1;
  c.len = 4096;
  c.dptr = sgl1;
  c.hold = 1;
  c.expect_sc = sc;
  c.check_sc = 1;
  plan_first(c);
  if (!c.at_once) fail("test bug: a bad SGL1 that the rule reads lines for");
  return c;
endfunction

// list reads of the walk, and which of them read a held load's first line
function automatic void note_first_ar(ref read_t r);
  r.first_tag = -1;
  r.first_idx = 0;
  if (r.id[5]) return;
  walk_reads_out++;
  foreach (held[t]) begin
    foreach (held[t].first_line[i]) begin
      if (held[t].first_line[i] == r.addr && held[t].first_ar[i] == 0) begin
        held[t].first_ar[i] = cycle;
        r.first_tag = t;
        r.first_idx = i;
        first_reads_out++;
        if (first_reads_out > first_reads_max) first_reads_max = first_reads_out;
        if (first_reads_out > FIRST_CAP)
          fail($sformatf("%0d first-line reads out, over the cap of %0d", first_reads_out, FIRST_CAP
               ));
        return;
      end
    end
  end
endfunction

function automatic void note_first_done(read_t r);
  if (r.id[5]) return;
  walk_reads_out--;
  if (r.first_tag < 0) return;
  first_reads_out--;
  if (held.exists(
          r.first_tag
      ) && held[r.first_tag].first_ar[r.first_idx] != 0 &&
          held[r.first_tag].first_line[r.first_idx] == r.addr) begin
    held[r.first_tag].first_done[r.first_idx] = cycle;
    held[r.first_tag].first_err[r.first_idx]  = poisoned(r.addr);
  end
endfunction

// The report comes once per held load, after the lines of its first
// descriptor are in or one of them failed, or soon after a load that
// fails at once.
function automatic void check_report(int tag);
  cmd_t c;
  u64   due = 0;
  u64   err_at = 0;
  u64   ar_last = 0;
  u64   in_first = 0;
  bit   all_in = 1;
  bit   failed = 0;
  reports_seen++;
  if (!held.exists(tag)) begin
    fail($sformatf("report of tag %0d, which has no held load waiting", tag));
    return;
  end
  c = held[tag];
  if (c.fstop_load || c.race) begin
    // the first lines of a stopped function need not be read
    stopped_reports++;
  end else if (c.at_once) begin
    reports_at_once++;
    if (cycle - c.load_at > REPORT_LATE)
      fail($sformatf(
           "%s tag %0d: failed load reported %0d cycles after it", c.name, tag, cycle - c.load_at));
  end else begin
    foreach (c.first_line[i]) begin
      if (c.first_done[i] == 0) begin
        all_in = 0;
      end else begin
        if (c.first_done[i] > due) due = c.first_done[i];
        if (in_first == 0 || c.first_done[i] < in_first) in_first = c.first_done[i];
        if (c.first_err[i] && (!failed || c.first_done[i] < err_at)) begin
          failed = 1;
          err_at = c.first_done[i];
        end
      end
      if (c.first_ar[i] > ar_last) ar_last = c.first_ar[i];
    end
    if (failed) begin
      due = err_at;
      reports_on_error++;
    end
    if (!failed && !all_in) begin
      fail($sformatf(
           "%s tag %0d reported before the lines of its first descriptor are in", c.name, tag));
    end else if (cycle <= due || cycle - due > REPORT_LATE) begin
      fail($sformatf(
           "%s tag %0d reported %0d cycles after its first lines",
           c.name,
           tag,
           longint'(cycle) - longint'(due)
           ));
    end
    if (c.first_line.size() == 2) reports_two_lines++;
    // both lines go out at load, not the second after the first is in
    if (c.check_both_ar && (c.first_ar[0] == 0 || c.first_ar[1] == 0 || ar_last >= in_first))
      fail($sformatf(
           "%s tag %0d: second first line read at %0d, the first line in at %0d",
           c.name,
           tag,
           c.first_ar[1],
           in_first
           ));
  end
  c.reported  = 1;
  c.report_at = cycle;
  held.delete(tag);
  active[c.h2d?0 : 1].push_back(c);
endfunction

always @(negedge clk) begin
  if (rst_n && first_valid) check_report(int'(first_tag));
end

// looks of the list prefetch at walks still held, and first lines that took
// an ID because they had waited too long, off their turn
always @(posedge clk) begin
  if (rst_n && dut.u_pipe.ahead_res_valid && held.exists(int'(dut.u_pipe.tag_w4))) looks_at_held++;
  if (rst_n && dut.u_fetch.first_take && dut.u_fetch.first_late && !dut.u_fetch.first_turn_q)
    late_claims++;
end

// ---------------------------------------------------------------------
// scenarios

task automatic held_directed();
  cmd_t c;
  u64 seg;
  int unsigned old_min = lat_min;
  int unsigned old_max = lat_max;

  // Segment and Last Segment SGL1 at every qword of a line
  for (int q = 0; q < 8; q++) begin
    submit(make_held(8192 + 512 * $urandom_range(0, 16), 0, 1024, q, SF_NONE),
           "held read, segments", 0);
    submit(make_held_last(q, $urandom_range(1, 6)), "held read, last segment", 0);
  end

  // an error on a first line, on each line of a straddling descriptor
  for (int k = 0; k < 4; k++) begin
    c = make_held(8192, 0, 1024, (k < 2) ? 7 : $urandom_range(0, 6), SF_NONE);
    poison[c.first_line[(k==1)?1 : 0]>>6] = 1;
    c.expect_sc = SC_XFER;
    submit(c, "held read, first line slverr", 0);
  end

  // SGL1 that fails at load
  seg = alloc_seg(64);
  submit(make_held_bad(desc(T_SEG, 0, 0, seg), SC_NUM_DESC), "held read, segment of length 0", 0);
  submit(make_held_bad(desc(T_LAST, 0, 0, seg), SC_NUM_DESC), "held read, last of length 0", 0);
  submit(make_held_bad(desc(T_SEG, 0, 40, seg), SC_NUM_DESC),
         "held read, length not a multiple of 16", 0);
  submit(make_held_bad(desc(T_LAST, 0, 48, seg + 4), SC_NUM_DESC),
         "held read, segment not qword aligned", 0);
  submit(make_held_bad(desc(T_SEG, 4'h1, 48, seg), SC_SGL_TYPE), "held read, segment subtype", 0);

  // aborted before the load, its lines read all the same
  c = make_held(8192, 0, 1024, -1, SF_NONE);
  c.abort_load = 1;
  c.abort_at = 0;
  submit(c, "held read, aborted", 0);
  c = make_held(8192, 0, 1024, 7, SF_NONE);
  poison[c.first_line[1]>>6] = 1;
  c.abort_load = 1;
  c.abort_at = 0;
  submit(c, "held read, aborted, first line slverr", 0);
  drain("held reads");

  // A segment at qword 7 reads both lines at load, well before either is in.
  lat_min = 200;
  lat_max = 260;
  for (int k = 0; k < 6; k++) begin
    c = (k % 2) ? make_held(16384, 0, 2048, 7, SF_NONE) : make_held_last(7, $urandom_range(1, 6));
    c.check_both_ar = 1;
    submit(c, "held read at qword 7", 0);
  end
  drain("held reads at qword 7");
  lat_min = old_min;
  lat_max = old_max;
endtask

// Long list walks take every read ID, and held loads come behind them.
task automatic held_on_full_ids();
  int unsigned old_min = lat_min;
  int unsigned old_max = lat_max;
  int walks = (NUM_TAGS < 64) ? NUM_TAGS / 2 : 40;
  lat_min = 400;
  lat_max = 460;
  loads_on_full_ids = 0;
  for (int i = 0; i < walks; i++) begin
    submit(make_prp(131072, 0, $urandom_range(0, 511), PF_NONE), "list walk", i % 2);
  end
  for (int i = 0; i < 24; i++) begin
    submit(make_held(8192 + 512 * $urandom_range(0, 16), 0, 1024, -1, SF_NONE),
           "held read on full IDs", 0);
  end
  drain("held reads with every read ID taken");
  if (loads_on_full_ids == 0) fail("no held load came while every list read ID was taken");
  lat_min = old_min;
  lat_max = old_max;
endtask

// Bursts of 32 held loads must leave read IDs for the refills of a write
// that takes a page every 90 cycles, 720 cycles per list line against
// 480-cycle host reads.
task automatic held_against_refill();
  cmd_t s = make_prp(262144, 0, 300, PF_NONE);
  int unsigned old_min = lat_min;
  int unsigned old_max = lat_max;
  lat_min = 470;
  lat_max = 490;
  first_reads_max = 0;
  s.measure = 1;
  s.pace = 90;
  s.use_regs = 0;
  s.name = "paced write against held loads";
  s.h2d = 1;
  pending[0].push_back(s);
  cmds_open++;
  for (int b = 0; b < 12; b++) begin
    for (int i = 0; i < 32; i++) submit(make_held_last(-1, 1), "held burst", 0);
    repeat (500) @(posedge clk);
  end
  drain("paced write against bursts of held loads");
  if (first_reads_max < FIRST_CAP)
    fail($sformatf("first-line reads reached %0d, never their cap", first_reads_max));
  lat_min = old_min;
  lat_max = old_max;
endtask

// SLVERR on the line of a straddling first descriptor that returns first,
// while the other line is held back, in both orders. The walk reports once.
// In the reuse cases the Read ends and its tag is loaded again with a new
// held Read before the late line is in, and the new load must wait for its
// own lines. Those Reads are aborted, so that they end without the late line.
task automatic held_first_errors();
  int old_reuse = reuse_pct;
  for (int k = 0; k < 4; k++) begin
    bit   fail_second = k[0];
    bit   reuse = k[1];
    cmd_t c = make_held_last(7, $urandom_range(2, 6));
    cmd_t next;
    poison[c.first_line[fail_second]>>6] = 1;
    line_delay[c.first_line[!fail_second]] = 3000;
    c.expect_sc = SC_XFER;
    if (reuse) c.abort_at = 0;
    reuse_pct = reuse ? 100 : 0;
    submit(c, $sformatf("held read, slverr on line %0d before the other", fail_second), 0);
    while (!c.finished) @(posedge clk);
    if (reuse) begin
      next = make_held_last($urandom_range(6, 7), $urandom_range(1, 6));
      submit(next, "held read on a tag whose last first line is out", 0);
      while (next.load_at == 0) @(posedge clk);
      if (next.tag != c.tag) fail("test bug: the tag was not loaded again");
      if (line_delay.exists(c.first_line[!fail_second]) && reads.size() == 0)
        fail("test bug: the late line came in before the tag was loaded again");
    end
    drain("held read with slverr on its first line in");
    line_delay.delete(c.first_line[!fail_second]);
    reuse_pct = old_reuse;
  end
endtask

// A look of the list prefetch at a held walk whose first line is still out
// starts no stream. The walk is looked at again later, and its stream starts
// after the report.
task automatic held_looked_at();
  cmd_t c = make_chain_walk("held walk looked at", 8);
  u64   line;
  int   looks;
  int   waited = 0;
  while (dut.u_ahead.live_q != '0 && waited < 40_000) begin
    waited++;
    @(posedge clk);
  end
  if (dut.u_ahead.live_q != '0) fail("test bug: no stream of the list prefetch was free");
  c.hold = 1;
  plan_first(c);
  line_delay[c.first_line[0]] = 1500;
  looks = looks_at_held;
  submit(c, "held walk looked at", 0);
  drain("held walk looked at");
  line_delay.delete(c.first_line[0]);
  line = first_ahead(c);
  if (looks_at_held == looks)
    fail($sformatf("tag %0d: the list prefetch never looked at the held walk", c.tag));
  if (line == 0) fail($sformatf("tag %0d: no stream for the held walk after its report", c.tag));
  else if (ahead_at[line] <= c.report_at)
    fail($sformatf(
         "tag %0d: stream read line %h at %0d, the report came at %0d",
         c.tag,
         line,
         ahead_at[line],
         c.report_at
         ));
endtask

// the given tag goes to the next load
function automatic void front_tag(int tag);
  foreach (free_tags[i]) begin
    if (free_tags[i] == tag) begin
      free_tags.delete(i);
      break;
    end
  end
  free_tags.push_front(tag);
endfunction

task automatic held_on_tag(int tag, ref cmd_t loads[$]);
  cmd_t c = make_held_last(0, 1);
  front_tag(tag);
  submit(c, $sformatf("held read on tag %0d", tag), 0);
  while (c.load_at == 0) @(posedge clk);
  if (c.tag != tag) fail($sformatf("test bug: tag %0d loaded on %0d", tag, c.tag));
  repeat (4) @(posedge clk);
  loads.push_back(c);
endtask

// Tags of group 0 only. Tags 0 to 9 take the group's pointer to 10, tags 10
// to 25 fill the 16 first-line reads while the host holds every read, and
// tag 26 waits in the head register with the pointer at 27. Tag 4, loaded
// again, is pushed before 28 and 30, but it lies below the pointer, so
// their first lines go out ahead of its own.
task automatic held_below_pointer();
  cmd_t loads[$];
  cmd_t late [$];
  for (int t = 0; t < 10; t++) held_on_tag(t, loads);
  drain("held reads on tags 0 to 9");
  stall_reads = 1;
  loads.delete();
  for (int t = 10; t < 26; t++) held_on_tag(t, loads);
  held_on_tag(26, late);
  held_on_tag(4, late);
  held_on_tag(28, late);
  held_on_tag(30, late);
  repeat (50) @(posedge clk);
  foreach (late[i])
    if (late[i].first_ar[0] != 0)
      fail($sformatf("tag %0d: first line read past the cap of %0d", late[i].tag, FIRST_CAP));
  for (int i = 0; i < 4; i++) begin
    void'(release_reads(1));
    repeat (80) @(posedge clk);
  end
  stall_reads = 0;
  void'(release_reads(NUM_TAGS));
  foreach (late[i])
    if (late[i].first_ar[0] == 0) fail($sformatf("tag %0d: first line never read", late[i].tag));
  if (!(late[0].first_ar[0] < late[2].first_ar[0] && late[2].first_ar[0] < late[3].first_ar[0] &&
        late[3].first_ar[0] < late[1].first_ar[0]))
    fail($sformatf(
         "first lines of tags 26, 28, 30 and 4 read at %0d, %0d, %0d and %0d",
         late[0].first_ar[0],
         late[2].first_ar[0],
         late[3].first_ar[0],
         late[1].first_ar[0]
         ));
  drain("held read loaded again below the pointer");
endtask

function automatic void held_summary();
  $display(
      "%0d held loads reported: %0d at once, %0d on a failed read, %0d with two lines, %0d held at once at most",
      reports_seen, reports_at_once, reports_on_error, reports_two_lines, held_max);
  if (held.size() != 0) fail($sformatf("%0d held loads were never reported", held.size()));
  if (reports_on_error == 0 || reports_at_once == 0 || reports_two_lines == 0)
    fail("a kind of report was never seen");
endfunction
