// Virtual functions: traffic, doorbells, interrupts, arbitration, quotas and the function table

// VF n gets pairs and vectors from 32 + 4 (n - 1), so the PF keeps those below 32
localparam int VF_PAIRS = 4;
localparam int VF_FIRST_PAIR = 32;
localparam bit [31:0] VF_NAMESPACES = 32'h0000_000F;  // NSIDs 1 to 4
localparam bit [13:0] BAR_CAP = 14'h0000;

int vf_quota;

function automatic int vf_qbase(int vf);
  return VF_FIRST_PAIR + VF_PAIRS * (vf - 1);
endfunction

function automatic bit [63:0] func_event(bit [7:0] code, int func, int local_qid, bit cq,
                                         int value = 0);
  bit [63:0] ev = 0;
  ev[63:56] = code;
  ev[7:0] = local_qid[7:0];
  ev[8] = cq;
  ev[15:10] = func[5:0];
  if (code == EV_DB_VALUE) ev[31:16] = value[15:0];
  return ev;
endfunction

// events of one code, with the payload bits that the doorbell rules fix
function automatic int count_db_events(bit [63:0] ev);
  int count = 0;
  bit [63:0] mask = 64'hFF00_0000_0000_FDFF | ((ev[63:56] == EV_DB_VALUE) ? 64'hFFFF_0000 : 0);
  foreach (firmware.events[i]) if ((firmware.events[i] & mask) == (ev & mask)) count++;
  return count;
endfunction

task automatic bring_up_vf(int vf, int quota, bit [31:0] namespaces = VF_NAMESPACES,
                           int pairs = VF_PAIRS, int admin_entries = 16);
  firmware.set_function(vf, vf_qbase(vf), pairs, vf_qbase(vf), pairs, quota, namespaces, 1);
  host.enable(admin_entries, 0, 1, vf);
  expect_true(model.func_ready.exists(vf) && model.func_ready[vf], $sformatf(
              "sriov: the model refused the enable of VF %0d", vf));
endtask

// The quotas of the online functions sum to at most NUM_TAGS less both reserves.
task automatic sriov_boot(int vfs, bit [31:0] namespaces = VF_NAMESPACES);
  boot();
  vf_quota = (NUM_TAGS - 2 * TAG_RESERVE) / (vfs + 1);
  firmware.set_function_field(0, FW_FUNC_TAG_QUOTA, vf_quota);
  for (int vf = 1; vf <= vfs; vf++) bring_up_vf(vf, vf_quota, namespaces);
endtask

// a Read or Write the hardware does not execute, posted back by firmware
task automatic submit_to_firmware(nd_cmd c);
  host.submit(c, 0);
  c.to_firmware = 1;
  c.exp_status  = 15'h0001;
  c.partial_ok  = 1;
  unindex(c);
  host.ring_sq(c.local_sqid, c.func);
endtask

function automatic int reads_of(int source, int func);
  if (!host_mem.reads_by_source_func.exists(source)) return 0;
  return host_mem.reads_by_source_func[source].exists(
      func
  ) ? host_mem.reads_by_source_func[source][func] : 0;
endfunction

function automatic int writes_of(bit [7:0] id, int func);
  if (!host_mem.writes_by_id_func.exists(id)) return 0;
  return host_mem.writes_by_id_func[id].exists(func) ? host_mem.writes_by_id_func[id][func] : 0;
endfunction

// every host transaction of a function that served it, seen at the host port
// data is checked in each direction the function's commands moved it (NVM Reads write host
// memory, NVM Writes read it)
task automatic expect_func_traffic(string name, int func, bit nvm_reads = 1, bit nvm_writes = 1);
  expect_true(reads_of(RID_SRC_SQFETCH, func) > 0, $sformatf(
              "%s: no SQE fetch carried function %0d", name, func));
  expect_true(writes_of(WID_CQ, func) > 0, $sformatf(
              "%s: no CQE write carried function %0d", name, func));
  expect_true(writes_of(WID_IRQ, func) > 0, $sformatf(
              "%s: no MSI-X write carried function %0d", name, func));
  if (nvm_reads)
    expect_true(writes_of(WID_WDMA, func) > 0, $sformatf(
                "%s: no data write of a Read carried function %0d", name, func));
  if (nvm_writes)
    expect_true(reads_of(RID_SRC_RDMA, func) > 0, $sformatf(
                "%s: no data read of a Write carried function %0d", name, func));
endtask

task automatic expect_func_checked(string name);
  $display("%s: %0d host transactions checked for their function, %0d of VFs, %0d not known", name,
           model.func_checked, model.vf_transactions, model.func_unknown);
  expect_true(model.vf_transactions > 0, {name, ": no host transaction of a VF was checked"});
endtask

