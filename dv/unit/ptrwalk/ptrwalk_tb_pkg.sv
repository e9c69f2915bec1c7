// Host memory, reference walker and command builders of the pointer walker test

package ptrwalk_tb_pkg;

  typedef longint unsigned u64;

  localparam int PAGE = 4096;
  localparam bit [7:0] SC_OK = 8'h00;
  localparam bit [7:0] SC_XFER = 8'h04;
  localparam bit [7:0] SC_LAST_DESC = 8'h0D;
  localparam bit [7:0] SC_NUM_DESC = 8'h0E;
  localparam bit [7:0] SC_SGL_LEN = 8'h0F;
  localparam bit [7:0] SC_SGL_TYPE = 8'h11;
  localparam bit [7:0] SC_PRP_OFFSET = 8'h13;

  localparam bit [3:0] T_DATA = 4'h0;
  localparam bit [3:0] T_BUCKET = 4'h1;
  localparam bit [3:0] T_SEG = 4'h2;
  localparam bit [3:0] T_LAST = 4'h3;
  localparam bit [3:0] T_KEYED = 4'h4;

  u64 cycle;
  int unsigned errors;

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------
  // host memory: 64-bit words, and 64-byte lines that answer with SLVERR

  bit [63:0] mem[u64];
  bit poison[u64];

  function automatic bit [63:0] rd64(u64 addr);
    u64 word = addr >> 3;
    if (mem.exists(word)) return mem[word];
    return {word[31:0] ^ 32'hA5C3_0F96, ~word[31:0]};
  endfunction

  function automatic void wr64(u64 addr, bit [63:0] data);
    mem[addr>>3] = data;
  endfunction

  function automatic bit poisoned(u64 addr);
    return poison.exists(addr >> 6);
  endfunction

  function automatic bit [127:0] desc(bit [3:0] dtype, bit [3:0] subtype, bit [31:0] len,
                                      bit [63:0] addr);
    return {dtype, subtype, 24'd0, len, addr};
  endfunction

  function automatic void wr_desc(u64 addr, bit [127:0] d);
    wr64(addr, d[63:0]);
    wr64(addr + 8, d[127:64]);
  endfunction

  // ---------------------------------------------------------------------
  // reference walker, written from the PRP and SGL rules

  typedef struct {
    bit [63:0] addr;
    int unsigned len;
    bit last;
    bit bucket;
    bit err;
    bit [7:0] sc;
  } seg_t;

  class ref_walk;
    bit sgl;
    int unsigned rem;
    bit failed;
    bit [7:0] sc;

    // piece of host memory being handed out
    u64 ext_addr;
    u64 ext_left;
    bit ext_bucket;

    // PRP pages still to come, and where their entries are
    int unsigned pages_left;
    bit prp_direct;
    u64 prp2;
    u64 list_ptr;

    // SGL segment being read
    bit in_seg;
    u64 seg_addr;
    u64 seg_count;
    u64 seg_index;
    bit seg_last;

    function new(bit is_sgl, bit [127:0] dptr, int unsigned len);
      sgl = is_sgl;
      rem = len;
      failed = 0;
      ext_left = 0;
      ext_bucket = 0;
      in_seg = 0;
      pages_left = 0;
      prp_direct = 0;
      if (!is_sgl) init_prp(dptr, len);
      else init_sgl(dptr);
    endfunction

    function void set_fail(bit [7:0] code);
      failed = 1;
      sc = code;
    endfunction

    function void init_prp(bit [127:0] dptr, int unsigned len);
      u64 prp1 = dptr[63:0];
      int unsigned first = PAGE - int'(prp1[11:0]);
      prp2 = dptr[127:64];
      ext_addr = prp1;
      ext_left = first;
      if (len > first) pages_left = (len - first + PAGE - 1) / PAGE;
      prp_direct = (pages_left == 1);
      list_ptr   = prp2;
      // errors in the command's own pointers fail the first segment
      if (prp1[1:0] != 0) set_fail(SC_PRP_OFFSET);
      if (pages_left == 1 && prp2[11:0] != 0) set_fail(SC_PRP_OFFSET);
      if (pages_left > 1 && prp2[2:0] != 0) set_fail(SC_PRP_OFFSET);
    endfunction

    function void init_sgl(bit [127:0] d);
      bit [3:0] dtype = d[127:124];
      bit [3:0] subtype = d[123:120];
      bit [31:0] len = d[95:64];
      u64 addr = d[63:0];
      if (dtype <= T_LAST && subtype != 0) begin
        set_fail(SC_SGL_TYPE);
      end else if (dtype == T_DATA || dtype == T_BUCKET) begin
        ext_addr   = addr;
        ext_left   = len;
        ext_bucket = (dtype == T_BUCKET);
      end else if (dtype == T_SEG || dtype == T_LAST) begin
        if (len == 0 || len[3:0] != 0 || addr[2:0] != 0) set_fail(SC_NUM_DESC);
        else enter_seg(addr, len, dtype == T_LAST);
      end else begin
        set_fail(SC_SGL_TYPE);
      end
    endfunction

    function void enter_seg(u64 addr, bit [31:0] len, bit last);
      in_seg = 1;
      seg_addr = addr;
      seg_count = len / 16;
      seg_index = 0;
      seg_last = last;
    endfunction

    // next piece of the buffer, 0 on success or the status of the failure
    function bit [7:0] next_extent();
      if (!sgl) return next_prp();
      return next_sgl();
    endfunction

    function bit [7:0] next_prp();
      bit [63:0] entry;
      if (pages_left == 0) return SC_SGL_LEN;
      if (prp_direct) begin
        ext_addr   = prp2;
        ext_left   = PAGE;
        ext_bucket = 0;
        pages_left--;
        return SC_OK;
      end
      // the last entry of a list page chains when more than one page remains
      if (list_ptr[11:0] == 12'hFF8 && pages_left > 1) begin
        if (poisoned(list_ptr)) return SC_XFER;
        entry = rd64(list_ptr);
        if (entry[11:0] != 0) return SC_PRP_OFFSET;
        list_ptr = entry;
      end
      if (poisoned(list_ptr)) return SC_XFER;
      entry = rd64(list_ptr);
      if (entry[11:0] != 0) return SC_PRP_OFFSET;
      list_ptr += 8;
      pages_left--;
      ext_addr   = entry;
      ext_left   = PAGE;
      ext_bucket = 0;
      return SC_OK;
    endfunction

    function bit [7:0] next_sgl();
      bit [127:0] d;
      bit [3:0] dtype;
      bit [3:0] subtype;
      u64 at;
      forever begin
        if (!in_seg || seg_index == seg_count) return SC_SGL_LEN;
        at = seg_addr + 16 * seg_index;
        if (poisoned(at) || poisoned(at + 15)) return SC_XFER;
        d = {rd64(at + 8), rd64(at)};
        dtype = d[127:124];
        subtype = d[123:120];
        if (seg_index == seg_count - 1 && !seg_last && (dtype == T_SEG || dtype == T_LAST)) begin
          if (subtype != 0) return SC_SGL_TYPE;
          if (d[95:64] == 0 || d[67:64] != 0 || d[2:0] != 0) return SC_NUM_DESC;
          enter_seg(d[63:0], d[95:64], dtype == T_LAST);
          continue;
        end
        seg_index++;
        // a Segment or Last Segment where data belongs
        if (subtype == 0 && (dtype == T_SEG || dtype == T_LAST)) begin
          if (d[95:64] == 0 || d[67:64] != 0) return SC_NUM_DESC;
          return SC_LAST_DESC;
        end
        if (subtype != 0 || (dtype != T_DATA && dtype != T_BUCKET)) return SC_SGL_TYPE;
        ext_addr   = d[63:0];
        ext_left   = d[95:64];
        ext_bucket = (dtype == T_BUCKET);
        return SC_OK;
      end
    endfunction

    function int unsigned min3(int unsigned a, int unsigned b, u64 c);
      int unsigned m = (a < b) ? a : b;
      return (c < m) ? int'(c) : m;
    endfunction

    // segment for the next bytes, as a mover on the given port sees it
    function seg_t next_seg(int unsigned max, bit host_to_device, bit aborted);
      seg_t s;
      bit [7:0] code;
      s.addr = 0;
      s.err = 0;
      s.sc = SC_OK;
      s.bucket = 1;
      if (!failed && !aborted && rem != 0) begin
        // Bit buckets in a host-to-device source have no length.
        while (ext_left == 0 || (ext_bucket && host_to_device)) begin
          code = next_extent();
          if (code != SC_OK) begin
            set_fail(code);
            break;
          end
        end
      end
      if (failed || aborted || rem == 0) begin
        s.len = (max < rem) ? max : rem;
        s.err = failed;
        s.sc  = failed ? sc : SC_OK;
      end else begin
        s.len = min3(max, rem, ext_left);
        if (!ext_bucket) begin
          if (s.len > PAGE - ext_addr[11:0]) s.len = PAGE - ext_addr[11:0];
          s.addr   = ext_addr;
          s.bucket = 0;
        end
        ext_addr += s.len;
        ext_left -= s.len;
      end
      rem -= s.len;
      s.last = (rem == 0);
      return s;
    endfunction
  endclass

  // ---------------------------------------------------------------------
  // commands

  class cmd_t;
    int id;
    int tag;
    bit [5:0] func;
    bit sgl;
    bit [127:0] dptr;
    int unsigned len;
    bit h2d;
    bit use_regs;
    bit [7:0] expect_sc;
    bit check_sc;
    int abort_at = -1;
    int pace;
    bit measure;
    u64 region_lo[$];
    u64 region_len[$];
    ref_walk model;
    int segs;
    bit saw_err;
    bit [7:0] first_sc;
    u64 last_req;
    string name;

    // held Read: the lines of its first descriptor and when each came back
    bit hold;
    bit abort_load;
    bit at_once;
    bit check_both_ar;
    bit reported;
    u64 load_at;
    u64 report_at;
    u64 first_line[$];
    u64 first_ar[$];
    u64 first_done[$];
    bit first_err[$];

    // list lines in walk order, and the line of each PRP entry or SGL
    // descriptor (the line it ends in)
    u64 list_lines[$];
    int item_line[$];
    int item_seg0;

    // stop of the command's own function: from segment fstop_seg on, raised
    // before the load with fstop_load, or by the first list read with race
    bit func_fixed;
    int fstop_seg = -1;
    bit fstop_load;
    bit race;
    bit race_ahead;

    // the driver requests no segment at or past stop_at
    int stop_at = -1;
    bit stopped;
    bit whole_pages;
    bit finished;
    u64 ended_at;
    u64 want_line;

    function void add_list_qword(u64 at, bit item);
      u64 line = at & ~64'd63;
      if (list_lines.size() == 0 || list_lines[$] != line) list_lines.push_back(line);
      if (item) item_line.push_back(list_lines.size() - 1);
    endfunction

    function void add_region(u64 lo, u64 len);
      region_lo.push_back(lo);
      region_len.push_back(len);
    endfunction

    function bit inside_buffer(u64 addr, int unsigned len);
      foreach (region_lo[i]) begin
        if (addr >= region_lo[i] && addr + len <= region_lo[i] + region_len[i]) return 1;
      end
      return 0;
    endfunction
  endclass

  // address allocators, far apart so no buffer overlaps a list
  u64 next_data = 64'h0000_0010_0000_0000;
  u64 next_list = 64'h0000_0020_0000_0000;
  u64 next_seg = 64'h0000_0030_0000_0000;

  function automatic u64 alloc_page();
    next_data += PAGE * (1 + $urandom_range(0, 3));
    return next_data;
  endfunction

  function automatic u64 alloc_list_page();
    next_list += PAGE * (1 + $urandom_range(0, 1));
    return next_list;
  endfunction

  // Held Reads get lines of their own, so a read of such a line is theirs.
  // A qword of 0 to 7 places the first segment there.
  bit fresh_lines;
  int fresh_qword = -1;

  function automatic u64 alloc_seg(int unsigned bytes);
    // segments at odd qwords too, so descriptors straddle lines
    u64 at = next_seg + 8 * $urandom_range(0, 11);
    if (fresh_lines) begin
      at = ((next_seg + 63) & ~64'd63) + 64;
      at += 8 * ((fresh_qword >= 0) ? fresh_qword : $urandom_range(0, 7));
      fresh_qword = -1;
      next_seg = ((at + bytes + 63) & ~64'd63) + 64;
      return at;
    end
    next_seg = at + bytes + 16;
    return at;
  endfunction

  function automatic u64 alloc_bytes(int unsigned bytes);
    u64 at;
    next_data += PAGE * (2 + bytes / PAGE);
    at = next_data + 4 * $urandom_range(0, 1023);
    return at;
  endfunction

  // PRP faults a test can ask for
  typedef enum int {
    PF_NONE,
    PF_PRP1_ALIGN,
    PF_PRP2_OFFSET,
    PF_LIST_ALIGN,
    PF_ENTRY_OFFSET,
    PF_CHAIN_OFFSET,
    PF_LIST_SLVERR
  } prp_fault_e;

  // PRP1 with its offset, PRP2 as a page or a list that chains at page ends
  function automatic cmd_t make_prp(int unsigned len, int unsigned off1, int unsigned list_qw,
                                    prp_fault_e fault);
    cmd_t c = new();
    u64 prp1 = alloc_page() + off1;
    u64 prp2 = 0;
    int unsigned first = PAGE - off1;
    int unsigned pages = (len > first) ? (len - first + PAGE - 1) / PAGE : 0;
    int unsigned left;
    int fault_at = -1;
    int chains = 0;
    bit applied = (fault == PF_PRP1_ALIGN);
    u64 list_ptr;
    u64 page;
    c.sgl = 0;
    c.len = len;
    c.item_seg0 = 1;
    c.add_region(prp1, (len < first) ? len : first);
    left = (len > first) ? len - first : 0;
    if (pages == 1) begin
      prp2 = alloc_page();
      c.add_region(prp2, left);
      if (fault == PF_PRP2_OFFSET) begin
        prp2 += 64;
        applied = 1;
      end
    end else if (pages > 1) begin
      list_ptr = alloc_list_page() + 8 * list_qw;
      prp2 = list_ptr;
      if (fault == PF_LIST_ALIGN) prp2 += 4;
      applied  = (fault != PF_CHAIN_OFFSET && fault != PF_PRP2_OFFSET);
      fault_at = $urandom_range(0, pages - 1);
      for (int k = 0; k < pages; k++) begin
        if (list_ptr[11:0] == 12'hFF8 && pages - k > 1) begin
          c.add_list_qword(list_ptr, 0);
          page = alloc_list_page();
          if (fault == PF_CHAIN_OFFSET && chains == 0) wr64(list_ptr, page + 256);
          else wr64(list_ptr, page);
          chains++;
          list_ptr = page;
        end
        page = alloc_page();
        c.add_region(page, (left < PAGE) ? left : PAGE);
        left -= (left < PAGE) ? left : PAGE;
        if (fault == PF_ENTRY_OFFSET && k == fault_at) wr64(list_ptr, page + 512);
        else wr64(list_ptr, page);
        if (fault == PF_LIST_SLVERR && k == fault_at) poison[list_ptr>>6] = 1;
        c.add_list_qword(list_ptr, 1);
        list_ptr += 8;
      end
    end
    if (fault == PF_PRP1_ALIGN) prp1 += 2;
    c.dptr = {prp2, prp1};
    if (fault == PF_CHAIN_OFFSET && chains != 0) applied = 1;
    c.expect_sc = (fault == PF_NONE || !applied) ? SC_OK :
        (fault == PF_LIST_SLVERR) ? SC_XFER : SC_PRP_OFFSET;
    c.check_sc = 1;
    return c;
  endfunction

  // SGL faults a test can ask for
  typedef enum int {
    SF_NONE,
    SF_SHORT,
    SF_TYPE,
    SF_SUBTYPE,
    SF_SEG_IN_DATA,
    SF_SEG_LEN,
    SF_SEG_ZERO,
    SF_SGL1_LEN,
    SF_SGL1_TYPE,
    SF_SLVERR
  } sgl_fault_e;

  typedef struct {
    bit [3:0] dtype;
    bit [3:0] subtype;
    bit [31:0] len;
    u64 addr;
  } item_t;

  // data blocks and bit buckets packed into chained segments
  function automatic cmd_t make_sgl(int unsigned len, bit h2d, int unsigned bucket_pct,
                                    int unsigned max_block, int unsigned excess, sgl_fault_e fault);
    cmd_t c = new();
    item_t items[$];
    item_t it;
    int unsigned counted = 0;
    int unsigned extra = 0;
    int seg_first[$];
    int seg_size[$];
    u64 seg_at[$];
    int n;
    int fault_item;
    int fault_seg;
    bit [127:0] d;
    bit keep_fresh;
    c.sgl = 1;
    c.len = len;
    c.h2d = h2d;

    // pieces until the transfer (and any excess) is covered
    while (counted < len || extra < excess) begin
      if (counted >= len) extra++;
      it.subtype = 0;
      if ($urandom_range(0, 99) < bucket_pct) begin
        it.dtype = T_BUCKET;
        it.len   = 4 * $urandom_range(1, max_block / 4);
        it.addr  = 0;
        if (!h2d) counted += it.len;
      end else if ($urandom_range(0, 99) < 3) begin
        it.dtype = T_DATA;
        it.len   = 0;
        it.addr  = alloc_bytes(16);
      end else begin
        it.dtype = T_DATA;
        it.len   = 4 * $urandom_range(1, max_block / 4);
        it.addr  = alloc_bytes(it.len);
        counted += it.len;
      end
      items.push_back(it);
    end
    if (fault == SF_SHORT) begin
      // drop pieces until the list no longer covers the transfer
      while (counted >= len && items.size() > 1) begin
        it = items.pop_back();
        if (it.dtype == T_DATA || !h2d) counted -= it.len;
      end
      if (counted >= len) items[0].len = ((len - 1) / 4) * 4;
    end
    foreach (items[i]) begin
      if (items[i].dtype == T_DATA && items[i].len != 0) c.add_region(items[i].addr, items[i].len);
    end

    // the first item needed past the point where the transfer is covered
    counted = 0;
    fault_item = items.size() - 1;
    foreach (items[i]) begin
      if (items[i].dtype == T_DATA || !h2d) counted += items[i].len;
      if (counted >= len) begin
        fault_item = i;
        break;
      end
    end
    fault_item = $urandom_range(0, fault_item);
    if (fault == SF_TYPE) items[fault_item].dtype = T_KEYED;
    if (fault == SF_SUBTYPE) items[fault_item].subtype = 4'h1;
    if (fault == SF_SEG_IN_DATA) begin
      items[fault_item].dtype = T_SEG;
      items[fault_item].len   = 32;
    end

    // one descriptor straight in the command, or segments
    if (items.size() == 1 && fault == SF_NONE && $urandom_range(0, 1)) begin
      c.dptr = desc(items[0].dtype, items[0].subtype, items[0].len, items[0].addr);
    end else begin
      n = 0;
      while (n < items.size()) begin
        seg_first.push_back(n);
        seg_size.push_back($urandom_range(1, 7));
        if (n + seg_size[$] > items.size()) seg_size[$] = items.size() - n;
        n += seg_size[$];
      end
      // A segment ahead of another holds one more descriptor, the pointer.
      // Segments with a line that answers SLVERR get lines of their own, so
      // the error never reaches a list of another command.
      keep_fresh = fresh_lines;
      if (fault == SF_SLVERR) fresh_lines = 1;
      foreach (seg_first[s]) begin
        seg_at.push_back(alloc_seg(16 * (seg_size[s] + 1)));
      end
      fresh_lines = keep_fresh;
      fault_seg   = $urandom_range(0, seg_first.size() - 1);
      // a pointer fault needs a segment that has a pointer
      if ((fault == SF_SEG_LEN || fault == SF_SEG_ZERO) && seg_first.size() > 1)
        fault_seg = $urandom_range(0, seg_first.size() - 2);
      foreach (seg_first[s]) begin
        for (int k = 0; k < seg_size[s]; k++) begin
          it = items[seg_first[s]+k];
          wr_desc(seg_at[s] + 16 * k, desc(it.dtype, it.subtype, it.len, it.addr));
        end
        if (s + 1 < seg_first.size()) begin
          d = desc(
              (s + 2 == seg_first.size()) ? T_LAST : T_SEG,
              0,
              16 * (seg_size[s+1] + ((s + 2 < seg_first.size()) ? 1 : 0)),
              seg_at[s+1]
          );
          if (fault == SF_SEG_LEN && s == fault_seg) d[95:64] = d[95:64] + 8;
          if (fault == SF_SEG_ZERO && s == fault_seg) d[95:64] = 0;
          wr_desc(seg_at[s] + 16 * seg_size[s], d);
        end
      end
      if (fault == SF_SLVERR) begin
        n = $urandom_range(0, seg_size[fault_seg] - 1);
        poison[(seg_at[fault_seg]+16*n)>>6] = 1;
      end
      c.dptr = desc(
          (seg_first.size() == 1) ? T_LAST : T_SEG,
          0,
          16 * (seg_size[0] + ((seg_first.size() > 1) ? 1 : 0)),
          seg_at[0]
      );
      if (fault == SF_SGL1_LEN) c.dptr[95:64] = c.dptr[95:64] + 4;
      if (fault == SF_SGL1_TYPE) c.dptr[127:124] = 4'h5;
    end

    case (fault)
      SF_NONE: c.expect_sc = SC_OK;
      SF_SHORT: c.expect_sc = SC_SGL_LEN;
      SF_TYPE, SF_SUBTYPE, SF_SGL1_TYPE: c.expect_sc = SC_SGL_TYPE;
      SF_SEG_IN_DATA: c.expect_sc = SC_LAST_DESC;
      SF_SEG_LEN, SF_SEG_ZERO, SF_SGL1_LEN: c.expect_sc = SC_NUM_DESC;
      default: c.expect_sc = SC_XFER;
    endcase
    // pointer faults only show when that pointer exists
    if ((fault == SF_SEG_LEN || fault == SF_SEG_ZERO) && seg_first.size() < 2) c.expect_sc = SC_OK;
    if ((fault == SF_SGL1_LEN || fault == SF_SGL1_TYPE) && seg_first.size() == 0)
      c.expect_sc = SC_OK;
    c.check_sc = (excess == 0);
    return c;
  endfunction

endpackage
