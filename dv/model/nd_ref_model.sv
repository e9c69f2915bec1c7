// Transaction-level reference model and scoreboard at the host and BAR0 ports

module nd_ref_model
  import nd_tb_pkg::*;
#(
    parameter int NUM_IOQ  = 128,
    parameter int NUM_TAGS = 1024,
    parameter int NUM_VF   = 32
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // host write channels
    input  logic                                   awvalid,
    input  logic                                   awready,
    input  logic [                            7:0] awid,
    input  logic [                           63:0] awaddr,
    input  logic [                            7:0] awlen,
    input  logic [                            5:0] awuser,
    input  logic                                   wvalid,
    input  logic                                   wready,
    input  logic [                          255:0] wdata,
    input  logic [                           31:0] wstrb,
    input  logic                                   bvalid,
    input  logic                                   bready,
    input  logic [                            7:0] bid,
    input  logic [                            1:0] bresp,
    // host read channels
    input  logic                                   arvalid,
    input  logic                                   arready,
    input  logic [                            7:0] arid,
    input  logic [                           63:0] araddr,
    input  logic [                            7:0] arlen,
    input  logic [                            5:0] aruser,
    input  logic                                   rvalid,
    input  logic                                   rready,
    input  logic [                            7:0] rid,
    input  logic [                            1:0] rresp,
    input  logic                                   rlast,
    // BAR0 writes
    input  logic                                   bar_awvalid,
    input  logic                                   bar_awready,
    input  logic [                           13:0] bar_awaddr,
    input  logic [                            5:0] bar_awuser,
    input  logic                                   bar_wvalid,
    input  logic                                   bar_wready,
    input  logic [                           31:0] bar_wdata,
    // firmware writes
    input  logic                                   fw_awvalid,
    input  logic                                   fw_awready,
    input  logic [                           15:0] fw_awaddr,
    input  logic                                   fw_wvalid,
    input  logic                                   fw_wready,
    input  logic [                           31:0] fw_wdata,
    // firmware reads
    input  logic                                   fw_arvalid,
    input  logic                                   fw_arready,
    input  logic [                           15:0] fw_araddr,
    input  logic                                   fw_rvalid,
    input  logic                                   fw_rready,
    input  logic [                           31:0] fw_rdata,
    // back end commands
    input  logic                                   be_cmd_valid,
    input  logic [                           63:0] be_cmd_slba,
    // write responses of both register ports, and the FLR requests
    input  logic                                   bar_bvalid,
    input  logic                                   bar_bready,
    input  logic                                   fw_bvalid,
    input  logic                                   fw_bready,
    input  logic [((NUM_VF > 0) ? NUM_VF : 1)-1:0] vf_flr_req,
    input  logic [((NUM_VF > 0) ? NUM_VF : 1)-1:0] vf_flr_done,
    // function each channel must carry, -1 where the model cannot tell
    output int                                     exp_ar_func,
    output int                                     exp_aw_func,
    output int                                     exp_aw_func_alt,
    output int                                     exp_be_func
);

  `include "nd_defs.vh"
  `include "nd_regmap.vh"

  class nd_burst;
    bit [7:0] id;
    u64 addr;
    int len;
    u64 start;
    u64 stalls;  // stall cycles of the channel before start
    u64 accept;
    nd_cmd owners[$];
    nd_cmd cqe_cmd;
    bit cq_known;
    int vector;
    bit ien;
    bit stop_counted;
  endclass

  nd_stat stat_sqe_ar = new("doorbell handshake to first SQE AR", 10);
  nd_stat stat_cqe_aw = new("last data B to CQE AW", 8);
  nd_stat stat_msix_aw = new("CQE B to MSI-X AW", 6);
  nd_stat stat_msix_burst = new("CQE B to MSI-X AW in bursts", 10);

  // A CQE response waiting for the first message of its vector whose AW comes after it.
  // An unmask takes the place of the responses it releases, with no bound.
  class nd_irq_due;
    u64 cycle;
    bit timed;
  endclass

  class nd_entry;
    u64 cycle;
    u64 addr;
    bit [31:0] data;
  endclass

  // a table write, the mask and the write path may meet within this many cycles
  localparam int MASK_SLACK = 16;
  localparam int IRQ_IDLE_BOUND = 4;

  nd_burst aw_queue[$];
  bit [255:0] w_data[$];
  bit [31:0] w_strb[$];
  nd_burst b_wait[int][$];  // by write ID
  nd_burst ar_wait[int][$];  // by read ID
  int irq_credit[int];  // responses owed a message, by vector
  nd_irq_due irq_due[int][$];
  nd_irq_due irq_held[int][$];  // responses of a masked vector
  u64 irq_reasons[int][$];  // responses not yet taken as the reason of a message
  // Responses of unmasked vectors since the model last saw no message owed. Their
  // pace and vectors choose the bound of every response in that period.
  int busy_count;
  u64 busy_last;
  u64 busy_min_gap;
  bit busy_vectors[int];
  u64 last_write_stall;
  bit any_write_stall;
  // MSI-X table and masks as written by the host, each entry with its recent values
  nd_entry entry_log[int][$];
  bit vector_masked[int];
  bit mask_state[int];
  u64 mask_cycle[int];
  bit msix_enable[int];  // by function, 1 when absent
  bit function_mask[int];
  u64 aw_start;
  bit aw_waiting;
  u64 ar_start;
  bit ar_waiting;
  u64 doorbell_cycle[int];
  bit [13:0] bar_aw_addr[$];
  bit [5:0] bar_aw_func[$];
  bit [31:0] bar_w_data[$];
  bit [15:0] fw_aw_addr[$];
  bit [31:0] fw_w_data[$];
  bit [15:0] fw_ar_addr[$];

  // functions as the BAR0 and firmware writes set them up
  localparam int TAG_ROOM = (NUM_TAGS / 128 > 1) ? NUM_TAGS / 128 : 1;
  bit [31:0] func_cc[int];
  bit [31:0] func_aqa[int];
  u64 func_asq[int];
  u64 func_acq[int];
  bit func_ready[int];
  bit func_cfs[int];
  int func_sel;
  int unsigned func_rejects;  // table writes the block must refuse
  int last_reject_func;
  int last_reject_offset;
  // host transactions whose function was checked, and those of VFs among them
  int unsigned func_checked;
  int unsigned vf_transactions;
  int unsigned func_unknown;
  int unsigned vf_fetches[int];  // SQE reads by function

  int unsigned cqes_checked;
  int unsigned bucket_reads_timed;  // Reads ending in a bucket whose CQE address was timed
  int unsigned msix_checked;
  int unsigned data_bytes_checked;
  int unsigned write_errors_seen;
  int unsigned sqes_fetched;
  int unsigned fetch_reads;
  int unsigned sq_fetch_errors;
  int unsigned cqe_write_errors;
  int unsigned msix_late;
  int unsigned msix_unexpected;
  int unsigned msix_merged;
  int unsigned sqhd_faults;
  u64 data_write_bytes;  // strobed data bytes, for throughput
  u64 data_read_bytes;
  bit check_data = 1;
  int watch_sq = -1;  // doorbell figure of one SQ only
  // function resets: the causes merged into each, enables kept for their end, and the
  // VF whose cause each register write carries (-1 for none) until its B shows
  int reset_causes[int];
  bit enable_kept[int];
  int bar_b_cause[$];
  int fw_b_cause[$];
  bit bar_b_shown;
  bit fw_b_shown;
  int cause_func;
  logic [((NUM_VF > 0) ? NUM_VF : 1)-1:0] flr_req_q;
  logic [((NUM_VF > 0) ? NUM_VF : 1)-1:0] flr_done_q;
  u64 flr_open_at[int];  // request rise of each VF until its done falls
  int unsigned stop_faults;
  int unsigned resets_taken;
  int unsigned stop_data_bursts[int];  // late data bursts of the current reset
  int unsigned late_data_bursts;
  // cycles in which the host held an address back, before the current cycle
  u64 ar_stalls;
  u64 aw_stalls;
  bit ar_stall_prev;
  bit aw_stall_prev;
  u64 ar_start_stalls;
  u64 aw_start_stalls;
  u64 cqe_forbidden_after = '1;  // completions discarded after a disable

  function automatic void clear_state();
    aw_queue.delete();
    w_data.delete();
    w_strb.delete();
    b_wait.delete();
    ar_wait.delete();
    forget_interrupts();
    coal_clear_config();
    entry_log.delete();
    vector_masked.delete();
    mask_state.delete();
    mask_cycle.delete();
    aw_waiting = 0;
    ar_waiting = 0;
    doorbell_cycle.delete();
    bar_aw_addr.delete();
    bar_aw_func.delete();
    bar_w_data.delete();
    fw_aw_addr.delete();
    fw_w_data.delete();
    fw_ar_addr.delete();
    bucket_forget();
    func_cc.delete();
    func_aqa.delete();
    func_asq.delete();
    func_acq.delete();
    func_ready.delete();
    func_cfs.delete();
    msix_enable.delete();
    function_mask.delete();
    func_sel = 0;
    reset_causes.delete();
    enable_kept.delete();
    bar_b_cause.delete();
    fw_b_cause.delete();
    bar_b_shown = 0;
    fw_b_shown  = 0;
    flr_req_q   = '0;
    flr_done_q  = '0;
    flr_open_at.delete();
    stop_data_bursts.delete();
    ar_stalls = 0;
    aw_stalls = 0;
    ar_stall_prev = 0;
    aw_stall_prev = 0;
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
      // A data write burst of a stopped function may still come after the
      // bound, up to STOP_DATA_BURSTS of them per reset.
      if (!burst.stop_counted && late_for_stop(c.func, burst.start, burst.stalls, 1)) begin
        burst.stop_counted = 1;
        late_data_bursts++;
        stop_data_bursts[c.func]++;
        if (stop_data_bursts[c.func] > STOP_DATA_BURSTS) begin
          stop_faults++;
          fail($sformatf(
               "model: data write burst %0d of SQ %0d CID %0d (function %0d) at %0d, its reset cause at %0d",
               stop_data_bursts[c.func],
               c.sqid,
               c.cid,
               c.func,
               burst.start,
               func_stop_at[c.func]
               ));
        end
      end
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
      sqhd_faults++;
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
        sqhd_faults++;
        q.released = sqhd;
        return;
      end
      q.slot_state[q.released] = 0;
      if (q.occupant[q.released] != null) q.occupant[q.released].slot_released = 1;
      q.occupant[q.released] = null;
      q.released = (q.released + 1) % q.entries;
      guard++;
    end
    if (!c.slot_released) begin
      sqhd_faults++;
      fail($sformatf(
           "model: CQE of SQ %0d slot %0d carries SQHD %0d, which does not cover it",
           c.sqid,
           c.sq_slot,
           sqhd
           ));
    end
  endfunction

  // The CQE address bound holds only while the host takes every write at once.
  // A stall up to 128 cycles before the data response can still leave eight
  // bursts of 16 beats queued ahead of the CQE, so it exempts the CQE too.
  localparam int CQE_STALL_WINDOW = 128;
  bit cqe_bound_check = 1;
  // A completion waits for the host's head doorbell when its CQ fills after
  // its data, and behind the parked completions of a CQ that was full a
  // little before, which post first at about one per two cycles. So a CQ full
  // at any time from CQ_FULL_WINDOW cycles before the data response exempts
  // the CQE. The cycles are those of the CQE write that last filled each CQ
  // and of the head doorbell that last gave it room.
  localparam int CQ_FULL_WINDOW = 4096;
  u64 cq_became_full[int];
  u64 cq_full_end[int];

  function automatic bit cq_full_near(int cqid, u64 b_cycle);
    u64 from = (b_cycle > CQ_FULL_WINDOW) ? b_cycle - CQ_FULL_WINDOW : 0;
    if (cq_table.exists(
            cqid
        ) && (cq_table[cqid].tail + 1) % cq_table[cqid].entries == cq_table[cqid].head)
      return 1;
    return (cq_became_full.exists(
        cqid
    ) && cq_became_full[cqid] >= from) || (cq_full_end.exists(
        cqid
    ) && cq_full_end[cqid] >= from);
  endfunction

  // A Read whose transfer ends in a bit bucket counts its CQE bound from its
  // pass point: the address of a data write of D2H data given after its last
  // beat, or BUCKET_QUIET cycles after that beat if those cycles were quiet.
  localparam int BUCKET_QUIET = 400;
  localparam int DATA_WRITES_MAX = 64;
  localparam int B_HISTORY = 1_000_000;

  class nd_bucket_watch;
    nd_cmd cmd;
    u64 last_beat;
    d2h_given_t given;
    bit noisy;
  endclass

  nd_bucket_watch bucket_open[$];
  u64 bucket_pass[nd_cmd];
  bit bucket_pass_quiet[nd_cmd];
  bit data_b_at[u64];
  int unsigned list_reads_open;
  int unsigned data_writes_open;  // data write addresses taken, responses not yet given
  // Firmware transfers started and counted finished in FW_XFER_STATUS as
  // firmware last read it. Both directions count, since the count does not
  // tell them apart.
  bit [15:0] fw_xfers_started;
  bit [15:0] fw_xfers_finished;
  int unsigned bucket_quiet_passes;
  int unsigned bucket_write_passes;
  int unsigned bucket_pass_bound;  // timed from the pass point, not from a data B

  function automatic void bucket_forget();
    bucket_open.delete();
    be_bucket_end_lba.delete();
    be_bucket_end_cycle.delete();
    be_bucket_end_given.delete();
    data_b_at.delete();
    list_reads_open   = 0;
    data_writes_open  = 0;
    fw_xfers_started  = 0;
    fw_xfers_finished = 0;
  endfunction

  function automatic bit ends_in_bucket(nd_cmd c);
    return c.kind == DATA_READ && c.segs.size() > 0 && c.segs[$].bucket;
  endfunction

  // any address or W beat held back, a list read on the host port, a
  // firmware transfer open, or the data writes at their limit
  function automatic bit bucket_noisy();
    return (arvalid && !arready) || (awvalid && !awready) || (wvalid && !wready) ||
        (arvalid && arid[7:6] == RID_SRC_PTRWALK) || list_reads_open > 0 ||
        fw_xfers_started != fw_xfers_finished || data_writes_open >= DATA_WRITES_MAX;
  endfunction

  // Run each cycle before the channels are taken: new last beats, and the
  // quiet windows that end.
  function automatic void bucket_follow();
    bit noisy = bucket_noisy();
    while (be_bucket_end_lba.size() > 0) begin
      u64 slba = be_bucket_end_lba.pop_front();
      u64 last_beat = be_bucket_end_cycle.pop_front();
      d2h_given_t given = be_bucket_end_given.pop_front();
      nd_bucket_watch watch;
      nd_cmd read;
      if (!bucket_read_by_lba.exists(slba)) continue;
      read = bucket_read_by_lba[slba];
      if (read.cqe_seen || bucket_pass.exists(read)) continue;
      watch = new();
      watch.cmd = read;
      watch.last_beat = last_beat;
      watch.given = given;
      bucket_open.push_back(watch);
    end
    // A watch stays after the CQE until the pass point or the end of a noisy
    // window, so that a test can compare the CQE with it.
    for (int i = bucket_open.size() - 1; i >= 0; i--) begin
      nd_bucket_watch watch = bucket_open[i];
      if (cycle > watch.last_beat && cycle <= watch.last_beat + BUCKET_QUIET && noisy)
        watch.noisy = 1;
      if (watch.cmd.cqe_seen && watch.noisy && cycle >= watch.last_beat + BUCKET_QUIET) begin
        bucket_open.delete(i);
        continue;
      end
      if (cycle >= watch.last_beat + BUCKET_QUIET && !watch.noisy) begin
        bucket_pass[watch.cmd] = watch.last_beat + BUCKET_QUIET;
        bucket_pass_quiet[watch.cmd] = 1;
        bucket_quiet_passes++;
        bucket_open.delete(i);
      end
    end
  endfunction

  // A data write address presented for the first time. Data of firmware
  // transfers is left out, because the port does not show which transfer of
  // a tag a write belongs to.
  function automatic void bucket_later_write(u64 addr);
    nd_seg candidates[$];
    nd_seg hit = null;
    nd_cmd owner;
    u64 offset;
    if (bucket_open.size() == 0 || !page_segs.exists(addr / PAGE)) return;
    candidates = page_segs[addr/PAGE];
    foreach (candidates[i])
    if (addr >= candidates[i].addr && addr < candidates[i].addr + candidates[i].len) begin
      hit = candidates[i];
      break;
    end
    if (hit == null) return;
    owner = seg_owner[hit];
    if (owner.kind != DATA_READ || owner.to_firmware || owner.admin) return;
    offset = hit.offset + (addr - hit.addr);
    for (int i = bucket_open.size() - 1; i >= 0; i--) begin
      nd_bucket_watch watch = bucket_open[i];
      bit later;
      if (watch.cmd == owner || cycle <= watch.last_beat) continue;
      if (watch.given.exists(owner.slba)) later = offset >= watch.given[owner.slba];
      else
        later = be_read_taken_by_lba.exists(
            owner.slba
        ) && be_read_taken_by_lba[owner.slba] >= watch.last_beat;
      if (!later) continue;
      bucket_pass[watch.cmd] = cycle;
      bucket_write_passes++;
      bucket_open.delete(i);
    end
  endfunction

  // first cycle at or after the pass point with no data write response, 0
  // while the pass point is unknown or for any other command
  function automatic u64 bucket_passed(nd_cmd c);
    u64 at;
    if (!ends_in_bucket(c) || !bucket_pass.exists(c)) return 0;
    at = bucket_pass[c];
    while (data_b_at.exists(at)) at++;
    return at;
  endfunction

  function automatic bit write_stall_near(u64 response);
    return any_write_stall && last_write_stall + CQE_STALL_WINDOW >= response;
  endfunction

  // The CQE of a command waits for the host to take every read of its list
  // that is on AR, so the bound counts from the cycle after the last of them
  // taken before the CQE address, when that is later than the data response.
  // The pass point of a final bucket counts the same way.
  function automatic u64 cqe_bound_from(nd_cmd c, u64 cqe_at, output u64 taken, output bit passed);
    u64 from = c.last_b_cycle;
    taken  = '1;
    passed = 0;
    foreach (c.list_taken[i])
    if (c.list_taken[i] < cqe_at && c.list_taken[i] + 1 > from) begin
      from  = c.list_taken[i] + 1;
      taken = c.list_taken[i];
    end
    if (bucket_passed(c) > from) begin
      from   = bucket_passed(c);
      taken  = '1;
      passed = 1;
    end
    return from;
  endfunction

  function automatic void check_cqe(nd_burst burst, bit [255:0] data, bit [31:0] strb);
    nd_queue q = find_queue(cq_table, burst.addr, 16);
    bit [127:0] cqe;
    int slot;
    int sqid;
    int cid;
    nd_cmd c;
    bit [14:0] status;
    u64 data_end;
    bit timed;
    if (burst.len != 0) fail($sformatf("model: CQE write of %0d beats", burst.len + 1));
    if (q == null) begin
      fail($sformatf("model: CQE write to 0x%0h outside every CQ", burst.addr));
      return;
    end
    slot = (burst.addr - q.base) / 16;
    // the response still counts for the vector when the CQE itself is wrong
    burst.cq_known = 1;
    burst.vector = q.vector;
    burst.ien = q.ien;
    if (late_for_stop(q.func, burst.start, burst.stalls, 1)) begin
      stop_faults++;
      fail($sformatf(
           "model: CQE to CQ %0d of function %0d at %0d, its reset cause at %0d",
           q.qid,
           q.func,
           burst.start,
           func_stop_at[q.func]
           ));
    end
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
    cqe  = data[128*burst.addr[4]+:128];
    // the CQE carries the local SQID of the CQ's function
    sqid = owned_sq(q.func, cqe[CQE_SQID_LSB+:16]);
    if (sqid < 0) begin
      foreach (sq_table[g])
      if (sq_table[g].func == q.func && sq_table[g].local_qid == cqe[CQE_SQID_LSB+:16]) sqid = g;
    end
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
    if (sqid < 0) begin
      fail($sformatf(
           "model: CQE on CQ %0d of function %0d carries SQID %0d, no SQ of that function",
           q.qid,
           q.func,
           cqe[CQE_SQID_LSB+:16]
           ));
      return;
    end
    if (!commands.exists(cmd_key(sqid, cid))) begin
      fail($sformatf("model: CQE for SQ %0d CID %0d, which is not outstanding", sqid, cid));
      return;
    end
    c = commands[cmd_key(sqid, cid)];
    if (c.cqe_seen) fail($sformatf("model: second CQE for SQ %0d CID %0d", sqid, cid));
    if (c.cqid != q.qid)
      fail($sformatf(
           "model: SQ %0d CID %0d completed on CQ %0d, expected %0d", sqid, cid, q.qid, c.cqid));
    c.cqe_seen  = 1;
    c.cqe_cycle = cycle;
    c.cqe_start = burst.start;
    cqe_log.push_back(c);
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
    // sample only completions whose last event was the data write response,
    // or the pass point of a final bucket, which must come before the CQE
    if (ends_in_bucket(c)) timed = bucket_pass.exists(c) && bucket_pass[c] < burst.start;
    else timed = c.any_b;
    data_end = (bucket_passed(c) > c.last_b_cycle) ? bucket_passed(c) : c.last_b_cycle;
    if (timed && !c.to_firmware && !c.partial_ok && !c.abort_ok && !c.cq_full_at_b &&
        !(be_done_cycle_by_lba.exists(
            c.slba
        ) && be_done_cycle_by_lba[c.slba] >= data_end)) begin
      u64 taken;
      bit passed;
      u64 from = cqe_bound_from(c, burst.start, taken, passed);
      longint latency = longint'(burst.start) - longint'(from);
      string list_note = (taken == '1) ? "" : $sformatf(", list read taken at %0d", taken);
      if (passed) list_note = $sformatf(", pass point at %0d", bucket_pass[c]);
      stat_cqe_aw.add(
          latency, $sformatf(
          "SQ %0d CID %0d, B at %0d%s, AW at %0d", sqid, cid, c.last_b_cycle, list_note, burst.start
          ));
      if (ends_in_bucket(c)) bucket_reads_timed++;
      if (passed) bucket_pass_bound++;
      if (cqe_bound_check && latency > stat_cqe_aw.target && !write_stall_near(
              data_end
          ) && !cq_full_near(
              c.cqid, data_end
          )) begin
        string since;
        string shape = ends_in_bucket(c) ? " (ends in a bit bucket)" : "";
        string pass_how = bucket_pass_quiet.exists(c) ? "quiet" : "later data address";
        if (passed)
          since = $sformatf(
              "from the first cycle without a data B at or after its pass point at %0d (%s, last D2H beat at %0d, last data B at %0d)",
              bucket_pass[c],
              pass_how,
              be_d2h_end_by_lba[c.slba],
              c.last_b_cycle
          );
        else if (taken == '1) since = $sformatf("after its last data B at %0d", c.last_b_cycle);
        else
          since = $sformatf(
              "from the cycle after the host took its list read at %0d (last data B at %0d)",
              taken,
              c.last_b_cycle
          );
        fail($sformatf(
             "model: CQE AW of SQ %0d CID %0d%s at %0d, %0d cycles %s, target %0d",
             sqid,
             cid,
             shape,
             burst.start,
             latency,
             since,
             stat_cqe_aw.target
             ));
      end
    end
    check_sqhd(c, c.got_sqhd);
    burst.cqe_cmd = c;
    if ((q.tail + 1) % q.entries == q.head) cq_became_full[q.qid] = burst.start;
  endfunction

  // ---------------------------------------------------------------------
  // MSI-X
  // ---------------------------------------------------------------------
  function automatic bit func_masked(int func);
    return (msix_enable.exists(func) && !msix_enable[func]) ||
        (function_mask.exists(func) && function_mask[func]);
  endfunction

  function automatic bit is_masked(int vector);
    return func_masked(owner_of_vector(vector)) || func_stopped(owner_of_vector(vector)) ||
        !vector_masked.exists(vector) || vector_masked[vector];
  endfunction

  function automatic void sync_credit(int vector);
    irq_credit[vector] = irq_due.exists(vector) ? irq_due[vector].size() : 0;
  endfunction

  // a mask that sets holds every owed response for the pending bit, and one that
  // clears owes a message for every response it held
  function automatic void apply_mask(int vector);
    bit masked = is_masked(vector);
    if (mask_state.exists(vector) && mask_state[vector] == masked) return;
    mask_state[vector] = masked;
    mask_cycle[vector] = cycle;
    if (masked) begin
      if (irq_due.exists(vector))
        while (irq_due[vector].size() > 0) irq_held[vector].push_back(irq_due[vector].pop_front());
    end else if (irq_held.exists(vector) && irq_held[vector].size() > 0) begin
      nd_irq_due due = new();
      due.cycle = cycle;
      due.timed = 0;
      irq_held[vector].delete();
      irq_due[vector].push_back(due);
    end
    sync_credit(vector);
  endfunction

  function automatic void set_sideband(bit enable, bit mask);
    for (int f = 0; f <= NUM_VF; f++) begin
      msix_enable[f]   = enable;
      function_mask[f] = mask;
    end
    for (int v = 0; v <= NUM_IOQ; v++) apply_mask(v);
  endfunction

  function automatic void set_func_sideband(int func, bit enable, bit mask);
    msix_enable[func]   = enable;
    function_mask[func] = mask;
    for (int v = 0; v <= NUM_IOQ; v++) if (owner_of_vector(v) == func) apply_mask(v);
  endfunction

  function automatic void forget_interrupts();
    coal_forget();
    irq_credit.delete();
    irq_due.delete();
    irq_held.delete();
    irq_reasons.delete();
    busy_count = 0;
    busy_vectors.delete();
  endfunction

  // entry i of the function is its global vector VBASE + i, if it owns that
  function automatic void take_table_write(bit [13:0] addr, bit [31:0] data, int func);
    int vector = func_vector(func, addr[11:MSIX_ENTRY_SHIFT]);
    nd_entry entry = new();
    if (vector < 0 || vector > NUM_IOQ) return;
    if (addr[3:2] == MSIX_DW_CTRL) begin
      vector_masked[vector] = data[MSIX_CTRL_MASK_BIT];
      apply_mask(vector);
      return;
    end
    if (entry_log.exists(vector) && entry_log[vector].size() > 0) begin
      entry.addr = entry_log[vector][$].addr;
      entry.data = entry_log[vector][$].data;
    end
    entry.cycle = cycle;
    case (addr[3:2])
      MSIX_DW_ADDR_LO: entry.addr[31:0] = data;
      MSIX_DW_ADDR_HI: entry.addr[63:32] = data;
      default: entry.data = data;
    endcase
    entry_log[vector].push_back(entry);
    if (entry_log[vector].size() > 12) void'(entry_log[vector].pop_front());
  endfunction

  function automatic void take_cqe_response(int vector, bit ok);
    nd_irq_due due;
    note_response(vector);
    if (coalesced(vector)) begin
      take_coal_response(vector, ok);
      return;
    end
    irq_reasons[vector].push_back(cycle);
    if (!ok) return;  // a message may follow, none is owed
    due = new();
    due.cycle = cycle;
    due.timed = 1;
    if (is_masked(vector)) begin
      due.timed = 0;
      irq_held[vector].push_back(due);
      return;
    end
    if (!timed_owed() && busy_last + IRQ_IDLE_BOUND <= cycle) begin
      busy_count   = 0;
      busy_min_gap = '1;
      busy_vectors.delete();
    end
    if (busy_count > 0 && cycle - busy_last < busy_min_gap) busy_min_gap = cycle - busy_last;
    busy_count++;
    busy_last = cycle;
    busy_vectors[vector] = 1;
    irq_due[vector].push_back(due);
    sync_credit(vector);
  endfunction

  function automatic bit timed_owed();
    foreach (irq_due[v, i]) if (irq_due[v][i].timed) return 1;
    return 0;
  endfunction

  // bound of the traffic class: idle, distinct vectors at most one per two cycles,
  // or a faster burst over n distinct vectors
  function automatic int msix_bound();
    if (busy_count <= 1) return IRQ_IDLE_BOUND;
    if (busy_min_gap >= 2) return 6;
    return 2 * busy_vectors.num() + 9;
  endfunction

  // The vector whose table entry held the address while the message was read out of
  // the table, which may be up to MASK_SLACK cycles before its AW.
  function automatic int msix_vector(u64 addr, bit [31:0] value, u64 aw_start, output bit data_ok);
    data_ok = 0;
    foreach (entry_log[v]) begin
      bit found = 0;
      for (int i = 0; i < entry_log[v].size(); i++) begin
        bit last = (i == entry_log[v].size() - 1);
        if (entry_log[v][i].cycle > aw_start) break;
        if (!last && entry_log[v][i+1].cycle + MASK_SLACK < aw_start) continue;
        if (entry_log[v][i].addr != addr) continue;
        found = 1;
        if (entry_log[v][i].data == value) data_ok = 1;
      end
      if (found) return v;
    end
    return -1;
  endfunction

  function automatic void check_msix(nd_burst burst, bit [255:0] data, bit [31:0] strb);
    bit [31:0] value = data[32*burst.addr[4:2]+:32];
    bit data_ok;
    int vector = msix_vector(burst.addr, value, burst.start, data_ok);
    int satisfied = 0;
    int bound;
    msix_checked++;
    if (burst.len != 0 || burst.addr[1:0] != 0 || strb != (32'hF << (4 * burst.addr[4:2]))) begin
      fail($sformatf(
           "model: MSI-X write to 0x%0h, %0d beats, strobes %h", burst.addr, burst.len + 1, strb));
      return;
    end
    if (vector < 0) begin
      fail($sformatf("model: MSI-X write to 0x%0h, which no table entry holds", burst.addr));
      msix_unexpected++;
      return;
    end
    if (late_for_stop(owner_of_vector(vector), burst.start, burst.stalls, 1)) begin
      stop_faults++;
      fail($sformatf(
           "model: MSI-X of vector %0d (function %0d) at %0d, its reset cause at %0d",
           vector,
           owner_of_vector(
               vector
           ),
           burst.start,
           func_stop_at[owner_of_vector(
               vector
           )]
           ));
    end
    if (!data_ok)
      fail($sformatf(
           "model: MSI-X of vector %0d carries %h, the table entry holds %h",
           vector,
           value,
           entry_log[vector][$].data
           ));
    if (!mask_cycle.exists(vector)) mask_cycle[vector] = 0;
    if (is_masked(vector) && burst.start > mask_cycle[vector] + MASK_SLACK) begin
      fail($sformatf(
           "model: MSI-X of vector %0d at %0d, masked since %0d",
           vector,
           burst.start,
           mask_cycle[vector]
           ));
      msix_unexpected++;
    end

    if (coal_owns(vector)) begin
      check_coal_msix(vector, burst.start);
      return;
    end

    // a message needs a response or an unmask behind it
    if (!irq_reasons.exists(vector)) irq_reasons[vector] = {};
    if (!irq_held.exists(vector)) irq_held[vector] = {};
    if (!irq_due.exists(vector)) irq_due[vector] = {};
    if (irq_reasons[vector].size() == 0 || irq_reasons[vector][0] >= burst.start) begin
      if (irq_due[vector].size() == 0 || irq_due[vector][0].cycle >= burst.start) begin
        fail($sformatf(
             "model: MSI-X of vector %0d at %0d with no CQE response or unmask behind it",
             vector,
             burst.start
             ));
        msix_unexpected++;
      end
    end else begin
      // Each message takes the oldest response or unmask of its vector that no earlier
      // message has taken, so no vector gets more messages than reasons. A merged
      // response stays unclaimed, because we cannot see which message it went into.
      void'(irq_reasons[vector].pop_front());
    end

    // every response before the AW is answered by it
    while (irq_held[vector].size() > 0 && irq_held[vector][0].cycle < burst.start) begin
      void'(irq_held[vector].pop_front());
      satisfied++;
    end
    while (irq_due[vector].size() > 0 && irq_due[vector][0].cycle < burst.start) begin
      nd_irq_due due = irq_due[vector].pop_front();
      longint latency = longint'(burst.start) - longint'(due.cycle);
      satisfied++;
      if (!due.timed) continue;
      // host back-pressure on the write channels is outside the bound
      if (any_write_stall && last_write_stall >= due.cycle) continue;
      bound = msix_bound();
      if (bound <= 6)
        stat_msix_aw.add(latency, $sformatf(
                         "vector %0d, CQE B at %0d, AW at %0d", vector, due.cycle, burst.start));
      else begin
        if (bound > stat_msix_burst.target) stat_msix_burst.target = bound;
        stat_msix_burst.add(
            latency, $sformatf(
            "vector %0d, CQE B at %0d, AW at %0d, bound %0d", vector, due.cycle, burst.start, bound
            ));
      end
      if (latency > bound) begin
        msix_late++;
        fail($sformatf(
             "model: MSI-X of vector %0d at %0d, %0d cycles after the CQE response, bound %0d (%0d responses of %0d vectors in the burst)",
             vector,
             burst.start,
             latency,
             bound,
             busy_count,
             busy_vectors.num()
             ));
      end
    end
    if (satisfied > 1) msix_merged += satisfied - 1;
    sync_credit(vector);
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
    if (burst.id == WID_CQ && burst.cq_known) begin
      if (bresp != 0) cqe_write_errors++;
      if (burst.ien) take_cqe_response(burst.vector, bresp == 0);
    end
  endfunction

  // ---------------------------------------------------------------------
  // reads
  // ---------------------------------------------------------------------
  // A list read belongs to every open command whose list, as the testbench
  // wrote it, holds one of its lines.
  function automatic void take_list_ar();
    u64 last = araddr + 32 * (arlen + 1) - 1;
    nd_cmd owners[$];
    for (u64 line = araddr & ~u64'(63); line <= last; line += 64) begin
      if (list_span_owner.exists(line)) owners.push_back(list_span_owner[line]);
      if (list_line_owner.exists(line)) owners.push_back(list_line_owner[line]);
    end
    foreach (owners[i])
    if (owners[i].list_taken.size() == 0 || owners[i].list_taken[$] != cycle)
      owners[i].list_taken.push_back(cycle);
  endfunction

  function automatic void take_ar();
    nd_burst burst = new();
    nd_queue q;
    burst.id = arid;
    burst.addr = araddr;
    burst.len = arlen;
    burst.start = ar_start;
    burst.stalls = ar_start_stalls;
    ar_wait[arid].push_back(burst);
    begin
      int owner = ar_func(arid, araddr);
      if (owner >= 0 && late_for_stop(owner, ar_start, ar_start_stalls, 0)) begin
        stop_faults++;
        fail($sformatf(
             "model: read 0x%0h of ID %h (function %0d) at %0d, its reset cause at %0d",
             araddr,
             arid,
             owner,
             ar_start,
             func_stop_at[owner]
             ));
      end
    end
    if (arid[7:6] == RID_SRC_SQFETCH) begin
      fetch_reads++;
      q = find_queue(sq_table, araddr, 64);
      if (q != null) vf_fetches[q.func]++;
      if (q == null) fail($sformatf("model: SQE fetch at 0x%0h outside every SQ", araddr));
      else if (doorbell_cycle.exists(q.qid) && (watch_sq < 0 || watch_sq == q.qid)) begin
        stat_sqe_ar.add(longint'(ar_start) - longint'(doorbell_cycle[q.qid]));
        doorbell_cycle.delete(q.qid);
      end
    end else if (arid[7:6] == RID_SRC_PTRWALK) begin
      take_list_ar();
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
  function automatic void take_doorbell(bit [13:0] addr, bit [31:0] data, int func);
    int qid;
    if (func > NUM_VF) return;
    // BAR0 writes to a VF are dropped from x + 3 of its FLR until done falls
    if (flr_open_at.exists(func) && cycle + 1 >= flr_open_at[func] + 3) return;
    if (addr[13:12] == BAR_WIN_CTRL) take_control_write(addr, data, func);
    if (addr[13:12] == BAR_WIN_MSIX) take_table_write(addr, data, func);
    if (addr[13:12] != BAR_WIN_DB) return;
    if (!func_ready.exists(func) || !func_ready[func]) return;
    qid = (addr[2] == 0) ? owned_sq(func, addr[11:3]) : owned_cq(func, addr[11:3]);
    if (qid < 0 || addr[11:3] >= func_entry(func).qcount) return;
    if (addr[2] == 0) begin
      if (sq_table.exists(qid) && sq_table[qid].active && !doorbell_cycle.exists(qid))
        doorbell_cycle[qid] = cycle;
    end else if (cq_table.exists(qid) && cq_table[qid].active) begin
      nd_queue q = cq_table[qid];
      int value = data[15:0];
      int posted = (q.tail - q.head + q.entries) % q.entries;
      int step = (value - q.head + q.entries) % q.entries;
      if (value < q.entries && step <= posted) begin
        if ((q.tail + 1) % q.entries == q.head && value != q.head) cq_full_end[qid] = cycle;
        q.head = value;
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // functions: enables, the function table and vector owners
  // ---------------------------------------------------------------------
  function automatic bit func_disabled(int func);
    return !(func_cc.exists(func) && func_cc[func][CC_EN_BIT]) &&
        !(func_ready.exists(func) && func_ready[func]);
  endfunction

  // the enable checks of the release, and for a VF those of its table entry
  function automatic bit enable_allowed(int func);
    bit [31:0] cc = func_cc[func];
    bit [31:0] aqa = func_aqa.exists(func) ? func_aqa[func] : 0;
    u64 asq = func_asq.exists(func) ? func_asq[func] : 0;
    u64 acq = func_acq.exists(func) ? func_acq[func] : 0;
    nd_func entry = func_entry(func);
    if (aqa[11:0] == 0 || aqa[27:16] == 0 || asq[11:0] != 0 || acq[11:0] != 0) return 0;
    if (cc[10:7] != 0 || cc[6:4] != 0 || cc[13:11] > 1 || cc[19:16] != 6 || cc[23:20] != 4)
      return 0;
    if (func == 0) return 1;
    if (cc[13:11] != 0 || !entry.online || entry.qcount < 1 || entry.vcount < 1) return 0;
    if (entry.tag_quota <= TAG_ROOM) return 0;
    // the admin pair the host has just set up is not yet in the block
    foreach (sq_table[g])
    if (g == entry.qbase && sq_table[g].active && !(sq_table[g].func == func &&
                                                    sq_table[g].local_qid == 0))
      return 0;
    foreach (cq_table[g])
    if (g == entry.qbase && cq_table[g].active && !(cq_table[g].func == func &&
                                                    cq_table[g].local_qid == 0))
      return 0;
    return 1;
  endfunction

  function automatic void take_control_write(bit [13:0] addr, bit [31:0] data, int func);
    bit was_enabled = func_cc.exists(func) && func_cc[func][CC_EN_BIT];
    case (addr)
      BAR_AQA: func_aqa[func] = data;
      BAR_ASQ_LO: func_asq[func][31:0] = data;
      BAR_ASQ_LO + 4: func_asq[func][63:32] = data;
      BAR_ACQ_LO: func_acq[func][31:0] = data;
      BAR_ACQ_LO + 4: func_acq[func][63:32] = data;
      BAR_CC: begin
        func_cc[func] = data;
        if (!was_enabled && data[CC_EN_BIT]) begin
          // a rise during the VF's own reset is served when the reset has ended
          if (func != 0 && func_stopped(func)) begin
            enable_kept[func] = 1;
            return;
          end
          if (func != 0 && func_ready.exists(func) && func_ready[func]) return;
          func_ready[func] = enable_allowed(func);
          func_cfs[func]   = !func_ready[func];
        end else if (was_enabled && !data[CC_EN_BIT] && func == 0) begin
          // the controller reset of the PF ends every VF's ready state
          func_ready[0] = 0;
          for (int f = 1; f <= NUM_VF; f++) begin
            func_cfs[f]   = func_cc.exists(f) && func_cc[f][CC_EN_BIT];
            func_ready[f] = 0;
          end
        end else if (was_enabled && !data[CC_EN_BIT] && func != 0 && func_ready.exists(
                func
            ) && func_ready[func]) begin
          // the controller reset of the VF, taken once the write's B shows
          if (!func_stopped(func)) cause_func = func;
        end else if (!data[CC_EN_BIT] && func != 0 && !(func_ready.exists(
                func
            ) && func_ready[func]))
          func_cfs[func] = 0;
      end
      default: ;
    endcase
  endfunction

  // a vector that changes owner is masked and loses its pending message
  function automatic void retire_vector(int vector);
    vector_masked[vector] = 1;
    apply_mask(vector);
    if (irq_held.exists(vector)) irq_held[vector].delete();
    if (irq_due.exists(vector)) irq_due[vector].delete();
    coal_turn_off(vector);
    sync_credit(vector);
  endfunction

  function automatic bit vector_bound(int vector);
    foreach (cq_table[g]) if (cq_table[g].active && cq_table[g].vector == vector) return 1;
    return 0;
  endfunction

  function automatic void reject(int func, bit [15:0] addr);
    func_rejects++;
    last_reject_func   = func;
    last_reject_offset = addr[7:0];
  endfunction

  function automatic void take_fw_write(bit [15:0] addr, bit [31:0] data);
    int func = func_sel;
    nd_func entry;
    int moved[$];
    if (addr == FW_FUNC_SEL) begin
      func_sel = data[5:0];
      return;
    end
    if (addr == FW_XFER_START) begin
      fw_xfers_started++;
      return;
    end
    if (addr == FW_FUNC_RESET_ADDR) begin
      if (data[5:0] == 0 || data[5:0] > NUM_VF) reject(data[5:0], addr);
      else cause_func = data[5:0];
      return;
    end
    if (addr < FW_FUNC_QUEUES || addr > FW_FUNC_ONLINE) return;
    if (func > NUM_VF) begin
      reject(func, addr);
      return;
    end
    entry = func_entry(func);
    case (addr)
      FW_FUNC_TAG_QUOTA: entry.tag_quota = data[10:0];
      FW_FUNC_NS_ATTACH: entry.ns_attach = data;
      FW_FUNC_QUEUES: begin
        if (func != 0 && (!func_disabled(func) || data[7:0] == 0)) reject(func, addr);
        else if (func != 0) begin
          entry.qbase  = data[7:0];
          entry.qcount = data[15:8];
        end else if (func_disabled(0)) entry.qcount = data[15:8];
        else reject(func, addr);
      end
      FW_FUNC_VECTORS: begin
        bit refused = !func_disabled(func) || (func != 0 && data[7:0] == 0);
        for (int v = 0; v <= NUM_IOQ && !refused && func != 0; v++) begin
          bit now_in = (v >= data[7:0] && v < data[7:0] + data[15:8]);
          bit was_in = (v >= entry.vbase && v < entry.vbase + entry.vcount);
          if ((now_in && owner_of_vector(
                  v
              ) != func) || (was_in && !now_in && owner_of_vector(
                  v
              ) == func))
            if (vector_bound(v)) refused = 1;
        end
        if (refused) reject(func, addr);
        else begin
          take_vector_range(func, data[7:0], data[15:8], moved);
          foreach (moved[i]) retire_vector(moved[i]);
        end
      end
      FW_FUNC_ONLINE: begin
        if (func != 0 && !func_disabled(func)) reject(func, addr);
        else if (func != 0) entry.online = data[0];
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // function reset of a VF
  // ---------------------------------------------------------------------
  // Every command of the VF still open may end without a CQE, and its vectors
  // act as masked from the stop on.
  function automatic void take_cause(int func, u64 at, int cause);
    if (func < 1 || func > NUM_VF) return;
    if (!func_stop_at.exists(func)) stop_data_bursts[func] = 0;
    if (!func_stop_at.exists(func) || at < func_stop_at[func]) begin
      func_stop_at[func]   = at;
      stop_ar_stalls[func] = ar_stalls - ((cycle > at && ar_stall_prev) ? 1 : 0);
      stop_aw_stalls[func] = aw_stalls - ((cycle > at && aw_stall_prev) ? 1 : 0);
    end
    if (!reset_causes.exists(func)) begin
      reset_causes[func] = 0;
      resets_taken++;
    end
    reset_causes[func] |= cause;
    foreach (commands[k])
    if (commands[k].func == func && !commands[k].cqe_seen) commands[k].reset_ok = 1;
    for (int v = 0; v <= NUM_IOQ; v++) if (owner_of_vector(v) == func) apply_mask(v);
  endfunction

  // The clear steps and the end of the reset, once the test has seen it end
  // (FLR done, or RIP and RDY of the VF at 0).
  function automatic void end_reset(int func);
    int causes = reset_causes.exists(func) ? reset_causes[func] : 0;
    int doomed[$];
    for (int v = 0; v <= NUM_IOQ; v++)
    if (owner_of_vector(v) == func) begin
      if (causes & (CAUSE_FLR | CAUSE_FW)) vector_masked[v] = 1;
      if (irq_held.exists(v)) irq_held[v].delete();
      if (irq_due.exists(v)) irq_due[v].delete();
      if (irq_reasons.exists(v)) irq_reasons[v].delete();
      coal_turn_off(v);
    end
    func_stop_at.delete(func);
    reset_causes.delete(func);
    for (int v = 0; v <= NUM_IOQ; v++) if (owner_of_vector(v) == func) apply_mask(v);
    if (causes & CAUSE_FLR) begin
      func_cc[func]  = 0;
      func_aqa[func] = 0;
      func_asq[func] = 0;
      func_acq[func] = 0;
      func_cfs[func] = 0;
    end else if ((causes & CAUSE_FW) && func_cc.exists(func) && func_cc[func][CC_EN_BIT])
      func_cfs[func] = 1;
    if (causes & CAUSE_FW) begin
      nd_func entry = func_entry(func);
      entry.online = 0;
    end
    func_ready[func] = 0;

    // every pair of the function is deleted
    foreach (sq_table[g]) if (sq_table[g].func == func) doomed.push_back(g);
    foreach (doomed[i]) sq_table.delete(doomed[i]);
    doomed.delete();
    foreach (cq_table[g]) if (cq_table[g].func == func) doomed.push_back(g);
    foreach (doomed[i]) cq_table.delete(doomed[i]);

    if (enable_kept.exists(func) && func_cc.exists(func) && func_cc[func][CC_EN_BIT]) begin
      func_ready[func] = enable_allowed(func);
      func_cfs[func]   = !func_ready[func];
    end
    enable_kept.delete(func);
  endfunction

  function automatic bit reset_running(int func);
    return reset_causes.exists(func);
  endfunction

  // ---------------------------------------------------------------------
  // function of each host transaction
  // ---------------------------------------------------------------------
  function automatic int data_owner(u64 addr);
    nd_seg candidates[$];
    if (!page_segs.exists(addr / PAGE)) return -1;
    candidates = page_segs[addr/PAGE];
    foreach (candidates[i])
    if (addr + 32 > candidates[i].addr && addr < candidates[i].addr + candidates[i].len)
      return seg_owner[candidates[i]].func;
    return -1;
  endfunction

  function automatic int ar_func(bit [7:0] id, u64 addr);
    nd_queue q;
    case (id[7:6])
      RID_SRC_SQFETCH: begin
        q = find_queue(sq_table, addr, 64);
        return (q == null) ? -1 : q.func;
      end
      RID_SRC_RDMA: return data_owner(addr);
      default: begin
        u64 line = addr & ~u64'(63);
        return list_line_owner.exists(line) ? list_line_owner[line].func : -1;
      end
    endcase
  endfunction

  // A message taken by the write path before its vector moved leaves with the
  // old owner. MOVE_SLACK bounds its stay there, host back-pressure included.
  localparam int MOVE_SLACK = 2000;

  function automatic void aw_func(bit [7:0] id, u64 addr, output int func, output int alt);
    nd_queue q;
    alt  = -1;
    func = -1;
    case (id)
      WID_WDMA: func = data_owner(addr);
      WID_CQ: begin
        q = find_queue(cq_table, addr, 16);
        if (q != null) func = q.func;
      end
      WID_IRQ:
      foreach (entry_log[v])
      if (entry_log[v].size() > 0 && entry_log[v][$].addr == addr) begin
        func = owner_of_vector(v);
        if (vector_prev_owner.exists(v) && cycle < vector_moved_cycle[v] + MOVE_SLACK)
          alt = vector_prev_owner[v];
      end
      default:  ;
    endcase
  endfunction

  // the function of every command with this starting LBA, if they agree
  function automatic int be_func(u64 slba);
    int func = -1;
    foreach (commands[k]) begin
      nd_cmd c = commands[k];
      if (c.slba != slba || c.cqe_seen || c.admin) continue;
      if (func >= 0 && func != c.func) return -1;
      func = c.func;
    end
    return func;
  endfunction

  function automatic void count_func(bit [5:0] user, int func, int alt);
    if (func < 0) begin
      func_unknown++;
      return;
    end
    func_checked++;
    if (user != 0) vf_transactions++;
  endfunction

  bit be_seen;
  u64 be_slba_seen;

  // Taken at the falling edge, when the channels hold what the rising edge
  // will hand over, for the bound function checker.
  always @(negedge clk) begin
    exp_ar_func = arvalid ? ar_func(arid, araddr) : -1;
    if (awvalid) aw_func(awid, awaddr, exp_aw_func, exp_aw_func_alt);
    else begin
      exp_aw_func = -1;
      exp_aw_func_alt = -1;
    end
    // a command held by back-pressure keeps its answer
    if (!be_cmd_valid) exp_be_func = -1;
    else if (!be_seen || be_cmd_slba != be_slba_seen) exp_be_func = be_func(be_cmd_slba);
    be_seen = be_cmd_valid;
    be_slba_seen = be_cmd_slba;
  end

  // ---------------------------------------------------------------------
  // sampling
  // ---------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_state();
    end else begin
      // Coalesced messages owed are checked first, against the responses,
      // messages and masks as they stood before this edge.
      coal_tick();
      bucket_follow();

      if (bar_awvalid && bar_awready) begin
        bar_aw_addr.push_back(bar_awaddr);
        bar_aw_func.push_back(bar_awuser);
      end
      if (bar_wvalid && bar_wready) bar_w_data.push_back(bar_wdata);

      // A VF's CC.EN flop is 0 from the cycle its B shows. A firmware write
      // fires in the cycle before its B shows and reaches nd_ctl a cycle later.
      if (bar_bvalid && !bar_b_shown && bar_b_cause.size() > 0) begin
        if (bar_b_cause[0] >= 0) take_cause(bar_b_cause[0], cycle, CAUSE_CC);
        bar_b_shown = 1;
      end
      if (bar_bvalid && bar_bready) begin
        if (bar_b_cause.size() > 0) void'(bar_b_cause.pop_front());
        bar_b_shown = 0;
      end
      if (fw_bvalid && !fw_b_shown && fw_b_cause.size() > 0) begin
        if (fw_b_cause[0] >= 0) take_cause(fw_b_cause[0], cycle, CAUSE_FW);
        fw_b_shown = 1;
      end
      if (fw_bvalid && fw_bready) begin
        if (fw_b_cause.size() > 0) void'(fw_b_cause.pop_front());
        fw_b_shown = 0;
      end
      // an FLR ends its reset when done rises
      for (int vf = 1; vf <= NUM_VF; vf++) begin
        if (vf_flr_req[vf-1] && !flr_req_q[vf-1]) begin
          take_cause(vf, cycle, CAUSE_FLR);
          flr_open_at[vf] = cycle;
        end
        if (vf_flr_done[vf-1] === 1'b1 && !flr_done_q[vf-1] && reset_running(vf)) end_reset(vf);
        if (vf_flr_done[vf-1] === 1'b0 && flr_done_q[vf-1]) flr_open_at.delete(vf);
      end
      flr_req_q  = vf_flr_req;
      flr_done_q = vf_flr_done;

      while (bar_aw_addr.size() > 0 && bar_w_data.size() > 0) begin
        cause_func = -1;
        take_doorbell(bar_aw_addr.pop_front(), bar_w_data.pop_front(), bar_aw_func.pop_front());
        bar_b_cause.push_back(cause_func);
      end
      if (fw_awvalid && fw_awready) fw_aw_addr.push_back(fw_awaddr);
      if (fw_wvalid && fw_wready) fw_w_data.push_back(fw_wdata);
      while (fw_aw_addr.size() > 0 && fw_w_data.size() > 0) begin
        cause_func = -1;
        take_fw_write(fw_aw_addr.pop_front(), fw_w_data.pop_front());
        fw_b_cause.push_back(cause_func);
      end
      if (fw_arvalid && fw_arready) fw_ar_addr.push_back(fw_araddr);
      if (fw_rvalid && fw_rready && fw_ar_addr.size() > 0)
        if (fw_ar_addr.pop_front() == FW_XFER_STATUS) fw_xfers_finished = fw_rdata[15:0];
      if (arvalid && arready) count_func(aruser, exp_ar_func, -1);
      if (awvalid && awready) count_func(awuser, exp_aw_func, exp_aw_func_alt);

      if (arvalid && !ar_waiting) begin
        ar_waiting = 1;
        ar_start = cycle;
        ar_start_stalls = ar_stalls;
      end
      if (arvalid && arready) begin
        take_ar();
        ar_waiting = 0;
        if (arid[7:6] == RID_SRC_PTRWALK) list_reads_open++;
      end
      if (rvalid && rready && rid[7:6] == RID_SRC_RDMA) data_read_bytes += 32;
      if (rvalid && rready && rlast) begin
        take_r_last();
        if (rid[7:6] == RID_SRC_PTRWALK && list_reads_open > 0) list_reads_open--;
      end

      if ((awvalid && !awready) || (wvalid && !wready)) begin
        last_write_stall = cycle;
        any_write_stall  = 1;
      end
      if (bvalid && bready) take_b();
      if (bvalid && bready && bid == WID_WDMA) begin
        data_b_at[cycle] = 1;
        if (data_writes_open > 0) data_writes_open--;
      end
      if (awvalid && awready && awid == WID_WDMA) data_writes_open++;
      begin
        u64 oldest;
        if (data_b_at.first(oldest) && oldest + B_HISTORY < cycle) data_b_at.delete(oldest);
      end
      if (awvalid && !aw_waiting) begin
        aw_waiting = 1;
        aw_start = cycle;
        aw_start_stalls = aw_stalls;
        if (awid == WID_WDMA) bucket_later_write(awaddr);
      end
      if (awvalid && awready) begin
        automatic nd_burst burst = new();
        burst.id = awid;
        burst.addr = awaddr;
        burst.len = awlen;
        burst.start = aw_start;
        burst.stalls = aw_start_stalls;
        burst.accept = cycle;
        aw_queue.push_back(burst);
        aw_waiting = 0;
      end
      if (wvalid && wready) begin
        w_data.push_back(wdata);
        w_strb.push_back(wstrb);
      end
      retire_writes();
      ar_stall_prev = arvalid && !arready;
      aw_stall_prev = awvalid && !awready;
      if (ar_stall_prev) ar_stalls++;
      if (aw_stall_prev) aw_stalls++;
    end
  end

  // ---------------------------------------------------------------------
  // interrupt coalescing
  // ---------------------------------------------------------------------
  // Each vector keeps the threshold, time and CD of its last FW_COAL_VEC write.
  class nd_coal_cfg;
    int thr;  // 0's based
    int time_units;
    bit cd;
  endclass

  localparam int COAL_TICK = 48000;  // 100 us at 480 MHz
  // A response this close before a message may already count in the next
  // period of the design, so it may back the next message too.
  localparam int COAL_CARRY = 48;
  localparam int COAL_UNMASK_BOUND = 64;

  nd_stat stat_coal_thr = new("threshold CQE B to coalesced MSI-X AW", 6);
  nd_stat stat_coal_time = new("first CQE B to timer MSI-X AW", COAL_TICK);

  nd_coal_cfg coal_cfg[int];
  u64 coal_open[int][$];  // responses that no message has answered
  u64 coal_carry[int][$];
  u64 coal_due[int];  // the threshold message is due by
  u64 coal_due_from[int];  // the response that made it due
  bit coal_pending[int];  // fired while masked
  u64 coal_unmask_due[int];
  u64 recent_cycle[$];
  int recent_vector[$];
  int unsigned coal_messages;
  int unsigned coal_threshold_messages;
  int unsigned coal_timer_messages;
  int unsigned coal_unmask_messages;
  int unsigned coal_fired_masked;
  int unsigned coal_faults;

  function automatic void set_coal(int vector, int thr, int time_units, bit cd);
    nd_coal_cfg cfg = new();
    cfg.thr = thr;
    cfg.time_units = time_units;
    cfg.cd = cd;
    coal_cfg[vector] = cfg;
    if (coal_time_hi(vector) > stat_coal_time.target) stat_coal_time.target = coal_time_hi(vector);
  endfunction

  // vector 0 never coalesces, whatever firmware wrote for it
  function automatic bit coalesced(int vector);
    return vector != 0 && coal_cfg.exists(vector) && !coal_cfg[vector].cd;
  endfunction

  // a time of 0 acts as 1
  function automatic int coal_units(int vector);
    return (coal_cfg[vector].time_units == 0) ? 1 : coal_cfg[vector].time_units;
  endfunction

  // The prescaler may tick at any point of the first 100 us, and the sweep takes
  // one cycle per vector, so a timer message lies in (lo, hi] from its first CQE.
  function automatic u64 coal_time_lo(int vector);
    return u64'(coal_units(vector) - 1) * COAL_TICK;
  endfunction

  function automatic u64 coal_time_hi(int vector);
    return u64'(coal_units(vector)) * COAL_TICK + NUM_IOQ + 1 + 8;
  endfunction

  function automatic void note_response(int vector);
    while (recent_cycle.size() > 0 && recent_cycle[0] + 32 < cycle) begin
      void'(recent_cycle.pop_front());
      void'(recent_vector.pop_front());
    end
    recent_cycle.push_back(cycle);
    recent_vector.push_back(vector);
  endfunction

  // the bounds of coalescing off: idle, or 2n + 9 over the vectors of the burst
  function automatic int coal_bound();
    bit seen[int];
    if (recent_cycle.size() <= 1) return IRQ_IDLE_BOUND;
    foreach (recent_vector[i]) seen[recent_vector[i]] = 1;
    return 2 * seen.num() + 9;
  endfunction

  // As with coalescing off, host back-pressure on the write channels after the
  // response is outside the bound. The timer bound still catches a lost message.
  function automatic bit coal_write_stalled(int vector);
    return any_write_stall && coal_due_from.exists(vector) &&
        last_write_stall >= coal_due_from[vector];
  endfunction

  function automatic void coal_fire_masked(int vector);
    coal_pending[vector] = 1;
    coal_open[vector].delete();
    coal_carry[vector].delete();
    coal_due.delete(vector);
    coal_fired_masked++;
  endfunction

  function automatic void take_coal_response(int vector, bit ok);
    if (!ok) return;
    coal_open[vector].push_back(cycle);
    if (coal_open[vector].size() == coal_cfg[vector].thr + 1) begin
      if (is_masked(vector)) coal_fire_masked(vector);
      else begin
        coal_due[vector] = cycle + coal_bound();
        coal_due_from[vector] = cycle;
      end
    end
  endfunction

  function automatic void coal_miss(int vector, string what);
    coal_faults++;
    fail($sformatf(
         "model: vector %0d %s, %0d responses open since %0d (threshold %0d, time %0d)",
         vector,
         what,
         coal_open[vector].size(),
         coal_open[vector][0],
         coal_cfg[vector].thr,
         coal_cfg[vector].time_units
         ));
    coal_open[vector].delete();
    coal_carry[vector].delete();
    coal_due.delete(vector);
  endfunction

  // messages owed and not seen in time
  function automatic void coal_tick();
    foreach (coal_open[v]) begin
      if (coal_open[v].size() == 0 || !coalesced(v)) continue;
      // a message whose W beat waits behind data bursts is checked when it retires
      if (irq_aw_open()) continue;
      if (coal_due.exists(v) && cycle > coal_due[v]) begin
        if (coal_write_stalled(v)) coal_due.delete(v);
        else coal_miss(v, "threshold message missing");
      end else if (cycle > coal_open[v][0] + coal_time_hi(v)) begin
        if (is_masked(v)) coal_fire_masked(v);
        else coal_miss(v, "timer message missing");
      end
    end
    foreach (coal_pending[v]) begin
      if (!coal_pending[v] || is_masked(v)) begin
        coal_unmask_due.delete(v);
        continue;
      end
      if (!coal_unmask_due.exists(v)) coal_unmask_due[v] = cycle + COAL_UNMASK_BOUND;
      else if (cycle > coal_unmask_due[v]) begin
        coal_faults++;
        fail($sformatf(
             "model: vector %0d pending and unmasked, no message by %0d", v, coal_unmask_due[v]));
        coal_pending[v] = 0;
        coal_unmask_due.delete(v);
      end
    end
  endfunction

  function automatic void check_coal_msix(int vector, u64 start);
    int prior = 0;
    int carried;
    int thr;
    u64 first = '1;
    u64 unanswered = '1;
    bit by_count;
    bit by_time;
    coal_messages++;
    if (!coal_open.exists(vector)) coal_open[vector] = {};
    if (!coal_carry.exists(vector)) coal_carry[vector] = {};
    if (coal_pending.exists(vector) && coal_pending[vector]) begin
      // the unmask sends the pending message, while the design may go on counting
      coal_pending[vector] = 0;
      coal_unmask_due.delete(vector);
      coal_unmask_messages++;
      coal_carry[vector] = coal_open[vector];
      coal_open[vector].delete();
      coal_due.delete(vector);
      return;
    end
    if (!coal_cfg.exists(vector)) begin
      coal_faults++;
      fail($sformatf("model: MSI-X of vector %0d at %0d, not configured", vector, start));
      return;
    end
    thr = coal_cfg[vector].thr;
    for (int i = 0; i < coal_open[vector].size(); i++) if (coal_open[vector][i] < start) prior++;
    carried = coal_carry[vector].size();
    if (carried > 0) first = coal_carry[vector][0];
    if (prior > 0 && coal_open[vector][0] < first) first = coal_open[vector][0];

    // A carried response backs an early message but does not start the timer
    // bound. It had a message after it, and it may well have been the response
    // that fired that message, so the bound counts from the first response
    // that no message has followed.
    if (prior > 0) unanswered = coal_open[vector][0];

    by_count = (prior + carried >= thr + 1);
    by_time  = (prior + carried > 0) && (start - first > coal_time_lo(vector));
    if (!by_count && !by_time) begin
      coal_faults++;
      fail($sformatf(
           "model: coalesced vector %0d sent at %0d with %0d responses open, the first at %0d (threshold %0d, time %0d)",
           vector,
           start,
           prior + carried,
           (first == '1) ? 0 : first,
           thr,
           coal_cfg[vector].time_units
           ));
    end
    if (coal_due.exists(vector) && start > coal_due[vector] && !coal_write_stalled(vector)) begin
      coal_faults++;
      fail($sformatf(
           "model: coalesced vector %0d sent at %0d, threshold message due by %0d",
           vector,
           start,
           coal_due[vector]
           ));
    end else if (!by_count && unanswered != '1 && start > unanswered + coal_time_hi(vector)) begin
      coal_faults++;
      fail($sformatf(
           "model: coalesced vector %0d sent at %0d, timer message due by %0d",
           vector,
           start,
           unanswered + coal_time_hi(
               vector
           )
           ));
    end
    if (prior >= thr + 1) begin
      coal_threshold_messages++;
      stat_coal_thr.add(longint'(start) - longint'(coal_open[vector][thr]), $sformatf(
                        "vector %0d, CQE B at %0d, AW at %0d", vector, coal_open[vector][thr], start
                        ));
    end else if (by_time && !by_count) begin
      coal_timer_messages++;
      if (unanswered != '1) first = unanswered;
      stat_coal_time.add(longint'(start) - longint'(first), $sformatf(
                         "vector %0d, first CQE B at %0d, AW at %0d", vector, first, start));
    end

    // every response prior the AW is answered
    coal_carry[vector].delete();
    while (coal_open[vector].size() > 0 && coal_open[vector][0] < start) begin
      u64 response = coal_open[vector].pop_front();
      if (response + COAL_CARRY >= start) coal_carry[vector].push_back(response);
    end
    coal_due.delete(vector);
    if (coal_open[vector].size() >= thr + 1) begin
      coal_due[vector] = coal_open[vector][thr] + coal_bound();
      coal_due_from[vector] = coal_open[vector][thr];
    end
  endfunction

  function automatic bit irq_aw_open();
    if (aw_waiting && awid == WID_IRQ) return 1;
    foreach (aw_queue[i]) if (aw_queue[i].id == WID_IRQ) return 1;
    return 0;
  endfunction

  function automatic bit coal_owns(int vector);
    return coalesced(vector) || (coal_pending.exists(vector) && coal_pending[vector]);
  endfunction

  function automatic bit coal_idle();
    foreach (coal_open[v]) if (coal_open[v].size() > 0 && coalesced(v) && !is_masked(v)) return 0;
    foreach (coal_pending[v]) if (coal_pending[v] && !is_masked(v)) return 0;
    return 1;
  endfunction

  function automatic void coal_final_check();
    foreach (coal_open[v])
    if (coal_open[v].size() > 0 && coalesced(v) && !is_masked(v))
      coal_miss(v, "has no message at the end");
    foreach (coal_pending[v])
    if (coal_pending[v] && !is_masked(v)) begin
      coal_faults++;
      fail($sformatf("model: vector %0d still pending and unmasked at the end", v));
    end
  endfunction

  function automatic void coal_turn_off(int vector);
    coal_pending.delete(vector);
    coal_unmask_due.delete(vector);
    if (coal_open.exists(vector)) coal_open[vector].delete();
    coal_due.delete(vector);
    if (coal_cfg.exists(vector)) coal_cfg[vector].cd = 1;
  endfunction

  function automatic void coal_clear_config();
    coal_cfg.delete();
  endfunction

  function automatic void coal_forget();
    coal_open.delete();
    coal_carry.delete();
    coal_due.delete();
    coal_pending.delete();
    coal_unmask_due.delete();
    recent_cycle.delete();
    recent_vector.delete();
  endfunction

  // ---------------------------------------------------------------------
  // end of test
  // ---------------------------------------------------------------------
  function automatic void final_check(bit expect_msix = 1);
    $display("model: checked at cycle %0d", cycle);
    foreach (commands[k])
    if (!commands[k].lost && !commands[k].reset_ok)
      fail($sformatf(
           "model: SQ %0d CID %0d (opcode %h) never completed",
           commands[k].sqid,
           commands[k].cid,
           commands[k].opcode
           ));
    if (expect_msix)
      foreach (irq_due[v])
      if (irq_due[v].size() != 0)
        fail($sformatf(
             "model: vector %0d has no message after %0d responses, the first at cycle %0d",
             v,
             irq_due[v].size(),
             irq_due[v][0].cycle
             ));
    foreach (b_wait[id])
    if (b_wait[id].size() != 0)
      fail($sformatf("model: %0d writes of ID %h without a response", b_wait[id].size(), id));
    if (expect_msix) coal_final_check();
  endfunction

  function automatic int open_writes();
    int count = aw_queue.size();
    foreach (b_wait[id]) count += b_wait[id].size();
    return count;
  endfunction

  function automatic bit idle();
    if (!coal_idle()) return 0;
    foreach (b_wait[id]) if (b_wait[id].size() != 0) return 0;
    foreach (irq_due[v]) if (irq_due[v].size() != 0) return 0;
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
    stat_msix_burst.report();
    if (stat_coal_thr.count > 0) stat_coal_thr.report();
    if (stat_coal_time.count > 0) stat_coal_time.report();
    $display("model: %0d CQE responses merged into an earlier message", msix_merged);
    if (bucket_reads_timed > 0)
      $display(
          "model: %0d CQE addresses of Reads that end in a bit bucket timed, %0d of them from the pass point; pass points %0d by a later data address and %0d after a quiet window",
          bucket_reads_timed,
          bucket_pass_bound,
          bucket_write_passes,
          bucket_quiet_passes
      );
    if (resets_taken > 0)
      $display(
          "model: %0d function resets, %0d transactions of a stopped function too late, %0d data write bursts after the bound",
          resets_taken,
          stop_faults,
          late_data_bursts
      );
  endfunction

endmodule
