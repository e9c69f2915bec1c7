// Port monitors of the top-level testbench, at module scope

int unsigned mon_be_open;
bit mon_be_tags[int];
int unsigned mon_rd_open[4];  // by read source
int unsigned mon_wr_open;
int unsigned mon_cqe_aws;
int unsigned mon_msix_aws;
int unsigned mon_host_handshakes;  // AR and AW
int unsigned mon_sqes_fetched;  // a fetch read is issued only with a tag for each SQE

// SQE fetches by SQ, for the arbitration tests
bit fetch_watch;
int fetch_sqes[int];
int fetch_ars[int];
int fetch_max_burst[int];
int fetch_order[$];  // SQ of every fetch, in AR order
int fetch_size[$];
u64 fetch_cycle[$];

// data transactions that must not start after a given cycle
nd_cmd late_watch[$];
u64 late_after;
int unsigned late_faults;

function automatic int sq_of_fetch(u64 addr);
  foreach (sq_table[q])
  if (addr >= sq_table[q].base && addr < sq_table[q].base + u64'(sq_table[q].entries) * 64)
    return q;
  return -1;
endfunction

function automatic bit in_buffer(nd_cmd c, u64 lo, u64 bytes);
  foreach (c.segs[i])
  if (!c.segs[i].bucket && lo < c.segs[i].addr + c.segs[i].len && lo + bytes > c.segs[i].addr)
    return 1;
  return 0;
endfunction

function automatic void check_late(string what, u64 addr, int beats);
  if (cycle <= late_after) return;
  foreach (late_watch[i])
  if (in_buffer(late_watch[i], addr, 32 * beats)) begin
    late_faults++;
    fail($sformatf(
         "%s of SQ %0d CID %0d at 0x%0h at %0d, after its abort took effect at %0d",
         what,
         late_watch[i].sqid,
         late_watch[i].cid,
         addr,
         cycle,
         late_after
         ));
  end
endfunction

always @(posedge clk) begin
  // an always block of its own would move the seeds of the processes after it
  list_read_cycles = (host_mem.list_read_latency >= 0) ? host_mem.list_read_latency :
      host_mem.read_latency;

  if (!rst_n) begin
    mon_be_open = 0;
    mon_be_tags.delete();
    mon_rd_open = '{default: 0};
    mon_wr_open = 0;
    mon_sqes_fetched = 0;
    mon_cqe_aws = 0;
  end else begin
    if (be_cmd_valid && be_cmd_ready) begin
      mon_be_open++;
      mon_be_tags[be_cmd_tag] = 1;
    end
    if (be_done_valid && be_done_ready) begin
      mon_be_open--;
      mon_be_tags.delete(be_done_tag);
    end
    if (host_arvalid && host_arready) begin
      if (host_arid[7:6] == RID_SRC_SQFETCH) mon_sqes_fetched += (host_arlen + 1) / 2;
      mon_rd_open[host_arid[7:6]]++;
      mon_host_handshakes++;
      if (host_arid[7:6] == RID_SRC_RDMA) check_late("data read", host_araddr, host_arlen + 1);
      if (fetch_watch && host_arid[7:6] == RID_SRC_SQFETCH) begin
        int sq;
        int sqes;
        sq   = sq_of_fetch(host_araddr);
        sqes = (host_arlen + 1) / 2;
        if (!fetch_sqes.exists(sq)) begin
          fetch_sqes[sq] = 0;
          fetch_ars[sq] = 0;
          fetch_max_burst[sq] = 0;
        end
        fetch_sqes[sq] += sqes;
        fetch_ars[sq]++;
        if (sqes > fetch_max_burst[sq]) fetch_max_burst[sq] = sqes;
        fetch_order.push_back(sq);
        fetch_size.push_back(sqes);
        fetch_cycle.push_back(cycle);
      end
    end
    if (host_rvalid && host_rready && host_rlast) mon_rd_open[host_rid[7:6]]--;
    if (host_awvalid && host_awready) begin
      mon_wr_open++;
      mon_host_handshakes++;
      if (host_awid == WID_CQ) mon_cqe_aws++;
      if (host_awid == WID_IRQ) mon_msix_aws++;
      if (host_awid == WID_WDMA) check_late("data write", host_awaddr, host_awlen + 1);
    end
    if (host_bvalid && host_bready) mon_wr_open--;
  end
end

// Flushes taken by the back end, by NSID
int unsigned mon_be_flush_by_nsid[bit [31:0]];
always @(posedge clk)
  if (rst_n && be_cmd_valid && be_cmd_ready && be_cmd_flush) begin
    if (!mon_be_flush_by_nsid.exists(be_cmd_nsid)) mon_be_flush_by_nsid[be_cmd_nsid] = 0;
    mon_be_flush_by_nsid[be_cmd_nsid]++;
  end

// SGL descriptor types
localparam bit [3:0] SGL_DATA = 4'h0;
localparam bit [3:0] SGL_BUCKET = 4'h1;
localparam bit [3:0] SGL_SEGMENT = 4'h2;
localparam bit [3:0] SGL_LAST = 4'h3;

// ---------------------------------------------------------------------
// held Reads, seen at the host and back end ports
// ---------------------------------------------------------------------
// A Read whose SGL1 is a Segment or Last Segment descriptor may reach the back
// end only once the lines of its first descriptor have come back from host
// memory. The watch records when every list line first returns and checks each
// such Read at its back end command. It also counts the other commands that
// the back end takes while a held Read has had its lines for HOLD_READY_SLACK
// cycles, which must stay within one command for dispatch ahead of the Read and
// one for its turn.
localparam int HOLD_READY_SLACK = 32;
localparam int HOLD_RUN_LIMIT = 2;

// read shapes
localparam int RD_SEG_PAGE = 0;  // segments at the start of a page
localparam int RD_SEG_LINE = 1;  // segments at byte 48 of a line
localparam int RD_SEG_QWORD7 = 2;  // segments in the last qword of a line
localparam int RD_SEG_CROSS = 3;  // segments across a page boundary
localparam int RD_LAST_ONLY = 4;  // one Last Segment
localparam int RD_BUCKETS = 5;  // segments with bit buckets among the blocks
localparam int RD_SQE_BLOCK = 6;  // one data block in SGL1
localparam int RD_SQE_BUCKET = 7;  // one bit bucket in SGL1
localparam int RD_SHAPES = 8;

bit hold_watch;
nd_cmd hold_by_lba[u64];  // held Reads with a valid SGL1, by SLBA
bit hold_bad_lba[u64];  // held Reads whose SGL1 fails at load
nd_cmd hold_waiting[$];  // held Reads not yet at the back end
u64 hold_sent_at[u64];  // back end command cycle by SLBA
u64 list_line_back[u64];  // first return of a list line
bit list_line_asked[u64];
u64 list_read_lines[int][$];  // open list reads by ID: first line, then line count
int unsigned hold_early;
int unsigned hold_sent;
int unsigned hold_run;
int unsigned hold_run_max;

function automatic void hold_watch_clear();
  hold_by_lba.delete();
  hold_bad_lba.delete();
  hold_waiting.delete();
  hold_sent_at.delete();
  list_line_back.delete();
  list_line_asked.delete();
  list_read_lines.delete();
  hold_early = 0;
  hold_sent = 0;
  hold_run = 0;
  hold_run_max = 0;
endfunction

function automatic bit is_held_read(nd_cmd c);
  return c.opcode == 8'h02 && c.psdt == 2'b01 && (c.prp2[63:60] == SGL_SEGMENT ||
                                                    c.prp2[63:60] == SGL_LAST);
endfunction

// the lines that hold the first descriptor: two when it starts in the last qword
function automatic void first_lines(nd_cmd c, ref u64 lines[$]);
  u64 line = c.prp1 & ~u64'(63);
  lines = '{line};
  if (c.prp1[5:3] == 3'b111) lines.push_back(line + 64);
endfunction

// cycle by which every first line was back, or all ones
function automatic u64 first_lines_back(nd_cmd c);
  u64 lines[$];
  u64 last = 0;
  first_lines(c, lines);
  foreach (lines[i]) begin
    if (!list_line_back.exists(lines[i])) return '1;
    if (list_line_back[lines[i]] > last) last = list_line_back[lines[i]];
  end
  return last;
endfunction

// register a command with the watch before it is submitted
function automatic void hold_note(nd_cmd c);
  if (!is_held_read(c)) return;
  if (hold_by_lba.exists(c.slba) || hold_bad_lba.exists(c.slba))
    fail($sformatf("hold: SLBA 0x%0h used twice by the test", c.slba));
  if (c.walk_sc == 8'h0E) begin
    hold_bad_lba[c.slba] = 1;
    return;
  end
  hold_by_lba[c.slba] = c;
  hold_waiting.push_back(c);
endfunction

function automatic void hold_take_command();
  u64 back;
  bit held = hold_by_lba.exists(be_cmd_slba) || hold_bad_lba.exists(be_cmd_slba);
  bit ready_waiting = 0;
  if (be_cmd_read && hold_by_lba.exists(be_cmd_slba)) begin
    nd_cmd c = hold_by_lba[be_cmd_slba];
    hold_sent++;
    hold_sent_at[be_cmd_slba] = cycle;
    foreach (hold_waiting[i])
    if (hold_waiting[i] == c) begin
      hold_waiting.delete(i);
      break;
    end
    back = first_lines_back(c);
    if (back == '1 || back >= cycle) begin
      hold_early++;
      if (hold_early <= 10)
        fail($sformatf(
             "hold: SQ %0d CID %0d (SGL1 at 0x%0h) reached the back end at %0d, its first lines %s",
             c.sqid,
             c.cid,
             c.prp1,
             cycle,
             (back == '1) ? "not yet back" : $sformatf(
                 "back at %0d", back
             )
             ));
    end
  end
  if (held) begin
    hold_run = 0;
    return;
  end
  // A held Read of a deleted SQ may end with 08h without reaching the back end.
  foreach (hold_waiting[i]) begin
    if (hold_waiting[i].cqe_seen) continue;
    back = first_lines_back(hold_waiting[i]);
    if (back != '1 && back + HOLD_READY_SLACK <= cycle) ready_waiting = 1;
  end
  if (!ready_waiting) begin
    hold_run = 0;
    return;
  end
  hold_run++;
  if (hold_run > hold_run_max) hold_run_max = hold_run;
  if (hold_run == HOLD_RUN_LIMIT + 1)
    fail($sformatf(
         "hold: %0d other commands in a row reached the back end by %0d while a held Read was ready",
         hold_run,
         cycle
         ));
endfunction

function automatic void hold_take_ar();
  u64 first = host_araddr & ~u64'(63);
  u64 last = (host_araddr + 32 * (host_arlen + 1) - 1) & ~u64'(63);
  list_read_lines[host_arid].push_back(first);
  list_read_lines[host_arid].push_back((last - first) / 64 + 1);
  for (u64 line = first; line <= last; line += 64) list_line_asked[line] = 1;
endfunction

function automatic void hold_take_r();
  u64 first;
  u64 count;
  if (!list_read_lines.exists(host_rid) || list_read_lines[host_rid].size() < 2) return;
  first = list_read_lines[host_rid].pop_front();
  count = list_read_lines[host_rid].pop_front();
  for (u64 i = 0; i < count; i++)
  if (!list_line_back.exists(first + 64 * i)) list_line_back[first+64*i] = cycle;
endfunction

always @(posedge clk) begin
  if (hold_watch && rst_n) begin
    if (host_arvalid && host_arready && host_arid[7:6] == RID_SRC_PTRWALK) hold_take_ar();
    if (host_rvalid && host_rready && host_rlast && host_rid[7:6] == RID_SRC_PTRWALK) hold_take_r();
    if (be_cmd_valid && be_cmd_ready) hold_take_command();
  end
end

// The first lines of the listed Reads have been asked for, as many as the 16
// list read IDs that first-line reads may hold allow.
function automatic bit first_lines_asked(nd_cmd held[$]);
  int wanted = 0;
  int asked = 0;
  foreach (held[i]) begin
    u64 lines[$];
    first_lines(held[i], lines);
    foreach (lines[j]) begin
      wanted++;
      if (list_line_asked.exists(lines[j])) asked++;
    end
  end
  return asked >= ((wanted < 16) ? wanted : 16);
endfunction
