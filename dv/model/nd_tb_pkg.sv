// Shared testbench state: host memory, data patterns, commands and the walker

`timescale 1ns / 1ps

package nd_tb_pkg;

  typedef longint unsigned u64;

  // clock cycle count, advanced by the testbench
  u64 cycle;
  int unsigned errors;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------
  // host memory, sparse, 64-bit words
  // ---------------------------------------------------------------------
  bit [63:0] host_words[u64];

  function automatic bit [63:0] junk_word(u64 word_index);
    bit [63:0] x;
    x = word_index * 64'h9E37_79B9_7F4A_7C15;
    x = x ^ (x >> 29);
    return x ^ 64'hDEAD_0000_BEEF_0000;
  endfunction

  function automatic bit [63:0] mem_rd64(u64 addr);
    u64 index = addr >> 3;
    if (host_words.exists(index)) return host_words[index];
    return junk_word(index);
  endfunction

  function automatic void mem_wr64(u64 addr, bit [63:0] data);
    host_words[addr>>3] = data;
  endfunction

  function automatic byte unsigned mem_rd8(u64 addr);
    bit [63:0] w = mem_rd64(addr);
    return w[8*addr[2:0]+:8];
  endfunction

  function automatic void mem_wr8(u64 addr, byte unsigned data);
    bit [63:0] w = mem_rd64(addr);
    w[8*addr[2:0]+:8]   = data;
    host_words[addr>>3] = w;
  endfunction

  function automatic bit [31:0] mem_rd32(u64 addr);
    bit [63:0] w = mem_rd64(addr);
    return addr[2] ? w[63:32] : w[31:0];
  endfunction

  function automatic void mem_wr32(u64 addr, bit [31:0] data);
    bit [63:0] w = mem_rd64(addr);
    if (addr[2]) w[63:32] = data;
    else w[31:0] = data;
    host_words[addr>>3] = w;
  endfunction

  // one 32-byte beat, aligned down
  function automatic bit [255:0] mem_rd_beat(u64 addr);
    bit [255:0] beat;
    u64 base = addr & ~u64'(31);
    for (int i = 0; i < 4; i++) beat[64*i+:64] = mem_rd64(base + 8 * i);
    return beat;
  endfunction

  function automatic void mem_wr_beat(u64 addr, bit [255:0] data, bit [31:0] strb);
    u64 base = addr & ~u64'(31);
    for (int i = 0; i < 4; i++) begin
      bit [63:0] w;
      if (strb[8*i+:8] == 8'h00) continue;
      w = mem_rd64(base + 8 * i);
      for (int b = 0; b < 8; b++) if (strb[8*i+b]) w[8*b+:8] = data[64*i+8*b+:8];
      host_words[(base>>3)+i] = w;
    end
  endfunction

  function automatic void mem_fill_random(u64 addr, int unsigned bytes);
    for (u64 a = addr; a < addr + bytes; a += 4) mem_wr32(a, $urandom());
  endfunction

  // ---------------------------------------------------------------------
  // data patterns
  // ---------------------------------------------------------------------
  localparam bit [31:0] SALT_READ = 32'h5244_0000;
  localparam bit [31:0] SALT_WRITE = 32'h5752_0000;
  localparam bit [31:0] SALT_IDENT = 32'h4944_0000;

  bit [31:0] pattern_seed;

  function automatic bit [31:0] mix32(bit [31:0] x);
    x = x ^ (x >> 16);
    x = x * 32'h7FEB_352D;
    x = x ^ (x >> 15);
    x = x * 32'h846C_A68B;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic byte unsigned pattern_byte(bit [31:0] salt, u64 offset);
    bit [31:0] w;
    w = mix32(offset[33:2] ^ mix32(salt ^ pattern_seed ^ offset[63:34]));
    return w[8*offset[1:0]+:8];
  endfunction

  // namespace byte address of an LBA
  function automatic u64 lba_byte(u64 slba, u64 offset);
    return (slba << 9) + offset;
  endfunction

  // ---------------------------------------------------------------------
  // command records
  // ---------------------------------------------------------------------
  typedef enum int {
    DATA_NONE,
    DATA_READ,
    DATA_WRITE,
    DATA_IDENT
  } data_kind_e;

  class nd_seg;
    u64 addr;
    int unsigned len;
    int unsigned offset;  // transfer offset of the first byte
    bit bucket;
    u64 line;  // list line that holds its entry, all ones for the SQE
  endclass

  class nd_cmd;
    int sqid;  // global
    int cqid;
    int func;  // owner of the SQ
    int local_sqid;
    int cid;
    bit [7:0] opcode;
    int unsigned nsid;
    u64 slba;
    int nlb;
    int unsigned bytes;
    bit [1:0] psdt;
    bit fuse;
    bit [63:0] prp1;
    bit [63:0] prp2;
    bit [31:0] cdw10;
    bit [31:0] cdw11;
    bit [31:0] cdw12;
    bit admin;
    bit to_firmware;
    data_kind_e kind;
    nd_seg segs[$];
    u64 list_pages[$];  // 64-byte lines of lists read by the walk
    u64 list_span[$];  // every line of its list in host memory, past the transfer too
    // list line that holds the pointer to a list line's page or segment, and
    // the line of its last byte, all ones where the pointer is in the SQE
    u64 list_from[u64];
    u64 list_from_end[u64];
    u64 alloc[$];  // pages to return on completion
    bit [7:0] walk_sc;
    bit [14:0] exp_status;
    bit [31:0] exp_dw0;
    bit [31:0] exp_dw1;
    bit partial_ok;  // a transfer error may cut the data short
    bit lost;  // SQE dropped by a failed fetch
    bit reset_ok;  // open when a reset of its function began, may end without a CQE
    bit abort_ok;  // 07h or 08h accepted in place of exp_status
    int sq_slot;
    bit slot_released;  // an SQHD has covered its slot
    bit cq_full_at_b;
    // progress seen by the model
    u64 submit_cycle;
    u64 bytes_written;
    int writes_open;
    bit any_b;
    u64 last_b_cycle;
    u64 list_taken[$];  // cycles in which the host took a read of its list
    bit cqe_seen;
    u64 cqe_cycle;
    u64 cqe_start;  // first cycle of its CQE address on the host port
    bit [14:0] got_status;
    bit [15:0] got_sqhd;
    // reaped by the host
    bit reaped;
    bit [31:0] got_dw0;
  endclass

  nd_cmd commands[int];  // key sqid * 65536 + cid
  nd_cmd cqe_log[$];  // commands whose CQE the model has checked, for the port monitors
  int unsigned commands_open;
  int unsigned commands_done;

  function automatic int cmd_key(int sqid, int cid);
    return sqid * 65536 + cid;
  endfunction

  // segment index by 4 KiB page for the data-write check
  nd_seg page_segs[u64][$];
  nd_cmd seg_owner[nd_seg];

  function automatic byte unsigned expected_byte(nd_cmd c, u64 offset);
    case (c.kind)
      DATA_READ: return pattern_byte(SALT_READ + c.nsid, lba_byte(c.slba, offset));
      DATA_WRITE: return pattern_byte(SALT_WRITE + c.nsid, lba_byte(c.slba, offset));
      DATA_IDENT: return pattern_byte(SALT_IDENT + c.cdw10[7:0], offset);
      default: return 8'h00;
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // error injection, shared by the host memory and the model
  // ---------------------------------------------------------------------
  class nd_err_range;
    u64 lo;
    u64 hi;  // exclusive
    bit [1:0] resp;
    bit on_read;
    bit on_write;
    int hits_left;  // negative: unlimited
  endclass

  nd_err_range err_ranges[$];

  function automatic void add_err_range(u64 lo, u64 bytes, bit on_read, bit on_write,
                                        bit [1:0] resp = 2'b10, int hits = -1);
    nd_err_range r = new();
    r.lo = lo;
    r.hi = lo + bytes;
    r.resp = resp;
    r.on_read = on_read;
    r.on_write = on_write;
    r.hits_left = hits;
    err_ranges.push_back(r);
  endfunction

  function automatic bit err_overlap(u64 lo, u64 bytes, bit is_write);
    foreach (err_ranges[i]) begin
      if (is_write ? !err_ranges[i].on_write : !err_ranges[i].on_read) continue;
      if (lo < err_ranges[i].hi && lo + bytes > err_ranges[i].lo) return 1;
    end
    return 0;
  endfunction

  // response for a transaction, consuming a hit
  function automatic bit [1:0] err_take(u64 lo, u64 bytes, bit is_write);
    foreach (err_ranges[i]) begin
      if (is_write ? !err_ranges[i].on_write : !err_ranges[i].on_read) continue;
      if (err_ranges[i].hits_left == 0) continue;
      if (lo < err_ranges[i].hi && lo + bytes > err_ranges[i].lo) begin
        if (err_ranges[i].hits_left > 0) err_ranges[i].hits_left--;
        return err_ranges[i].resp;
      end
    end
    return 2'b00;
  endfunction

  // back end status by starting LBA
  bit [14:0] be_status_by_lba[u64];
  u64 be_done_cycle_by_lba[u64];
  u64 be_d2h_end_by_lba[u64];  // handshake of the last D2H beat of a Read

  // What the back end had given on D2H when a Read that ends in a bit bucket
  // had its last beat: the bytes of every Read still sending, by starting LBA.
  // The back end keeps these in plain queues, because an object it created
  // would draw on its random state and change its stimulus.
  typedef u64 d2h_given_t[u64];

  nd_cmd bucket_read_by_lba[u64];
  u64 be_d2h_given_by_lba[u64];
  u64 be_read_taken_by_lba[u64];
  u64 be_bucket_end_lba[$];
  u64 be_bucket_end_cycle[$];
  d2h_given_t be_bucket_end_given[$];

  // ---------------------------------------------------------------------
  // queues as the host created them
  // ---------------------------------------------------------------------
  class nd_queue;
    bit active;
    bit is_cq;
    int qid;  // global
    int func;
    int local_qid;
    u64 base;
    int entries;
    int cqid;
    int vector;
    bit ien;
    // model state of a CQ
    int tail;
    bit phase;
    int head;  // released by head doorbells
    int posted;
    // model state of an SQ: 0 free, 1 written by the host, 2 fetched
    byte slot_state[];
    nd_cmd occupant[];
    int released;  // last reported SQHD
    int host_tail;
  endclass

  nd_queue sq_table[int];
  nd_queue cq_table[int];

  function automatic nd_queue new_queue(bit is_cq, int qid, u64 base, int entries, int cqid,
                                        int vector, bit ien);
    nd_queue q = new();
    q.active = 1;
    q.is_cq = is_cq;
    q.qid = qid;
    q.func = 0;
    q.local_qid = qid;
    q.base = base;
    q.entries = entries;
    q.cqid = cqid;
    q.vector = vector;
    q.ien = ien;
    q.tail = 0;
    q.phase = 1;
    q.head = 0;
    q.posted = 0;
    q.released = 0;
    q.host_tail = 0;
    if (!is_cq) begin
      q.slot_state = new[entries];
      q.occupant   = new[entries];
    end
    if (is_cq) cq_table[qid] = q;
    else sq_table[qid] = q;
    return q;
  endfunction

  // local QID of a function to the global SQ it owns, -1 if none
  function automatic int owned_sq(int func, int local_qid);
    foreach (sq_table[g])
    if (sq_table[g].active && sq_table[g].func == func && sq_table[g].local_qid == local_qid)
      return g;
    return -1;
  endfunction

  function automatic int owned_cq(int func, int local_qid);
    foreach (cq_table[g])
    if (cq_table[g].active && cq_table[g].func == func && cq_table[g].local_qid == local_qid)
      return g;
    return -1;
  endfunction

  // ---------------------------------------------------------------------
  // function table as firmware wrote it
  // ---------------------------------------------------------------------
  class nd_func;
    int qbase;
    int qcount;
    int vbase;
    int vcount;
    int tag_quota;
    bit [31:0] ns_attach;
    bit online;
  endclass

  nd_func func_table[int];
  int vector_owner[int];  // PF when absent
  int vector_prev_owner[int];
  u64 vector_moved_cycle[int];
  int num_funcs = 1;

  function automatic nd_func func_entry(int func);
    if (!func_table.exists(func)) begin
      func_table[func] = new();
      func_table[func].ns_attach = (func == 0) ? '1 : '0;
      func_table[func].online = (func == 0);
    end
    return func_table[func];
  endfunction

  function automatic int func_qbase(int func);
    return func_entry(func).qbase;
  endfunction

  function automatic int owner_of_vector(int vector);
    return vector_owner.exists(vector) ? vector_owner[vector] : 0;
  endfunction

  // global vector of MSI-X table entry i of a function, -1 when it owns none there
  function automatic int func_vector(int func, int entry);
    nd_func f = func_entry(func);
    int vector = f.vbase + entry;
    if (entry >= f.vcount || owner_of_vector(vector) != func) return -1;
    return vector;
  endfunction

  // A VBASE or VCOUNT write gives every vector of the new range to the function and
  // returns the vectors that leave it to the PF. Returns the vectors whose owner changed.
  function automatic void take_vector_range(int func, int vbase, int vcount, ref int moved[$]);
    nd_func f = func_entry(func);
    moved.delete();
    if (func != 0)
      for (int v = f.vbase; v < f.vbase + f.vcount; v++)
      if (owner_of_vector(v) == func && !(v >= vbase && v < vbase + vcount)) begin
        vector_prev_owner[v] = func;
        vector_owner[v] = 0;
        vector_moved_cycle[v] = cycle;
        moved.push_back(v);
      end
    f.vbase  = vbase;
    f.vcount = vcount;
    if (func != 0)
      for (int v = vbase; v < vbase + vcount; v++)
      if (owner_of_vector(v) != func) begin
        vector_prev_owner[v] = owner_of_vector(v);
        vector_owner[v] = func;
        vector_moved_cycle[v] = cycle;
        moved.push_back(v);
      end
  endfunction

  // ---------------------------------------------------------------------
  // function reset of a VF
  // ---------------------------------------------------------------------
  localparam bit [15:0] FW_FUNC_RESET_ADDR = 16'h0828;
  localparam bit [15:0] FW_FUNC_RST_LO_ADDR = 16'h082C;
  localparam bit [15:0] FW_FUNC_RST_HI_ADDR = 16'h0830;
  localparam int FW_IRQ_FRST_POS = 8;
  localparam int FW_FUNC_RIP_POS = 4;

  // No AR or AW of a stopped function is presented later than this after its
  // cause, plus one cycle for every cycle since then in which the host held
  // that address channel back (an address presented and not taken).
  localparam int STOP_PORT_LAG = 6;

  // Data write bursts of a stopped function may come after that bound, up to
  // the eight queued for their address and the one closed at the stop.
  localparam int STOP_DATA_BURSTS = 9;

  localparam int CAUSE_CC = 1;
  localparam int CAUSE_FLR = 2;
  localparam int CAUSE_FW = 4;

  // first cycle of the cause of each VF whose reset runs, as the reference model saw it,
  // and the stall cycles of each address channel before that cycle
  u64 func_stop_at[int];
  u64 stop_ar_stalls[int];
  u64 stop_aw_stalls[int];

  function automatic bit func_stopped(int func);
    return func_stop_at.exists(func);
  endfunction

  // A transaction of the function first presented in cycle at, with stalls_at
  // stall cycles of its channel before it, breaks the port rule.
  function automatic bit late_for_stop(int func, u64 at, u64 stalls_at, bit write);
    u64 held;
    if (!func_stop_at.exists(func)) return 0;
    held = stalls_at - (write ? stop_aw_stalls[func] : stop_ar_stalls[func]);
    return at > func_stop_at[func] + STOP_PORT_LAG + held;
  endfunction

  // the table after rst_n: the PF owns every pair and vector
  function automatic void forget_functions(int num_ioq, int num_tags);
    nd_func pf;
    func_table.delete();
    func_stop_at.delete();
    stop_ar_stalls.delete();
    stop_aw_stalls.delete();
    vector_owner.delete();
    vector_prev_owner.delete();
    vector_moved_cycle.delete();
    pf = func_entry(0);
    pf.qcount = num_ioq + 1;
    pf.vcount = num_ioq + 1;
    pf.tag_quota = num_tags;
  endfunction

  // ---------------------------------------------------------------------
  // PRP and SGL walker of the testbench
  // ---------------------------------------------------------------------
  localparam int PAGE = 4096;

  // list line of the entry being walked, for the segments it adds
  u64 seg_line = '1;

  function automatic void add_seg(nd_cmd c, u64 addr, int unsigned len, int unsigned offset,
                                  bit bucket);
    // split at pages so that the page index finds every byte
    while (len > 0) begin
      nd_seg s = new();
      int unsigned room = bucket ? len : PAGE - (addr % PAGE);
      s.addr = addr;
      s.len = (len < room) ? len : room;
      s.offset = offset;
      s.bucket = bucket;
      s.line = seg_line;
      c.segs.push_back(s);
      addr += s.len;
      offset += s.len;
      len -= s.len;
    end
  endfunction

  function automatic void note_list_line(nd_cmd c, u64 addr);
    u64 line = addr & ~u64'(63);
    foreach (c.list_pages[i]) if (c.list_pages[i] == line) return;
    c.list_pages.push_back(line);
  endfunction

  // commands by the list lines their walk reads, for the function of a list fetch
  nd_cmd list_line_owner[u64];

  function automatic bit [7:0] walk_prp(nd_cmd c);
    u64 remaining = c.bytes;
    u64 offset = 0;
    u64 first_len;
    u64 list;
    seg_line = '1;
    if (c.prp1[1:0] != 0) return 8'h13;
    first_len = PAGE - (c.prp1 % PAGE);
    if (first_len > remaining) first_len = remaining;
    add_seg(c, c.prp1, first_len, 0, 0);
    remaining -= first_len;
    offset = first_len;
    if (remaining == 0) return 0;
    if (remaining <= PAGE) begin
      if (c.prp2[11:0] != 0) return 8'h13;
      add_seg(c, c.prp2, remaining, offset, 0);
      return 0;
    end
    list = c.prp2;
    if (list[1:0] != 0) return 8'h13;
    while (remaining > 0) begin
      u64 entry;
      bit last_in_page = ((list % PAGE) == PAGE - 8);
      note_list_line(c, list);
      entry = mem_rd64(list);
      if (last_in_page && remaining > PAGE) begin
        // chain to the next list page
        if (entry[1:0] != 0) return 8'h13;
        list = entry;
        continue;
      end
      if (entry[11:0] != 0) return 8'h13;
      seg_line = list & ~u64'(63);
      add_seg(c, entry, (remaining < PAGE) ? remaining : PAGE, offset, 0);
      offset += (remaining < PAGE) ? remaining : PAGE;
      remaining -= (remaining < PAGE) ? remaining : PAGE;
      list += 8;
    end
    return 0;
  endfunction

  function automatic bit [7:0] walk_sgl(nd_cmd c);
    u64 remaining = c.bytes;
    u64 offset = 0;
    bit [127:0] desc = {c.prp2, c.prp1};
    u64 seg_addr;
    int seg_count;  // descriptors left in the current segment
    bit in_last;
    bit is_write = (c.kind == DATA_WRITE);
    seg_count = 0;
    in_last   = 0;
    seg_line  = '1;
    forever begin
      bit [3:0] dtype = desc[127:124];
      bit [3:0] subtype = desc[123:120];
      u64 addr = desc[63:0];
      int unsigned len = desc[95:64];
      if (subtype != 0) return 8'h11;
      case (dtype)
        4'h0, 4'h1: begin
          int unsigned take = (len < remaining) ? len : remaining;
          if (dtype == 4'h1 && is_write) take = 0;
          if (take > 0) begin
            if (dtype == 4'h0 && (addr[1:0] != 0 || len[1:0] != 0)) return 8'h13;
            add_seg(c, addr, take, offset, dtype == 4'h1);
            offset += take;
            remaining -= take;
          end
          if (remaining == 0) return 0;
        end
        4'h2, 4'h3: begin
          if (len == 0 || len % 16 != 0 || addr[2:0] != 0) return 8'h0E;
          // a Last Segment may hold neither kind (Invalid SGL Last Segment Descriptor)
          if (in_last) return 8'h0D;
          seg_addr  = addr;
          seg_count = len / 16;
          in_last   = (dtype == 4'h3);
        end
        default: return 8'h11;
      endcase
      if (seg_count == 0) return 8'h0F;
      note_list_line(c, seg_addr);
      note_list_line(c, seg_addr + 15);
      desc = {mem_rd64(seg_addr + 8), mem_rd64(seg_addr)};
      seg_line = (seg_addr + 15) & ~u64'(63);
      seg_addr += 16;
      seg_count--;
    end
  endfunction

  // The block may read an SGL ahead past the transfer length, across Segment
  // descriptors, so the span follows the last descriptor of every segment in
  // host memory. The bounds only stop a list that loops or has a junk length.
  localparam int SPAN_SEGMENTS = 256;
  localparam int SPAN_SEGMENT_BYTES = 4096;

  // newest command whose list span holds a line, until that command retires
  nd_cmd list_span_owner[u64];

  function automatic void map_list_span(nd_cmd c);
    bit lines[u64];
    c.list_span.delete();
    foreach (c.list_pages[i]) lines[c.list_pages[i]] = 1;
    if (c.psdt != 2'b00 && c.kind != DATA_NONE) begin
      bit [127:0] desc = {c.prp2, c.prp1};
      for (int n = 0; n < SPAN_SEGMENTS; n++) begin
        bit [3:0] dtype = desc[127:124];
        u64 addr = desc[63:0];
        u64 len = desc[95:64];
        if ((dtype != 4'h2 && dtype != 4'h3) || len < 16) break;
        if (len > SPAN_SEGMENT_BYTES) len = SPAN_SEGMENT_BYTES;
        len = len & ~u64'(15);
        for (u64 line = addr & ~u64'(63); line < addr + len; line += 64) lines[line] = 1;
        desc = {mem_rd64(addr + len - 8), mem_rd64(addr + len - 16)};
      end
    end
    foreach (lines[line]) c.list_span.push_back(line);
  endfunction

  // expected status {DNR, M, CRD, SCT, SC}
  function automatic bit [14:0] predict_status(nd_cmd c);
    bit is_write = (c.kind == DATA_WRITE);
    if (c.walk_sc != 0) return {7'd0, c.walk_sc};
    foreach (c.list_pages[i]) if (err_overlap(c.list_pages[i], 64, 0)) return 15'h0004;
    foreach (c.segs[i]) begin
      if (c.segs[i].bucket) continue;
      // a Read writes host memory, a Write reads it
      if (err_overlap(c.segs[i].addr, c.segs[i].len, c.kind == DATA_READ)) return 15'h0004;
    end
    if (be_status_by_lba.exists(c.slba)) return be_status_by_lba[c.slba];
    return 15'h0000;
  endfunction

  // walk a hardware command and index its segments
  function automatic void prepare(nd_cmd c);
    c.segs.delete();
    c.list_pages.delete();
    c.walk_sc = 0;
    if (c.kind != DATA_NONE && c.bytes > 0)
      c.walk_sc = (c.psdt == 2'b00) ? walk_prp(c) : walk_sgl(c);
    c.exp_status = predict_status(c);
    c.partial_ok = (c.exp_status[7:0] == 8'h04) || (c.walk_sc != 0);
    foreach (c.segs[i]) begin
      if (c.segs[i].bucket) continue;
      page_segs[c.segs[i].addr/PAGE].push_back(c.segs[i]);
      seg_owner[c.segs[i]] = c;
    end
    foreach (c.list_pages[i]) list_line_owner[c.list_pages[i]] = c;
    if (c.kind == DATA_READ && c.segs.size() > 0 && c.segs[$].bucket)
      bucket_read_by_lba[c.slba] = c;
    map_list_span(c);
    foreach (c.list_span[i]) list_span_owner[c.list_span[i]] = c;
  endfunction

  function automatic void unindex(nd_cmd c);
    foreach (c.list_pages[i])
    if (list_line_owner.exists(c.list_pages[i]) && list_line_owner[c.list_pages[i]] == c)
      list_line_owner.delete(c.list_pages[i]);
    foreach (c.list_span[i])
    if (list_span_owner.exists(c.list_span[i]) && list_span_owner[c.list_span[i]] == c)
      list_span_owner.delete(c.list_span[i]);
    foreach (c.segs[i]) begin
      u64 page = c.segs[i].addr / PAGE;
      if (!page_segs.exists(page)) continue;
      for (int j = page_segs[page].size() - 1; j >= 0; j--)
      if (page_segs[page][j] == c.segs[i]) page_segs[page].delete(j);
      if (page_segs[page].size() == 0) page_segs.delete(page);
      seg_owner.delete(c.segs[i]);
    end
  endfunction

  function automatic int unsigned data_bytes(nd_cmd c);
    int unsigned total = 0;
    foreach (c.segs[i]) if (!c.segs[i].bucket) total += c.segs[i].len;
    return total;
  endfunction

  // Pointer of every list line, found from the list in host memory. The
  // address of a PRP list page is in PRP2 or in the last entry of the page
  // before, and that of an SGL segment in SGL1 or in the Segment or Last
  // Segment descriptor that ends the segment before.
  function automatic void note_list_from(nd_cmd c, u64 addr, u64 from, u64 from_end);
    u64 line = addr & ~u64'(63);
    if (c.list_from.exists(line)) return;
    c.list_from[line] = from;
    c.list_from_end[line] = from_end;
  endfunction

  function automatic void map_prp_from(nd_cmd c);
    u64 remaining = c.bytes;
    u64 first_len = PAGE - (c.prp1 % PAGE);
    u64 list = c.prp2;
    u64 from = '1;
    if (first_len >= remaining || remaining - first_len <= PAGE) return;
    remaining -= first_len;
    for (int n = 0; n < 65536 && remaining > 0; n++) begin
      note_list_from(c, list, from, from);
      if ((list % PAGE) == PAGE - 8 && remaining > PAGE) begin
        from = list & ~u64'(63);
        list = mem_rd64(list);
        continue;
      end
      remaining -= (remaining < PAGE) ? remaining : PAGE;
      list += 8;
    end
  endfunction

  function automatic void map_sgl_from(nd_cmd c);
    u64 remaining = c.bytes;
    bit [127:0] desc = {c.prp2, c.prp1};
    u64 desc_at = '1;
    u64 from = '1;
    u64 from_end = '1;
    u64 seg_addr = 0;
    int unsigned seg_count = 0;
    for (int n = 0; n < 65536; n++) begin
      bit [3:0] dtype = desc[127:124];
      int unsigned len = desc[95:64];
      if (dtype == 4'h2 || dtype == 4'h3) begin
        if (len < 16) return;
        seg_addr = desc[63:0];
        seg_count = len / 16;
        from = (desc_at == '1) ? '1 : desc_at & ~u64'(63);
        from_end = (desc_at == '1) ? '1 : (desc_at + 15) & ~u64'(63);
      end else if (dtype == 4'h0 || (dtype == 4'h1 && c.kind != DATA_WRITE)) begin
        remaining -= (len < remaining) ? len : remaining;
        if (remaining == 0) return;
      end
      if (seg_count == 0) return;
      note_list_from(c, seg_addr, from, from_end);
      note_list_from(c, seg_addr + 15, from, from_end);
      desc = {mem_rd64(seg_addr + 8), mem_rd64(seg_addr)};
      desc_at = seg_addr;
      seg_addr += 16;
      seg_count--;
    end
  endfunction

  function automatic void map_list_from(nd_cmd c);
    c.list_from.delete();
    c.list_from_end.delete();
    if (c.kind == DATA_NONE || c.bytes == 0) return;
    if (c.psdt == 2'b00) map_prp_from(c);
    else map_sgl_from(c);
  endfunction

  // A wait on a list line is chain-limited when the line that points to it
  // arrived less than one host read before the request began to wait, so no
  // walker could have had the line in time. The margin covers the two beats
  // of a line, the registered AR and R handshakes and the walk stages between
  // a fill and the fetch it starts.
  localparam int LIST_CHAIN_MARGIN = 16;
  int unsigned list_read_cycles = 20;  // list read latency of the host model

  function automatic bit chain_limited(u64 pointer_at, u64 wait_start, u64 latency);
    return wait_start < pointer_at + latency + LIST_CHAIN_MARGIN;
  endfunction

  class nd_list_wait;
    string mover;
    int sqid;
    int cid;
    u64 start;
    u64 line;
    u64 ready;
    u64 asked;  // read address of the line
    u64 from;  // all ones for the SQE
    u64 from_at;  // arrival of the pointer, or the load for the SQE
    bit known;  // the pointer line is known and has arrived
    bit chained;
  endclass

  function automatic string list_wait_text(nd_list_wait w);
    string kind = w.chained ? "chain-limited" : "outside the limit";
    if (!w.known) return $sformatf("%s, read at %0d, pointer line not seen", kind, w.asked);
    if (w.from == '1)
      return $sformatf(
          "%s, read at %0d, pointer in the SQE, loaded at %0d", kind, w.asked, w.from_at
      );
    return $sformatf(
        "%s, read at %0d, pointer line 0x%0h at %0d", kind, w.asked, w.from, w.from_at
    );
  endfunction

  // segment requests that waited on a list line (dv/top/nd_list_wait_mon.sv)
  bit list_watch;
  int unsigned list_waits;
  int unsigned list_chain_waits;
  nd_list_wait list_wait_log[$];
  u64 list_wait_cycles;
  int unsigned list_later_lines;
  int unsigned list_answers;
  u64 list_answer_cycles;
  u64 list_answer_max;
  int unsigned list_first_waits;  // requests that came before their first list line
  nd_cmd list_first_cmd;  // first command loaded into the walker while watched

  // ---------------------------------------------------------------------
  // figures
  // ---------------------------------------------------------------------
  class nd_stat;
    string name;
    int unsigned count;
    longint sum;
    longint min_value;
    longint max_value;
    int target;
    function new(string name, int target);
      this.name   = name;
      this.target = target;
      min_value   = 64'h7FFF_FFFF_FFFF_FFFF;
    endfunction
    string worst;
    function void add(longint value, string note = "");
      if (count == 0 || value > max_value) worst = note;
      count++;
      sum += value;
      if (value < min_value) min_value = value;
      if (value > max_value) max_value = value;
    endfunction
    function void clear();
      count = 0;
      sum = 0;
      min_value = 64'h7FFF_FFFF_FFFF_FFFF;
      max_value = 0;
    endfunction
    function void report();
      if (count == 0) $display("FIGURE %s: no samples (target %0d cycles)", name, target);
      else
        $display(
            "FIGURE %s: min %0d avg %0.1f max %0d cycles over %0d (target %0d)%s",
            name,
            min_value,
            real'(sum) / count,
            max_value,
            count,
            target,
            (worst.len() > 0) ? {", worst ", worst} : ""
        );
    endfunction
  endclass

endpackage
