// Refused refills of the pointer walker test, included in tb

localparam int NUM_IDS = 32;
localparam int GROUP = 10;

// A refused line must go out within this many cycles in which the host
// memory holds fewer than NUM_IDS walk reads. The host memory frees an ID at
// the last beat and takes it at the AR handshake, a few cycles earlier and
// later than the walker does, so this count runs a little ahead of the
// walker's own.
localparam int REFILL_BOUND = 8 * NUM_TAGS + 2;

// An ID taken just before a walk ends may still put its AR out a few
// cycles later.
localparam int END_GRACE = 16;

// streams of the list prefetch, and how long one waits for a match
localparam int STREAMS = 4;
localparam int STREAM_DROP = 32_768;

// list lines of the walks built here, and the refills refused for them
cmd_t line_owner[u64];
int line_reads[u64];
cmd_t refused_by[u64];
int unsigned refused_wait[u64];
bit refused_late[u64];
bit keep_marks;
int refills_refused;
int refills_retried;
int refills_late;
int refused_max_wait;
int unsigned refused_last_wait;
int looks_at_refused;

// first read of each list line by the list prefetch
u64 ahead_at[u64];

// first lines of held loads against refused refills
cmd_t first_waiting[$];
bit first_turn;
int firsts_read;

function automatic int reads_of(u64 line);
  return line_reads.exists(line) ? line_reads[line] : 0;
endfunction

function automatic void own_lines(cmd_t c);
  foreach (c.list_lines[i]) line_owner[c.list_lines[i]] = c;
endfunction

function automatic void drop_refusal(u64 line);
  refused_by.delete(line);
  refused_wait.delete(line);
  refused_late.delete(line);
endfunction

function automatic void note_refill_ar(read_t r);
  cmd_t c;
  if (r.id[5]) begin
    if (!ahead_at.exists(r.addr)) ahead_at[r.addr] = cycle;
    return;
  end
  if (r.first_tag >= 0) firsts_read++;
  if (!line_owner.exists(r.addr)) return;
  c = line_owner[r.addr];
  line_reads[r.addr] = reads_of(r.addr) + 1;
  if (line_reads[r.addr] > 1)
    fail($sformatf(
         "%s tag %0d: list line %h read %0d times", c.name, c.tag, r.addr, line_reads[r.addr]));
  if (c.ended_at != 0 && cycle > c.ended_at + END_GRACE)
    fail($sformatf(
         "%s tag %0d: list line %h read %0d cycles after its walk ended",
         c.name,
         c.tag,
         r.addr,
         cycle - c.ended_at
         ));
  if (c.hold && r.addr == c.want_line) begin
    foreach (c.first_done[i]) begin
      if (c.first_done[i] == 0) begin
        fail($sformatf(
             "%s tag %0d, segment %h of %0d bytes: line %h read before its first line %h is in",
             c.name,
             c.tag,
             c.dptr[63:0],
             c.dptr[95:64],
             r.addr,
             c.first_line[i]
             ));
        break;
      end
    end
  end
  if (refused_by.exists(r.addr)) begin
    refills_retried++;
    refused_last_wait = refused_wait[r.addr];
    if (refused_wait[r.addr] > refused_max_wait) refused_max_wait = refused_wait[r.addr];
    drop_refusal(r.addr);
  end
endfunction

// Waits count only while the host memory holds a walk read ID free. The host
// memory calls this at each edge ahead of its own reads and answers, so that
// the count sees the IDs and refusals as they stood before the edge.
function automatic void count_refused_waits();
  if (walk_reads_out < NUM_IDS) begin
    foreach (refused_by[line]) begin
      refused_wait[line]++;
      if (refused_wait[line] > REFILL_BOUND && !refused_late[line]) begin
        refused_late[line] = 1;
        refills_late++;
        fail($sformatf(
             "%s tag %0d: refused refill of line %h not read within %0d cycles with an ID free",
             refused_by[line].name,
             refused_by[line].tag,
             line,
             REFILL_BOUND
             ));
      end
    end
  end
endfunction

// ---------------------------------------------------------------------
// walks and their stops

