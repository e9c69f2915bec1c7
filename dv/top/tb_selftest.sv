// Self-test of the host memory model and the testbench walker

`timescale 1ns / 1ps

module tb;
  import nd_tb_pkg::*;

  logic clk = 0;
  logic rst_n;
  initial rst_n = 0;
  always #1 clk = ~clk;
  always @(negedge clk) cycle++;

  logic awvalid = 0, awready, wvalid = 0, wready, wlast = 0, bvalid, arvalid = 0, arready;
  logic rvalid, rlast;
  logic [7:0] awid = 0, awlen = 0, bid, arid = 0, arlen = 0, rid;
  logic [63:0] awaddr = 0, araddr = 0;
  logic [255:0] wdata = 0, rdata;
  logic [31:0] wstrb = 0;
  logic [1:0] bresp, rresp;
  logic [13:0] bar_awaddr, bar_araddr;
  logic [31:0] bar_wdata;
  logic [ 3:0] bar_wstrb;
  logic bar_awvalid, bar_wvalid, bar_bready, bar_arvalid, bar_rready;

  nd_host_mem mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (awid),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (3'd5),
      .awburst(2'b01),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (1'b1),
      .bid    (bid),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (arid),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (3'd5),
      .arburst(2'b01),
      .rvalid (rvalid),
      .rready (1'b1),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast)
  );

  // only its command builders are used
  nd_host_drv #(
      .NUM_IOQ(4)
  ) host (
      .clk    (clk),
      .rst_n  (1'b0),
      .awvalid(bar_awvalid),
      .awready(1'b0),
      .awaddr (bar_awaddr),
      .wvalid (bar_wvalid),
      .wready (1'b0),
      .wdata  (bar_wdata),
      .wstrb  (bar_wstrb),
      .bvalid (1'b0),
      .bready (bar_bready),
      .bresp  (2'b00),
      .arvalid(bar_arvalid),
      .arready(1'b0),
      .araddr (bar_araddr),
      .rvalid (1'b0),
      .rready (bar_rready),
      .rdata  (32'h0),
      .rresp  (2'b00)
  );

  // ---------------------------------------------------------------------
  // AXI master steps
  // ---------------------------------------------------------------------
  task automatic write_burst(bit [7:0] id, u64 addr, int beats, bit [255:0] data[$],
                             bit [31:0] strb[$]);
    awvalid <= 1;
    awid <= id;
    awaddr <= addr;
    awlen <= beats - 1;
    do @(posedge clk); while (!awready);
    awvalid <= 0;
    for (int i = 0; i < beats; i++) begin
      wvalid <= 1;
      wdata  <= data[i];
      wstrb  <= strb[i];
      wlast  <= (i == beats - 1);
      do @(posedge clk); while (!wready);
    end
    wvalid <= 0;
    wlast  <= 0;
  endtask

  task automatic read_burst(bit [7:0] id, u64 addr, int beats);
    arvalid <= 1;
    arid <= id;
    araddr <= addr;
    arlen <= beats - 1;
    do @(posedge clk); while (!arready);
    arvalid <= 0;
  endtask

  class nd_rbeat;
    bit [7:0] id;
    bit [255:0] data;
    bit [1:0] resp;
    bit last;
    u64 at;
  endclass
  nd_rbeat beats_seen[$];
  bit [1:0] b_seen[$];

  always @(posedge clk)
    if (rst_n) begin
      if (rvalid) begin
        automatic nd_rbeat beat = new();
        beat.id   = rid;
        beat.data = rdata;
        beat.resp = rresp;
        beat.last = rlast;
        beat.at   = cycle;
        beats_seen.push_back(beat);
      end
      if (bvalid) b_seen.push_back(bresp);
    end

  function automatic bit [255:0] word_pattern(u64 addr);
    bit [255:0] w;
    for (int b = 0; b < 32; b++) w[8*b+:8] = pattern_byte(32'h77, addr + b);
    return w;
  endfunction

  // ---------------------------------------------------------------------
  // walker cases
  // ---------------------------------------------------------------------
  function automatic void expect_segs(string name, nd_cmd c, u64 addrs[$], int lens[$],
                                      bit buckets[$]);
    if (c.segs.size() != addrs.size()) begin
      fail($sformatf("%s: %0d segments, expected %0d", name, c.segs.size(), addrs.size()));
      return;
    end
    foreach (addrs[i])
    if (c.segs[i].addr != addrs[i] || c.segs[i].len != lens[i] || c.segs[i].bucket != buckets[i])
      fail($sformatf(
           "%s: segment %0d is %0h+%0d bucket %0d, expected %0h+%0d bucket %0d",
           name,
           i,
           c.segs[i].addr,
           c.segs[i].len,
           c.segs[i].bucket,
           addrs[i],
           lens[i],
           buckets[i]
           ));
  endfunction

  task automatic walker_cases();
    nd_cmd c;
    u64 list;
    u64 first;
    u64 second;
    // PRP1 only, with offset
    c = new();
    c.opcode = 8'h02;
    c.kind = DATA_READ;
    host.build_rw(c, 0, 2048, 1024);
    prepare(c);
    expect_segs("prp1", c, '{c.prp1}, '{2048}, '{0});
    // PRP2 as a page
    c = new();
    c.opcode = 8'h02;
    host.build_rw(c, 0, 4608, 512);
    prepare(c);
    expect_segs("prp2", c, '{c.prp1, c.prp2}, '{3584, 1024}, '{0, 0});
    // three pages need a list
    c = new();
    c.opcode = 8'h02;
    host.build_rw(c, 0, 8192, 512);
    prepare(c);
    expect_segs("list", c, '{c.prp1, c.alloc[1], c.alloc[2]}, '{3584, 4096, 512}, '{0, 0, 0});
    // list with a nonzero PRP1 offset whose last entry chains
    c = new();
    c.opcode = 8'h02;
    host.build_rw(c, 0, 16384, 512, 3);
    prepare(c);
    expect_segs("chain", c, '{c.prp1, c.alloc[1], c.alloc[2], c.alloc[3], c.alloc[4]},
                '{3584, 4096, 4096, 4096, 512}, '{0, 0, 0, 0, 0});
    if (c.list_pages.size() != 2 || c.list_pages[0] / PAGE == c.list_pages[1] / PAGE)
      fail("chain: the walk did not follow the chain entry to a new page");
    if (mem_rd64(c.prp2 + 16) != c.alloc[6])
      fail("chain: the last entry of the first list page is not the chain pointer");
    // misaligned PRP1
    c = new();
    c.opcode = 8'h02;
    host.build_rw(c, 0, 4096, 2);
    prepare(c);
    if (c.exp_status != 15'h0013) fail("misaligned: expected 13h");
    // SGL Write with a bit bucket in the middle
    c = new();
    c.opcode = 8'h01;
    c.kind = DATA_WRITE;
    c.bytes = 4096;
    c.psdt = 2'b01;
    list = host.alloc_page();
    first = host.alloc_page();
    second = host.alloc_page();
    mem_wr64(list, first);
    mem_wr64(list + 8, {4'h0, 28'h0, 32'd2048});
    mem_wr64(list + 16, 0);
    mem_wr64(list + 24, {4'h1, 28'h0, 32'd512});
    mem_wr64(list + 32, second + 256);
    mem_wr64(list + 40, {4'h0, 28'h0, 32'd2048});
    c.prp1 = list;
    c.prp2 = {4'h3, 28'h0, 32'd48};
    prepare(c);
    if (c.exp_status != 0) fail($sformatf("sgl write: status %h", c.exp_status));
    expect_segs("sgl write", c, '{first, second + 256}, '{2048, 2048}, '{0, 0});
    // the same list for a 4.5 KiB Read keeps the bucket
    c.kind  = DATA_READ;
    c.bytes = 4608;
    prepare(c);
    expect_segs("sgl read", c, '{first, 0, second + 256}, '{2048, 512, 2048}, '{0, 1, 0});
    // SGL shorter than the transfer
    c.bytes = 8192;
    prepare(c);
    if (c.exp_status != 15'h000F) fail($sformatf("sgl short: status %h", c.exp_status));
    // list page error predicts 04h
    c = new();
    c.opcode = 8'h02;
    host.build_rw(c, 0, 16384, 0);
    add_err_range(c.prp2, 64, 1, 0);
    prepare(c);
    if (c.exp_status != 15'h0004) fail("list error: expected 04h");
    err_ranges.delete();
  endtask

  // ---------------------------------------------------------------------
  // pointers of list lines and the chain limit of a list wait
  // ---------------------------------------------------------------------
  task automatic chain_cases();
    nd_cmd c;
    u64 first;
    u64 second;
    u64 last;
    u64 lines[$];
    u64 froms[$];
    c = new();
    c.opcode = 8'h02;
    c.kind = DATA_READ;
    c.bytes = 12288;
    c.psdt = 2'b01;
    first = host.alloc_page();
    second = host.alloc_page() + 48;
    last = host.alloc_page();

    // one data block in each of three segments, the second across two lines
    mem_wr64(first, host.alloc_page());
    mem_wr64(first + 8, {4'h0, 28'h0, 32'd4096});
    mem_wr64(first + 16, second);
    mem_wr64(first + 24, {4'h2, 28'h0, 32'd32});
    mem_wr64(second, host.alloc_page());
    mem_wr64(second + 8, {4'h0, 28'h0, 32'd4096});
    mem_wr64(second + 16, last);
    mem_wr64(second + 24, {4'h3, 28'h0, 32'd16});
    mem_wr64(last, host.alloc_page());
    mem_wr64(last + 8, {4'h0, 28'h0, 32'd4096});
    c.prp1 = first;
    c.prp2 = {4'h2, 28'h0, 32'd32};
    prepare(c);
    if (c.exp_status != 0) fail($sformatf("chain: status %h", c.exp_status));
    map_list_from(c);
    lines = '{first, second - 48, second + 16, last};
    froms = '{'1, first, first, second + 16};
    if (c.list_from.size() != lines.size())
      fail($sformatf("chain: %0d lines mapped, expected %0d", c.list_from.size(), lines.size()));
    foreach (lines[i]) begin
      bit found = c.list_from.exists(lines[i]);
      if (!found || c.list_from[lines[i]] != froms[i] || c.list_from_end[lines[i]] != froms[i])
        fail($sformatf("chain: line 0x%0h not mapped to its pointer 0x%0h", lines[i], froms[i]));
    end

    // a wait that begins a host read and the margin after the pointer is outside
    if (!chain_limited(1000, 1000 + 480 + LIST_CHAIN_MARGIN - 1, 480))
      fail("chain: a wait inside the limit was classified outside it");
    if (chain_limited(1000, 1000 + 480 + LIST_CHAIN_MARGIN, 480))
      fail("chain: a wait outside the limit was classified chain-limited");
    if (chain_limited(1000, 5000, 480)) fail("chain: a late wait was classified chain-limited");
  endtask

  // ---------------------------------------------------------------------
  // host memory cases
  // ---------------------------------------------------------------------
  task automatic memory_cases();
    bit [255:0] data[$];
    bit [31:0] strb[$];
    u64 base = 64'h0000_0042_0000_0000;
    int ids_in_order;
    // a strobed 4-beat write
    for (int i = 0; i < 4; i++) begin
      data.push_back(word_pattern(base + 32 * i));
      strb.push_back((i == 0) ? 32'hFFFF_0000 : (i == 3) ? 32'h0000_00FF : 32'hFFFF_FFFF);
    end
    mem_wr64(base, 64'h1111_2222_3333_4444);
    write_burst(8'h03, base + 16, 4, data, strb);
    repeat (40) @(posedge clk);
    if (mem_rd64(base) != 64'h1111_2222_3333_4444) fail("memory: strobe-cleared bytes changed");
    if (mem_rd8(base + 16) != pattern_byte(32'h77, base + 16)) fail("memory: first strobed byte");
    if (mem_rd8(base + 96) != pattern_byte(32'h77, base + 96)) fail("memory: last strobed byte");
    if (mem_rd8(base + 104) == pattern_byte(32'h77, base + 104)) fail("memory: byte past strobes");
    if (b_seen.size() != 1 || b_seen[0] != 0) fail("memory: write response");
    if (mem.write_log.size() != 1 || mem.write_log[0].data.size() != 4) fail("memory: write log");

    // reads of two IDs, out of order across IDs, in order within one
    mem.read_latency = 30;
    beats_seen.delete();
    read_burst(8'h80, base, 4);
    read_burst(8'h80, base + 128, 2);
    read_burst(8'h81, base + 256, 3);
    repeat (80) @(posedge clk);
    if (beats_seen.size() != 9)
      fail($sformatf("memory: %0d read beats, expected 9", beats_seen.size()));
    ids_in_order = 0;
    foreach (beats_seen[i])
      if (beats_seen[i].id == 8'h80) begin
        u64 expected_addr = (ids_in_order < 4) ? base + 32 * ids_in_order :
            base + 128 + 32 * (ids_in_order - 4);
        if (beats_seen[i].data != mem_rd_beat(expected_addr))
          fail($sformatf("memory: ID 80 beat %0d out of order", ids_in_order));
        ids_in_order++;
      end
    if (beats_seen.size() > 0 && beats_seen[0].at < 30)
      fail("memory: read returned before its latency");

    // error range and the 1 us latency setting
    mem.read_latency = 480;
    add_err_range(base + 512, 512, 1, 1);
    beats_seen.delete();
    read_burst(8'h40, base + 512, 2);
    repeat (520) @(posedge clk);
    if (beats_seen.size() != 2 || beats_seen[0].resp != 2'b10) fail("memory: SLVERR on a read");
    b_seen.delete();
    data = '{word_pattern(base + 512)};
    strb = '{32'hFFFF_FFFF};
    write_burst(8'h03, base + 512, 1, data, strb);
    repeat (40) @(posedge clk);
    if (b_seen.size() != 1 || b_seen[0] != 2'b10) fail("memory: SLVERR on a write");
    err_ranges.delete();
  endtask

  initial begin
    repeat (4) @(posedge clk);
    rst_n = 1;
    mem.write_latency = 10;
    repeat (4) @(posedge clk);
    walker_cases();
    chain_cases();
    memory_cases();
    if (errors == 0) $display("TEST PASSED");
    else $error("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #200000;
    $fatal(1, "watchdog");
  end

endmodule
