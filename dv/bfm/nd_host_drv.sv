// Host driver of every function: queues, submission, reaping by phase, doorbells

module nd_host_drv
  import nd_tb_pkg::*;
#(
    parameter int NUM_IOQ = 128
) (
    input  logic        clk,
    input  logic        rst_n,
    output logic        awvalid,
    input  logic        awready,
    output logic [13:0] awaddr,
    output logic [ 5:0] awuser,
    output logic        wvalid,
    input  logic        wready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    input  logic        bvalid,
    output logic        bready,
    input  logic [ 1:0] bresp,
    output logic        arvalid,
    input  logic        arready,
    output logic [13:0] araddr,
    output logic [ 5:0] aruser,
    input  logic        rvalid,
    output logic        rready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp
);

  `include "nd_regmap.vh"

nd_axil_master #(
      .ADDR_W(14)
  ) bar (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awaddr (awaddr),
      .awuser (awuser),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .bvalid (bvalid),
      .bready (bready),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .araddr (araddr),
      .aruser (aruser),
      .rvalid (rvalid),
      .rready (rready),
      .rdata  (rdata),
      .rresp  (rresp)
  );

  localparam u64 QUEUE_REGION = 64'h0000_0008_0000_0000;
  localparam u64 DATA_REGION = 64'h0000_0010_0000_0000;
  localparam u64 MSIX_BASE = 64'h0000_00FE_E000_0000;
  localparam bit [31:0] MSIX_DATA = 32'hA500_0000;

  // host view of the queues, by global QID
  int sq_tail[int];
  int sq_head[int];  // from the SQHD of CQEs only
  int sq_entries[int];
  int cq_head[int];
  bit cq_phase[int];
  int cq_entries[int];
  bit cq_withhold[int];
  int cq_rung[int];  // last head written
  int next_cid[int];
  int active_cqs[$];

  u64 queue_next = QUEUE_REGION;
  u64 page_next = DATA_REGION;
  u64 free_pages[$];
  bit reaper_on = 1;
  int unsigned reaped_total;
  int unsigned reap_delay = 0;
  bit [31:0] cc_value;
  bit [31:0] cc_values[int];  // by function
  bit [31:0] csts_seen;
  // admin rings of each function's last enable
  u64 admin_sq_base[int];
  u64 admin_cq_base[int];
  int admin_size[int];

  // ---------------------------------------------------------------------
  // register access
  // ---------------------------------------------------------------------
  task automatic bar_write(input bit [13:0] addr, input bit [31:0] data, input int func = 0);
    bar.write(addr, data, 4'hF, func);
  endtask

  task automatic bar_read(input bit [13:0] addr, output bit [31:0] data, input int func = 0);
    logic [31:0] value;
    bar.read(addr, value, func);
    data = value;
  endtask

  // global SQ of a function's local QID, the live one first
  function automatic int global_sq(int func, int local_qid);
    int g = owned_sq(func, local_qid);
    if (g >= 0) return g;
    foreach (sq_table[q]) if (sq_table[q].func == func && sq_table[q].local_qid == local_qid) g = q;
    return (g >= 0) ? g : func_qbase(func) + local_qid;
  endfunction

  function automatic int global_cq(int func, int local_qid);
    int g = owned_cq(func, local_qid);
    return (g >= 0) ? g : func_qbase(func) + local_qid;
  endfunction

  function automatic bit [13:0] sq_doorbell(int qid);
    return BAR_DB_BASE + BAR_DB_STRIDE * qid;
  endfunction

  function automatic bit [13:0] cq_doorbell(int qid);
    return BAR_DB_BASE + BAR_DB_STRIDE * qid + 4;
  endfunction

  // ---------------------------------------------------------------------
  // host memory allocation
  // ---------------------------------------------------------------------
  function automatic u64 alloc_page();
    if (free_pages.size() > 0) return free_pages.pop_front();
    page_next += PAGE;
    return page_next - PAGE;
  endfunction

  function automatic void free_page(u64 page);
    free_pages.push_back(page);
  endfunction

  function automatic u64 alloc_queue_memory(int bytes);
    u64 base = queue_next;
    queue_next += ((bytes + PAGE - 1) / PAGE) * PAGE + PAGE;
    return base;
  endfunction

  // CQ memory holds random bytes with every phase bit cleared
  function automatic void scrub_cq(u64 base, int entries);
    mem_fill_random(base, entries * 16);
    for (int i = 0; i < entries; i++) begin
      bit [31:0] dw3 = mem_rd32(base + 16 * i + 12);
      dw3[16] = 0;
      mem_wr32(base + 16 * i + 12, dw3);
    end
  endfunction

  function automatic void forget();
    sq_tail.delete();
    sq_head.delete();
    sq_entries.delete();
    cq_head.delete();
    cq_phase.delete();
    cq_entries.delete();
    cq_withhold.delete();
    cq_rung.delete();
    active_cqs.delete();
    cc_values.delete();
    bar.busy = 0;
  endfunction

  // ---------------------------------------------------------------------
  // controller enable
  // ---------------------------------------------------------------------
  // Every entry gets the address and data of its global vector, so a message
  // names its vector whatever function sent it.
  task automatic program_msix(input int func = 0, input bit unmask = 1);
    logic [13:0] addrs[$];
    logic [31:0] datas[$];
    nd_func entry_range = func_entry(func);
    for (int i = 0; i < entry_range.vcount; i++) begin
      int v = entry_range.vbase + i;
      u64 address = MSIX_BASE + 4 * v;
      bit [13:0] entry = BAR_MSIX_BASE + (i << MSIX_ENTRY_SHIFT);
      addrs.push_back(entry);
      datas.push_back(address[31:0]);
      addrs.push_back(entry + 4);
      datas.push_back(address[63:32]);
      addrs.push_back(entry + 8);
      datas.push_back(MSIX_DATA | v);
      addrs.push_back(entry + 12);
      datas.push_back(!unmask);
    end
    bar.write_burst(addrs, datas, func);
  endtask

  // The admin pair of a VF sits in global pair QBASE with its CQ on vector VBASE.
  // expect_ready = 0 leaves the outcome to the caller, which finds CSTS in csts_seen.
  task automatic enable(input int admin_entries = 32, input bit wrr = 0,
                        input bit program_table = 1, input int func = 0,
                        input bit expect_ready = 1);
    u64 asq = alloc_queue_memory(admin_entries * 64);
    u64 acq = alloc_queue_memory(admin_entries * 16);
    bit [31:0] csts;
    int polls = 0;
    if (program_table) program_msix(func);
    track_admin(func, asq, acq, admin_entries);
    bar_write(BAR_AQA, (admin_entries - 1) | ((admin_entries - 1) << AQA_ACQS_LSB), func);
    bar_write(BAR_ASQ_LO, asq[31:0], func);
    bar_write(BAR_ASQ_HI, asq[63:32], func);
    bar_write(BAR_ACQ_LO, acq[31:0], func);
    bar_write(BAR_ACQ_HI, acq[63:32], func);
    cc_values[func] = (1 << CC_EN_BIT) | (CC_IOSQES_VAL << CC_IOSQES_LSB) |
        (CC_IOCQES_VAL << CC_IOCQES_LSB) | ((wrr ? CC_AMS_WRR : CC_AMS_RR) << CC_AMS_LSB);
    if (func == 0) cc_value = cc_values[0];
    bar_write(BAR_CC, cc_values[func], func);
    do begin
      repeat (8) @(posedge clk);
      bar_read(BAR_CSTS, csts, func);
      polls++;
    end while (!csts[CSTS_RDY_BIT] && !csts[CSTS_CFS_BIT] && polls < 2000);
    csts_seen = csts;
    if (expect_ready && !csts[CSTS_RDY_BIT])
      fail($sformatf("host: CSTS.RDY of function %0d not set after enable, CSTS %h", func, csts));
  endtask

  // the host's view of a fresh admin pair of the function in the given rings
  function automatic void track_admin(int func, u64 asq, u64 acq, int admin_entries);
    int admin_pair = func_qbase(func);
    nd_queue q;
    admin_sq_base[func] = asq;
    admin_cq_base[func] = acq;
    admin_size[func] = admin_entries;
    scrub_cq(acq, admin_entries);
    q = new_queue(1, admin_pair, acq, admin_entries, admin_pair, func_entry(func).vbase, 1);
    q.func = func;
    q.local_qid = 0;
    q = new_queue(0, admin_pair, asq, admin_entries, admin_pair, 0, 0);
    q.func = func;
    q.local_qid = 0;
    sq_tail[admin_pair] = 0;
    sq_head[admin_pair] = 0;
    sq_entries[admin_pair] = admin_entries;
    cq_head[admin_pair] = 0;
    cq_phase[admin_pair] = 1;
    cq_entries[admin_pair] = admin_entries;
    cq_withhold[admin_pair] = 0;
    cq_rung[admin_pair] = 0;
    if (func == 0) active_cqs = '{0};
    else begin
      foreach (active_cqs[i])
      if (active_cqs[i] == admin_pair) begin
        active_cqs.delete(i);
        break;
      end
      active_cqs.push_back(admin_pair);
    end
  endfunction

  // the queues of a function after its reset: none is left
  function automatic void forget_function(int func);
    for (int i = active_cqs.size() - 1; i >= 0; i--)
    if (!cq_table.exists(active_cqs[i]) || cq_table[active_cqs[i]].func == func) begin
      cq_withhold[active_cqs[i]] = 0;
      active_cqs.delete(i);
    end
  endfunction

  // ---------------------------------------------------------------------
  // commands
  // ---------------------------------------------------------------------
  function automatic int take_cid(int sqid);
    int cid;
    if (!next_cid.exists(sqid)) next_cid[sqid] = $urandom_range(65535, 0);
    do begin
      cid = next_cid[sqid];
      next_cid[sqid] = (next_cid[sqid] + 1) % 65536;
    end while (commands.exists(
        cmd_key(sqid, cid)
    ));
    return cid;
  endfunction

  // sqid is the function's local QID
  function automatic nd_cmd new_cmd(int sqid, bit [7:0] opcode, int func = 0);
    nd_cmd c = new();
    int g = global_sq(func, sqid);
    c.sqid = g;
    c.func = func;
    c.local_sqid = sqid;
    c.cqid = sq_table.exists(g) ? sq_table[g].cqid : g;
    c.cid = take_cid(g);
    c.opcode = opcode;
    c.admin = (sqid == 0);
    c.to_firmware = c.admin;
    c.nsid = 1;
    c.kind = DATA_NONE;
    return c;
  endfunction

  // data buffer described by PRPs; list_room limits the entries of the first list page
  function automatic void build_prp(nd_cmd c, int unsigned prp1_offset, int list_room = 0);
    int unsigned first = PAGE - prp1_offset;
    int unsigned left;
    u64 pages[$];
    u64 first_page = alloc_page();
    c.alloc.push_back(first_page);
    c.prp1 = first_page + prp1_offset;
    c.prp2 = 0;
    if (first > c.bytes) first = c.bytes;
    left = c.bytes - first;
    while (left > 0) begin
      u64 page = alloc_page();
      c.alloc.push_back(page);
      pages.push_back(page);
      left -= (left < PAGE) ? left : PAGE;
    end
    if (pages.size() == 1) c.prp2 = pages[0];
    else if (pages.size() > 1) begin
      u64 list_page = alloc_page();
      int room = (list_room > 0) ? list_room : 512;
      u64 entry = list_page + (512 - room) * 8;
      c.alloc.push_back(list_page);
      c.prp2 = entry;
      foreach (pages[i]) begin
        bit last_slot = ((entry % PAGE) == PAGE - 8);
        if (last_slot && i < pages.size() - 1) begin
          u64 next_list = alloc_page();
          c.alloc.push_back(next_list);
          mem_wr64(entry, next_list);
          entry = next_list;
        end
        mem_wr64(entry, pages[i]);
        entry += 8;
      end
    end
  endfunction

  function automatic void fill_source(nd_cmd c);
    if (c.kind != DATA_WRITE) return;
    foreach (c.segs[i]) begin
      if (c.segs[i].bucket) continue;
      for (int unsigned b = 0; b < c.segs[i].len; b++)
      mem_wr8(c.segs[i].addr + b, expected_byte(c, c.segs[i].offset + b));
    end
  endfunction

  function automatic void build_rw(nd_cmd c, u64 slba, int unsigned bytes, int unsigned prp1_offset,
                                   int list_room = 0);
    c.slba  = slba;
    c.nlb   = bytes / 512 - 1;
    c.bytes = bytes;
    c.kind  = (c.opcode == 8'h02) ? DATA_READ : (c.opcode == 8'h01) ? DATA_WRITE : DATA_NONE;
    c.psdt  = 2'b00;
    if (c.opcode == 8'h00) begin
      c.bytes = 0;
      c.nlb   = 0;
      return;
    end
    build_prp(c, prp1_offset, list_room);
  endfunction

  function automatic bit [31:0] sqe_dword(nd_cmd c, int n);
    case (n)
      0: return {c.cid[15:0], c.psdt, 4'd0, c.fuse ? 2'b01 : 2'b00, c.opcode};
      1: return c.nsid;
      6: return c.prp1[31:0];
      7: return c.prp1[63:32];
      8: return c.prp2[31:0];
      9: return c.prp2[63:32];
      10: return c.admin ? c.cdw10 : c.slba[31:0];
      11: return c.admin ? c.cdw11 : c.slba[63:32];
      12: return c.admin ? c.cdw12 : {c.cdw12[31:16], c.nlb[15:0]};
      default: return 0;
    endcase
  endfunction

  // The model's walk of the data pointer, the source data and the SQE itself
  // are built in a class method, which Verilator compiles once. As module
  // tasks they were inlined into every caller of submit, thousands of C++
  // lines each.
  class sqe_writer;
    static function void place(nd_cmd c, u64 slot_addr);
      prepare(c);
      fill_source(c);
      for (int n = 0; n < 16; n++) mem_wr32(slot_addr + 4 * n, sqe_dword(c, n));
    endfunction
  endclass

  // place the SQE, register it with the model and ring the tail
  task automatic submit(nd_cmd c, bit ring = 1);
    int sqid = c.sqid;
    u64 slot_addr;
    nd_queue q = sq_table[sqid];
    while ((sq_tail[sqid] + 1) % sq_entries[sqid] == sq_head[sqid]) @(posedge clk);
    if (!c.admin && c.opcode <= 8'h02 && !c.to_firmware) c.to_firmware = 0;
    if (func_stopped(c.func)) c.reset_ok = 1;
    c.sq_slot = sq_tail[sqid];
    slot_addr = q.base + 64 * c.sq_slot;
    sqe_writer::place(c, slot_addr);
    c.submit_cycle = cycle;
    commands[cmd_key(sqid, c.cid)] = c;
    commands_open++;
    if (q.slot_state[c.sq_slot] != 0)
      fail($sformatf("host: SQ %0d slot %0d reused before its SQHD released it", sqid, c.sq_slot));
    q.slot_state[c.sq_slot] = 1;
    q.occupant[c.sq_slot] = c;
    sq_tail[sqid] = (sq_tail[sqid] + 1) % sq_entries[sqid];
    q.host_tail = sq_tail[sqid];
    if (ring) bar_write(sq_doorbell(c.local_sqid), sq_tail[sqid], c.func);
  endtask

  task automatic ring_sq(int sqid, int func = 0);
    int g = global_sq(func, sqid);
    bar_write(sq_doorbell(sqid), sq_tail[g], func);
  endtask

  task automatic wait_cmd(nd_cmd c, int unsigned timeout = 200000);
    int unsigned waited = 0;
    while (!c.reaped && waited < timeout) begin
      @(posedge clk);
      waited++;
    end
    if (!c.reaped) fail($sformatf("host: SQ %0d CID %0d not completed", c.sqid, c.cid));
  endtask

  task automatic admin(input bit [7:0] opcode, input bit [31:0] cdw10, input bit [31:0] cdw11,
                       input u64 prp1, output bit [14:0] status, input int func = 0);
    nd_cmd c = new_cmd(0, opcode, func);
    c.cdw10 = cdw10;
    c.cdw11 = cdw11;
    c.prp1 = prp1;
    c.exp_status = 0;
    submit(c);
    wait_cmd(c);
    status = c.got_status;
  endtask

  // qid and vector are the function's local QID and MSI-X table entry; its
  // firmware places them at QBASE + qid and VBASE + vector
  task automatic create_cq(int qid, int entries, int vector, bit ien, int func = 0);
    u64 base = alloc_queue_memory(entries * 16);
    int g = func_qbase(func) + qid;
    bit [14:0] status;
    nd_queue q;
    scrub_cq(base, entries);
    q = new_queue(1, g, base, entries, g, func_entry(func).vbase + vector, ien);
    q.func = func;
    q.local_qid = qid;
    cq_head[g] = 0;
    cq_phase[g] = 1;
    cq_entries[g] = entries;
    cq_withhold[g] = 0;
    cq_rung[g] = 0;
    active_cqs.push_back(g);
    admin(8'h05, qid | ((entries - 1) << 16), 1 | (ien << 1) | (vector << 16), base, status, func);
    if (status != 0)
      fail($sformatf("host: function %0d Create I/O CQ %0d status %h", func, qid, status));
  endtask

  task automatic create_sq(int qid, int entries, int cqid, int prio = 0, int func = 0);
    u64 base = alloc_queue_memory(entries * 64);
    int g = func_qbase(func) + qid;
    bit [14:0] status;
    nd_queue q;
    mem_fill_random(base, entries * 64);
    q = new_queue(0, g, base, entries, global_cq(func, cqid), 0, 0);
    q.func = func;
    q.local_qid = qid;
    sq_tail[g] = 0;
    sq_head[g] = 0;
    sq_entries[g] = entries;
    admin(8'h01, qid | ((entries - 1) << 16), 1 | (prio << 1) | (cqid << 16), base, status, func);
    if (status != 0)
      fail($sformatf("host: function %0d Create I/O SQ %0d status %h", func, qid, status));
  endtask

  task automatic create_pair(int qid, int sq_size, int cq_size, bit ien = 1, int func = 0);
    int vcount = func_entry(func).vcount;
    create_cq(qid, cq_size, (vcount > 0) ? qid % vcount : 0, ien, func);
    create_sq(qid, sq_size, qid, 0, func);
  endtask

  task automatic delete_sq(int qid, output bit [14:0] status, input int func = 0);
    int g = global_sq(func, qid);
    admin(8'h00, qid, 0, 0, status, func);
    if (sq_table.exists(g)) sq_table[g].active = 0;
  endtask

  task automatic delete_cq(int qid, output bit [14:0] status, input int func = 0);
    int g = global_cq(func, qid);
    admin(8'h04, qid, 0, 0, status, func);
    foreach (active_cqs[i])
      if (active_cqs[i] == g) begin
        active_cqs.delete(i);
        break;
      end
  endtask

  // a Read or Write with a PRP buffer
  task automatic io(input int sqid, input bit [7:0] opcode, input u64 slba,
                    input int unsigned bytes, input int unsigned prp1_offset = 0,
                    input bit ring = 1, output nd_cmd c, input int func = 0);
    c = new_cmd(sqid, opcode, func);
    build_rw(c, slba, bytes, prp1_offset);
    submit(c, ring);
  endtask

  // ---------------------------------------------------------------------
  // completion reaping
  // ---------------------------------------------------------------------
  function automatic void retire(nd_cmd c);
    unindex(c);
    foreach (c.alloc[i]) free_page(c.alloc[i]);
    commands.delete(cmd_key(c.sqid, c.cid));
    commands_open--;
    commands_done++;
  endfunction

  // reap one CQ, return 1 when its head moved
  function automatic bit reap_cq(int qid);
    bit moved = 0;
    nd_queue q = cq_table[qid];
    forever begin
      u64 slot = q.base + 16 * cq_head[qid];
      bit [31:0] dw0 = mem_rd32(slot);
      bit [31:0] dw2 = mem_rd32(slot + 8);
      bit [31:0] dw3 = mem_rd32(slot + 12);
      int sqid;
      int cid = dw3[15:0];
      nd_cmd c;
      if (dw3[16] != cq_phase[qid]) break;
      sqid = global_sq(q.func, dw2[31:16]);
      if (!commands.exists(cmd_key(sqid, cid))) begin
        fail($sformatf(
             "host: CQ %0d slot %0d holds SQ %0d CID %0d, which is not outstanding",
             qid,
             cq_head[qid],
             sqid,
             cid
             ));
      end else begin
        c = commands[cmd_key(sqid, cid)];
        c.reaped = 1;
        c.got_dw0 = dw0;
        if (!c.cqe_seen) c.got_status = dw3[31:17];
        retire(c);
      end
      if (sq_head.exists(sqid)) sq_head[sqid] = dw2[15:0];
      reaped_total++;
      moved = 1;
      cq_head[qid]++;
      if (cq_head[qid] == cq_entries[qid]) begin
        cq_head[qid]  = 0;
        cq_phase[qid] = !cq_phase[qid];
      end
    end
    return moved;
  endfunction

  task automatic reaper();
    forever begin
      @(posedge clk);
      if (!reaper_on) continue;
      for (int i = 0; i < active_cqs.size(); i++) begin
        int qid = active_cqs[i];
        if (!cq_table.exists(qid)) continue;
        void'(reap_cq(qid));
        if (!cq_withhold[qid] && cq_rung[qid] != cq_head[qid]) begin
          cq_rung[qid] = cq_head[qid];
          bar_write(cq_doorbell(cq_table[qid].local_qid), cq_head[qid], cq_table[qid].func);
        end
      end
      if (reap_delay > 0) repeat (reap_delay) @(posedge clk);
    end
  endtask

  // a reset abandons whatever the reaper was doing
  initial begin
    forever begin
      if (rst_n !== 1'b1) @(posedge rst_n);
      fork
        reaper();
        @(negedge rst_n);
      join_any
      disable fork;
    end
  end

  always @(negedge rst_n) forget();

endmodule