// Phase a leaves a walk two items before list line k with line k on chip,
// and phase b takes it into line k, so that it wants line k + 1. Either
// stop may be off by one item from where the walker decides, so lines
// k - 1 and k need three items each.
function automatic int seg_of_line(cmd_t c, int k);
  foreach (c.item_line[i]) if (c.item_line[i] == k) return c.item_seg0 + i;
  return -1;
endfunction

function automatic int items_in_line(cmd_t c, int k);
  int n = 0;
  foreach (c.item_line[i]) if (c.item_line[i] == k) n++;
  return n;
endfunction

function automatic int refill_line(cmd_t c);
  for (int k = 2; k + 1 < c.list_lines.size(); k++) begin
    if (items_in_line(c, k - 1) >= 3 && items_in_line(c, k) >= 3) return k;
  end
  return -1;
endfunction

function automatic cmd_t make_list_walk(string name, bit h2d);
  cmd_t c = make_prp(131072, 0, $urandom_range(0, 500), PF_NONE);
  c.whole_pages = 1;
  c.use_regs = 0;
  c.name = name;
  c.h2d = h2d;
  if (refill_line(c) < 0) fail("test bug: a list walk without a line to refill");
  own_lines(c);
  return c;
endfunction

// One Last Segment of page-sized blocks at an odd qword, which the list
// prefetch leaves to the walk, longer than the transfer. The transfer ends
// extra items after the first item of line k, the one that wants line k + 1.
function automatic cmd_t make_short_walk(string name, int extra);
  cmd_t c = new();
  u64   seg;
  u64   a;
  int   k;
  int   count = 20;
  fresh_lines = 1;
  fresh_qword = 2 * $urandom_range(0, 3) + 1;
  seg = alloc_seg(16 * count);
  fresh_lines = 0;
  fresh_qword = -1;
  for (int i = 0; i < count; i++) begin
    a = alloc_page();
    wr_desc(seg + 16 * i, desc(T_DATA, 0, PAGE, a));
    c.add_region(a, PAGE);
    c.add_list_qword(seg + 16 * i, 0);
    c.add_list_qword(seg + 16 * i + 8, 1);
  end
  k = refill_line(c);
  c.sgl = 1;
  c.item_seg0 = 0;
  c.len = PAGE * (seg_of_line(c, k) + extra + 1);
  c.dptr = desc(T_LAST, 0, 16 * count, seg);
  c.expect_sc = SC_OK;
  c.check_sc = 1;
  c.whole_pages = 1;
  c.use_regs = 0;
  c.name = name;
  c.h2d = 0;
  own_lines(c);
  return c;
endfunction

// Segments of seven page-sized blocks and a pointer, each on two lines of
// its own at qword 0, so the list prefetch can follow the whole chain.
function automatic cmd_t make_chain_walk(string name, int count);
  cmd_t c = new();
  u64 seg[$];
  u64 a;
  bit last;
  fresh_lines = 1;
  for (int s = 0; s < count; s++) begin
    fresh_qword = 0;
    seg.push_back(alloc_seg(128));
  end
  fresh_lines = 0;
  fresh_qword = -1;
  for (int s = 0; s < count; s++) begin
    for (int i = 0; i < 7; i++) begin
      a = alloc_page();
      wr_desc(seg[s] + 16 * i, desc(T_DATA, 0, PAGE, a));
      c.add_region(a, PAGE);
      c.add_list_qword(seg[s] + 16 * i, 0);
      c.add_list_qword(seg[s] + 16 * i + 8, 1);
    end
    if (s + 1 < count) begin
      last = (s + 2 == count);
      wr_desc(seg[s] + 112, desc(last ? T_LAST : T_SEG, 0, last ? 112 : 128, seg[s+1]));
      c.add_list_qword(seg[s] + 112, 0);
      c.add_list_qword(seg[s] + 120, 0);
    end
  end
  c.sgl = 1;
  c.item_seg0 = 0;
  c.len = PAGE * 7 * count;
  c.dptr = desc((count == 1) ? T_LAST : T_SEG, 0, (count == 1) ? 112 : 128, seg[0]);
  c.expect_sc = SC_OK;
  c.check_sc = 1;
  c.whole_pages = 1;
  c.use_regs = 0;
  c.name = name;
  c.h2d = 0;
  if (refill_line(c) < 0) fail("test bug: a chain walk without a line to refill");
  own_lines(c);
  return c;
