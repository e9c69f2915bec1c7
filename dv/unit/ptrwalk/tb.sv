// Unit test of nd_ptrwalk against the reference walker

module tb;
  import ptrwalk_tb_pkg::*;

  parameter int NUM_TAGS = 1024;
  // 1 runs the refused refill scenarios alone
  parameter bit REFILL = 0;
  parameter int NUM_VF = 32;
  localparam int TAG_W = $clog2(NUM_TAGS);
  localparam int WATCHDOG = 4_000_000;

  logic clk = 0;
  logic rst_n = 0;
  logic ctl_clear = 0;

  logic tags_pwl_valid = 0;
  logic tags_pwl_ready;
  logic [TAG_W-1:0] tags_pwl_tag;
  logic [127:0] tags_pwl_dptr;
  logic tags_pwl_sgl;
  logic [18:0] tags_pwl_len;
  logic tags_pwl_hold = 0;
  logic first_valid;
  logic [TAG_W-1:0] first_tag;
  logic regs_pwl_valid = 0;
  logic regs_pwl_ready;
  logic [TAG_W-1:0] regs_pwl_tag;
  logic [127:0] regs_pwl_dptr;
  logic regs_pwl_sgl;
  logic [18:0] regs_pwl_len;
  logic [5:0] tags_pwl_func = '0;
  logic [5:0] regs_pwl_func = '0;
  logic [5:0] wdma_rsp_func;
  logic [5:0] aruser;
  // functions given to loads so far, to check the user bits of list reads
  int func_loads[64];
  int func_checks;
  logic [NUM_TAGS-1:0] tags_abort_vec = '0;
  // finish of a Write by nd_rdma, a cycle after its last answer is taken
  logic fin_valid = 0;
  logic [TAG_W-1:0] fin_tag = '0;
  logic [NUM_VF:0] func_stop = '0;
  logic [NUM_VF:0] func_busy;

  // stop of functions: model state and counts
  bit funcs_high;
  int stop_pool[$];
  bit race_armed[64];
  bit race_ahead_armed[64];
  int race_ahead_hits;
  int race_hits;
  int race_misses;
  int stop_most;
  int stopped_reports;
  int drops_walk;
  int drops_ahead;
  logic [NUM_VF:0] stop_one = '0;
  logic [NUM_VF:0] stop_two = '0;

  // segment ports, index 0 rdma and 1 wdma
  logic req_valid[2];
  logic req_ready[2];
  logic [TAG_W-1:0] req_tag[2];
  logic [12:0] req_max[2];
  logic rsp_valid[2];
  logic rsp_ready[2];
  logic [63:0] rsp_addr[2];
  logic [12:0] rsp_len[2];
  logic rsp_last[2];
  logic rsp_bucket[2];
  logic rsp_err[2];
  logic [7:0] rsp_sc[2];

  logic arvalid;
  logic arready;
  logic [7:0] arid;
  logic [63:0] araddr;
  logic [7:0] arlen;
  logic [TAG_W-1:0] artag;
  logic rvalid = 0;
  logic [7:0] rid;
  logic [255:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic idle;

  always #1 clk = ~clk;

  nd_ptrwalk #(
      .NUM_IOQ (1),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (4),
      .NUM_VF  (NUM_VF)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_clear          (ctl_clear),
      .ctl_func_stop      (func_stop),
      .tags_pwl_valid     (tags_pwl_valid),
      .tags_pwl_ready     (tags_pwl_ready),
      .tags_pwl_tag       (tags_pwl_tag),
      .tags_pwl_dptr      (tags_pwl_dptr),
      .tags_pwl_sgl       (tags_pwl_sgl),
      .tags_pwl_len       (tags_pwl_len),
      .tags_pwl_hold      (tags_pwl_hold),
      .tags_pwl_func      (tags_pwl_func),
      .ptrwalk_first_valid(first_valid),
      .ptrwalk_first_tag  (first_tag),
      .regs_pwl_valid     (regs_pwl_valid),
      .regs_pwl_ready     (regs_pwl_ready),
      .regs_pwl_tag       (regs_pwl_tag),
      .regs_pwl_dptr      (regs_pwl_dptr),
      .regs_pwl_sgl       (regs_pwl_sgl),
      .regs_pwl_len       (regs_pwl_len),
      .regs_pwl_func      (regs_pwl_func),
      .tags_abort_vec     (tags_abort_vec),
      .rdma_fin_valid     (fin_valid),
      .rdma_fin_tag       (fin_tag),
      .rdma_seg_req_valid (req_valid[0]),
      .rdma_seg_req_ready (req_ready[0]),
      .rdma_seg_req_tag   (req_tag[0]),
      .rdma_seg_req_max   (req_max[0]),
      .rdma_seg_rsp_valid (rsp_valid[0]),
      .rdma_seg_rsp_ready (rsp_ready[0]),
      .rdma_seg_rsp_addr  (rsp_addr[0]),
      .rdma_seg_rsp_len   (rsp_len[0]),
      .rdma_seg_rsp_last  (rsp_last[0]),
      .rdma_seg_rsp_bucket(rsp_bucket[0]),
      .rdma_seg_rsp_err   (rsp_err[0]),
      .rdma_seg_rsp_sc    (rsp_sc[0]),
      .wdma_seg_req_valid (req_valid[1]),
      .wdma_seg_req_ready (req_ready[1]),
      .wdma_seg_req_tag   (req_tag[1]),
      .wdma_seg_req_max   (req_max[1]),
      .wdma_seg_rsp_valid (rsp_valid[1]),
      .wdma_seg_rsp_ready (rsp_ready[1]),
      .wdma_seg_rsp_addr  (rsp_addr[1]),
      .wdma_seg_rsp_len   (rsp_len[1]),
      .wdma_seg_rsp_last  (rsp_last[1]),
      .wdma_seg_rsp_bucket(rsp_bucket[1]),
      .wdma_seg_rsp_err   (rsp_err[1]),
      .wdma_seg_rsp_sc    (rsp_sc[1]),
      .wdma_seg_rsp_func  (wdma_rsp_func),
      .ptrwalk_arvalid    (arvalid),
      .ptrwalk_arready    (arready),
      .ptrwalk_arid       (arid),
      .ptrwalk_araddr     (araddr),
      .ptrwalk_arlen      (arlen),
      .ptrwalk_aruser     (aruser),
      .ptrwalk_artag      (artag),
      .ptrwalk_rvalid     (rvalid),
      .rd_rid             (rid),
      .rd_rdata           (rdata),
      .rd_rresp           (rresp),
      .rd_rlast           (rlast),
      .ptrwalk_idle       (idle),
      .ptrwalk_func_busy  (func_busy)
  );

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
  end

  // ---------------------------------------------------------------------
  // host memory: list reads with random latency, reordered and interleaved

  int unsigned lat_min = 20;
  int unsigned lat_max = 60;
  int unsigned ar_ready_pct = 90;
  int unsigned r_gap_pct = 10;
  int unsigned reads_seen;
  int unsigned ahead_reads;
  int walk_reads_out;
  int first_reads_out;

  typedef struct {
    bit [7:0] id;
    u64 addr;
    u64 due;
    int beat;
    int first_tag;
    int first_idx;
    bit stall;
  } read_t;
  read_t reads[$];

  // walk reads taken while this is set get no R data until released
  bit stall_reads;

  // AR ready held low while set, and for a while after the read of a line
  // in stall_after is taken
  bit ar_stall;
  bit ar_stall_on;
  int unsigned ar_stall_left;
  bit stall_after[u64];

  // extra latency of reads of given lines, to order the fills of one load
  int unsigned line_delay[u64];

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 0;
      rvalid  <= 0;
      reads.delete();
      walk_reads_out  = 0;
      first_reads_out = 0;
    end else begin
      read_t r;
      int ready_idx[$];
      count_refused_waits();
      arready <= !ar_stall && ar_stall_left == 0 && ($urandom_range(0, 99) < ar_ready_pct);
      if (ar_stall_left != 0) ar_stall_left--;
      if (arvalid && arready) begin
        if (stall_after.exists(araddr)) ar_stall_left = $urandom_range(200, 2000);
        if (arlen != 1) fail($sformatf("list read of %0d beats", arlen + 1));
        if (araddr[5:0] != 0) fail($sformatf("list read at %h is not line aligned", araddr));
        if (arid[7:6] != 2'd1) fail($sformatf("list read ID %h has the wrong source", arid));
        if (func_loads[aruser] == 0)
          fail($sformatf("list read with function %0d, which no load had", aruser));
        func_checks++;
        foreach (reads[i]) if (reads[i].id == arid) fail($sformatf("read ID %h reused", arid));
        r.id = arid;
        r.addr = araddr;
        r.due = cycle + $urandom_range(lat_min, lat_max) +
            (line_delay.exists(araddr) ? line_delay[araddr] : 0);
        r.beat = 0;
        r.stall = stall_reads && !arid[5];
        note_first_ar(r);
        note_refill_ar(r);
        reads.push_back(r);
        reads_seen++;
        if (arid[5]) ahead_reads++;
      end
      rvalid <= 0;
      ready_idx.delete();
      foreach (reads[i]) if (reads[i].due <= cycle && !reads[i].stall) ready_idx.push_back(i);
      if (ready_idx.size() != 0 && $urandom_range(0, 99) >= r_gap_pct) begin
        int pick;
        u64 at;
        pick = ready_idx[$urandom_range(0, ready_idx.size()-1)];
        at   = reads[pick].addr + 32 * reads[pick].beat;
        rvalid <= 1;
        rid <= reads[pick].id;
        rdata <= {rd64(at + 24), rd64(at + 16), rd64(at + 8), rd64(at)};
        rresp <= poisoned(at) ? 2'b10 : 2'b00;
        rlast <= (reads[pick].beat == 1);
        if (reads[pick].beat == 1) begin
          note_first_done(reads[pick]);
          reads.delete(pick);
        end else reads[pick].beat = 1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // loads and segment ports

  cmd_t pending[2][$];
  cmd_t active[2][$];
  int free_tags[$];
  int cmds_open;
  int cmds_done;
  int waits_seen;
  int long_waits;
  int measured;
  int max_pct_4k = 60;
  int reuse_pct = 0;

  `include "ptrwalk_held.svh"
  `include "ptrwalk_refill.svh"
  `include "ptrwalk_end.svh"

  // Each side takes commands off its queue and loads them with a free tag.
  // Valid stays high from one load to the next, because one step that both
  // lowers and raises it is ordered differently by the two simulators.
  task automatic loader(bit regs_side);
    forever begin
      cmd_t c;
      while (pending[regs_side].size() == 0 || free_tags.size() == 0) @(posedge clk);
      c = pending[regs_side].pop_front();
      c.tag = free_tags[0];
      free_tags.delete(0);
      c.model = new(c.sgl, c.dptr, c.len);
      if (!c.func_fixed) begin
        c.func = 6'($urandom);
        // while functions are stopped, other commands keep to functions
        // that are never stopped
        if (funcs_high) c.func = (c.func <= NUM_VF) ? 6'd0 : c.func;
      end
      func_loads[c.func]++;
      // the port goes idle for the cycle in which the stop is raised, so the
      // last load is not offered again with its old payload
      if (c.fstop_load) begin
        c.fstop_seg = 0;
        func_stop[c.func] <= 1'b1;
        if (!regs_side) tags_pwl_valid <= 0;
        else regs_pwl_valid <= 0;
        @(posedge clk);
      end
      if (!regs_side) begin
        if (c.abort_load) tags_abort_vec[c.tag] = 1;
        tags_pwl_tag   <= c.tag[TAG_W-1:0];
        tags_pwl_dptr  <= c.dptr;
        tags_pwl_sgl   <= c.sgl;
        tags_pwl_len   <= c.len;
        tags_pwl_hold  <= c.hold;
        tags_pwl_func  <= c.func;
        tags_pwl_valid <= 1;
        do @(negedge clk); while (!tags_pwl_ready);
      end else begin
        regs_pwl_tag   <= c.tag[TAG_W-1:0];
        regs_pwl_dptr  <= c.dptr;
        regs_pwl_sgl   <= c.sgl;
        regs_pwl_len   <= c.len;
        regs_pwl_func  <= c.func;
        regs_pwl_valid <= 1;
        do @(negedge clk); while (!regs_pwl_ready);
      end
      @(posedge clk);
      // a held Read reaches its port only once it has been reported
      if (c.hold) begin
        c.load_at = cycle;
        if (walk_reads_out >= 32) loads_on_full_ids++;
        held[c.tag] = c;
        if (held.size() > held_max) held_max = held.size();
      end else begin
        active[c.h2d?0 : 1].push_back(c);
      end
      if (pending[regs_side].size() == 0 || free_tags.size() == 0 || $urandom_range(
              0, 2
          ) == 0) begin
        if (!regs_side) tags_pwl_valid <= 0;
        else regs_pwl_valid <= 0;
        repeat ($urandom_range(1, 2)) @(posedge clk);
      end
    end
  endtask

  function automatic int unsigned pick_max(cmd_t c);
    int r = $urandom_range(0, 99);
    if (c.measure || c.whole_pages || r < max_pct_4k) return 4096;
    if (r < max_pct_4k + 15) return 512;
    if (r < max_pct_4k + 20) return $urandom_range(1, 64);
    return $urandom_range(1, 4096);
  endfunction

  // Handshakes are sampled on the falling edge, where every output of the
  // walker has settled, so both simulators see the same cycle.
  task automatic port_driver(int p);
    req_valid[p] = 0;
    rsp_ready[p] = 0;
    forever begin
      cmd_t c;
      seg_t want;
      int unsigned max;
      u64 start;
      bit last;
      while (active[p].size() == 0) @(posedge clk);
      c = active[p].pop_front();
      if (c.stop_at >= 0 && c.segs >= c.stop_at) begin
        c.stopped = 1;
        continue;
      end
      if (c.pace != 0) while (cycle < c.last_req + c.pace) @(posedge clk);
      if (c.abort_at == c.segs) tags_abort_vec[c.tag] = 1;
      if (c.fstop_seg == c.segs && !c.race && !c.fstop_load) begin
        func_stop[c.func] <= 1'b1;
        @(posedge clk);
      end
      max = pick_max(c);
      want = c.model.next_seg(
          max,
          p == 0,
          (c.abort_at >= 0 && c.segs >= c.abort_at) || (c.fstop_seg >= 0 && c.segs >= c.fstop_seg)
      );
      repeat ($urandom_range(0, 1)) @(posedge clk);
      req_tag[p]   <= c.tag[TAG_W-1:0];
      req_max[p]   <= max[12:0];
      req_valid[p] <= 1;
      do @(negedge clk); while (!req_ready[p]);
      @(posedge clk);
      req_valid[p] <= 0;
      start = cycle;
      c.last_req = cycle;
      do @(negedge clk); while (!rsp_valid[p]);
      if (cycle - start > 40) waits_seen++;
      if (c.measure && c.segs >= 10) begin
        measured++;
        if (cycle - start > 40) begin
          long_waits++;
          fail($sformatf(
               "%s tag %0d segment %0d waited %0d cycles for its list",
               c.name,
               c.tag,
               c.segs,
               cycle - start
               ));
        end
      end
      repeat ($urandom_range(0, 2)) @(negedge clk);
      check_seg(p, c, want, max);
      last = rsp_last[p];
      rsp_ready[p] <= 1;
      @(posedge clk);
      rsp_ready[p] <= 0;
      c.segs++;
      if (last) begin
        if (p == 0) begin
          fin_tag   <= c.tag[TAG_W-1:0];
          fin_valid <= 1;
          @(posedge clk);
          fin_valid <= 0;
        end
        finish_cmd(c);
      end else begin
        active[p].push_back(c);
      end
    end
  endtask

  function automatic void check_seg(int p, cmd_t c, seg_t want, int unsigned max);
    string got = $sformatf(
        "addr %h len %0d last %0d bucket %0d err %0d sc %h",
        rsp_addr[p],
        rsp_len[p],
        rsp_last[p],
        rsp_bucket[p],
        rsp_err[p],
        rsp_sc[p]
    );
    string exp = $sformatf(
        "addr %h len %0d last %0d bucket %0d err %0d sc %h",
        want.addr,
        want.len,
        want.last,
        want.bucket,
        want.err,
        want.sc
    );
    if (got != exp)
      fail($sformatf(
           "%s tag %0d port %0d segment %0d max %0d: got %s, expected %s",
           c.name,
           c.tag,
           p,
           c.segs,
           max,
           got,
           exp
           ));
    // the buffer check does not use the reference walker
    if (!rsp_bucket[p] && !c.inside_buffer(rsp_addr[p], rsp_len[p]))
      fail($sformatf(
           "%s tag %0d: segment %h+%0d leaves its buffer", c.name, c.tag, rsp_addr[p], rsp_len[p]));
    if (rsp_len[p] > max || rsp_len[p] == 0)
      fail($sformatf("%s tag %0d: length %0d for max %0d", c.name, c.tag, rsp_len[p], max));
    if (p == 1) begin
      func_checks++;
      if (wdma_rsp_func !== c.func)
        fail($sformatf(
             "%s tag %0d: answer with function %0d, loaded with %0d",
             c.name,
             c.tag,
             wdma_rsp_func,
             c.func
             ));
    end
    if (rsp_err[p] && !c.saw_err) begin
      c.saw_err  = 1;
      c.first_sc = rsp_sc[p];
    end
  endfunction

  function automatic void finish_cmd(cmd_t c);
    if (c.check_sc && c.abort_at < 0) begin
      if (c.expect_sc == SC_OK && c.saw_err)
        fail($sformatf("%s: status %h where success was built", c.name, c.first_sc));
      if (c.expect_sc != SC_OK && (!c.saw_err || c.first_sc != c.expect_sc))
        fail($sformatf(
             "%s: status %h, built to fail with %h",
             c.name,
             c.saw_err ? c.first_sc : 8'h00,
             c.expect_sc
             ));
    end
    if (!keep_marks) tags_abort_vec[c.tag] = 0;
    if (c.func_fixed) begin
      func_stop[c.func] <= 1'b0;
      stop_pool.push_back(c.func);
    end
    c.finished = 1;
    if (c.ended_at == 0) c.ended_at = cycle;
    if ($urandom_range(0, 99) < reuse_pct) free_tags.push_front(c.tag);
    else free_tags.push_back(c.tag);
    cmds_done++;
  endfunction

  // ---------------------------------------------------------------------
  // scenarios

  task automatic submit(cmd_t c, string name, bit h2d);
    c.name = name;
    c.h2d = h2d;
    c.use_regs = ($urandom_range(0, 3) == 0);
    if (c.hold) c.use_regs = 0;
    c.id = cmds_open;
    pending[c.use_regs].push_back(c);
    cmds_open++;
  endtask

  task automatic drain(string what);
    u64 t0 = cycle;
    while (cmds_done != cmds_open) @(posedge clk);
    $display("[%0d] %s: %0d commands done in %0d cycles", cycle, what, cmds_done, cycle - t0);
  endtask

  task automatic wait_idle();
    repeat (2) @(posedge clk);
    while (!idle) @(posedge clk);
    if (reads.size() != 0) fail("walker idle with list reads outstanding");
  endtask

  function automatic int unsigned rand_len();
    case ($urandom_range(
        0, 5
    ))
      0: return 4 * $urandom_range(1, 128);
      1: return 512 * $urandom_range(1, 16);
      2: return 4096 * $urandom_range(1, 4);
      3: return 4 * $urandom_range(1, 16384);
      4: return 4096 * $urandom_range(3, 64);
      default: return 4 * $urandom_range(1, 65536);
    endcase
  endfunction

  task automatic directed_prp();
    // one page, two pages, lists with and without chains
    submit(make_prp(512, 0, 0, PF_NONE), "prp one page", 0);
    submit(make_prp(4096, 0, 0, PF_NONE), "prp full page", 1);
    submit(make_prp(4096, 2048, 0, PF_NONE), "prp two pages", 0);
    submit(make_prp(8192, 0, 0, PF_NONE), "prp two full pages", 1);
    submit(make_prp(12288, 0, 0, PF_NONE), "prp short list", 0);
    submit(make_prp(262144, 0, 0, PF_NONE), "prp mdts list", 0);
    // offset PRP1 with a list that chains from its last entry
    submit(make_prp(262144, 1020, 500, PF_NONE), "prp offset chained list", 0);
    submit(make_prp(40960 + 12, 4084, 510, PF_NONE), "prp chain at the second entry", 1);
    submit(make_prp(16384, 8, 511, PF_NONE), "prp list starting on its chain entry", 0);
    submit(make_prp(262144 - 4096, 4092, 505, PF_NONE), "prp offset list across pages", 1);
    // the last entry of a list page is data when no page follows
    submit(make_prp(36864, 0, 504, PF_NONE), "prp list ending on the last slot", 0);
    submit(make_prp(36864 - 4000, 4000, 504, PF_NONE), "prp offset list ending on the last slot",
           1);
    submit(make_prp(12288, 0, 510, PF_NONE), "prp two-entry list on the last slots", 0);
    // each PRP fault
    submit(make_prp(4096, 0, 0, PF_PRP1_ALIGN), "prp1 not dword aligned", 0);
    submit(make_prp(8000, 512, 0, PF_PRP2_OFFSET), "prp2 page with offset", 1);
    submit(make_prp(65536, 0, 3, PF_LIST_ALIGN), "prp list pointer not qword aligned", 0);
    submit(make_prp(65536, 256, 7, PF_ENTRY_OFFSET), "prp list entry with offset", 0);
    submit(make_prp(131072, 64, 508, PF_CHAIN_OFFSET), "prp chain pointer with offset", 1);
    submit(make_prp(131072, 0, 0, PF_LIST_SLVERR), "prp list read slverr", 0);
    submit(make_prp(262144, 3000, 509, PF_LIST_SLVERR), "prp chained list slverr", 1);
    drain("directed prp");
  endtask

  task automatic directed_sgl();
    cmd_t c;
    u64   seg;
    u64   a;
    u64   b;
    // one data block, a bit bucket read, data crossing 4 GiB
    c = new();
    a = 64'h0000_0001_FFFF_F800;
    c.sgl = 1;
    c.len = 12288;
    c.dptr = desc(T_DATA, 0, 12288, a);
    c.add_region(a, 12288);
    c.check_sc = 1;
    submit(c, "sgl block across 4 GiB", 1);
    c = new();
    c.sgl = 1;
    c.len = 9000;
    c.dptr = desc(T_BUCKET, 0, 9000, 0);
    c.check_sc = 1;
    submit(c, "sgl bucket read", 0);
    c = new();
    c.sgl = 1;
    c.len = 9000;
    c.dptr = desc(T_BUCKET, 0, 9000, 0);
    c.expect_sc = SC_SGL_LEN;
    c.check_sc = 1;
    submit(c, "sgl bucket write", 1);

    // a write of 2 KiB data, 512-byte bucket, 2 KiB data must succeed
    c   = new();
    a   = alloc_bytes(2048);
    b   = alloc_bytes(2048);
    seg = alloc_seg(48);
    wr_desc(seg, desc(T_DATA, 0, 2048, a));
    wr_desc(seg + 16, desc(T_BUCKET, 0, 512, 0));
    wr_desc(seg + 32, desc(T_DATA, 0, 2048, b));
    c.sgl  = 1;
    c.len  = 4096;
    c.dptr = desc(T_LAST, 0, 48, seg);
    c.add_region(a, 2048);
    c.add_region(b, 2048);
    c.check_sc = 1;
    submit(c, "sgl write with a bucket", 1);

    // random chains, both directions
    for (int i = 0; i < 40; i++) begin
      bit h2d = $urandom_range(0, 1);
      submit(make_sgl(
             rand_len(), h2d, 15, 4096, $urandom_range(0, 1) * $urandom_range(1, 6), SF_NONE),
             "sgl chain", h2d);
    end
    // each SGL fault
    for (int f = SF_SHORT; f <= SF_SLVERR; f++) begin
      for (int i = 0; i < 3; i++) begin
        bit h2d = $urandom_range(0, 1);
        submit(make_sgl(8 + 4 * $urandom_range(0, 8192), h2d, 10, 2048, 0, sgl_fault_e'(f)),
               $sformatf("sgl fault %0d", f), h2d);
      end
    end
    drain("directed sgl");
  endtask

  // A command that ends while its second list line is still on the way
  // hands its tag straight to a command that needs two lines of its own.
  task automatic stale_lines(int rounds);
    int unsigned old_min = lat_min;
    int unsigned old_max = lat_max;
    lat_min   = 20;
    lat_max   = 700;
    reuse_pct = 100;
    for (int i = 0; i < rounds; i++) begin
      cmd_t c = new();
      u64   seg = (alloc_seg(192) + 63) & ~64'd63;
      u64   a;
      for (int k = 0; k < 8; k++) begin
        a = alloc_bytes(64);
        wr_desc(seg + 16 * k, desc(T_DATA, 0, 64, a));
        if (k == 0) c.add_region(a, 64);
      end
      c.sgl = 1;
      c.len = 64;
      c.dptr = desc(T_LAST, 0, 128, seg);
      c.check_sc = 1;
      submit(c, "done before its second line", i % 2);
      drain("short command");
      c = ((i % 4) < 2) ? make_prp(65536, 64, $urandom_range(0, 511), PF_NONE) :
          make_sgl(16384, i % 2, 10, 1024, 0, SF_NONE);
      submit(c, "list after a stale line", i % 2);
      drain("command after it");
    end
    reuse_pct = 0;
    lat_min   = old_min;
    lat_max   = old_max;
  endtask

  // Many big transfers take one page each in turn on both ports, so every
  // tag's next list line has to be on chip before its turn comes round.
  task automatic interleaved_lists(int count, int unsigned bytes);
    int unsigned old_min = lat_min;
    int unsigned old_max = lat_max;
    lat_min = 400;
    lat_max = 460;
    for (int i = 0; i < count; i++) begin
      cmd_t c = make_prp(bytes, 0, $urandom_range(0, 511), PF_NONE);
      c.measure = 1;
      c.use_regs = 0;
      c.name = "interleaved transfer";
      c.h2d = i % 2;
      pending[c.use_regs].push_back(c);
      cmds_open++;
    end
    drain($sformatf("%0d interleaved %0d-byte transfers", count, bytes));
    lat_min = old_min;
    lat_max = old_max;
  endtask

  // one read paced at the full data rate, 128 cycles a page
  task automatic paced_stream();
    cmd_t c = make_prp(262144, 0, 300, PF_NONE);
    int unsigned old_min = lat_min;
    int unsigned old_max = lat_max;
    lat_min = 470;
    lat_max = 490;
    c.measure = 1;
    c.pace = 128;
    c.use_regs = 0;
    c.name = "paced read";
    c.h2d = 0;
    pending[c.use_regs].push_back(c);
    cmds_open++;
    drain("paced 256 KiB read");
    lat_min = old_min;
    lat_max = old_max;
  endtask

  // SGL lists of short segments behind 400-cycle host reads, so the list
  // prefetch reads ahead of the walks. Some lists fail on a line that was read
  // ahead, some commands are aborted or end before their list does, segments
  // at odd qwords end a stream, and freed tags often come straight back.
  task automatic prefetched_lists(int count);
    int unsigned old_min = lat_min;
    int unsigned old_max = lat_max;
    int unsigned reads_before = ahead_reads;
    lat_min   = 400;
    lat_max   = 460;
    reuse_pct = 50;
    for (int i = 0; i < count; i++) begin
      bit h2d = i % 2;
      sgl_fault_e f = (i % 5 == 4) ? SF_SLVERR : SF_NONE;
      cmd_t c = make_sgl(8192 + 2048 * $urandom_range(0, 8), h2d, 0, 1024, (i % 7 == 3) ? 8 : 0, f);
      if (i % 6 == 5) c.abort_at = $urandom_range(2, 8);
      submit(c, "prefetched list", h2d);
    end
    drain($sformatf("%0d lists read ahead", count));
    $display("%0d list lines read ahead of their walks", ahead_reads - reads_before);
    if (ahead_reads == reads_before) fail("no list line was read ahead of its walk");
    reuse_pct = 0;
    lat_min   = old_min;
    lat_max   = old_max;
  endtask

  task automatic random_mix(int count);
    random_submit(count);
    drain("random mix");
  endtask

  task automatic random_submit(int count);
    for (int i = 0; i < count; i++) begin
      bit h2d = $urandom_range(0, 1);
      cmd_t c;
      int unsigned len = rand_len();
      if ($urandom_range(0, 1)) begin
        int unsigned off = 4 * $urandom_range(0, 1023);
        prp_fault_e  f = ($urandom_range(0, 9) == 0) ? prp_fault_e'($urandom_range(1, 6)) : PF_NONE;
        c = make_prp(len, off, $urandom_range(0, 511), f);
      end else begin
        sgl_fault_e f = ($urandom_range(0, 9) == 0) ? sgl_fault_e'($urandom_range(1, 9)) : SF_NONE;
        if (len < 8) len = 8;
        if (hold_pct != 0 && !h2d && $urandom_range(0, 99) < hold_pct) begin
          c = make_held(len, $urandom_range(0, 30), 4 * $urandom_range(1, 2048), -1, f);
        end else begin
          c = make_sgl(len, h2d, $urandom_range(0, 30), 4 * $urandom_range(1, 2048),
                       $urandom_range(0, 3), f);
        end
      end
      if ($urandom_range(0, 15) == 0) c.abort_at = $urandom_range(0, 4);
      submit(c, "random", h2d);
      if ($urandom_range(0, 3) == 0) repeat ($urandom_range(1, 40)) @(posedge clk);
    end
  endtask

  task automatic start_drivers();
    fork
      loader(0);
      loader(1);
      port_driver(0);
      port_driver(1);
    join_none
  endtask

  // Reset in the middle of traffic drops every command. The first load and
  // request come in the first cycle after the reset ends.
  task automatic reset_under_traffic(int unsigned after);
    fork
      random_submit(200);
    join_none
    repeat (after) @(posedge clk);
    disable fork;
    rst_n <= 0;
    tags_pwl_valid <= 0;
    regs_pwl_valid <= 0;
    req_valid[0] <= 0;
    req_valid[1] <= 0;
    rsp_ready[0] <= 0;
    rsp_ready[1] <= 0;
    tags_abort_vec <= '0;
    fin_valid <= 0;
    func_stop <= '0;
    pending[0].delete();
    pending[1].delete();
    active[0].delete();
    active[1].delete();
    free_tags.delete();
    held.delete();
    first_reads_out = 0;
    for (int t = 0; t < NUM_TAGS; t++) free_tags.push_back(t);
    free_tags.shuffle();
    $display("[%0d] reset with %0d of %0d commands done", cycle, cmds_done, cmds_open);
    cmds_open = 0;
    cmds_done = 0;
    repeat (3) @(posedge clk);
    submit(make_prp(65536, 128, 200, PF_NONE), "first after reset", 0);
    submit(make_sgl(9000, 1, 10, 2048, 0, SF_NONE), "first after reset", 1);
    rst_n <= 1;
    start_drivers();
    random_mix(100);
  endtask

  // 512-byte commands, reads and writes, must keep up with one per 48 cycles
  task automatic small_commands(int count);
    u64 t0 = cycle;
    for (int i = 0; i < count; i++) begin
      bit h2d = i % 2;
      cmd_t c = ($urandom_range(
          0, 1
      )) ? make_prp(
          512, 512 * $urandom_range(0, 7), 0, PF_NONE
      ) : make_sgl(
          512, h2d, 0, 512, 0, SF_NONE
      );
      submit(c, "512-byte command", h2d);
    end
    drain("512-byte commands");
    $display("%0d 512-byte commands in %0d cycles", count, cycle - t0);
    if (cycle - t0 > 48 * count)
      fail($sformatf("%0d 512-byte commands took %0d cycles", count, cycle - t0));
  endtask

  // ---------------------------------------------------------------------
  // stop of functions


  task automatic race_follow(cmd_t c);
    u64 t0 = cycle;
    while (!c.stopped && !c.finished) @(posedge clk);
    while ((race_armed[c.func] || race_ahead_armed[c.func]) && cycle < t0 + 3000) @(posedge clk);
    if (race_armed[c.func] || race_ahead_armed[c.func]) begin
      race_armed[c.func] = 0;
      race_ahead_armed[c.func] = 0;
      race_misses++;
      func_stop[c.func] <= 1'b1;
      repeat (2) @(posedge clk);
    end
    c.fstop_seg = 0;
    resume(c, -1);
  endtask

  // Commands of stopped functions among commands of functions that run on:
  // stops raised before a segment, before the load (held Reads too) and in
  // the cycle of a list read decision, with several functions stopped at once.
  task automatic stop_phase();
    stop_pool.delete();
    for (int f = 1; f <= NUM_VF; f++) stop_pool.push_back(f);
    stop_pool.shuffle();
    funcs_high = 1;
    fork
      random_submit(150);
    join_none
    for (int i = 0; i < 48; i++) begin
      cmd_t c;
      bit   h2d = $urandom_range(0, 1);
      case (i % 4)
        0: begin
          int unsigned bytes = 4096 * $urandom_range(4, 64);
          c = make_prp(bytes, 4 * $urandom_range(0, 1023), $urandom_range(0, 511), PF_NONE);
          c.fstop_seg = $urandom_range(1, 6);
        end
        1: begin
          c = make_sgl(4096 * $urandom_range(2, 32), h2d, 15, 1024, $urandom_range(0, 3), SF_NONE);
          c.fstop_seg = $urandom_range(0, 4);
        end
        2: begin
          h2d = 0;
          c = make_held(4096 * $urandom_range(1, 16), 10, 2048, (i % 8 == 2) ? 7 : -1, SF_NONE);
          c.fstop_load = 1;
        end
        default: begin
          if (i % 8 == 3) begin
            h2d = 0;
            c   = make_held(4096 * $urandom_range(1, 16), 10, 2048, -1, SF_NONE);
          end else if (i % 16 == 7) begin
            // a list of short segments, whose stream the prefetch reads
            c = make_sgl(8192 + 2048 * $urandom_range(0, 8), h2d, 0, 1024, 0, SF_NONE);
            c.race_ahead = 1;
          end else begin
            c = make_prp(4096 * $urandom_range(4, 64), 0, $urandom_range(0, 511), PF_NONE);
          end
          c.race = 1;
          c.stop_at = 0;
        end
      endcase
      while (stop_pool.size() == 0) @(posedge clk);
      c.func = 6'(stop_pool.pop_front());
      c.func_fixed = 1;
      if (c.race && c.race_ahead) race_ahead_armed[c.func] = 1;
      else if (c.race) race_armed[c.func] = 1;
      submit(c, "stopped function", h2d);
      if (c.race) begin
        fork
          automatic cmd_t rc = c;
          race_follow(rc);
        join_none
      end
      repeat ($urandom_range(0, 30)) @(posedge clk);
    end
    drain("stopped functions");
    funcs_high = 0;
    $display(
        "stop: %0d races in the cycle of a list read decision, %0d missed, %0d functions stopped at once at most, %0d walk reads and %0d prefetch reads ended without the bus, %0d held reports of stopped functions",
        race_hits, race_misses, stop_most, drops_walk, drops_ahead, stopped_reports);
    $display("stop: %0d stops raised in the cycle a prefetch read was taken", race_ahead_hits);
    if (race_hits == 0) fail("no stop rose in the cycle of a list read decision");
    if (stop_most < 2) fail("never two functions stopped at once");
    if (drops_walk == 0) fail("no read of a stopped function was ended without the bus");
    if (stopped_reports == 0) fail("no held Read of a stopped function was reported");
  endtask

  initial begin
    cycle = 0;
    req_valid[0] = 0;
    req_valid[1] = 0;
    rsp_ready[0] = 0;
    rsp_ready[1] = 0;
    for (int t = 0; t < NUM_TAGS; t++) free_tags.push_back(t);
    free_tags.shuffle();
    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (2) @(posedge clk);
    start_drivers();

    if (REFILL) begin
      refill_one_tag();
      refill_many_tags();
      refill_ended_walks();
      refill_after_clear();
      refill_looked_at();
      refill_first_late();
      refill_held_crowd(64);
      if (NUM_TAGS >= 1024) refill_held_crowd(1024);
      wait_idle();
    end else begin
      directed_prp();
      directed_sgl();
      wait_idle();
      stale_lines(24);

      held_directed();
      held_on_full_ids();
      held_against_refill();
      held_first_errors();
      held_looked_at();
      held_below_pointer();

      interleaved_lists((NUM_TAGS < 40) ? NUM_TAGS : 40, 131072);
      paced_stream();
      prefetched_lists(30);
      lists_after_end();
      $display("list waits checked on %0d segments, %0d too long", measured, long_waits);
      if (measured == 0) fail("no list wait measured");

      // clear when idle, then carry on from reset state
      wait_idle();
      @(posedge clk);
      ctl_clear <= 1;
      @(posedge clk);
      ctl_clear <= 0;

      small_commands(400);
      max_pct_4k = 30;
      random_mix(600);

      // freed tags come straight back while their list reads are still out
      reuse_pct = 90;
      lat_min   = 150;
      lat_max   = 400;
      random_mix(300);
      reuse_pct = 0;
      lat_min = 20;
      lat_max = 60;
      ar_ready_pct = 40;
      r_gap_pct = 50;
      random_mix(200);
      ar_ready_pct = 90;
      r_gap_pct = 10;
      hold_pct = 40;
      random_mix(300);
      hold_pct = 0;
      if (NUM_VF > 0) stop_phase();
      reset_under_traffic(1500 + $urandom_range(0, 1000));
      wait_idle();
    end

    $display("%0d list reads, %0d segments waited over 40 cycles", reads_seen, waits_seen);
    $display("%0d function checks on list reads and write-side answers", func_checks);
    if (func_checks == 0) fail("no function was checked");
    if (REFILL) refill_summary();
    else held_summary();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // No list read of a function is on AR later than a cycle after its stop
  // bit rose, and every read out is covered by the function's busy bit.
  always @(posedge clk) begin
    if (rst_n) begin
      if (arvalid && aruser <= NUM_VF && stop_two[aruser])
        fail($sformatf("list read %h of function %0d after its stop", araddr, aruser));
      if (arvalid && aruser <= NUM_VF && !func_busy[aruser])
        fail($sformatf("list read of function %0d on AR while it is not busy", aruser));
      if ($countones(func_stop) > stop_most) stop_most = $countones(func_stop);
      if (dut.u_fetch.drop_found) drops_walk++;
      if (dut.u_fetch.ahead_drop) drops_ahead++;
    end
    stop_two = stop_one;
    stop_one = func_stop;
  end

  // A race command has its stop raised in the cycle its first list read is
  // decided.
  always @(negedge clk) begin
    if (rst_n && dut.u_fetch.ahead_ar_take) begin
      automatic int f = int'(dut.u_fetch.ahead_ar_func);
      if (f <= NUM_VF && race_ahead_armed[f]) begin
        race_ahead_armed[f] = 0;
        func_stop[f] = 1'b1;
        race_ahead_hits++;
      end
    end
    if (rst_n && dut.u_fetch.ar_load) begin
      automatic int f = int'(dut.u_fetch.func_q[dut.u_fetch.pick_id]);
      if (f <= NUM_VF && race_armed[f]) begin
        race_armed[f] = 0;
        func_stop[f]  = 1'b1;
        race_hits++;
      end
    end
  end

endmodule
