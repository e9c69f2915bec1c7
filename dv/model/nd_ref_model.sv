// Transaction-level reference model and scoreboard at the host and BAR0 ports

module nd_ref_model
  import nd_tb_pkg::*;
#(
    parameter int NUM_IOQ = 128
) (
    input logic         clk,
    input logic         rst_n,
    // host write channels
    input logic         awvalid,
    input logic         awready,
    input logic [  7:0] awid,
    input logic [ 63:0] awaddr,
    input logic [  7:0] awlen,
    input logic         wvalid,
    input logic         wready,
    input logic [255:0] wdata,
    input logic [ 31:0] wstrb,
    input logic         bvalid,
    input logic         bready,
    input logic [  7:0] bid,
    input logic [  1:0] bresp,
    // host read channels
    input logic         arvalid,
    input logic         arready,
    input logic [  7:0] arid,
    input logic [ 63:0] araddr,
    input logic [  7:0] arlen,
    input logic         rvalid,
    input logic         rready,
    input logic [  7:0] rid,
    input logic [  1:0] rresp,
    input logic         rlast,
    // BAR0 writes
    input logic         bar_awvalid,
    input logic         bar_awready,
    input logic [ 13:0] bar_awaddr,
    input logic         bar_wvalid,
    input logic         bar_wready,
    input logic [ 31:0] bar_wdata
);

  `include "nd_defs.vh"

  localparam u64 MSIX_BASE = 64'h0000_00FE_E000_0000;
  localparam bit [31:0] MSIX_DATA = 32'hA500_0000;

  class nd_burst;
    bit [7:0] id;
    u64 addr;
    int len;
    u64 start;
    u64 accept;
    nd_cmd owners[$];
    nd_cmd cqe_cmd;
    int vector;
    bit ien;
  endclass

  nd_stat stat_sqe_ar = new("doorbell handshake to first SQE AR", 10);
  nd_stat stat_cqe_aw = new("last data B to CQE AW", 8);
  nd_stat stat_msix_aw = new("CQE B to MSI-X AW", 6);

  nd_burst aw_queue[$];
  bit [255:0] w_data[$];
  bit [31:0] w_strb[$];
  nd_burst b_wait[int][$];  // by write ID
  nd_burst ar_wait[int][$];  // by read ID
  int irq_credit[int];
  u64 cqe_b_cycle[int][$];
  u64 aw_start;
  bit aw_waiting;
  u64 ar_start;
  bit ar_waiting;
  u64 doorbell_cycle[int];
  bit [13:0] bar_aw_addr[$];
  bit [31:0] bar_w_data[$];

  int unsigned cqes_checked;
  int unsigned msix_checked;
  int unsigned data_bytes_checked;
  int unsigned write_errors_seen;
  int unsigned sqes_fetched;
  int unsigned fetch_reads;
  int unsigned sq_fetch_errors;
  int unsigned cqe_write_errors;
  u64 data_write_bytes;  // strobed data bytes, for throughput
  u64 data_read_bytes;
  bit check_data = 1;
  int watch_sq = -1;  // doorbell figure of one SQ only
  u64 cqe_forbidden_after = '1;  // completions discarded after a disable

  function automatic void clear_state();
    aw_queue.delete();
    w_data.delete();
    w_strb.delete();
    b_wait.delete();
    ar_wait.delete();
    irq_credit.delete();
    cqe_b_cycle.delete();
    aw_waiting = 0;
    ar_waiting = 0;
    doorbell_cycle.delete();
    bar_aw_addr.delete();
    bar_w_data.delete();
  endfunction

  function automatic nd_queue find_queue(nd_queue table_[int], u64 addr, int unit);
    foreach (table_[q])
    if (table_[q].active && addr >= table_[q].base &&
          addr < table_[q].base + u64'(table_[q].entries) * unit)
      return table_[q];
    return null;
  endfunction

  // ---------------------------------------------------------------------
  // data writes
  // ---------------------------------------------------------------------
  function automatic void check_data_beat(nd_burst burst, u64 beat_addr, bit [255:0] data,
                                          bit [31:0] strb);
    for (int b = 0; b < 32; b++) begin
      u64 a = beat_addr + b;
      nd_seg hit;
      nd_cmd c;
      if (!strb[b]) continue;
      data_write_bytes++;
      hit = null;
      if (page_segs.exists(a / PAGE)) begin
        nd_seg candidates[$] = page_segs[a/PAGE];
        foreach (candidates[i])
        if (a >= candidates[i].addr && a < candidates[i].addr + candidates[i].len) begin
          hit = candidates[i];
          break;
        end
      end
      if (hit == null) begin
        fail($sformatf("model: data write to 0x%0h lies outside every command's buffer", a));
        return;
      end
      c = seg_owner[hit];
      if (c.cqe_seen)
        fail($sformatf("model: SQ %0d CID %0d data written after its CQE", c.sqid, c.cid));
      if (check_data && data[8*b+:8] !== expected_byte(c, hit.offset + (a - hit.addr))) begin
        fail($sformatf(
             "model: SQ %0d CID %0d byte %0d at 0x%0h is %h, expected %h",
             c.sqid,
             c.cid,
             hit.offset + (a - hit.addr),
             a,
             data[8*b+:8],
             expected_byte(
                 c, hit.offset + (a - hit.addr)
             )
             ));
        check_data = 0;  // one report is enough
      end
      c.bytes_written++;
      data_bytes_checked++;
      if (burst.owners.size() == 0 || burst.owners[$] != c) burst.owners.push_back(c);
    end
  endfunction

  // ---------------------------------------------------------------------
  // CQE writes
  // ---------------------------------------------------------------------
  function automatic void check_sqhd(nd_cmd c, int sqhd);
    nd_queue q;
    int guard = 0;
    if (!sq_table.exists(c.sqid)) return;
    q = sq_table[c.sqid];
    if (sqhd >= q.entries) begin
      fail($sformatf("model: SQHD %0d beyond SQ %0d of %0d entries", sqhd, c.sqid, q.entries));
      return;
    end
    while (q.released != sqhd && guard < q.entries) begin
      if (q.slot_state[q.released] != 2) begin
        fail($sformatf(
             "model: SQHD %0d of SQ %0d releases slot %0d, which was %s",
             sqhd,
             c.sqid,
             q.released,
             (q.slot_state[q.released] == 0) ? "never submitted" : "not yet read"
             ));
        q.released = sqhd;
        return;
      end
      q.slot_state[q.released] = 0;
      if (q.occupant[q.released] != null) q.occupant[q.released].slot_released = 1;
      q.occupant[q.released] = null;
      q.released = (q.released + 1) % q.entries;
      guard++;
    end
    if (!c.slot_released)
      fail($sformatf(
           "model: CQE of SQ %0d slot %0d carries SQHD %0d, which does not cover it",
           c.sqid,
           c.sq_slot,
           sqhd
           ));
  endfunction

  function automatic void check_cqe(nd_burst burst, bit [255:0] data, bit [31:0] strb);
    nd_queue q = find_queue(cq_table, burst.addr, 16);
    bit [127:0] cqe;
    int slot;
    int sqid;
    int cid;
    nd_cmd c;
    bit [14:0] status;
    if (burst.len != 0) fail($sformatf("model: CQE write of %0d beats", burst.len + 1));
    if (q == null) begin
      fail($sformatf("model: CQE write to 0x%0h outside every CQ", burst.addr));
      return;
    end
    slot = (burst.addr - q.base) / 16;
    if (burst.start > cqe_forbidden_after)
      fail($sformatf(
           "model: CQE to CQ %0d at cycle %0d after the controller was disabled", q.qid, burst.start
           ));
    if (burst.addr[3:0] != 0 || strb != (32'hFFFF << (burst.addr[4] * 16)))
      fail($sformatf("model: CQE write at 0x%0h with strobes %h", burst.addr, strb));
    if (slot != q.tail)
      fail($sformatf(
           "model: CQ %0d CQE written to slot %0d, expected the tail %0d", q.qid, slot, q.tail));
    if ((q.tail + 1) % q.entries == q.head)
      fail($sformatf(
           "model: CQ %0d slot %0d overwritten before the host released it (head %0d)",
           q.qid,
           slot,
           q.head
           ));
    cqe = data[128*burst.addr[4]+:128];
    sqid = cqe[CQE_SQID_LSB+:16];
    cid = cqe[CQE_CID_LSB+:16];
    status = cqe[CQE_STATUS_LSB+:15];
    if (cqe[CQE_PHASE_BIT] != q.phase)
      fail(
          $sformatf(
          "model: CQ %0d slot %0d phase %0d, expected %0d", q.qid, slot, cqe[CQE_PHASE_BIT], q.phase
          ));
    q.tail = (slot + 1) % q.entries;
    if (q.tail == 0) q.phase = !q.phase;
    cqes_checked++;
    if (!commands.exists(cmd_key(sqid, cid))) begin
      fail($sformatf("model: CQE for SQ %0d CID %0d, which is not outstanding", sqid, cid));
      return;
    end
    c = commands[cmd_key(sqid, cid)];
    if (c.cqe_seen) fail($sformatf("model: second CQE for SQ %0d CID %0d", sqid, cid));
    if (c.cqid != q.qid)
      fail($sformatf(
           "model: SQ %0d CID %0d completed on CQ %0d, expected %0d", sqid, cid, q.qid, c.cqid));
    c.cqe_seen   = 1;
    c.cqe_cycle  = cycle;
    c.got_status = status;
    c.got_sqhd   = cqe[CQE_SQHD_LSB+:16];
    if (status != c.exp_status && !(c.abort_ok && (status == 15'h0007 || status == 15'h0008)))
      fail($sformatf("model: SQ %0d CID %0d status %h, expected %h", sqid, cid, status, c.exp_status
           ));
    if (cqe[31:0] != c.exp_dw0 || cqe[63:32] != c.exp_dw1)
      fail($sformatf(
           "model: SQ %0d CID %0d DW0/DW1 %h/%h, expected %h/%h",
           sqid,
           cid,
           cqe[31:0],
           cqe[63:32],
           c.exp_dw0,
           c.exp_dw1
           ));
    // data first
    if (c.writes_open != 0)
      fail($sformatf(
           "model: CQE of SQ %0d CID %0d before %0d data write responses", sqid, cid, c.writes_open
           ));
    else if (c.any_b && c.last_b_cycle >= burst.start)
      fail($sformatf(
           "model: CQE AW of SQ %0d CID %0d at %0d, data B at %0d",
           sqid,
           cid,
           burst.start,
           c.last_b_cycle
           ));
    if (c.kind != DATA_WRITE && !c.partial_ok && !c.abort_ok && c.bytes_written != data_bytes(c))
      fail($sformatf(
           "model: SQ %0d CID %0d completed after %0d of %0d data bytes",
           sqid,
           cid,
           c.bytes_written,
           data_bytes(
               c
           )
           ));
    // sample only completions whose last event was the data write response
    if (c.any_b && !c.to_firmware && !c.partial_ok && !c.abort_ok && !c.cq_full_at_b &&
        !(be_done_cycle_by_lba.exists(
            c.slba
        ) && be_done_cycle_by_lba[c.slba] >= c.last_b_cycle))
      stat_cqe_aw.add(longint'(burst.start) - longint'(c.last_b_cycle), $sformatf(
                      "SQ %0d CID %0d, B at %0d, AW at %0d", sqid, cid, c.last_b_cycle, burst.start
                      ));
    check_sqhd(c, c.got_sqhd);
    burst.cqe_cmd = c;
    burst.vector = q.vector;
    burst.ien = q.ien;
  endfunction

  function automatic void check_msix(nd_burst burst, bit [255:0] data, bit [31:0] strb);
    int vector = (burst.addr - MSIX_BASE) / 4;
    bit [31:0] value = data[32*burst.addr[4:2]+:32];
    if (burst.len != 0 || burst.addr[1:0] != 0 || vector > NUM_IOQ ||
        strb != (32'hF << (4 * burst.addr[4:2]))) begin
      fail($sformatf(
           "model: MSI-X write to 0x%0h, %0d beats, strobes %h", burst.addr, burst.len + 1, strb));
      return;
    end
    if (value != (MSIX_DATA | vector))
      fail($sformatf("model: MSI-X of vector %0d carries %h", vector, value));
    if (!irq_credit.exists(vector) || irq_credit[vector] == 0) begin
      fail($sformatf("model: MSI-X of vector %0d without a CQE response before it", vector));
      return;
    end
    irq_credit[vector]--;
    begin
      u64 b_cycle = cqe_b_cycle[vector].pop_front();
      stat_msix_aw.add(longint'(burst.start) - longint'(b_cycle), $sformatf(
                       "vector %0d, CQE B at %0d, AW at %0d", vector, b_cycle, burst.start));
    end
    msix_checked++;
  endfunction

  function automatic void retire_writes();
    while (aw_queue.size() > 0 && w_data.size() >= aw_queue[0].len + 1) begin
      nd_burst burst = aw_queue.pop_front();
      bit [255:0] data;
      bit [31:0] strb;
      for (int beat = 0; beat <= burst.len; beat++) begin
        data = w_data.pop_front();
        strb = w_strb.pop_front();
        case (burst.id)
          WID_WDMA: check_data_beat(burst, (burst.addr & ~u64'(31)) + 32 * beat, data, strb);
          WID_CQ: if (beat == 0) check_cqe(burst, data, strb);
          WID_IRQ: if (beat == 0) check_msix(burst, data, strb);
          default: if (beat == 0) fail($sformatf("model: host write with unknown ID %h", burst.id));
        endcase
      end
      foreach (burst.owners[i]) burst.owners[i].writes_open++;
      b_wait[burst.id].push_back(burst);
    end
  endfunction

  function automatic void take_b();
    nd_burst burst;
    if (!b_wait.exists(bid) || b_wait[bid].size() == 0) begin
      fail($sformatf("model: B response for ID %h with no write outstanding", bid));
      return;
    end
    burst = b_wait[bid].pop_front();
    if (bresp != 0) write_errors_seen++;
    foreach (burst.owners[i]) begin
      nd_cmd c = burst.owners[i];
      c.writes_open--;
      c.any_b = 1;
      c.last_b_cycle = cycle;
      if (cq_table.exists(c.cqid))
        c.cq_full_at_b = ((cq_table[c.cqid].tail + 1) % cq_table[c.cqid].entries ==
                          cq_table[c.cqid].head);
      if (bresp != 0 && !c.partial_ok)
        fail($sformatf("model: unexpected write error on SQ %0d CID %0d", c.sqid, c.cid));
    end
    if (burst.id == WID_CQ && burst.cqe_cmd != null) begin
      if (bresp != 0) cqe_write_errors++;
      else if (burst.ien) begin
        if (!irq_credit.exists(burst.vector)) irq_credit[burst.vector] = 0;
        irq_credit[burst.vector]++;
        cqe_b_cycle[burst.vector].push_back(cycle);
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // reads
  // ---------------------------------------------------------------------
  function automatic void take_ar();
    nd_burst burst = new();
    nd_queue q;
    burst.id = arid;
    burst.addr = araddr;
    burst.len = arlen;
    burst.start = ar_start;
    ar_wait[arid].push_back(burst);
    if (arid[7:6] == RID_SRC_SQFETCH) begin
      fetch_reads++;
      q = find_queue(sq_table, araddr, 64);
      if (q == null) fail($sformatf("model: SQE fetch at 0x%0h outside every SQ", araddr));
      else if (doorbell_cycle.exists(q.qid) && (watch_sq < 0 || watch_sq == q.qid)) begin
        stat_sqe_ar.add(longint'(ar_start) - longint'(doorbell_cycle[q.qid]));
        doorbell_cycle.delete(q.qid);
      end
    end else if (arid[7:6] == RID_SRC_RDMA) begin
      u64 last = araddr + 32 * (arlen + 1) - 1;
      bit covered = 0;
      if (page_segs.exists(araddr / PAGE)) begin
        nd_seg candidates[$] = page_segs[araddr/PAGE];
        foreach (candidates[i])
        if (last >= candidates[i].addr && araddr < candidates[i].addr + candidates[i].len)
          covered = 1;
      end
      if (!covered)
        fail($sformatf("model: data read at 0x%0h touches no command's buffer", araddr));
    end
  endfunction

  function automatic void take_r_last();
    nd_burst burst;
    nd_queue q;
    if (!ar_wait.exists(rid) || ar_wait[rid].size() == 0) begin
      fail($sformatf("model: R beat for ID %h with no read outstanding", rid));
      return;
    end
    burst = ar_wait[rid].pop_front();
    if (burst.id[7:6] != RID_SRC_SQFETCH) return;
    if (rresp != 0) begin
      sq_fetch_errors++;
      return;
    end
    q = find_queue(sq_table, burst.addr, 64);
    if (q == null) return;
    for (int i = 0; i < (burst.len + 1) / 2; i++) begin
      int slot = (burst.addr - q.base) / 64 + i;
      if (slot >= q.entries) begin
        fail($sformatf("model: SQE fetch of SQ %0d runs past its end", q.qid));
        break;
      end
      if (q.slot_state[slot] != 1)
        fail($sformatf(
             "model: SQ %0d slot %0d fetched while %s",
             q.qid,
             slot,
             (q.slot_state[slot] == 0) ? "not submitted" : "already fetched"
             ));
      q.slot_state[slot] = 2;
      sqes_fetched++;
    end
  endfunction

  // ---------------------------------------------------------------------
  // BAR0 doorbells
  // ---------------------------------------------------------------------
  function automatic void take_doorbell(bit [13:0] addr, bit [31:0] data);
    int qid;
    if (addr[13:12] != 2'd1) return;
    qid = addr[11:3];
    if (addr[2] == 0) begin
      if (sq_table.exists(qid) && sq_table[qid].active && !doorbell_cycle.exists(qid))
        doorbell_cycle[qid] = cycle;
    end else if (cq_table.exists(qid) && cq_table[qid].active) begin
      nd_queue q = cq_table[qid];
      int value = data[15:0];
      int posted = (q.tail - q.head + q.entries) % q.entries;
      int step = (value - q.head + q.entries) % q.entries;
      if (value < q.entries && step <= posted) q.head = value;
    end
  endfunction

  // ---------------------------------------------------------------------
  // sampling
  // ---------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_state();
    end else begin
      if (bar_awvalid && bar_awready) bar_aw_addr.push_back(bar_awaddr);
      if (bar_wvalid && bar_wready) bar_w_data.push_back(bar_wdata);
      while (bar_aw_addr.size() > 0 && bar_w_data.size() > 0)
      take_doorbell(bar_aw_addr.pop_front(), bar_w_data.pop_front());

      if (arvalid && !ar_waiting) begin
        ar_waiting = 1;
        ar_start   = cycle;
      end
      if (arvalid && arready) begin
        take_ar();
        ar_waiting = 0;
      end
      if (rvalid && rready && rid[7:6] == RID_SRC_RDMA) data_read_bytes += 32;
      if (rvalid && rready && rlast) take_r_last();

      if (bvalid && bready) take_b();
      if (awvalid && !aw_waiting) begin
        aw_waiting = 1;
        aw_start   = cycle;
      end
      if (awvalid && awready) begin
        automatic nd_burst burst = new();
        burst.id = awid;
        burst.addr = awaddr;
        burst.len = awlen;
        burst.start = aw_start;
        burst.accept = cycle;
        aw_queue.push_back(burst);
        aw_waiting = 0;
      end
      if (wvalid && wready) begin
        w_data.push_back(wdata);
        w_strb.push_back(wstrb);
      end
      retire_writes();
    end
  end

  // ---------------------------------------------------------------------
  // end of test
  // ---------------------------------------------------------------------
  function automatic void final_check(bit expect_msix = 1);
    $display("model: checked at cycle %0d", cycle);
    foreach (commands[k])
    if (!commands[k].lost)
      fail($sformatf(
           "model: SQ %0d CID %0d (opcode %h) never completed",
           commands[k].sqid,
           commands[k].cid,
           commands[k].opcode
           ));
    if (expect_msix)
      foreach (irq_credit[v])
      if (irq_credit[v] != 0)
        fail($sformatf("model: vector %0d owes %0d MSI-X messages", v, irq_credit[v]));
    foreach (b_wait[id])
    if (b_wait[id].size() != 0)
      fail($sformatf("model: %0d writes of ID %h without a response", b_wait[id].size(), id));
  endfunction

  function automatic bit idle();
    foreach (b_wait[id]) if (b_wait[id].size() != 0) return 0;
    foreach (irq_credit[v]) if (irq_credit[v] != 0) return 0;
    return aw_queue.size() == 0;
  endfunction

  function automatic void report();
    $display("model: %0d CQEs, %0d MSI-X, %0d data bytes, %0d SQEs fetched", cqes_checked,
             msix_checked, data_bytes_checked, sqes_fetched);
    if (fetch_reads > 0)
      $display(
          "FIGURE SQE fetch: %0d reads, %0.2f SQEs per read",
          fetch_reads,
          real'(sqes_fetched) / fetch_reads
      );
    stat_sqe_ar.report();
    stat_cqe_aw.report();
    stat_msix_aw.report();
  endfunction

endmodule