endfunction

// the line of a walk that the list prefetch read first, or 0
function automatic u64 first_ahead(cmd_t c);
  u64 line = 0;
  u64 at = 0;
  foreach (c.list_lines[i]) begin
    if (ahead_at.exists(c.list_lines[i]) && (line == 0 || ahead_at[c.list_lines[i]] < at)) begin
      line = c.list_lines[i];
      at   = ahead_at[line];
    end
  end
  return line;
endfunction

task automatic wait_ahead(cmd_t c);
  for (int waited = 0; waited < 2000; waited++) begin
    if (first_ahead(c) != 0) break;
    @(posedge clk);
  end
endtask

task automatic resume(cmd_t c, int stop);
  c.stop_at = stop;
  if (c.stopped) begin
    c.stopped = 0;
    active[c.h2d?0 : 1].push_back(c);
  end
endtask

task automatic wait_stopped(cmd_t c);
  while (!c.stopped && !c.finished) @(posedge clk);
endtask

// Load the walks a group at a time and take each to its first stop, with
// few enough list reads out that none is refused, then let every read in.
task automatic prepare(cmd_t walks[$]);
  int k;
  for (int i = 0; i < walks.size(); i += GROUP) begin
    for (int w = i; w < i + GROUP && w < walks.size(); w++) begin
      walks[w].stop_at = seg_of_line(walks[w], refill_line(walks[w])) - 2;
      walks[w].id = cmds_open;
      pending[0].push_back(walks[w]);
      cmds_open++;
    end
    for (int w = i; w < i + GROUP && w < walks.size(); w++) wait_stopped(walks[w]);
  end
  while (walk_reads_out != 0) @(posedge clk);
  repeat (40) @(posedge clk);
  foreach (walks[w]) begin
    k = refill_line(walks[w]);
    walks[w].want_line = walks[w].list_lines[k+1];
    for (int n = 0; n <= k; n++)
    if (reads_of(walks[w].list_lines[n]) != 1)
      fail($sformatf(
           "%s tag %0d: list line %0d read %0d times before its stop",
           walks[w].name,
           walks[w].tag,
           n,
           reads_of(
               walks[w].list_lines[n]
           )
           ));
    if (reads_of(walks[w].want_line) != 0)
      fail($sformatf(
           "%s tag %0d: line %h read before the walk left the line ahead of it",
           walks[w].name,
           walks[w].tag,
           walks[w].want_line
           ));
  end
endtask

// Take each walk into its next line. While every ID is held, each such
// refill is refused.
task automatic enter_next_line(cmd_t walks[$]);
  foreach (walks[w]) resume(walks[w], seg_of_line(walks[w], refill_line(walks[w])) + 1);
  foreach (walks[w]) wait_stopped(walks[w]);
  repeat (20) @(posedge clk);
endtask

// Holders take every walk read ID with refills that the host memory keeps.
task automatic hold_every_id(cmd_t holders[$]);
  stall_reads = 1;
  enter_next_line(holders);
  foreach (holders[w]) begin
    if (reads_of(holders[w].want_line) != 1)
      fail($sformatf(
           "%s tag %0d: refill of line %h not read on entering the line before it",
           holders[w].name,
           holders[w].tag,
           holders[w].want_line
           ));
  end
  if (walk_reads_out != NUM_IDS)
    fail($sformatf("%0d of %0d walk read IDs held", walk_reads_out, NUM_IDS));
endtask

task automatic refuse(cmd_t walks[$]);
  enter_next_line(walks);
  foreach (walks[w]) begin
    if (walks[w].finished) continue;
    if (reads_of(walks[w].want_line) != 0) begin
      fail($sformatf(
           "%s tag %0d: refill of line %h read with every ID held",
           walks[w].name,
           walks[w].tag,
           walks[w].want_line
           ));
    end else begin
      refused_by[walks[w].want_line]   = walks[w];
      refused_wait[walks[w].want_line] = 0;
      refused_late[walks[w].want_line] = 0;
      refills_refused++;
    end
  end
endtask