// ---------------------------------------------------------------------
// smoke
// ---------------------------------------------------------------------
// With NUM_VF = 0 the traffic of the release smoke test, every transaction of
// function 0, and function 1 decoding nothing. Otherwise the same traffic on
// the PF and on VF 1.
task automatic test_sriov_smoke();
  nd_cmd c[$];
  nd_cmd one;
  bit [31:0] value;
  int funcs = (NUM_VF > 0) ? 2 : 1;
  if (NUM_VF == 0) boot();
  else sriov_boot(1);
  for (int f = 0; f < funcs; f++) begin
    host.create_pair(1, 64, 64, 1, f);
    host.io(1, 8'h02, 64'h100 + 64 * f, 4096, 0, 1, one, f);
    host.wait_cmd(one);
    c.push_back(one);
    host.io(1, 8'h01, 64'h200 + 64 * f, 4096, 0, 1, one, f);
    host.wait_cmd(one);
    c.push_back(one);
  end
  settle();
  foreach (c[i])
    expect_true(c[i].got_status == 0, $sformatf(
                "sriov_smoke: function %0d CID %0d status %h", c[i].func, c[i].cid, c[i].got_status
                ));
  expect_true(model.cqes_checked >= 4 * funcs, "sriov_smoke: CQEs missing");
  expect_true(backend.h2d_bytes == 4096 * funcs, "sriov_smoke: back end took a wrong H2D length");
  for (int f = 0; f < funcs; f++) expect_func_traffic("sriov_smoke", f);
  foreach (host_mem.reads_by_func[f])
    expect_true(f < funcs, $sformatf("sriov_smoke: a host read carried function %0d", f));
  foreach (host_mem.writes_by_func[f])
    expect_true(f < funcs, $sformatf("sriov_smoke: a host write carried function %0d", f));
  if (NUM_VF > 0) begin
    host.bar_read(BAR_CAP, value, 1);
    expect_true(value == 32'h1401_FFFF, $sformatf("sriov_smoke: CAP of VF 1 reads %h", value));
    expect_func_checked("sriov_smoke");
  end

  // a function above NUM_VF decodes nothing and posts no event
  firmware.events.delete();
  host.bar_read(BAR_CAP, value, NUM_VF + 1);
  expect_true(value == 0, $sformatf("sriov_smoke: CAP of function %0d reads %h", NUM_VF + 1, value
              ));
  host.bar_write(BAR_DB_BASE, 1, NUM_VF + 1);
  host.bar_write(BAR_CC, 32'h0046_0001, NUM_VF + 1);
  host.bar_read(BAR_CC, value, NUM_VF + 1);
  expect_true(value == 0, $sformatf("sriov_smoke: CC of function %0d reads %h", NUM_VF + 1, value));
  wait_events();
  expect_true(
      firmware.events.size() == 0, $sformatf(
      "sriov_smoke: %0d events after accesses to function %0d", firmware.events.size(), NUM_VF + 1
      ));
  host.bar_read(BAR_CSTS, value);
  expect_true(value[CSTS_RDY_BIT] && !value[CSTS_CFS_BIT], $sformatf(
              "sriov_smoke: PF CSTS %h after accesses to function %0d", value, NUM_VF + 1));
endtask

// ---------------------------------------------------------------------
// mixed traffic
// ---------------------------------------------------------------------
// The PF and 8 VFs, each with three I/O pairs, run the random mix (PRP and
// SGL, Read, Write and Flush, back end errors) under back-pressure. Each VF
// also sends Identify on its admin SQ, Reads of a namespace that is not
// attached to it, and one Read whose data write fails.
task automatic test_sriov_mixed();
  localparam int VFS = 8;
  localparam int PER_QUEUE = 16;
  nd_cmd failing[$];
  max_cycles = 3_000_000;
  sriov_boot(VFS);
  for (int f = 0; f <= VFS; f++) for (int q = 1; q <= 3; q++) host.create_pair(q, 32, 32, 1, f);
  set_backpressure(80);
  traffic_stop = 0;
  for (int f = 0; f <= VFS; f++) begin
    for (int q = 1; q <= 3; q++)
    fork
      automatic int func = f;
      automatic int sqid = q;
      keep_depth(sqid, 4, OPC_ANY, 0, PER_QUEUE, 1, func);
    join_none
    fork
      automatic int func = f;
      begin
        nd_cmd c;
        repeat ($urandom_range(400, 20)) @(posedge clk);
        c = host.new_cmd(0, 8'h06, func);
        c.cdw10 = func;
        c.kind = DATA_IDENT;
        c.bytes = 4096;
        host.build_prp(c, 0);
        host.submit(c);
        host.wait_cmd(c);
        if (func != 0) begin
          c = host.new_cmd(1 + func % 3, 8'h02, func);
          host.build_rw(c, random_lba(), 2048, 0);
          c.nsid = 9;
          submit_to_firmware(c);
          host.wait_cmd(c);
          c = host.new_cmd(2, 8'h01, func);
          host.build_rw(c, random_lba(), 1024, 0);
          c.nsid = 5 + func % 20;
          submit_to_firmware(c);
          host.wait_cmd(c);
        end
        // the data page of this Read is left out of the pool, so no later
        // command can land on the failing range
        c = host.new_cmd(3, 8'h02, func);
        host.build_rw(c, random_lba(), 4096, 0);
        add_err_range(c.prp1, 4096, 0, 1);
        host.submit(c);
        void'(c.alloc.pop_front());
        failing.push_back(c);
        host.wait_cmd(c);
      end
    join_none
  end
  wait fork;
  set_backpressure(100);
  settle(400000);
  foreach (failing[i])
    expect_true(failing[i].got_status == 15'h0004, $sformatf(
                "sriov_mixed: function %0d Read on a failing page ended with %h",
                failing[i].func,
                failing[i].got_status
                ));
  for (int f = 0; f <= VFS; f++) begin
    expect_func_traffic("sriov_mixed", f);
    expect_true(firmware.admin_by_func.exists(f) && firmware.admin_by_func[f] >= 7, $sformatf(
                "sriov_mixed: firmware took %0d admin commands of function %0d",
                firmware.admin_by_func.exists(
                    f
                ) ? firmware.admin_by_func[f] : 0,
                f
                ));
  end
  for (int f = 1; f <= VFS; f++)
    expect_true(firmware.ns_missed.exists(f) && firmware.ns_missed[f] == 2, $sformatf(
                "sriov_mixed: VF %0d sent %0d commands of unattached namespaces to firmware, expected 2",
                f,
                firmware.ns_missed.exists(
                    f
                ) ? firmware.ns_missed[f] : 0
                ));
  expect_true(traffic_issued == (VFS + 1) * 3 * PER_QUEUE, $sformatf(
              "sriov_mixed: %0d commands issued", traffic_issued));
  expect_func_checked("sriov_mixed");
  err_ranges.delete();
endtask

// ---------------------------------------------------------------------
// doorbells that are dropped
// ---------------------------------------------------------------------
// VF 1 owns pairs 32 to 35 with I/O pairs 1 and 2, and the PF creates global
// pair 35, which lies in VF 1's range. VF 2 has its table entry and is not
// enabled. Each dropped doorbell posts one event with its function and local
// QID and changes nothing, so the queues keep working afterwards.
task automatic test_sriov_db_drop();
  nd_cmd c;
  int pf_pair = vf_qbase(1) + 3;
  bit [63:0] expected[$];
  sriov_boot(1);
  for (int q = 1; q <= 2; q++) host.create_pair(q, 16, 16, 1, 1);
  host.create_cq(pf_pair, 16, 5, 1);
  host.create_sq(pf_pair, 16, pf_pair);
  firmware.set_function(2, vf_qbase(2), VF_PAIRS, vf_qbase(2), VF_PAIRS, vf_quota, VF_NAMESPACES,
                        1);
  host.io(1, 8'h02, 64'h4000, 4096, 0, 1, c, 1);
  host.wait_cmd(c);
  wait_events();
  firmware.events.delete();

  // past QCOUNT, to the PF's pair, past the queue size
  host.bar_write(host.sq_doorbell(4), 1, 1);
  expected.push_back(func_event(EV_DB_REG, 1, 4, 0));
  host.bar_write(host.cq_doorbell(VF_PAIRS + 7), 0, 1);
  expected.push_back(func_event(EV_DB_REG, 1, VF_PAIRS + 7, 1));
  host.bar_write(host.sq_doorbell(3), 1, 1);
  expected.push_back(func_event(EV_DB_REG, 1, 3, 0));
  host.bar_write(host.cq_doorbell(3), 1, 1);
  expected.push_back(func_event(EV_DB_REG, 1, 3, 1));
  host.bar_write(host.sq_doorbell(2), 16, 1);
  expected.push_back(func_event(EV_DB_VALUE, 1, 2, 0, 16));
  host.bar_write(host.cq_doorbell(1), 9, 1);
  expected.push_back(func_event(EV_DB_VALUE, 1, 1, 1, 9));

  // VF 2 is not enabled
  host.bar_write(host.sq_doorbell(0), 1, 2);
  expected.push_back(func_event(EV_DB_REG, 2, 0, 0));
  host.bar_write(host.cq_doorbell(1), 0, 2);
  expected.push_back(func_event(EV_DB_REG, 2, 1, 1));

  // a function above NUM_VF posts nothing
  host.bar_write(host.sq_doorbell(0), 1, NUM_VF + 1);

  // the PF's own doorbell to pair 35 still commits, and the VF's does not
  // reach it: an SQE fetch of a slot the host never wrote fails the model
  wait_events(3000);
  foreach (expected[i])
    expect_true(
        count_db_events(expected[i]) == 1, $sformatf(
        "sriov_db_drop: %0d events %h, expected one", count_db_events(expected[i]), expected[i]));
  expect_true(firmware.events.size() == expected.size(), $sformatf(
              "sriov_db_drop: %0d events, expected %0d", firmware.events.size(), expected.size()));
  foreach (firmware.events[i]) $display("sriov_db_drop: event %h", firmware.events[i]);

  io_wait(pf_pair, 8'h02, 64'h5000, 4096, 0, c);
  host.io(1, 8'h02, 64'h6000, 2048, 0, 1, c, 1);
  host.wait_cmd(c);
  host.io(2, 8'h01, 64'h6100, 2048, 0, 1, c, 1);
  host.wait_cmd(c);
  settle();
  expect_func_traffic("sriov_db_drop", 1);
  expect_func_checked("sriov_db_drop");
endtask

// ---------------------------------------------------------------------
// MSI-X enable and function mask per function
// ---------------------------------------------------------------------
// VF 1 has MSI-X disabled, then VF 2 is masked, while the PF and the other
// VF keep signalling. The PBA of the held function shows the pending bit of
// its entry, and the enable or unmask sends the message.
task automatic test_sriov_msix();
  nd_cmd c;
  bit [31:0] pba;
  int held_before;
  sriov_boot(2);
  for (int f = 0; f <= 2; f++) host.create_pair(1, 16, 16, 1, f);
  repeat (200) @(posedge clk);
  for (int held = 1; held <= 2; held++) begin
    if (held == 1) set_func_msix_pins(1, 0, 0);
    else set_func_msix_pins(2, 1, 1);
    repeat (4) @(posedge clk);
    held_before = writes_of(WID_IRQ, held);
    for (int f = 0; f <= 2; f++) begin
      host.io(1, 8'h02, 64'h8000 + 64 * f + 256 * held, 1024, 0, 1, c, f);
      host.wait_cmd(c);
    end
    repeat (300) @(posedge clk);
    expect_true(writes_of(WID_IRQ, held) == held_before, $sformatf(
                "sriov_msix: function %0d sent a message while held", held));
    host.bar_read(BAR_PBA_BASE, pba, held);
    expect_true(pba[1] == 1, $sformatf(
                "sriov_msix: PBA of function %0d reads %h, entry 1 not pending", held, pba));
    host.bar_read(BAR_PBA_BASE + 4 * ((vf_qbase(held) + 1) / 32), pba, 0);
    expect_true(
        pba[(vf_qbase(held)+1)%32] == 0, $sformatf(
        "sriov_msix: the PF's PBA shows vector %0d of function %0d", vf_qbase(held) + 1, held));
    set_func_msix_pins(held, 1, 0);
    repeat (100) @(posedge clk);
    expect_true(writes_of(WID_IRQ, held) == held_before + 1, $sformatf(
                "sriov_msix: function %0d sent %0d messages after its release, expected 1",
                held,
                writes_of(
                    WID_IRQ, held
                ) - held_before
                ));
    host.bar_read(BAR_PBA_BASE, pba, held);
    expect_true(pba[1] == 0, $sformatf("sriov_msix: PBA of function %0d still %h", held, pba));
  end

  // the PF sees no table entry of a VF's vector
  host.bar_read(BAR_MSIX_BASE + 16 * (vf_qbase(1) + 1) + 8, pba, 0);
  expect_true(pba == 0, $sformatf("sriov_msix: the PF reads %h from a VF's entry", pba));
  settle();
  for (int f = 0; f <= 2; f++) expect_func_traffic("sriov_msix", f, 1, 0);
  expect_func_checked("sriov_msix");
endtask

// ---------------------------------------------------------------------
// a vector moved with its pending bit set (S5)
// ---------------------------------------------------------------------
// VF 1 masks its entry 3 (vector 35), a completion on its CQ 3 makes it
// pending, and the pair is deleted. Firmware then gives vector 35 to VF 2,
// which is disabled. The vector is masked and its pending bit cleared, so
// VF 2 sees nothing until it has written and unmasked the entry, and even
// then no message is owed. The model fails any message of the vector that
// has no completion of VF 2 behind it.
task automatic test_sriov_vector_move();
  nd_cmd c;
  bit [14:0] status;
  bit [31:0] value;
  int vector = vf_qbase(1) + 3;
  int irq_before;
  sriov_boot(1);
  host.create_cq(3, 16, 3, 1, 1);
  host.create_sq(3, 16, 3, 0, 1);
  host.bar_write(BAR_MSIX_BASE + 16 * 3 + 12, 1, 1);
  host.io(3, 8'h02, 64'h9000, 1024, 0, 1, c, 1);
  host.wait_cmd(c);
  repeat (100) @(posedge clk);
  host.bar_read(BAR_PBA_BASE, value, 1);
  expect_true(value[3] == 1, $sformatf(
              "sriov_vector_move: PBA of VF 1 reads %h before the move", value));
  host.delete_sq(3, status, 1);
  host.delete_cq(3, status, 1);
  cq_table[vf_qbase(1)+3].active = 0;

  // The reaper sees the CQE of the deletion in memory a few cycles ahead of its
  // message on VF 1's admin vector, so we let that message land before counting.
  repeat (100) @(posedge clk);
  irq_before = writes_of(WID_IRQ, 1) + writes_of(WID_IRQ, 2);

  firmware.write(FW_FUNC_REJECT, 1 << FW_FUNC_REJ_BIT);
  firmware.set_function(2, vf_qbase(2), VF_PAIRS, vector, 1, vf_quota, VF_NAMESPACES, 1);
  firmware.read(FW_FUNC_REJECT, value);
  expect_true(value[FW_FUNC_REJ_BIT] == 0, $sformatf(
              "sriov_vector_move: the move was refused, FW_FUNC_REJECT %h", value));
  expect_true(owner_of_vector(vector) == 2, "sriov_vector_move: vector not given to VF 2");
  host.bar_read(BAR_PBA_BASE, value, 1);
  expect_true(value[3] == 0, $sformatf(
              "sriov_vector_move: PBA of VF 1 reads %h after the move", value));
  host.bar_read(BAR_PBA_BASE, value, 2);
  expect_true(value == 0, $sformatf("sriov_vector_move: PBA of VF 2 reads %h after the move", value
              ));
  host.bar_read(BAR_MSIX_BASE + 12, value, 2);
  expect_true(value[0] == 1, "sriov_vector_move: the moved vector is not masked");
  repeat (500) @(posedge clk);

  // VF 2 writes and unmasks its entry: still no message
  host.enable(16, 0, 1, 2);
  repeat (500) @(posedge clk);
  expect_true(writes_of(WID_IRQ, 1) + writes_of(WID_IRQ, 2) == irq_before, $sformatf(
              "sriov_vector_move: %0d messages after the move with no completion of VF 2",
              writes_of(
                  WID_IRQ, 1
              ) + writes_of(
                  WID_IRQ, 2
              ) - irq_before
              ));
  host.create_pair(1, 16, 16, 1, 2);
  host.io(1, 8'h02, 64'h9100, 1024, 0, 1, c, 2);
  host.wait_cmd(c);
  settle();
  expect_func_traffic("sriov_vector_move", 2, 1, 0);
  expect_func_checked("sriov_vector_move");
endtask

// An SQ counts as ready for a fetch once the last beat of its previous fetch
// is SHARE_LAG cycles old, entries are left and an I/O fetch slot is open.
// Seen at the host port only, so the lag covers the fetch pipeline and the
// arbiter. A slot is taken as held from its read address until SHARE_LAG
// cycles after its last beat, and one slot stays reserved for admin.
localparam int SHARE_LAG = 12;
int unsigned share_watched;
int unsigned share_busy;
int unsigned share_missed;
bit share_stop;

task automatic share_idle_watch(int left_of[int]);
  int sq_of_id[int];
  u64 free_since[int];
  u64 slot_release[$];
  int io_slots = 0;
  int admin_slots = 0;
  bit slot_io[$];
  foreach (left_of[q]) free_since[q] = cycle;
  share_watched = 0;
  share_busy = 0;
  share_missed = 0;
  while (!share_stop) begin
    bit ready = 0;
    @(posedge clk);

    // fetch slots back after the lag
    while (slot_release.size() > 0 && slot_release[0] + SHARE_LAG < cycle) begin
      void'(slot_release.pop_front());
      if (slot_io.pop_front()) io_slots--;
      else admin_slots--;
    end

    if (host_rvalid && host_rready && host_rlast && host_rid[7:6] == RID_SRC_SQFETCH &&
        sq_of_id.exists(
            host_rid
        )) begin
      free_since[sq_of_id[host_rid]] = cycle;
      slot_release.push_back(cycle);
      slot_io.push_back(left_of.exists(sq_of_id[host_rid]));
    end
    if (host_arvalid && host_arready && host_arid[7:6] == RID_SRC_SQFETCH) begin
      int q = sq_of_fetch(host_araddr);
      sq_of_id[host_arid] = q;
      if (left_of.exists(q)) io_slots++;
      else admin_slots++;
      if (left_of.exists(q)) begin
        left_of[q] -= (host_arlen + 1) / 2;
        free_since[q] = '1;
        if (left_of[q] <= 0) break;
      end
    end
    if (io_slots + ((admin_slots > 0) ? admin_slots : 1) < FETCH_SLOTS)
      foreach (left_of[q]) if (free_since[q] != '1 && cycle > free_since[q] + SHARE_LAG) ready = 1;
    share_watched++;
    if (ready) share_busy++;
    if (ready && !host_arvalid) share_missed++;
  end
endtask

// ---------------------------------------------------------------------
// shares between functions
// ---------------------------------------------------------------------
// The PF and 7 VFs each fill one I/O SQ of 256 entries with Flushes, with
// AB = 0. Over the window until the first SQ runs dry every function gets
// 1/8 of the SQEs within 5%, and no cycle passes without an SQE read while
// an SQ is ready for a fetch. A VF
// Identify submitted with the SQs full is fetched before the next I/O SQE of
// that VF.
task automatic test_sriov_shares();
  localparam int FUNCS = 8;
  localparam int ENTRIES = 256;
  int submitted[int];
  int counts[int];
  int by_func[int];
  int total;
  int admin_pos = -1;
  nd_cmd ident;
  max_cycles = 2_000_000;
  sriov_boot(FUNCS - 1);
  set_feature(FID_ARBITRATION, 0);
  for (int f = 0; f < FUNCS; f++) begin
    host.create_cq(1, 1024, 1, 0, f);
    host.create_sq(1, ENTRIES, 1, 0, f);
  end
  backend.min_latency = 1;
  backend.max_latency = 2;
  for (int f = 0; f < FUNCS; f++) begin
    nd_cmd c;
    for (int i = 0; i < ENTRIES - 1; i++) begin
      c = host.new_cmd(1, 8'h00, f);
      host.build_rw(c, 0, 0, 0);
      host.submit(c, 0);
    end
    submitted[host.global_sq(f, 1)] = ENTRIES - 1;
  end
  clear_fetch_log();
  fetch_watch = 1;
  share_stop  = 0;
  for (int f = 0; f < FUNCS; f++) host.ring_sq(1, f);
  fork
    share_idle_watch(submitted);
  join_none
  repeat (300) @(posedge clk);
  ident = host.new_cmd(0, 8'h06, 3);
  ident.cdw10 = 1;
  ident.kind = DATA_IDENT;
  ident.bytes = 4096;
  host.build_prp(ident, 0);
  host.submit(ident);
  while (commands_open != 0) @(posedge clk);
  share_stop  = 1;
  fetch_watch = 0;
  window_counts(submitted, counts, total);
  foreach (counts[q]) by_func[sq_table[q].func] = counts[q];
  expect_true(total >= 1000, $sformatf("sriov_shares: window of %0d SQEs only", total));
  for (int f = 0; f < FUNCS; f++)
    check_share("sriov_shares", $sformatf("function %0d", f), by_func[f], total, 1.0 / FUNCS, 0.05);
  $display(
      "FIGURE sriov_shares: %0d cycles watched, %0d with an SQ free of fetches for %0d cycles, %0d of them without an SQE read address",
      share_watched, share_busy, SHARE_LAG, share_missed);
  expect_true(share_busy > 0, "sriov_shares: no cycle with an SQ ready for a fetch was seen");
  expect_true(share_missed == 0, $sformatf(
              "sriov_shares: %0d cycles without an SQE read while an SQ was ready", share_missed));
  foreach (fetch_order[i]) begin
    if (fetch_order[i] == host.global_sq(3, 0) && admin_pos < 0) admin_pos = i;
  end
  expect_true(admin_pos >= 0, "sriov_shares: the admin SQ of VF 3 was never fetched");
  for (int i = 0; i < admin_pos; i++)
    if (fetch_order[i] == host.global_sq(3, 1) && fetch_cycle[i] > ident.submit_cycle + 40)
      fail($sformatf(
           "sriov_shares: VF 3 I/O SQE read at %0d while its admin SQE waited from %0d",
           fetch_cycle[i],
           ident.submit_cycle
           ));
  settle(400000);
endtask

// ---------------------------------------------------------------------
// latency on a VF queue, and the PF's urgent SQ among every function
// ---------------------------------------------------------------------
task automatic test_sriov_latency();
  nd_cmd c;
  int vf_sq;
  int vfs;
  max_cycles = 3_000_000;
  sriov_boot(2);
  host.create_pair(1, 64, 64, 1, 1);
  vf_sq = host.global_sq(1, 1);
  repeat (200) @(posedge clk);
  model.watch_sq = vf_sq;
  model.stat_sqe_ar.clear();
  model.stat_cqe_aw.clear();
  model.stat_msix_aw.clear();
  for (int i = 0; i < 16; i++) begin
    host.io(1, (i % 4 == 3) ? 8'h01 : 8'h02, 64'h1000 + 64 * i, 512 * (1 + i % 8), 0, 1, c, 1);
    host.wait_cmd(c);
    repeat (200) @(posedge clk);
  end
  settle();
  $display("VF 1 idle figures:");
  model.report();
  expect_true(model.stat_sqe_ar.count == 16, $sformatf(
              "sriov_latency: %0d doorbells measured of 16", model.stat_sqe_ar.count));
  expect_true(model.stat_cqe_aw.count == 12, $sformatf(
              "sriov_latency: %0d CQE addresses measured of 12", model.stat_cqe_aw.count));
  expect_true(model.stat_msix_aw.count == 16, $sformatf(
              "sriov_latency: %0d MSI-X addresses measured of 16", model.stat_msix_aw.count));
  check_target(model.stat_sqe_ar);
  check_target(model.stat_cqe_aw);
  check_target(model.stat_msix_aw);

  // Every function with three pairs from pair 32 on, so that every pair of
  // the block rings, the PF's SQ 1 urgent. VF 1 and VF 2 are disabled first,
  // because their ranges change.
  host.bar_write(BAR_CC, 0);
  repeat (2000) @(posedge clk);
  forget_all();
  host.forget();
  host.enable(32, 1, 0);
  vfs = (NUM_IOQ + 1 - VF_FIRST_PAIR) / 3;
  if (vfs > NUM_VF) vfs = NUM_VF;
  firmware.set_function_field(0, FW_FUNC_TAG_QUOTA, NUM_TAGS - 2 * TAG_RESERVE - 24 * vfs);
  for (int f = 1; f <= vfs; f++) begin
    int base = VF_FIRST_PAIR + 3 * (f - 1);
    if (f <= 2) host.bar_write(BAR_CC, 0, f);
    firmware.set_function(f, base, 3, base, 3, 24, VF_NAMESPACES, 1);
    host.enable(16, 0, 1, f);
  end
  for (int q = 1; q < VF_FIRST_PAIR; q++) begin
    host.create_cq(q, 16, q, 1);
    host.create_sq(q, 16, q, (q == 1) ? QPRIO_URGENT : QPRIO_LOW);
  end
  for (int f = 1; f <= vfs; f++) for (int q = 1; q < 3; q++) host.create_pair(q, 16, 16, 1, f);
  host_mem.read_latency = 480;
  model.watch_sq = 1;
  model.stat_sqe_ar.clear();
  model.stat_sqe_ar.target = 24;
  for (int round = 0; round < 4; round++) begin
    for (int f = 0; f <= vfs; f++)
    for (int q = (f == 0) ? 2 : 1; q < ((f == 0) ? VF_FIRST_PAIR : 3); q++)
    for (int i = 0; i < 2; i++) begin
      c = host.new_cmd(q, 8'h02, f);
      host.build_rw(c, random_lba(), 512, 0);
      host.submit(c, 0);
    end
    for (int f = 0; f <= vfs; f++) begin
      c = host.new_cmd(0, 8'h09, f);
      host.submit(c, 0);
    end
    for (int f = 0; f <= vfs; f++)
    for (int q = (f == 0) ? 2 : 0; q < ((f == 0) ? VF_FIRST_PAIR : 3); q++) host.ring_sq(q, f);
    host.ring_sq(0);
    repeat (20) @(posedge clk);
    host.io(1, 8'h02, random_lba(), 512, 0, 1, c);
    host.wait_cmd(c);
  end
  settle(400000);
  $display("urgent figures with every function ringing:");
  model.report();
  expect_true(model.stat_sqe_ar.count == 4, "sriov_latency: urgent fetches not all measured");
  if (model.stat_sqe_ar.max_value > 24)
    fail($sformatf(
         "target missed: urgent SQE AR %0d cycles after its doorbell with every function ringing, target 24",
         model.stat_sqe_ar.max_value
         ));
  expect_func_checked("sriov_latency");
endtask

// ---------------------------------------------------------------------
// a VF withholding its CQ head
// ---------------------------------------------------------------------
// VF 1's CQ of 2 entries takes the completions of its three SQs while the
// host writes no head doorbell, and the PF runs 4 KiB Reads on 16 queues at
// depth 32 with the host at 1 us. VF 1 parks at its quota, the PF keeps
// 13.8 GB/s, and once the head is released every VF command completes.
task automatic test_sriov_cq_withheld();
  localparam int VF_COMMANDS = 200;
  localparam int QUOTA = 64;
  nd_cmd vf_cmds[$];
  u64 start_cycle;
  u64 start_written;
  int unsigned start_cqes;
  real written;
  int cq;
  max_cycles = 3_000_000;
  host_mem.read_latency = 480;
  host_mem.write_latency = 480;
  host_mem.log_writes = 0;
  boot();
  firmware.set_function_field(0, FW_FUNC_TAG_QUOTA, NUM_TAGS - 2 * TAG_RESERVE - QUOTA);
  bring_up_vf(1, QUOTA);
  create_io_queues(16, 64, 64);
  host.create_cq(1, 2, 1, 1, 1);
  for (int q = 1; q <= 3; q++) host.create_sq(q, 128, 1, 0, 1);
  cq = host.global_cq(1, 1);
  host.cq_withhold[cq] = 1;
  for (int i = 0; i < VF_COMMANDS; i++) begin
    nd_cmd c = host.new_cmd(1 + i % 3, (i % 2) ? 8'h01 : 8'h02, 1);
    host.build_rw(c, random_lba(), 512, 0);
    host.submit(c, 0);
    vf_cmds.push_back(c);
    if (i % 3 == 2 || i == VF_COMMANDS - 1) for (int q = 1; q <= 3; q++) host.ring_sq(q, 1);
  end
  traffic_stop = 0;
  queues_at_depth = 0;
  for (int q = 1; q <= io_queues; q++)
  fork
    automatic int sqid = q;
    feed_queue(sqid, 32, 8'h02, 4096, SHAPE_PRP);
  join_none
  wait (queues_at_depth == io_queues);
  start_cycle = cycle;
  start_written = model.data_write_bytes;
  start_cqes = model.cqes_checked;
  while (model.cqes_checked - start_cqes < 1000) @(posedge clk);
  written = real'(model.data_write_bytes - start_written) * 0.48 / real'(cycle - start_cycle);
  $display(
      "FIGURE sriov_cq_withheld: PF 4 KiB reads %0.2f GB/s of host writes over %0d cycles while VF 1 withholds its CQ head (target 13.8)",
      written, cycle - start_cycle);
  if (written < 13.8) fail($sformatf("target missed: PF 4 KiB reads at %0.2f GB/s", written));
  begin
    int open = 0;
    foreach (vf_cmds[i]) if (!vf_cmds[i].reaped) open++;
    $display("sriov_cq_withheld: %0d of %0d VF commands open with the head withheld", open,
             VF_COMMANDS);
    expect_true(open >= VF_COMMANDS - 2, "sriov_cq_withheld: VF completions passed a full CQ");
  end
  traffic_stop = 1;
  wait fork;
  host.cq_withhold[cq] = 0;
  foreach (vf_cmds[i]) host.wait_cmd(vf_cmds[i], 2_000_000);
  settle(400000);
  expect_func_checked("sriov_cq_withheld");
endtask

// ---------------------------------------------------------------------
// namespaces per function
// ---------------------------------------------------------------------
// VF 1 has NSIDs 1 to 4. A Read of NSID 6 goes to firmware. NSID 2 is then
// detached in mid-traffic while firmware holds an AER of VF 1, and the
// barrier bit sets only after the commands that were in the back end at the
// write have ended. Every later command of VF 1 to NSID 2 goes to firmware.
task automatic test_sriov_ns_detach();
  nd_cmd c;
  nd_cmd older[$];
  nd_cmd newer[$];
  nd_cmd aer;
  bit [31:0] barrier;
  int missed;
  sriov_boot(1);
  host.create_pair(1, 16, 16, 1);
  host.create_pair(1, 64, 64, 1, 1);
  host.create_pair(2, 64, 64, 1, 1);
  aer = host.new_cmd(0, 8'h0C, 1);
  host.submit(aer);
  c = host.new_cmd(1, 8'h02, 1);
  host.build_rw(c, 64'hA000, 4096, 0);
  c.nsid = 6;
  submit_to_firmware(c);
  host.wait_cmd(c);
  expect_true(firmware.ns_missed[1] == 1, "sriov_ns_detach: NSID 6 of VF 1 not sent to firmware");
  while (firmware.aer_held.size() != 1) @(posedge clk);

  // slow back end, so the detach meets commands in flight
  backend.min_latency = 2000;
  backend.max_latency = 3000;
  for (int i = 0; i < 24; i++) begin
    c = host.new_cmd(1 + i % 2, (i % 3 == 0) ? 8'h01 : 8'h02, 1);
    host.build_rw(c, 64'hB000 + 64 * i, 2048, 0);
    c.nsid = 2;
    host.submit(c);
    older.push_back(c);
  end
  // every older command fetched and decoded before the detach
  foreach (older[i])
    while (sq_table[older[i].sqid].slot_state[older[i].sq_slot] == 1) @(posedge clk);
  repeat (50) @(posedge clk);
  missed = firmware.ns_missed[1];
  firmware.set_function_field(1, FW_FUNC_NS_ATTACH, VF_NAMESPACES & ~32'h2);
  firmware.read(FW_FUNC_BARRIER_LO, barrier);
  expect_true(barrier[1] == 0, "sriov_ns_detach: barrier of VF 1 set at the detach");
  do begin
    int open = 0;
    repeat (50) @(posedge clk);
    firmware.read(FW_FUNC_BARRIER_LO, barrier);
    foreach (older[i]) if (!older[i].cqe_seen) open++;
    if (barrier[1] && open > 0)
      fail($sformatf(
           "sriov_ns_detach: barrier of VF 1 set at %0d with %0d older commands open", cycle, open
           ));
  end while (!barrier[1] && cycle < max_cycles - 1000);
  expect_true(barrier[1], "sriov_ns_detach: barrier of VF 1 never set, the held AER kept it");
  expect_true(firmware.aer_held.size() == 1, "sriov_ns_detach: AER no longer held");
  backend.min_latency = 20;
  backend.max_latency = 200;
  for (int i = 0; i < 8; i++) begin
    c = host.new_cmd(1 + i % 2, (i % 2) ? 8'h01 : 8'h02, 1);
    host.build_rw(c, 64'hC000 + 64 * i, 1024, 0);
    c.nsid = 2;
    submit_to_firmware(c);
    newer.push_back(c);
  end
  foreach (newer[i]) host.wait_cmd(newer[i]);
  expect_true(firmware.ns_missed[1] == missed + 8, $sformatf(
              "sriov_ns_detach: %0d Reads and Writes of the detached NSID reached firmware of 8",
              firmware.ns_missed[1] - missed
              ));
  io_wait(1, 8'h02, 64'hD000, 4096, 0, c);
  host.io(1, 8'h02, 64'hD100, 4096, 0, 1, c, 1);
  host.wait_cmd(c);
  expect_true(c.got_status == 0, "sriov_ns_detach: attached NSID 1 of VF 1 failed");
  firmware.post(firmware.aer_held.pop_front(), 15'h0000);
  host.wait_cmd(aer);
  settle();
  expect_func_checked("sriov_ns_detach");
endtask

// ---------------------------------------------------------------------
// function table writes
// ---------------------------------------------------------------------
// Ranges and ONLINE of an enabled VF, an entry above NUM_VF, QBASE = 0 and
// VBASE = 0 are refused and flagged with the function and offset. TAG_QUOTA
// and NS_ATTACH are taken at any time.
task automatic test_sriov_table_write();
  bit [31:0] value;
  int rejects = 0;
  struct {
    int func;
    bit [15:0] offset;
    bit [31:0] data;
  } writes[$];
  nd_cmd c;
  sriov_boot(1);
  host.create_pair(1, 16, 16, 1, 1);
  writes.push_back('{1, FW_FUNC_QUEUES, vf_qbase(1) + 1 | (2 << 8)});
  writes.push_back('{1, FW_FUNC_VECTORS, vf_qbase(1) | (2 << 8)});
  writes.push_back('{1, FW_FUNC_ONLINE, 0});
  writes.push_back('{NUM_VF + 1, FW_FUNC_TAG_QUOTA, 8});
  writes.push_back('{2, FW_FUNC_QUEUES, 0 | (4 << 8)});
  writes.push_back('{2, FW_FUNC_VECTORS, 0 | (4 << 8)});
  foreach (writes[i]) begin
    firmware.write(FW_FUNC_REJECT, 1 << FW_FUNC_REJ_BIT);
    firmware.set_function_field(writes[i].func, writes[i].offset, writes[i].data);
    firmware.read(FW_FUNC_REJECT, value);
    expect_true(
        value[FW_FUNC_REJ_BIT] && value[13:8] == writes[i].func[5:0] &&
                    value[23:16] == writes[i].offset[7:0],
        $sformatf(
        "sriov_table_write: write %h of function %0d offset %h, FW_FUNC_REJECT %h",
        writes[i].data,
        writes[i].func,
        writes[i].offset,
        value
        ));
    rejects++;
  end
  expect_true(model.func_rejects == rejects, $sformatf(
              "sriov_table_write: the model refused %0d writes of %0d", model.func_rejects, rejects
              ));
  firmware.write(FW_FUNC_REJECT, 1 << FW_FUNC_REJ_BIT);
  firmware.write(FW_FUNC_SEL, 1);
  firmware.read(FW_FUNC_QUEUES, value);
  expect_true(value == (vf_qbase(1) | (VF_PAIRS << 8)), $sformatf(
              "sriov_table_write: QUEUES of VF 1 reads %h after refused writes", value));
  firmware.read(FW_FUNC_ONLINE, value);
  expect_true(value[0] == 1, "sriov_table_write: ONLINE of VF 1 cleared while enabled");
  firmware.set_function_field(1, FW_FUNC_TAG_QUOTA, vf_quota - 4);
  firmware.set_function_field(1, FW_FUNC_NS_ATTACH, VF_NAMESPACES);
  firmware.read(FW_FUNC_REJECT, value);
  expect_true(value[FW_FUNC_REJ_BIT] == 0, "sriov_table_write: TAG_QUOTA or NS_ATTACH refused");
  firmware.write(FW_FUNC_SEL, NUM_VF + 1);
  firmware.read(FW_FUNC_QUEUES, value);
  expect_true(value == 0, $sformatf("sriov_table_write: entry %0d reads %h", NUM_VF + 1, value));

  // the VF still works on its ranges
  host.io(1, 8'h02, 64'hE000, 4096, 0, 1, c, 1);
  host.wait_cmd(c);
  settle();
  expect_func_traffic("sriov_table_write", 1, 1, 0);
endtask

// ---------------------------------------------------------------------
// range guard (S6)
// ---------------------------------------------------------------------
// A VF enabled on a pair that a PF queue uses fails with CFS and leaves the
// PF queue alone. A vector range that would take a vector bound to a CQ is
// refused. The failing VF clears CFS with CC.EN = 0 and is enabled on a
// free range.
task automatic test_sriov_range_guard();
  nd_cmd c;
  bit [31:0] value;
  int pf_pair = vf_qbase(1);
  u64 admin_base = host.alloc_queue_memory(4096);
  sriov_boot(0);
  host.create_pair(pf_pair, 16, 16);
  firmware.set_function(1, pf_pair, VF_PAIRS, vf_qbase(2), VF_PAIRS, vf_quota, VF_NAMESPACES, 1);

  // the enable is written by hand, because the PF's pair keeps the records of pair 32
  host.bar_write(BAR_AQA, 15 | (15 << AQA_ACQS_LSB), 1);
  host.bar_write(BAR_ASQ_LO, admin_base[31:0], 1);
  host.bar_write(BAR_ASQ_HI, admin_base[63:32], 1);
  host.bar_write(BAR_ACQ_LO, admin_base[31:0] + 2048, 1);
  host.bar_write(BAR_ACQ_HI, admin_base[63:32], 1);
  host.bar_write(
      BAR_CC,
      (1 << CC_EN_BIT) | (CC_IOSQES_VAL << CC_IOSQES_LSB) | (CC_IOCQES_VAL << CC_IOCQES_LSB), 1);
  repeat (200) @(posedge clk);
  host.bar_read(BAR_CSTS, value, 1);
  expect_true(!value[CSTS_RDY_BIT] && value[CSTS_CFS_BIT], $sformatf(
              "sriov_range_guard: VF 1 enabled on the PF's pair %0d, CSTS %h", pf_pair, value));
  expect_true(!model.func_ready[1], "sriov_range_guard: the model took the enable");
  io_wait(pf_pair, 8'h02, 64'hF000, 4096, 0, c);
  expect_true(c.got_status == 0, "sriov_range_guard: the PF's pair was disturbed");

  // the PF's CQ signals on vector pf_pair, which VF 2 may not take
  firmware.write(FW_FUNC_REJECT, 1 << FW_FUNC_REJ_BIT);
  firmware.set_function(2, vf_qbase(2), VF_PAIRS, pf_pair, VF_PAIRS, vf_quota, VF_NAMESPACES, 1);
  firmware.read(FW_FUNC_REJECT, value);
  expect_true(value[FW_FUNC_REJ_BIT] && value[13:8] == 2 && value[23:16] == FW_FUNC_VECTORS[7:0],
              $sformatf(
              "sriov_range_guard: vector range over a bound vector, FW_FUNC_REJECT %h", value));
  expect_true(owner_of_vector(pf_pair) == 0, "sriov_range_guard: the model moved a bound vector");

  // CFS of VF 1 clears with CC.EN = 0, and a free range enables
  host.bar_write(BAR_CC, 0, 1);
  host.bar_read(BAR_CSTS, value, 1);
  expect_true(value[CSTS_CFS_BIT] == 0, $sformatf("sriov_range_guard: CSTS of VF 1 %h", value));
  firmware.set_function(1, vf_qbase(3), VF_PAIRS, vf_qbase(3), VF_PAIRS, vf_quota, VF_NAMESPACES,
                        1);
  host.enable(16, 0, 1, 1);
  host.create_pair(1, 16, 16, 1, 1);
  host.io(1, 8'h01, 64'hF100, 4096, 0, 1, c, 1);
  host.wait_cmd(c);
  settle();
  expect_func_traffic("sriov_range_guard", 1, 0, 1);
endtask

// ---------------------------------------------------------------------
// VF enable written again (S7, S26)
// ---------------------------------------------------------------------
// VF 1 writes CC.EN 1, 0 and 1 with commands in flight behind a slow back
// end. The 0 is a controller reset of the VF, so its open commands may end
// without a CQE and RDY stays 1 until the reset ends. The 1 written during
// the reset is kept and enables the VF again afterwards, with its admin pair
// loaded afresh, and the VF then runs commands on new pairs.
task automatic test_sriov_vf_reload();
  localparam string NAME = "sriov_vf_reload";
  nd_cmd c[$];
  nd_cmd one;
  bit [31:0] value;
  u64 ended;
  int polls;
  bit cfs;
  sriov_boot(1);
  host.create_pair(1, 32, 32, 1, 1);
  backend.min_latency = 1000;
  backend.max_latency = 1500;
  for (int i = 0; i < 12; i++) begin
    host.io(1, (i % 2) ? 8'h01 : 8'h02, 64'h1_0000 + 64 * i, 2048, 0, 1, one, 1);
    c.push_back(one);
  end
  one = host.new_cmd(0, 8'h09, 1);
  host.submit(one);
  c.push_back(one);
  repeat (100) @(posedge clk);

  host.bar_write(BAR_CC, host.cc_values[1] & ~32'h1, 1);
  @(posedge clk);
  #0.2 expect_true(func_stopped(1), {NAME, ": the model took no reset of VF 1"});
  host.bar_read(BAR_CSTS, value, 1);
  expect_true(
      value[CSTS_RDY_BIT] == model.func_ready[1], $sformatf(
      "%s: VF 1 CSTS %h after CC.EN = 0, the model has RDY %0d", NAME, value, model.func_ready[1]));
  host.bar_write(BAR_CC, host.cc_values[1], 1);

  // the reset ends, and the kept enable loads the admin pair afresh
  wait_reset_end(1, NAME, ended);
  expect_true(model.func_ready.exists(1) && model.func_ready[1], {
              NAME, ": the model did not serve the kept enable"});
  foreach (c[i])
    expect_true(
        c[i].cqe_seen || c[i].reset_ok, $sformatf(
        "%s: SQ %0d CID %0d neither completed nor open at the stop", NAME, c[i].sqid, c[i].cid));
  void'(drop_function(1, NAME));
  host.track_admin(1, host.admin_sq_base[1], host.admin_cq_base[1], host.admin_size[1]);
  polls = 0;
  do begin
    repeat (8) @(posedge clk);
    host.bar_read(BAR_CSTS, value, 1);
    polls++;
  end while (!value[CSTS_RDY_BIT] && !value[CSTS_CFS_BIT] && polls < 500);
  cfs = model.func_cfs.exists(1) && model.func_cfs[1];
  expect_true(value[CSTS_RDY_BIT] == model.func_ready[1] && value[CSTS_CFS_BIT] == cfs, $sformatf(
              "%s: VF 1 CSTS %h after its reset, the model has RDY %0d CFS %0d",
              NAME,
              value,
              model.func_ready[1],
              cfs
              ));

  backend.min_latency = 20;
  backend.max_latency = 200;
  host.create_pair(1, 32, 32, 1, 1);
  for (int i = 0; i < 40; i++) begin
    host.io(1, 8'h02, 64'h1_1000 + 64 * i, 512, 0, 1, one, 1);
    host.wait_cmd(one);
  end
  settle();
  expect_func_traffic(NAME, 1);
endtask

// ---------------------------------------------------------------------
// admin opcodes of a VF (S8)
// ---------------------------------------------------------------------
// Opcodes 00h, 01h and 02h on VF 1's admin SQ go to firmware, never to the
// back end, and carry local SQID 0.
task automatic test_sriov_vf_admin();
  nd_cmd c;
  bit [14:0] status;
  int commands_before;
  int admin_before;
  sriov_boot(1);
  host.create_pair(1, 16, 16, 1, 1);
  host.create_pair(2, 16, 16, 1, 1);
  commands_before = backend.commands_seen;
  admin_before = firmware.admin_by_func[1];
  host.delete_sq(2, status, 1);
  expect_true(status == 0, $sformatf("sriov_vf_admin: Delete I/O SQ status %h", status));
  host.create_sq(2, 16, 2, 0, 1);
  c = host.new_cmd(0, 8'h02, 1);
  c.cdw10 = 32'h0001_0001;
  host.submit(c, 0);
  c.exp_status = 15'h0001;
  host.ring_sq(0, 1);
  host.wait_cmd(c);
  expect_true(backend.commands_seen == commands_before, $sformatf(
              "sriov_vf_admin: %0d admin commands of VF 1 reached the back end",
              backend.commands_seen - commands_before
              ));
  expect_true(firmware.admin_by_func[1] == admin_before + 3, $sformatf(
              "sriov_vf_admin: firmware took %0d admin commands of VF 1, expected 3",
              firmware.admin_by_func[1] - admin_before
              ));
  host.io(2, 8'h02, 64'h2_0000, 4096, 0, 1, c, 1);
  host.wait_cmd(c);
  settle();
  expect_func_traffic("sriov_vf_admin", 1, 1, 0);
endtask

// ---------------------------------------------------------------------
// the PF's urgent SQ at its quota (S11)
// ---------------------------------------------------------------------
// The PF's normal SQs hold the PF at its quota less 2R behind a slow back
// end, and its urgent SQ is still fetched within 24 cycles of the doorbell.
task automatic test_sriov_urgent_quota();
  localparam int QUOTA = 64;
  nd_cmd c;
  int held;
  bit [31:0] value;
  max_cycles = 1_000_000;
  boot();
  host.bar_write(BAR_CC, 0);
  repeat (400) @(posedge clk);
  forget_all();
  host.forget();
  host.enable(32, 1, 0);
  firmware.set_function_field(0, FW_FUNC_TAG_QUOTA, QUOTA);
  firmware.read(FW_FUNC_TAG_QUOTA, value);
  expect_true(value == QUOTA, $sformatf("sriov_urgent_quota: TAG_QUOTA of the PF reads %0d", value
              ));
  host.create_cq(1, 64, 1, 1);
  host.create_sq(1, 64, 1, QPRIO_URGENT);
  for (int q = 2; q <= 5; q++) begin
    host.create_cq(q, 64, q, 1);
    host.create_sq(q, 64, q, QPRIO_LOW);
  end
  backend.min_latency = 20000;
  backend.max_latency = 20000;
  for (int q = 2; q <= 5; q++)
    for (int i = 0; i < 40; i++) begin
      c = host.new_cmd(q, 8'h02);
      host.build_rw(c, random_lba(), 512, 0);
      host.submit(c, 0);
    end
  for (int q = 2; q <= 5; q++) host.ring_sq(q);
  repeat (3000) @(posedge clk);
  held = backend.commands_seen - backend.dones_sent;
  $display("sriov_urgent_quota: %0d normal commands held at the back end, room %0d", held,
           QUOTA - 2 * TAG_RESERVE);
  expect_true(held == QUOTA - 2 * TAG_RESERVE, $sformatf(
              "sriov_urgent_quota: the PF holds %0d normal commands, its room is %0d",
              held,
              QUOTA - 2 * TAG_RESERVE
              ));
  model.watch_sq = 1;
  model.stat_sqe_ar.clear();
  model.stat_sqe_ar.target = 24;
  for (int i = 0; i < 4; i++) begin
    host.io(1, 8'h02, random_lba(), 512, 0, 1, c);
    repeat (200) @(posedge clk);
  end
  $display("urgent figures with the PF at its quota:");
  model.report();
  expect_true(model.stat_sqe_ar.count == 4, $sformatf(
              "sriov_urgent_quota: %0d urgent fetches measured of 4", model.stat_sqe_ar.count));
  if (model.stat_sqe_ar.max_value > 24)
    fail($sformatf(
         "target missed: urgent SQE AR %0d cycles after its doorbell with the PF at its quota",
         model.stat_sqe_ar.max_value
         ));
  backend.min_latency = 20;
  backend.max_latency = 200;
  settle(400000);
endtask

// ---------------------------------------------------------------------
// host errors set the CFS of one function (S14)
// ---------------------------------------------------------------------
// An SQE fetch of VF 1 and a CQE write of VF 2 fail. CFS is set for exactly
// that function, each event carries it, and the PF and VF 3 keep running.
task automatic test_sriov_host_err();
  nd_cmd c;
  nd_cmd lost;
  bit [31:0] value;
  u64 slot_addr;
  sriov_boot(3);
  for (int f = 0; f <= 3; f++) host.create_pair(1, 16, 16, 1, f);

  // VF 1: the SQE read of its next slot fails
  slot_addr = sq_table[host.global_sq(1, 1)].base + 64 * host.sq_tail[host.global_sq(1, 1)];
  add_err_range(slot_addr, 64, 1, 0, 2'b10, 1);
  lost = host.new_cmd(1, 8'h02, 1);
  host.build_rw(lost, 64'h3_0000, 512, 0);
  host.submit(lost);
  lost.lost = 1;
  commands_open--;

  // VF 2: the CQE write of its next command fails
  host_mem.fail_write_id  = WID_CQ;
  host_mem.fail_write_nth = host_mem.writes_seen_by_id[WID_CQ] + 1;
  host.io(1, 8'h01, 64'h3_1000, 512, 0, 1, c, 2);
  repeat (3000) @(posedge clk);
  host_mem.fail_write_nth = 0;
  expect_true(c.cqe_seen && !c.reaped, "sriov_host_err: the failing CQE of VF 2 was not written");
  c.lost = 1;
  commands_open--;
  wait_events();
  for (int f = 0; f <= 3; f++) begin
    host.bar_read(BAR_CSTS, value, f);
    expect_true(value[CSTS_CFS_BIT] == (f == 1 || f == 2), $sformatf(
                "sriov_host_err: CSTS of function %0d is %h", f, value));
  end
  expect_true(has_event(EV_SQ_FETCH_ERR, 56'hFC00, 56'(1) << 10),
              "sriov_host_err: no SQE fetch error event of VF 1");
  expect_true(has_event(EV_CQE_WR_ERR, 56'hFC00, 56'(2) << 10),
              "sriov_host_err: no CQE write error event of VF 2");
  foreach (firmware.events[i])
    if (firmware.events[i][63:56] == EV_SQ_FETCH_ERR || firmware.events[i][63:56] == EV_CQE_WR_ERR)
      expect_true(firmware.events[i][15:10] inside {1, 2}, $sformatf(
                  "sriov_host_err: error event %h names function %0d",
                  firmware.events[i],
                  firmware.events[i][15:10]
                  ));
  err_ranges.delete();
  io_wait(1, 8'h02, 64'h3_2000, 4096, 0, c);
  host.io(1, 8'h01, 64'h3_3000, 4096, 0, 1, c, 3);
  host.wait_cmd(c);
  expect_true(c.got_status == 0, "sriov_host_err: VF 3 stopped");
  settle();
  expect_func_checked("sriov_host_err");
endtask

task automatic run_sriov_test(string name, output bit found);
  found = 1;
  case (name)
    "sriov_smoke": test_sriov_smoke();
    "sriov_mixed": test_sriov_mixed();
    "sriov_db_drop": test_sriov_db_drop();
    "sriov_msix": test_sriov_msix();
    "sriov_vector_move": test_sriov_vector_move();
    "sriov_shares": test_sriov_shares();
    "sriov_latency": test_sriov_latency();
    "sriov_cq_withheld": test_sriov_cq_withheld();
    "sriov_ns_detach": test_sriov_ns_detach();
    "sriov_table_write": test_sriov_table_write();
    "sriov_range_guard": test_sriov_range_guard();
    "sriov_vf_reload": test_sriov_vf_reload();
    "sriov_vf_admin": test_sriov_vf_admin();
    "sriov_urgent_quota": test_sriov_urgent_quota();
    "sriov_host_err": test_sriov_host_err();
    default: found = 0;
  endcase
endtask