// A walk that waits for its first lines wants no refill, so a held load
// with one first line reads the next line of its segment only once the
// first is in.
function automatic void own_next_line(cmd_t c);
  u64 seg_end = c.dptr[63:0] + c.dptr[95:64] - 1;
  if (c.first_line.size() != 1 || seg_end < c.first_line[0] + 64) return;
  c.want_line = c.first_line[0] + 64;
  line_owner[c.want_line] = c;
endfunction

// the oldest reads that the host memory holds get their data
function automatic int release_reads(int count);
  int freed = 0;
  foreach (reads[i]) begin
    if (reads[i].stall && freed < count) begin
      reads[i].stall = 0;
      reads[i].due   = cycle + 4;
      freed++;
    end
  end
  return freed;
endfunction

function automatic int first_lines_unread();
  int n = 0;
  foreach (first_waiting[w])
  foreach (first_waiting[w].first_ar[i]) if (first_waiting[w].first_ar[i] == 0) n++;
  return n;
endfunction

// Freed IDs as the design description gives them out. Refused refills take
// them while no first line waits, first lines while no refused refill waits,
// and the two take turns while both wait. A queue of first lines that was
// empty starts with the refills' turn.
function automatic void split_ids(int count, output int to_refills, output int to_firsts);
  int refused = refused_by.size();
  int firsts = first_lines_unread();
  to_refills = 0;
  to_firsts  = 0;
  repeat (count) begin
    if (refused != 0 && firsts != 0) begin
      if (first_turn) begin
        to_firsts++;
        firsts--;
      end else begin
        to_refills++;
        refused--;
      end
      first_turn = !first_turn;
    end else if (refused != 0) begin
      to_refills++;
      refused--;
    end else if (firsts != 0) begin
      to_firsts++;
      firsts--;
      first_turn = 0;
    end
  end
endfunction

// Free some IDs and wait for the refused lines and first lines that the model
// gives them to, for one refused line to pass the bound, or for every ID to
// be taken again by other reads.
task automatic free_ids(int count);
  int retried = refills_retried;
  int firsts = firsts_read;
  int want;
  int want_firsts;
  int full = 0;
  int free = 0;
  split_ids(count, want, want_firsts);
  void'(release_reads(count));
  repeat (8) @(posedge clk);
  while ((refills_retried < retried + want || firsts_read < firsts + want_firsts) &&
         free <= REFILL_BOUND && full < 100) begin
    if (walk_reads_out == NUM_IDS) full++;
    else begin
      full = 0;
      free++;
    end
    @(posedge clk);
  end
  repeat (20) @(posedge clk);
  if (refills_retried - retried != want || firsts_read - firsts != want_firsts)
    fail($sformatf(
         "%0d refused refills and %0d first lines read on %0d freed IDs, %0d and %0d expected",
         refills_retried - retried,
         firsts_read - firsts,
         count,
         want,
         want_firsts
         ));
endtask

task automatic release_all();
  int free = 0;
  stall_reads = 0;
  void'(release_reads(NUM_IDS));
  while (refused_by.size() != 0 && free <= REFILL_BOUND) begin
    if (walk_reads_out < NUM_IDS) free++;
    @(posedge clk);
  end
  while (walk_reads_out != 0) @(posedge clk);
  repeat (20) @(posedge clk);
endtask

// every walk to its last segment, and the refused lines accounted for
task automatic finish_walks(cmd_t walks[$], string what);
  foreach (walks[w]) resume(walks[w], -1);
  drain(what);
  if (refused_by.size() != 0) begin
    fail($sformatf("%0d refused refills never read", refused_by.size()));
    refused_by.delete();
    refused_wait.delete();
    refused_late.delete();
  end
endtask

// The mark goes in with the clock edge, as from the flops of nd_tags, so
// that a pending bit and its mark are both seen for one cycle.
task automatic mark(cmd_t c);
  tags_abort_vec[c.tag] <= 1;
  c.abort_at = c.segs;
  c.ended_at = cycle;
  if (refused_by.exists(c.want_line)) drop_refusal(c.want_line);
endtask

// the tags of the given walks go first to the next loads
function automatic void reuse_tags(cmd_t walks[$]);
  foreach (walks[w]) begin
    foreach (free_tags[i]) begin
      if (free_tags[i] == walks[w].tag) begin
        free_tags.delete(i);
        break;
      end
    end
    free_tags.push_front(walks[w].tag);
  end
endfunction

function automatic void check_reuse(cmd_t old[$], cmd_t fresh[$]);
  foreach (old[w]) begin
    bit found = 0;
    foreach (fresh[i]) if (fresh[i].tag == old[w].tag) found = 1;
    if (!found)
      fail($sformatf("test bug: tag %0d of %s not loaded again", old[w].tag, old[w].name));
  end
endfunction

function automatic void make_holders(ref cmd_t holders[$]);
  holders.delete();
  for (int i = 0; i < NUM_IDS; i++) holders.push_back(make_list_walk("holder", i % 2));
endfunction

// ---------------------------------------------------------------------
// scenarios

// One write is refused while holders keep every ID, and its line must go out
// once one holder's read returns, with no request of its own. Two reads end
// their transfers in the line that the refused refill would fill, so nothing
// may be read for them.
task automatic refill_one_tag();
  cmd_t holders[$];
  cmd_t walks[$];
  cmd_t ends[$];
  cmd_t one[$];
  cmd_t w = make_list_walk("write refused a refill", 1);
  make_holders(holders);
  ends.push_back(make_short_walk("read ending in its refill line", 0));
  ends.push_back(make_short_walk("read ending after its refill line", 2));
  walks = holders;
  walks.push_back(w);
  walks = {walks, ends};
  prepare(walks);
  hold_every_id(holders);
  one.push_back(w);
  refuse(one);

  // transfers that end where a refill would be refused
  foreach (ends[i]) resume(ends[i], -1);
  foreach (ends[i]) while (!ends[i].finished) @(posedge clk);

  free_ids(1);
  $display("refused refill of one tag read %0d cycles after an ID was free", refused_last_wait);
  free_ids(4);
  repeat (REFILL_BOUND) @(posedge clk);
  release_all();
  finish_walks(walks, "refill of one tag");
endtask

// Many walks are refused together and held loads come in behind them. IDs
// are freed one at a time, then in a burst, then all at once, and the first
// lines of the held loads take turns with the refused refills, which keep
// waiting throughout.
task automatic refill_many_tags();
  cmd_t holders[$];
  cmd_t walks[$];
  cmd_t refused[$];
  cmd_t loads[$];
  int count = (NUM_TAGS < 128) ? 16 : 96;
  int count_held = (NUM_TAGS < 128) ? 8 : 24;
  make_holders(holders);
  for (int i = 0; i < count; i++) refused.push_back(make_list_walk("walk refused a refill", i % 2));
  walks = {holders, refused};
  prepare(walks);
  hold_every_id(holders);
  refuse(refused);

  // every other segment at an odd qword and longer than its first line
  for (int i = 0; i < count_held; i++) begin
    cmd_t c = (i % 2) ? make_held_last(
        2 * $urandom_range(0, 2) + 1, $urandom_range(4, 6)
    ) : make_held(
        8192, 0, 1024, -1, SF_NONE
    );
    c.stop_at = 0;
    loads.push_back(c);
    submit(c, "held read behind refused refills", 0);
  end
  foreach (loads[i]) while (loads[i].load_at == 0) @(posedge clk);
  repeat (100) @(posedge clk);
  foreach (loads[i]) own_next_line(loads[i]);

  first_waiting = loads;
  first_turn = 0;
  for (int i = 0; i < 6; i++) free_ids(1);
  free_ids(8);
  if (refused_by.size() == 0) fail("test bug: no refused refill left to compete with first lines");
  first_waiting.delete();
  release_all();
  while (held.size() != 0) @(posedge clk);
  walks = {walks, loads};
  finish_walks(walks, "refills of many tags");
endtask

// Refused walks end by their own abort mark, by the marks of a queue
// deletion in one cycle, while two others stay refused. The mover gets
// bucket segments to the end, and the freed tags come back at once with new
// commands, two needing no list and two with lists, while every ID is
// still held.
task automatic refill_ended_walks();
  cmd_t holders[$];
  cmd_t walks  [$];
  cmd_t refused[$];
  cmd_t ended  [$];
  cmd_t fresh  [$];
  cmd_t c;
  make_holders(holders);
  for (int i = 0; i < 6; i++) refused.push_back(make_list_walk("walk ended while refused", i % 2));
  walks = {holders, refused};
  prepare(walks);
  hold_every_id(holders);
  refuse(refused);

  // one abort mark, then the marks of a deletion together
  mark(refused[0]);
  ended.push_back(refused[0]);
  repeat (30) @(posedge clk);
  for (int i = 1; i < 4; i++) begin
    mark(refused[i]);
    ended.push_back(refused[i]);
  end
  foreach (ended[i]) resume(ended[i], -1);
  foreach (ended[i]) while (!ended[i].finished) @(posedge clk);

  // the same tags again, while the IDs are still held
  reuse_tags(ended);
  for (int i = 0; i < 4; i++) begin
    if (i < 2) begin
      c = make_prp(4096 + 4 * $urandom_range(1, 1024), 0, 0, PF_NONE);
      c.whole_pages = 1;
    end else begin
      c = make_list_walk("list walk on a reused tag", i % 2);
      c.stop_at = 1;
    end
    fresh.push_back(c);
    c.use_regs = 0;
    c.id = cmds_open;
    c.name = (i < 2) ? "command on a reused tag" : c.name;
    c.h2d = i % 2;
    pending[0].push_back(c);
    cmds_open++;
  end
  foreach (fresh[i]) while (!fresh[i].finished && !fresh[i].stopped) @(posedge clk);
  check_reuse(ended, fresh);

  // The reused list walks may be refused too, so the freed IDs are not
  // counted here.
  release_all();
  walks = {walks, fresh};
  finish_walks(walks, "walks ended while refused");
endtask

// A controller reset marks every tag, the walks take their bucket segments,
// the reads drain and ctl_clear comes, and the tags are loaded again.
task automatic refill_after_clear();
  cmd_t holders[$];
  cmd_t walks  [$];
  cmd_t refused[$];
  cmd_t fresh  [$];
  make_holders(holders);
  for (int i = 0; i < 4; i++) refused.push_back(make_list_walk("walk refused at reset", i % 2));
  walks = {holders, refused};
  prepare(walks);
  hold_every_id(holders);
  refuse(refused);

  keep_marks = 1;
  foreach (walks[w]) mark(walks[w]);
  finish_walks(walks, "walks marked by a controller reset");
  release_all();
  wait_idle();
  @(posedge clk);
  ctl_clear <= 1;
  @(posedge clk);
  ctl_clear <= 0;
  tags_abort_vec = '0;
  keep_marks = 0;

  reuse_tags(refused);
  for (int i = 0; i < 8; i++) begin
    cmd_t c = make_list_walk("list walk after a reset", i % 2);
    c.id = cmds_open;
    fresh.push_back(c);
    pending[0].push_back(c);
    cmds_open++;
  end
  drain("list walks after a reset");
  check_reuse(refused, fresh);
endtask

// A look of the list prefetch at a walk whose refill was just refused must
// leave the refill pending. Four walks loaded first take every stream, so
// the refused walk is looked at only once the abort mark of one of them
// frees its stream. We then wait until the stream of the refused walk is
// dropped for lack of a match, so that the line can only come from a read
// of the walk, and free one ID.
task automatic refill_looked_at();
  cmd_t holders[$];
  cmd_t streams[$];
  cmd_t walks[$];
  cmd_t one[$];
  cmd_t w;
  u64 line;
  make_holders(holders);

  // every stream taken
  for (int i = 0; i < STREAMS; i++) begin
    cmd_t c = make_chain_walk("walk holding a stream", 8);
    c.stop_at = 0;
    c.id = cmds_open;
    streams.push_back(c);
    pending[0].push_back(c);
    cmds_open++;
  end
  foreach (streams[i]) wait_stopped(streams[i]);
  foreach (streams[i]) begin
    wait_ahead(streams[i]);
    if (first_ahead(streams[i]) == 0)
      fail($sformatf("%s tag %0d: no list line read ahead", streams[i].name, streams[i].tag));
  end

  w = make_chain_walk("walk looked at while refused", 8);
  walks = holders;
  walks.push_back(w);
  prepare(walks);
  hold_every_id(holders);
  one.push_back(w);
  refuse(one);
  if (first_ahead(w) != 0)
    fail($sformatf("test bug: tag %0d looked at before its refill was refused", w.tag));

  // a stream freed, and the look at the refused walk
  mark(streams[0]);
  wait_ahead(w);
  line = first_ahead(w);
  if (line == 0) begin
    fail($sformatf("%s tag %0d: never looked at by the list prefetch", w.name, w.tag));
  end else if (line != w.want_line) begin
    fail($sformatf(
         "%s tag %0d: stream started at line %h, the refused line is %h",
         w.name,
         w.tag,
         line,
         w.want_line
         ));
  end else begin
    looks_at_refused++;
  end

  repeat (STREAM_DROP + 1000) @(posedge clk);
  free_ids(1);
  $display("refused refill after a look read %0d cycles after an ID was free", refused_last_wait);
  release_all();
  walks = {walks, streams};
  finish_walks(walks, "refill looked at by the list prefetch");
endtask

// A held load's first line waits while refused refills wait and a burst of
// loads that read no list keeps their retries from w0, as IDs free one at a
// time. The line takes an ID on its turn or once it has waited ten cycles
// with a free ID, and the bound checker asserts its wait.
task automatic refill_first_late();
  cmd_t holders[$];
  cmd_t walks[$];
  cmd_t refused[$];
  cmd_t loads[$];
  int claims = late_claims;
  make_holders(holders);
  for (int i = 0; i < 8; i++) refused.push_back(make_list_walk("walk refused a refill", i % 2));
  walks = {holders, refused};
  prepare(walks);
  hold_every_id(holders);
  refuse(refused);
  for (int round = 0; round < 6; round++) begin
    cmd_t c = make_held(8192, 0, 1024, -1, SF_NONE);
    c.stop_at = 0;
    loads.push_back(c);
    submit(c, "held read behind a burst of loads", 0);
    while (c.load_at == 0) @(posedge clk);
    for (int i = 0; i < 48; i++) begin
      cmd_t b = make_prp(512, 512 * $urandom_range(0, 7), 0, PF_NONE);
      submit(b, "load without a list", i % 2);
    end
    repeat (4 + round) @(posedge clk);
    void'(release_reads(1));
    repeat (300) @(posedge clk);
  end
  release_all();
  walks = {walks, loads};
  finish_walks(walks, "first lines behind a burst of loads");
  $display("%0d first lines took an ID late, off their turn", late_claims - claims);
  if (late_claims == claims) fail("no first line took an ID for having waited too long");
endtask

// Held loads against saturated refills: every ID held, refused refills
// waiting and the host giving back one read at a time, with up to count
// held loads at once where the tags allow it.
task automatic refill_held_crowd(int count);
  cmd_t holders[$];
  cmd_t walks[$];
  cmd_t refused[$];
  cmd_t loads[$];
  int busy = 0;
  make_holders(holders);
  for (int i = 0; i < ((NUM_TAGS < 128) ? 4 : 32); i++)
    refused.push_back(make_list_walk("walk refused a refill", i % 2));
  walks = {holders, refused};
  prepare(walks);
  hold_every_id(holders);
  refuse(refused);
  held_max = 0;
  for (int i = 0; i < count; i++) begin
    cmd_t c = make_held_last($urandom_range(0, 7), $urandom_range(1, 3));
    loads.push_back(c);
    submit(c, "held read in a crowd", 0);
  end
  repeat (200) @(posedge clk);
  foreach (loads[i]) begin
    while (!loads[i].finished && busy < 2_000_000) begin
      void'(release_reads(1));
      repeat (12) @(posedge clk);
      busy += 12;
    end
  end
  if (busy >= 2_000_000) fail("held reads in a crowd never ended");
  release_all();
  finish_walks(walks, $sformatf("%0d held reads against refused refills", count));
  $display("%0d held reads against refused refills, %0d held at once at most", count, held_max);
  if (held_max <= 32 && NUM_TAGS - walks.size() > 32)
    fail($sformatf("only %0d held loads at once", held_max));
endtask

function automatic void refill_summary();
  $display("%0d refills refused, %0d of them read, longest wait %0d cycles, %0d late",
           refills_refused, refills_retried, refused_max_wait, refills_late);
  if (looks_at_refused == 0) fail("the list prefetch never looked at a refused walk");
endfunction
