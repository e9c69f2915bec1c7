// Top-level tests, included in tb

localparam bit [7:0] OPC_ANY = 8'hFF;
localparam bit [14:0] ST_MEDIA_READ = 15'h0281;  // SCT 2, Unrecovered Read Error
localparam bit [14:0] ST_MEDIA_WRITE_DNR = 15'h4280;  // DNR, SCT 2, Write Fault

bit traffic_stop;
int unsigned traffic_issued;
int unsigned io_queues;

function automatic int unsigned random_bytes(int unsigned max_blocks = 16);
  return 512 * $urandom_range(max_blocks, 1);
endfunction

function automatic int unsigned random_offset();
  case ($urandom_range(
      3, 0
  ))
    0: return 0;
    1: return 4 * $urandom_range(1023, 0);
    2: return 512 * $urandom_range(7, 0);
    default: return 4096 - 4 * $urandom_range(16, 1);
  endcase
endfunction

function automatic u64 random_lba();
  return u64'($urandom()) << 3;
endfunction

function automatic void sgl_desc(u64 at, u64 addr, int unsigned len, bit [3:0] dtype);
  mem_wr64(at, addr);
  mem_wr64(at + 8, {dtype, 4'h0, 24'h0, 32'(len)});
endfunction

// a Last Segment of dword-aligned data blocks, with a bit bucket now and then
function automatic void build_random_sgl(nd_cmd c, u64 slba, int unsigned bytes);
  u64 list = host.alloc_page();
  int unsigned left = bytes;
  int count = 0;
  c.slba  = slba;
  c.bytes = bytes;
  c.nlb   = bytes / 512 - 1;
  c.kind  = (c.opcode == 8'h02) ? DATA_READ : DATA_WRITE;
  c.psdt  = 2'b01;
  c.alloc.push_back(list);
  while (left > 0 && count < 200) begin
    u64 page = host.alloc_page();
    int unsigned start = 4 * $urandom_range(511, 0);
    int unsigned room = 4096 - start;
    int unsigned piece = 4 * $urandom_range(room / 4, 1);
    c.alloc.push_back(page);
    if (piece > left) piece = left;
    if ($urandom_range(7, 0) == 0) begin
      sgl_desc(list + 16 * count, 0, 4 * $urandom_range(64, 1), 4'h1);
      count++;
    end
    sgl_desc(list + 16 * count, page + start, piece, 4'h0);
    count++;
    left -= piece;
  end
  c.prp1 = list;
  c.prp2 = {4'h3, 4'h0, 24'h0, 32'(16 * count)};
endfunction

// keep a queue at a given depth until told to stop
task automatic keep_depth(int sqid, int depth, bit [7:0] opcode, int unsigned bytes,
                          int unsigned max_count, bit random_shape = 0, int func = 0);
  nd_cmd inflight[$];
  int unsigned issued = 0;
  while (!traffic_stop && issued < max_count) begin
    for (int i = inflight.size() - 1; i >= 0; i--) if (inflight[i].reaped) inflight.delete(i);
    if (inflight.size() < depth) begin
      nd_cmd c;
      bit [7:0] op = opcode;
      int unsigned size = bytes;
      int unsigned offset = 0;
      if (op == OPC_ANY) op = ($urandom_range(9, 0) == 0) ? 8'h00 : $urandom_range(2, 1);
      if (random_shape) begin
        size   = random_bytes(32);
        offset = random_offset();
      end
      c = host.new_cmd(sqid, op, func);
      if (random_shape && op != 8'h00 && $urandom_range(3, 0) == 0)
        build_random_sgl(c, random_lba(), size);
      else host.build_rw(c, random_lba(), size, offset);
      if (random_shape && $urandom_range(19, 0) == 0) begin
        be_status_by_lba[c.slba] = (op == 8'h02) ? ST_MEDIA_READ : ST_MEDIA_WRITE_DNR;
      end
      host.submit(c);
      inflight.push_back(c);
      issued++;
      traffic_issued++;
    end else begin
      @(posedge clk);
    end
  end
endtask

task automatic create_io_queues(int count, int sq_entries, int cq_entries);
  io_queues = (count < NUM_IOQ) ? count : NUM_IOQ;
  for (int q = 1; q <= io_queues; q++) host.create_pair(q, sq_entries, cq_entries);
endtask

task automatic io_wait(int sqid, bit [7:0] opcode, u64 slba, int unsigned bytes,
                       int unsigned offset, output nd_cmd c);
  host.io(sqid, opcode, slba, bytes, offset, 1, c);
  host.wait_cmd(c);
endtask

task automatic wait_events(int cycles = 1500);
  repeat (cycles) @(posedge clk);
endtask

// the sideband levels, told to the model in the same cycle
function automatic void set_msix_pins(bit enable, bit function_mask);
  sideband.set_all(enable, function_mask);
  model.set_sideband(enable, function_mask);
endfunction

function automatic void set_func_msix_pins(int func, bit enable, bit function_mask);
  sideband.set_function(func, enable, function_mask);
  model.set_func_sideband(func, enable, function_mask);
endfunction

function automatic void check_target(nd_stat stat);
  if (stat.count > 0 && stat.max_value > stat.target)
    fail($sformatf(
         "target missed: %s max %0d cycles, target %0d", stat.name, stat.max_value, stat.target));
endfunction

// ---------------------------------------------------------------------
// main path
// ---------------------------------------------------------------------
task automatic test_smoke();
  nd_cmd read_cmd;
  nd_cmd write_cmd;
  boot();
  host.create_pair(1, 64, 64);
  io_wait(1, 8'h02, 64'h100, 4096, 0, read_cmd);
  io_wait(1, 8'h01, 64'h200, 4096, 0, write_cmd);
  settle();
  expect_true(read_cmd.got_status == 0 && write_cmd.got_status == 0, "smoke: I/O status");
  expect_true(model.msix_checked >= 4, "smoke: fewer MSI-X messages than completions");
  expect_true(backend.h2d_bytes == 4096, "smoke: back end took a wrong H2D length");
endtask

task automatic test_identify();
  nd_cmd c;
  boot();
  c = host.new_cmd(0, 8'h06);
  c.cdw10 = 1;
  c.kind = DATA_IDENT;
  c.bytes = 4096;
  host.build_prp(c, 0);
  host.submit(c);
  host.wait_cmd(c);
  settle();
  expect_true(model.data_bytes_checked == 4096, "identify: data not written in full");
endtask

task automatic test_latency();
  nd_cmd c;
  boot();
  host.create_pair(1, 64, 64);
  repeat (200) @(posedge clk);
  model.stat_sqe_ar.clear();
  model.stat_cqe_aw.clear();
  model.stat_msix_aw.clear();
  for (int i = 0; i < 16; i++) begin
    io_wait(1, (i % 4 == 3) ? 8'h01 : 8'h02, 64'h1000 + 64 * i, 512 * (1 + i % 8), 0, c);
    repeat (200) @(posedge clk);
  end
  settle();
  $display("idle figures:");
  model.report();

  // every doorbell and MSI-X, and the CQE of each of the 12 Reads, measured
  expect_true(model.stat_sqe_ar.count == 16, $sformatf(
              "latency: %0d doorbells measured of 16", model.stat_sqe_ar.count));
  expect_true(model.stat_cqe_aw.count == 12, $sformatf(
              "latency: %0d CQE addresses measured of 12", model.stat_cqe_aw.count));
  expect_true(model.stat_msix_aw.count == 16, $sformatf(
              "latency: %0d MSI-X addresses measured of 16", model.stat_msix_aw.count));
  check_target(model.stat_sqe_ar);
  check_target(model.stat_cqe_aw);
  check_target(model.stat_msix_aw);
endtask

task automatic test_latency_load();
  boot();
  create_io_queues(4, 64, 64);
  traffic_stop = 0;
  for (int q = 1; q <= io_queues; q++)
  fork
    automatic int sqid = q;
    keep_depth(sqid, 8, (sqid % 2) ? 8'h02 : 8'h01, 4096, 1 << 30);
  join_none
  repeat (3000) @(posedge clk);
  model.stat_cqe_aw.clear();
  model.stat_msix_aw.clear();
  repeat (8000) @(posedge clk);
  traffic_stop = 1;
  wait fork;
  settle();
  $display("figures under traffic:");
  model.report();
  check_target(model.stat_cqe_aw);
  check_target(model.stat_msix_aw);
endtask

// Read, Write and Flush of 512 B to 8 KiB with PRP1 offsets, PRP2 pages and back end status
task automatic test_rw_prp();
  int unsigned sizes[] = '{512, 1024, 2048, 4096, 6144, 8192};
  int unsigned offsets[] = '{0, 4, 512, 3584, 4092};
  nd_cmd c;
  u64 lba = 64'h20000;
  boot();
  host.create_pair(1, 32, 32);
  foreach (sizes[s])
    foreach (offsets[o]) begin
      io_wait(1, 8'h02, lba, sizes[s], offsets[o], c);
      io_wait(1, 8'h01, lba + 64, sizes[s], offsets[o], c);
      lba += 128;
    end
  io_wait(1, 8'h00, 0, 0, 0, c);
  be_status_by_lba[64'h7_0000] = ST_MEDIA_READ;
  be_status_by_lba[64'h7_1000] = ST_MEDIA_WRITE_DNR;
  be_status_by_lba[64'h7_2000] = 15'h0006;
  io_wait(1, 8'h02, 64'h7_0000, 4096, 0, c);
  expect_true(c.got_status == ST_MEDIA_READ, "rw_prp: back end status of a Read");
  io_wait(1, 8'h01, 64'h7_1000, 8192, 256, c);
  expect_true(c.got_status == ST_MEDIA_WRITE_DNR, "rw_prp: back end status of a Write");
  c = host.new_cmd(1, 8'h00);
  host.build_rw(c, 64'h7_2000, 0, 0);
  host.submit(c);
  host.wait_cmd(c);
  expect_true(c.got_status == 15'h0006, "rw_prp: back end status of a Flush");
  settle();
endtask

task automatic set_backpressure(int unsigned pct);
  host_mem.ar_ready_pct = pct;
  host_mem.aw_ready_pct = pct;
  host_mem.w_ready_pct  = pct;
  host_mem.r_valid_pct  = pct;
  host_mem.b_valid_pct  = pct;
  backend.cmd_ready_pct = pct;
  backend.h2d_ready_pct = pct;
  backend.d2h_valid_pct = pct;
endtask

task automatic test_random(bit known = 0, bit abort_race = 0);
  random_run(known, 0, abort_race);
endtask

// ---------------------------------------------------------------------
// errors
// ---------------------------------------------------------------------
task automatic test_data_slverr();
  nd_cmd c;
  boot();
  host.create_pair(1, 16, 16);
  // Read: the write of its second page fails
  c = host.new_cmd(1, 8'h02);
  host.build_rw(c, 64'h3000, 8192, 0);
  add_err_range(c.prp2, 4096, 0, 1);
  host.submit(c);
  host.wait_cmd(c);
  expect_true(c.got_status == 15'h0004, "data_slverr: Read status");
  // Write: the read of its first page fails
  c = host.new_cmd(1, 8'h01);
  host.build_rw(c, 64'h3100, 8192, 0);
  add_err_range(c.prp1, 4096, 1, 0);
  host.submit(c);
  host.wait_cmd(c);
  expect_true(c.got_status == 15'h0004, "data_slverr: Write status");
  err_ranges.delete();
  // Read: the first of its many data bursts fails, counted by transaction
  host_mem.fail_write_id = WID_WDMA;
  host_mem.fail_write_nth = host_mem.writes_seen_by_id[WID_WDMA] + 1;
  c = host.new_cmd(1, 8'h02);
  host.build_rw(c, 64'h3180, 16384, 0);
  host.submit(c);
  c.exp_status = 15'h0004;
  c.partial_ok = 1;
  host.wait_cmd(c);
  expect_true(c.got_status == 15'h0004, "data_slverr: Read whose first burst fails");
  host_mem.fail_write_nth = 0;
  io_wait(1, 8'h02, 64'h3200, 4096, 0, c);
  io_wait(1, 8'h01, 64'h3300, 4096, 0, c);
  settle();
  expect_true(backend.h2d_cut_count >= 1, "data_slverr: Write packet not cut with TUSER");
  wait_events();
  expect_true(has_event(EV_CMD_ERR, 0, 0), "data_slverr: no command error event");
endtask

task automatic test_prp_misaligned();
  nd_cmd c;
  boot();
  host.create_pair(1, 16, 16);
  io_wait(1, 8'h02, 64'h4000, 4096, 2, c);
  expect_true(c.got_status == 15'h0013, "prp_misaligned: Read status");
  wait_events();
  expect_true(has_event(EV_CMD_ERR, 56'h7F_FFFF_FFFF_0000, {15'h0013, 16'(c.cid), 8'd1, 16'h0}),
              "prp_misaligned: no command error event with SQID, CID and status");
  io_wait(1, 8'h01, 64'h4100, 2048, 4097 - 4096, c);
  expect_true(c.got_status == 15'h0013, "prp_misaligned: Write status");
  io_wait(1, 8'h02, 64'h4200, 4096, 4, c);
  settle();
endtask

task automatic test_prp_list_chain();
  nd_cmd c;
  boot();
  host.create_pair(1, 16, 16);
  c = host.new_cmd(1, 8'h02);
  host.build_rw(c, 64'h5000, 16384, 512, 3);
  host.submit(c);
  host.wait_cmd(c);
  c = host.new_cmd(1, 8'h01);
  host.build_rw(c, 64'h5100, 16384, 512, 3);
  host.submit(c);
  host.wait_cmd(c);
  c = host.new_cmd(1, 8'h02);
  host.build_rw(c, 64'h5200, 32768, 68, 2);
  host.submit(c);
  host.wait_cmd(c);
  settle();
endtask

task automatic test_prp_list_slverr();
  nd_cmd c;
  boot();
  host.create_pair(1, 16, 16);
  c = host.new_cmd(1, 8'h02);
  host.build_rw(c, 64'h6000, 16384, 0);
  add_err_range(c.prp2 & ~u64'(4095), 4096, 1, 0);
  host.submit(c);
  host.wait_cmd(c);
  expect_true(c.got_status == 15'h0004, "prp_list_slverr: Read status");
  // Write: the list fetch answers DECERR
  c = host.new_cmd(1, 8'h01);
  host.build_rw(c, 64'h6100, 16384, 0);
  add_err_range(c.prp2 & ~u64'(4095), 4096, 1, 0, 2'b11);
  host.submit(c);
  host.wait_cmd(c);
  expect_true(c.got_status == 15'h0004, "prp_list_slverr: Write status");
  err_ranges.delete();
  io_wait(1, 8'h02, 64'h6200, 16384, 0, c);
  settle();
endtask

task automatic test_db_past_size();
  nd_cmd c;
  boot();
  host.create_pair(1, 16, 16);
  host.bar_write(host.sq_doorbell(1), 20);
  host.bar_write(host.sq_doorbell(1), 16);
  host.bar_write(host.cq_doorbell(1), 16);
  host.bar_write(host.sq_doorbell(NUM_IOQ + 1), 1);
  wait_events();
  expect_true(has_event(EV_DB_VALUE, 32'hFFFF_01FF, (20 << 16) | 1),
              "db_past_size: no event for SQ tail 20");
  expect_true(has_event(EV_DB_VALUE, 32'hFFFF_01FF, (16 << 16) | 1),
              "db_past_size: no event for SQ tail 16");
  expect_true(has_event(EV_DB_VALUE, 32'hFFFF_01FF, (16 << 16) | 256 | 1),
              "db_past_size: no event for CQ head 16");
  expect_true(has_event(EV_DB_REG, 32'h1FF, (NUM_IOQ + 1) & 8'hFF),
              "db_past_size: no event for a queue that does not exist");
  for (int i = 0; i < 20; i++) io_wait(1, 8'h02, 64'h8000 + 8 * i, 512, 0, c);
  settle();
endtask

task automatic test_sqe_fetch_err();
  nd_cmd c;
  bit [31:0] csts;
  boot();
  host.create_pair(1, 16, 16);
  add_err_range(sq_table[1].base, 16 * 64, 1, 0);
  host.io(1, 8'h02, 64'h9000, 4096, 0, 1, c);
  c.lost = 1;
  wait_events();
  host.bar_read(BAR_CSTS, csts);
  expect_true(csts[CSTS_CFS_BIT], "sqe_fetch_err: CSTS.CFS not set");
  expect_true(model.sq_fetch_errors > 0, "sqe_fetch_err: the failing fetch was not seen");
  expect_true(has_event(EV_SQ_FETCH_ERR, 32'hFF, 1), "sqe_fetch_err: no fetch error event");
  expect_true(!c.cqe_seen, "sqe_fetch_err: dropped SQE completed");
  err_ranges.delete();
endtask

// ---------------------------------------------------------------------
// resets
// ---------------------------------------------------------------------
task automatic test_reset_traffic();
  nd_cmd c;
  bit [31:0] value;
  boot();
  create_io_queues(2, 32, 32);
  traffic_stop = 0;
  fork
    begin
      fork
        keep_depth(1, 8, OPC_ANY, 4096, 1000);
        keep_depth(io_queues, 8, OPC_ANY, 2048, 1000);
      join_none
      repeat (4000) @(posedge clk);
      rst_n = 0;
      disable fork;
    end
  join
  traffic_stop = 1;
  forget_all();
  host.free_pages.delete();
  repeat (5) @(posedge clk);
  fork
    host.bar.write_at_release(BAR_AQA, 32'h000F_0007);
    firmware.bus.write_at_release(FW_ARB, 32'h0102_0305);
    begin
      @(negedge clk);
      rst_n = 1;
    end
  join
  host.bar_read(BAR_AQA, value);
  expect_true(value == 32'h000F_0007, "reset_traffic: BAR0 write in the first cycle lost");
  firmware.read(FW_ARB, value);
  expect_true(value == 32'h0102_0305, "reset_traffic: firmware write in the first cycle lost");
  wait (firmware.configured);
  host.enable();
  host.create_pair(1, 32, 32);
  for (int i = 0; i < 16; i++) io_wait(1, (i % 2) ? 8'h01 : 8'h02, 64'hA000 + 16 * i, 4096, 0, c);
  settle();
endtask

task automatic test_cc_disable();
  nd_cmd c;
  bit [31:0] csts;
  int unsigned target = (NUM_TAGS < 1024) ? NUM_TAGS : 1024;
  int unsigned per_queue;
  int polls = 0;
  host_mem.read_latency = 480;
  host_mem.write_latency = 480;
  backend.hold = 1;
  max_cycles = 700000;
  boot();
  create_io_queues(16, 80, 128);
  per_queue = (target + io_queues - 1) / io_queues;
  for (int q = 1; q <= io_queues; q++) begin
    for (int i = 0; i < per_queue && i < 79; i++) begin
      c = host.new_cmd(q, (i % 4 == 0) ? 8'h01 : 8'h02);
      host.build_rw(c, random_lba(), (i % 4 == 0) ? 4096 : 512, 0);
      host.submit(c, 0);
    end
    host.ring_sq(q);
  end
  polls = 0;
  while (backend.open_count() < target - 2 * TAG_RESERVE && polls < 100000) begin
    @(posedge clk);
    polls++;
  end
  $display("cc_disable: %0d commands at the back end, %0d open, %0d host reads open",
           backend.commands_seen, backend.open_count(), host_mem.reads.size());
  polls = 0;
  foreach (commands[k]) commands[k].lost = 1;
  host.reaper_on = 0;
  host.bar_write(BAR_CC, host.cc_value & ~32'h1);
  model.cqe_forbidden_after = cycle + 16;
  model.forget_interrupts();
  repeat (2000) @(posedge clk);
  backend.hold = 0;
  do begin
    repeat (64) @(posedge clk);
    host.bar_read(BAR_CSTS, csts);
    polls++;
  end while (csts[CSTS_RDY_BIT] && polls < 8000);
  expect_true(!csts[CSTS_RDY_BIT], "cc_disable: CSTS.RDY still set");
  expect_true(backend.open_count() == 0, "cc_disable: RDY cleared with back end tags open");
  expect_true(host_mem.reads.size() == 0 && host_mem.aw_queue.size() == 0,
              "cc_disable: RDY cleared with host transactions open");
  model.cqe_forbidden_after = '1;
  forget_all();
  host.forget();
  host.reaper_on = 1;
  host_mem.read_latency = 20;
  host_mem.write_latency = 20;
  host.enable(32, 0, 0);
  host.create_pair(1, 16, 16);
  for (int i = 0; i < 8; i++) io_wait(1, (i % 2) ? 8'h01 : 8'h02, 64'hB000 + 16 * i, 4096, 0, c);
  settle();
endtask

task automatic test_shutdown_aer();
  nd_cmd aer;
  nd_cmd c;
  bit [31:0] csts;
  int polls = 0;
  boot();
  host.create_pair(1, 16, 16);
  aer = host.new_cmd(0, 8'h0C);
  host.submit(aer);
  aer.lost = 1;
  for (int i = 0; i < 8; i++) io_wait(1, 8'h02, 64'hC000 + 8 * i, 4096, 0, c);
  repeat (500) @(posedge clk);
  host.bar_write(BAR_CC, host.cc_value | (2'b01 << CC_SHN_LSB));
  do begin
    repeat (32) @(posedge clk);
    host.bar_read(BAR_CSTS, csts);
    polls++;
  end while (csts[CSTS_SHST_LSB+:2] != SHST_DONE && polls < 2000);
  expect_true(
      csts[CSTS_SHST_LSB+:2] == SHST_DONE, $sformatf(
      "shutdown_aer: SHST %b with an Asynchronous Event Request pending", csts[CSTS_SHST_LSB+:2]));
  expect_true(firmware.shn_requests > 0, "shutdown_aer: firmware saw no shutdown request");
  // the controller reset releases the request, its completion is discarded
  host.bar_write(BAR_CC, 0);
  polls = 0;
  do begin
    repeat (32) @(posedge clk);
    host.bar_read(BAR_CSTS, csts);
    polls++;
  end while (csts[CSTS_RDY_BIT] && polls < 2000);
  expect_true(!csts[CSTS_RDY_BIT], "shutdown_aer: RDY still set after EN cleared");
  expect_true(!aer.cqe_seen, "shutdown_aer: the released request was completed");
  expect_true(firmware.aer_held.size() == 0, "shutdown_aer: firmware still holds the request");
endtask

task automatic test_qdel_overflow();
  nd_cmd c;
  bit [14:0] status;
  logic [13:0] addrs[$];
  logic [31:0] datas[$];
  int other;
  boot();
  create_io_queues(2, 32, 32);
  other = io_queues;
  backend.min_latency = 400;
  backend.max_latency = 1500;
  firmware.drain_events_enabled = 0;
  if (other != 1) begin
    for (int i = 0; i < 12; i++) begin
      c = host.new_cmd(1, 8'h02);
      host.build_rw(c, 64'hD000 + 8 * i, 2048, 0);
      c.abort_ok = 1;
      host.submit(c);
    end
  end
  for (int i = 0; i < 40; i++) begin
    addrs.push_back(host.sq_doorbell(NUM_IOQ + 1 + (i % 100)));
    datas.push_back(1);
  end
  host.bar.write_burst(addrs, datas);
  repeat (200) @(posedge clk);
  if (other != 1) begin
    host.delete_sq(1, status);
    expect_true(status == 0, "qdel_overflow: Delete I/O SQ status");
    host.delete_cq(1, status);
    expect_true(status == 0, "qdel_overflow: Delete I/O CQ status");
  end else begin
    host.delete_sq(1, status);
    expect_true(status == 0, "qdel_overflow: Delete I/O SQ status");
  end
  expect_true(firmware.deletions_done >= 1, "qdel_overflow: no deletion done seen");
  firmware.drain_events_enabled = 1;
  wait_events();
  expect_true(firmware.event_overflow, "qdel_overflow: event overflow bit not set");
  backend.min_latency = 4;
  backend.max_latency = 60;
  if (other != 1) io_wait(other, 8'h02, 64'hD800, 4096, 0, c);
  settle();
endtask

// SQ deletion and CC.EN clear while a grant waits at the fetch unit and
// fetches of the same SQ wait for the host read address channel. Both
// drains must wait for them and end once they are gone.
bit drain_watch;
bit drain_stop_seen;
bit drain_grant_at_stop;
bit drain_fetch_at_stop;
bit drain_end_seen;
bit drain_busy_at_end;
int unsigned drain_late_fetches;

`ifdef ND_GATE_LEVEL
// The drain watch reads the unit ports inside nd_top, which a netlist does
// not keep, so the drain tests run on the RTL only.
task automatic watch_drain(bit deletion, int qid);
  $fatal(1, "watch_drain: needs the units of nd_top, not available on a netlist");
endtask
`else
task automatic watch_drain(bit deletion, int qid);
  drain_stop_seen = 0;
  drain_end_seen = 0;
  drain_late_fetches = 0;
  while (drain_watch) begin
    @(posedge clk);
    #0.1;
    if (!drain_stop_seen && (deletion ? (dut.ctl_qdis_valid && !dut.ctl_qdis_cq &&
        dut.ctl_qdis_qid == qid) : dut.ctl_abort_all)) begin
      drain_stop_seen = 1;
      drain_grant_at_stop = deletion ? dut.u_sqarb.mask_q[qid] : (dut.u_sqarb.mask_q != 0);
      drain_fetch_at_stop = dut.u_sqfetch.ar_queue_valid;
    end
    if (drain_stop_seen && !drain_end_seen && (deletion ? (dut.ctl_qdel_done_valid &&
        !dut.ctl_qdel_done_cq) : dut.ctl_clear)) begin
      drain_end_seen = 1;
      drain_busy_at_end = deletion ? (dut.u_sqarb.mask_q[qid] || !dut.tags_qidle[qid]) :
          ((dut.u_sqarb.mask_q != 0) || dut.u_sqfetch.ar_queue_valid);
    end
    if (deletion && drain_end_seen && dut.u_sqfetch.sqfetch_cnt_inc_valid &&
        dut.u_sqfetch.sqfetch_cnt_inc_qid == qid)
      drain_late_fetches++;
  end
endtask
`endif

// a grant of SQ 1 waiting behind full fetch read slots
`ifdef ND_GATE_LEVEL
task automatic hold_fetches_of_sq1(string name);
  $fatal(1, "hold_fetches_of_sq1: needs the units of nd_top, not available on a netlist");
endtask
`else
task automatic hold_fetches_of_sq1(string name);
  nd_cmd c;
  int polls = 0;
  host_mem.ar_ready_pct = 0;
  for (int i = 0; i < 120; i++) begin
    c = host.new_cmd(1, 8'h02);
    host.build_rw(c, 64'hE000 + 8 * i, 512, 0);
    c.abort_ok = 1;
    host.submit(c, 0);
  end
  host.ring_sq(1);
  while (!(dut.u_sqarb.sqarb_gnt_valid && !dut.u_sqarb.sqarb_gnt_ready &&
           dut.u_sqarb.sqarb_gnt_qid == 1) && polls < 4000) begin
    @(posedge clk);
    polls++;
  end
  expect_true(polls < 4000, {name, ": no grant of SQ 1 waiting at the fetch unit"});
endtask
`endif

task automatic test_drain_in_flight();
  bit [31:0] status;
  bit [31:0] csts;
  nd_cmd c;
  int polls;

  // deletion, asked for by firmware while the host read channel is held
  boot();
  host.create_pair(1, 128, 128);
  hold_fetches_of_sq1("drain_in_flight");
  drain_watch = 1;
  fork
    watch_drain(1, 1);
  join_none
  firmware.write(FW_QDEL_REQ, 32'd1);
  repeat (300) @(posedge clk);
  expect_true(drain_stop_seen, "drain_in_flight: SQ 1 never stopped");
  expect_true(drain_grant_at_stop && drain_fetch_at_stop, $sformatf(
              "drain_in_flight: grant %0d and fetch %0d in flight at the SQ stop",
              drain_grant_at_stop,
              drain_fetch_at_stop
              ));
  expect_true(!drain_end_seen, "drain_in_flight: SQ deletion done with its fetches held");
  host_mem.ar_ready_pct = 100;
  polls = 0;
  do begin
    repeat (16) @(posedge clk);
    firmware.read(FW_QDEL_STATUS, status);
    polls++;
  end while (!status[FW_QDEL_DONE_BIT] && polls < 2000);
  expect_true(status[FW_QDEL_DONE_BIT] && status[FW_QDEL_DONE_QID_LSB+:8] == 1, $sformatf(
              "drain_in_flight: deletion status %h", status));
  firmware.write(FW_QDEL_STATUS, 1 << FW_QDEL_DONE_BIT);
  expect_true(drain_end_seen && !drain_busy_at_end,
              "drain_in_flight: SQ deletion ended with a grant or command left");
  repeat (2000) @(posedge clk);
  drain_watch = 0;
  expect_true(drain_late_fetches == 0, $sformatf(
              "drain_in_flight: %0d fetches of SQ 1 after its deletion", drain_late_fetches));

  // The fetched commands end with 08h, the rest of the ring is never read.
  foreach (commands[k]) commands[k].lost = 1;
  forget_all();
  host.forget();
  repeat (20) @(posedge clk);

  // controller reset with the same grant and fetches held
  boot();
  host.create_pair(1, 128, 128);
  hold_fetches_of_sq1("drain_in_flight");
  drain_watch = 1;
  fork
    watch_drain(0, 1);
  join_none
  foreach (commands[k]) commands[k].lost = 1;
  host.reaper_on = 0;
  model.cqe_forbidden_after = cycle + 16;
  model.forget_interrupts();
  host.bar_write(BAR_CC, host.cc_value & ~32'h1);
  repeat (300) @(posedge clk);
  expect_true(drain_stop_seen, "drain_in_flight: controller reset never started");
  expect_true(drain_grant_at_stop && drain_fetch_at_stop, $sformatf(
              "drain_in_flight: grant %0d and fetch %0d in flight at CC.EN clear",
              drain_grant_at_stop,
              drain_fetch_at_stop
              ));
  expect_true(!drain_end_seen, "drain_in_flight: controller reset ended with fetches held");
  host_mem.ar_ready_pct = 100;
  polls = 0;
  do begin
    repeat (64) @(posedge clk);
    host.bar_read(BAR_CSTS, csts);
    polls++;
  end while (csts[CSTS_RDY_BIT] && polls < 4000);
  expect_true(!csts[CSTS_RDY_BIT], "drain_in_flight: CSTS.RDY still set");
  expect_true(drain_end_seen && !drain_busy_at_end,
              "drain_in_flight: controller reset ended with a grant or fetch left");
  drain_watch = 0;
  model.cqe_forbidden_after = '1;
  forget_all();
  host.forget();
  host.reaper_on = 1;
  host.enable(32, 0, 0);
  host.create_pair(1, 16, 16);
  for (int i = 0; i < 8; i++) io_wait(1, (i % 2) ? 8'h01 : 8'h02, 64'hF000 + 16 * i, 4096, 0, c);
  settle();
endtask

// ---------------------------------------------------------------------
// SGL
// ---------------------------------------------------------------------

task automatic sgl_cmd(bit [7:0] opcode, u64 slba, int unsigned bytes, nd_cmd c);
  c.slba  = slba;
  c.bytes = bytes;
  c.nlb   = bytes / 512 - 1;
  c.kind  = (opcode == 8'h02) ? DATA_READ : DATA_WRITE;
  c.psdt  = 2'b01;
endtask

task automatic test_sgl_bucket();
  nd_cmd c;
  u64 list;
  u64 first;
  u64 second;
  boot();
  host.create_pair(1, 16, 16);
  // Write: data 2 KiB, bucket 512 B, data 2 KiB, the bucket counts as 0
  c = host.new_cmd(1, 8'h01);
  sgl_cmd(8'h01, 64'hE000, 4096, c);
  list = host.alloc_page();
  first = host.alloc_page();
  second = host.alloc_page();
  c.alloc = '{list, first, second};
  sgl_desc(list, first, 2048, 4'h0);
  sgl_desc(list + 16, 0, 512, 4'h1);
  sgl_desc(list + 32, second + 256, 2048, 4'h0);
  c.prp1 = list;
  c.prp2 = {4'h3, 4'h0, 24'h0, 32'd48};
  host.submit(c);
  host.wait_cmd(c);
  expect_true(c.got_status == 0, "sgl_bucket: Write with a bit bucket failed");
  // Read: the bucket swallows 512 bytes
  c = host.new_cmd(1, 8'h02);
  sgl_cmd(8'h02, 64'hE100, 4608, c);
  list = host.alloc_page();
  first = host.alloc_page();
  second = host.alloc_page();
  c.alloc = '{list, first, second};
  sgl_desc(list, first + 64, 2048, 4'h0);
  sgl_desc(list + 16, 0, 512, 4'h1);
  sgl_desc(list + 32, second, 2048, 4'h0);
  c.prp1 = list;
  c.prp2 = {4'h3, 4'h0, 24'h0, 32'd48};
  host.submit(c);
  host.wait_cmd(c);
  // a single data block in the SQE
  c = host.new_cmd(1, 8'h02);
  sgl_cmd(8'h02, 64'hE200, 4096, c);
  first   = host.alloc_page();
  c.alloc = '{first};
  c.prp1  = first;
  c.prp2  = {4'h0, 4'h0, 24'h0, 32'd4096};
  host.submit(c);
  host.wait_cmd(c);
  settle();
endtask

// ---------------------------------------------------------------------
// queue behaviour
// ---------------------------------------------------------------------
task automatic test_sq_reuse();
  nd_cmd c;
  host_mem.read_latency = 480;
  host_mem.ar_ready_pct = 40;
  boot();
  host.create_pair(1, 8, 64);
  for (int i = 0; i < 120; i++) begin
    host.io(1, (i % 3 == 0) ? 8'h01 : 8'h02, 64'hF000 + 8 * i, 512, 0, 1, c);
  end
  settle(400000);
  expect_true(commands_done >= 120, "sq_reuse: not every command completed");
endtask

task automatic test_cq_shared();
  nd_cmd c;
  int unsigned total = 200;
  int unsigned stable = 0;
  int unsigned last_dones = 0;
  int sqs = (NUM_IOQ >= 3) ? 3 : 1;
  max_cycles = 800000;
  boot();
  host.create_cq(1, 2, 1, 1);
  for (int q = 1; q <= sqs; q++) host.create_sq(q, 256, 1);
  host.cq_withhold[1] = 1;
  for (int i = 0; i < total; i++) begin
    host.io(1 + (i % sqs), 8'h02, 64'h1_0000 + 8 * i, 512, 0, 1, c);
  end
  while (stable < 3000) begin
    @(posedge clk);
    if (backend.dones_sent != last_dones) stable = 0;
    else stable++;
    last_dones = backend.dones_sent;
  end
  $display("cq_shared: %0d commands reached the back end while head doorbells were withheld",
           backend.commands_seen);
  expect_true(cq_table[1].tail <= 1 && model.cqes_checked > 0,
              "cq_shared: more CQEs than the 2-entry CQ can hold");
  expect_true(backend.commands_seen >= ((NUM_TAGS < total) ? NUM_TAGS / 2 : total),
              "cq_shared: the back end stopped before the tags ran out");
  // admin keeps its reserved tag while I/O completions are parked
  c = host.new_cmd(0, 8'h09);
  host.submit(c);
  host.wait_cmd(c, 20000);
  expect_true(c.reaped, "cq_shared: admin command stuck behind parked I/O completions");
  host.cq_withhold[1] = 0;
  settle(400000);
  expect_true(commands_done >= total, "cq_shared: not every command completed");
endtask

// The 2-entry CQ of cq_shared with its head doorbell withheld in stretches of
// 100 to 600 cycles and let go for 1 to 40 cycles at a time, through 200
// completions, so parked completions drain a slot at a time between doorbells
task automatic test_cq_shared_stretches();
  nd_cmd c;
  int unsigned total = 200;
  int unsigned stretches = 0;
  int unsigned done_base;
  int unsigned cqe_base;
  int unsigned be_base;
  int max_parked = 0;
  int sqs = (NUM_IOQ >= 3) ? 3 : 1;
  max_cycles = 1_500_000;
  boot();
  host.create_cq(1, 2, 1, 1);
  for (int q = 1; q <= sqs; q++) host.create_sq(q, 256, 1);
  done_base = commands_done;
  cqe_base = mon_cqe_aws;
  be_base = backend.dones_sent;
  host.cq_withhold[1] = 1;
  fork
    while (commands_done < done_base + total) begin
      repeat ($urandom_range(600, 100)) @(posedge clk);
      host.cq_withhold[1] = 0;
      repeat ($urandom_range(40, 1)) @(posedge clk);
      host.cq_withhold[1] = 1;
      stretches++;
    end
    while (commands_done < done_base + total) begin
      int parked = int'(backend.dones_sent - be_base) - int'(mon_cqe_aws - cqe_base);
      if (parked > max_parked) max_parked = parked;
      @(posedge clk);
    end
  join_none
  for (int i = 0; i < total; i++) host.io(1 + (i % sqs), 8'h02, 64'h1_2000 + 8 * i, 512, 0, 1, c);
  wait fork;
  host.cq_withhold[1] = 0;
  $display("cq_shared_stretches: %0d stretches, up to %0d completions waiting for the CQ",
           stretches, max_parked);
  expect_true(max_parked >= 2, "cq_shared_stretches: no completion waited for the full CQ");
  settle(400000);
  expect_true(commands_done >= done_base + total,
              "cq_shared_stretches: not every command completed");
endtask

// doorbell batches of 1 to 12 entries on a large SQ, so fetches start at every head
// alignment and wrap at an odd index
task automatic test_sq_batches();
  nd_cmd c;
  int unsigned submitted = 0;
  boot();
  host.create_cq(1, 256, 1, 1);
  host.create_sq(1, 257, 1);
  while (submitted < 600) begin
    int batch = $urandom_range(12, 1);
    for (int i = 0; i < batch; i++) begin
      c = host.new_cmd(1, (submitted % 5 == 0) ? 8'h01 : 8'h02);
      host.build_rw(c, random_lba(), 512, 0);
      host.submit(c, 0);
      submitted++;
    end
    host.ring_sq(1);
    repeat ($urandom_range(40, 0)) @(posedge clk);
  end
  settle(200000);
  expect_true(commands_done >= 600, "sq_batches: not every command completed");
endtask

// a head doorbell at every cycle offset against a completion on a full CQ
task automatic test_db_offsets();
  nd_cmd c;
  int unsigned dones;
  int unsigned waited;
  boot();
  host.create_cq(1, 2, 1, 1);
  host.create_sq(1, 64, 1);
  host.cq_withhold[1] = 1;
  backend.min_latency = 30;
  backend.max_latency = 30;
  io_wait(1, 8'h02, 64'h2_0000, 512, 0, c);
  for (int offset = 0; offset < 24; offset++) begin
    dones = backend.dones_sent;
    host.io(1, 8'h02, 64'h2_0000 + 8 * (offset + 1), 512, 0, 1, c);
    wait (backend.dones_sent != dones);
    repeat (offset) @(posedge clk);
    host.cq_rung[1] = host.cq_head[1];
    host.bar_write(host.cq_doorbell(1), host.cq_head[1]);
    waited = 0;
    while (!c.reaped && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    if (!c.reaped) begin
      fail($sformatf(
           "db_offsets: completion left parked with the doorbell %0d cycles after done", offset));
      break;
    end
  end
  host.cq_withhold[1] = 0;
  settle();
endtask

// an urgent SQ rung while every other queue, admin included, is ringing
task automatic test_urgent_latency();
  nd_cmd c;
  max_cycles = 600000;
  boot();
  host.bar_write(BAR_CC, 0);
  repeat (400) @(posedge clk);
  forget_all();
  host.forget();
  host.enable(32, 1, 0);
  for (int q = 1; q <= NUM_IOQ; q++) begin
    host.create_cq(q, 16, q, 1);
    host.create_sq(q, 16, q, (q == 1) ? QPRIO_URGENT : QPRIO_LOW);
  end
  host_mem.read_latency = 480;
  model.watch_sq = 1;
  model.stat_sqe_ar.clear();
  model.stat_sqe_ar.target = 24;
  for (int round = 0; round < 4; round++) begin
    for (int q = 2; q <= NUM_IOQ; q++)
    for (int i = 0; i < 2; i++) begin
      c = host.new_cmd(q, 8'h02);
      host.build_rw(c, random_lba(), 512, 0);
      host.submit(c, 0);
    end
    c = host.new_cmd(0, 8'h09);
    host.submit(c, 0);
    for (int q = 2; q <= NUM_IOQ; q++) host.ring_sq(q);
    host.ring_sq(0);
    repeat (20) @(posedge clk);
    host.io(1, 8'h02, random_lba(), 512, 0, 1, c);
    host.wait_cmd(c);
  end
  settle(200000);
  $display("urgent figures:");
  model.report();
  expect_true(model.stat_sqe_ar.count == 4, "urgent_latency: urgent fetches not all measured");
  if (model.stat_sqe_ar.max_value > 24)
    fail($sformatf(
         "target missed: urgent SQE AR %0d cycles after its doorbell, target 24",
         model.stat_sqe_ar.max_value
         ));
endtask

// vector mask, function mask and MSI-X enable hold messages in the PBA
task automatic test_msix_mask();
  nd_cmd c;
  bit [31:0] pba;
  int unsigned sent;
  boot();
  host.create_pair(1, 16, 16);
  host.bar_write(BAR_MSIX_BASE + 16 + 12, 1);
  repeat (200) @(posedge clk);
  sent = model.msix_checked;
  io_wait(1, 8'h02, 64'h3_0000, 512, 0, c);
  repeat (100) @(posedge clk);
  host.bar_read(BAR_PBA_BASE, pba);
  expect_true(pba[1] && model.msix_checked == sent, "msix_mask: masked vector sent or not pending");
  host.bar_write(BAR_MSIX_BASE + 16 + 12, 0);
  repeat (100) @(posedge clk);
  host.bar_read(BAR_PBA_BASE, pba);
  expect_true(!pba[1] && model.msix_checked == sent + 1, "msix_mask: unmask did not send");
  // function mask, then MSI-X disabled
  set_msix_pins(1, 1);
  io_wait(1, 8'h02, 64'h3_0100, 512, 0, c);
  repeat (100) @(posedge clk);
  host.bar_read(BAR_PBA_BASE, pba);
  expect_true(pba[1] && model.msix_checked == sent + 1, "msix_mask: function mask ignored");
  set_msix_pins(1, 0);
  repeat (100) @(posedge clk);
  expect_true(model.msix_checked == sent + 2, "msix_mask: function unmask did not send");
  set_msix_pins(0, 0);
  io_wait(1, 8'h02, 64'h3_0200, 512, 0, c);
  repeat (100) @(posedge clk);
  expect_true(model.msix_checked == sent + 2, "msix_mask: message sent with MSI-X disabled");
  set_msix_pins(1, 0);
  settle();
  expect_true(model.msix_checked == sent + 3, "msix_mask: enable did not send the pending message");
endtask

// a firmware abort of every command of an SQ while the back end holds them
task automatic test_fw_abort();
  nd_cmd held[$];
  nd_cmd c;
  bit [31:0] status;
  boot();
  host.create_pair(1, 32, 32);
  backend.hold = 1;
  for (int i = 0; i < 12; i++) begin
    c = host.new_cmd(1, (i % 3 == 2) ? 8'h01 : 8'h02);
    host.build_rw(c, 64'h4_0000 + 64 * i, 4096, 0);
    host.submit(c);
    c.exp_status = 15'h0007;
    c.partial_ok = 1;
    held.push_back(c);
  end
  while (backend.open_count() < 12) @(posedge clk);
  repeat (200) @(posedge clk);
  firmware.write(FW_ABORT_REQ, 1);
  do firmware.read(FW_ABORT_STATUS, status); while (status[FW_ABORT_BUSY_BIT]);
  repeat (200) @(posedge clk);
  backend.hold = 0;
  foreach (held[i]) host.wait_cmd(held[i]);
  foreach (held[i])
    expect_true(held[i].got_status == 15'h0007, $sformatf(
                "fw_abort: CID %0d status %h", held[i].cid, held[i].got_status));
  io_wait(1, 8'h02, 64'h4_1000, 4096, 0, c);
  settle();
endtask

// A firmware abort of one Flush whose back end done is released at offsets
// around the cycle in which the abort scan reads its tag, so that at one of
// them the scan finds the Flush joined with its CQE not yet written. A done
// that reaches the port after that read must give 07h.
`ifdef ND_GATE_LEVEL
task automatic test_abort_completing();
  $fatal(1, "abort_completing: needs the units of nd_top, not available on a netlist");
endtask
`else
task automatic test_abort_completing();
  int completing = 0;
  int aborted = 0;
  int good = 0;
  bit watching = 1;
  int target = -1;
  u64 read_cycle;
  u64 done_cycle;
  nd_cmd c;
  bit [31:0] status;
  boot();
  host.create_pair(1, 32, 32);

  // fresh tags count up from 0, so these put the target well past the offsets
  for (int i = 0; i < 16; i++) io_wait(1, 8'h00, 0, 0, 0, c);

  // scan read of the target, its done at the port, and marks that find it joined
  fork
    while (watching) begin
      @(posedge clk);
      #0.1;
      if (target >= 0) begin
        if (dut.u_tags.u_scan.tags_scan_read && dut.u_tags.u_scan.tags_scan_ptr_q == target)
          read_cycle = cycle;
        if (be_done_valid && be_done_ready && be_done_tag == target) done_cycle = cycle;
        if (dut.u_tags.u_join.u_finish.mark_valid && dut.u_tags.u_join.u_finish.mark_tag == target &&
            dut.u_tags.u_join.u_finish.tags_join_live_q[target] &&
            !dut.u_tags.u_join.u_finish.tags_active[target])
          completing++;
      end
    end
  join_none

  for (int offset = 4; offset >= -12; offset--) begin
    backend.hold = 1;
    c = host.new_cmd(1, 8'h00);
    host.build_rw(c, 0, 0, 0);
    c.abort_ok = 1;
    host.submit(c);
    while (backend.open_count() == 0) @(posedge clk);
    foreach (backend.in_flight[tag]) target = tag;
    read_cycle = 0;
    done_cycle = 0;
    repeat (100) @(posedge clk);

    do firmware.read(FW_ABORT_STATUS, status); while (status[FW_ABORT_BUSY_BIT]);
    firmware.write(FW_ABORT_CID, c.cid);
    firmware.write(FW_ABORT_REQ, 1 | (1 << 16));
    do begin
      @(posedge clk);
      #0.1;
    end while (!(dut.u_tags.u_scan.tags_scan_busy_q &&
                 int'(dut.u_tags.u_scan.tags_scan_ptr_q) >= target + offset));
    backend.hold = 0;
    host.wait_cmd(c);
    while (dut.u_tags.u_scan.tags_scan_busy_q) @(posedge clk);

    $display("abort_completing: offset %0d, tag %0d, scan read at %0d, done at %0d, status %h",
             offset, target, read_cycle, done_cycle, c.got_status);
    expect_true(read_cycle != 0 && done_cycle != 0, $sformatf(
                "abort_completing: tag %0d not seen by the scan or at the done port", target));
    if (done_cycle > read_cycle)
      expect_true(c.got_status == 15'h0007, $sformatf(
                  "abort_completing: done at %0d after the scan read at %0d, status %h",
                  done_cycle,
                  read_cycle,
                  c.got_status
                  ));
    if (c.got_status == 15'h0007) aborted++;
    else good++;
  end
  watching = 0;
  target   = -1;

  $display("abort_completing: %0d marks found the Flush joined, %0d aborted, %0d good", completing,
           aborted, good);
  expect_true(completing > 0, "abort_completing: no abort mark found a joined Flush");
  settle();
endtask
`endif

// completions of many vectors whose CQE responses return close together
task automatic test_msix_burst();
  nd_cmd c;
  host_mem.write_latency = 480;
  boot();
  create_io_queues(16, 16, 16);
  for (int round = 0; round < 4; round++) begin
    for (int q = 1; q <= io_queues; q++) begin
      c = host.new_cmd(q, 8'h02);
      host.build_rw(c, random_lba(), 512, 0);
      host.submit(c, 0);
    end
    for (int q = 1; q <= io_queues; q++) host.ring_sq(q);
  end
  settle();
  expect_true(
      model.msix_checked <= model.cqes_checked && model.msix_checked >= io_queues, $sformatf(
      "msix_burst: %0d MSI-X messages for %0d CQEs", model.msix_checked, model.cqes_checked));
endtask

// vector 1 is masked while its message waits on a host AW channel held low, with the
// mask write started at every offset around the CQE response
task automatic test_msix_mask_race();
  u64 aw_start[$];
  u64 aw_addr[$];
  u64 vector_addr = 64'h0000_00FE_E000_0004;
  int taken_count = 0;
  int pending_count = 0;
  boot();
  host.create_pair(1, 16, 16);
  repeat (200) @(posedge clk);

  // first AWVALID cycle of every message
  fork
    begin
      bit open = 0;
      forever begin
        @(posedge clk);
        if (host_awvalid && !open && host_awid == WID_IRQ) begin
          aw_start.push_back(cycle);
          aw_addr.push_back(host_awaddr);
        end
        open = host_awvalid && !host_awready;
      end
    end
  join_none

  for (int offset = 0; offset < 24; offset++) begin
    nd_cmd c;
    bit [31:0] pba;
    u64 response;
    u64 masked_at;
    u64 unmask_start;
    u64 next_addr = 64'h0000_00FE_E100_0000 + 64 * offset;
    bit [31:0] next_data = 32'h5A00_0100 + offset;
    int first = aw_start.size();
    int taken = 0;
    int after_unmask = 0;

    host.io(1, 8'h02, 64'h3_8000 + 8 * offset, 512, 0, 1, c);
    do @(posedge clk); while (!(host_awvalid && host_awready && host_awid == WID_CQ));
    host_mem.aw_ready_pct = 0;
    fork
      begin
        do @(posedge clk); while (!(host_bvalid && host_bready && host_bid == WID_CQ));
        response = cycle;
      end
      begin
        repeat (offset) @(posedge clk);
        host.bar_write(BAR_MSIX_BASE + 16 + 12, 1);
        masked_at = cycle;
      end
    join

    // new table entry while masked, then open the AW channel
    host.bar_write(BAR_MSIX_BASE + 16, next_addr[31:0]);
    host.bar_write(BAR_MSIX_BASE + 16 + 4, next_addr[63:32]);
    host.bar_write(BAR_MSIX_BASE + 16 + 8, next_data);
    repeat (20) @(posedge clk);
    host_mem.aw_ready_pct = 100;
    repeat (100) @(posedge clk);
    for (int i = first; i < aw_start.size(); i++) begin
      if (aw_addr[i] == vector_addr && aw_start[i] > response && aw_start[i] <= masked_at + 1)
        taken++;
      else
        fail($sformatf(
             "msix_mask_race: offset %0d, message to 0x%0h at %0d, response at %0d, mask answered at %0d",
             offset,
             aw_addr[i],
             aw_start[i],
             response,
             masked_at
             ));
    end
    host.bar_read(BAR_PBA_BASE, pba);
    expect_true(taken <= 1, $sformatf("msix_mask_race: offset %0d, %0d messages", offset, taken));
    expect_true(
        pba[1] == (taken == 0), $sformatf(
        "msix_mask_race: offset %0d, PBA bit %0d with %0d messages taken", offset, pba[1], taken));

    // the pending message goes out with the new entry
    first = aw_start.size();
    unmask_start = cycle;
    host.bar_write(BAR_MSIX_BASE + 16 + 12, 0);
    repeat (100) @(posedge clk);
    for (int i = first; i < aw_start.size(); i++) begin
      if (aw_addr[i] == next_addr && aw_start[i] > unmask_start) after_unmask++;
      else
        fail($sformatf(
             "msix_mask_race: offset %0d, message to 0x%0h after the unmask, expected 0x%0h",
             offset,
             aw_addr[i],
             next_addr
             ));
    end
    expect_true(after_unmask == (pba[1] ? 1 : 0), $sformatf(
                "msix_mask_race: offset %0d, %0d messages after the unmask with PBA bit %0d",
                offset,
                after_unmask,
                pba[1]
                ));
    host.bar_read(BAR_PBA_BASE, pba);
    expect_true(!pba[1], $sformatf("msix_mask_race: offset %0d, PBA bit left set", offset));
    if (taken != 0) taken_count++;
    else pending_count++;
    host.wait_cmd(c);
    vector_addr = next_addr;
  end
  $display("msix_mask_race: %0d messages taken before the mask, %0d held as pending", taken_count,
           pending_count);
  settle();
endtask

// completions of 16 CQs park behind withheld head doorbells, then all 16 doorbells
// are written back to back
task automatic test_drain_burst();
  logic [13:0] addrs[$];
  logic [31:0] datas[$];
  int unsigned start_done;
  int unsigned stable = 0;
  int unsigned last_cqes = 0;
  int unsigned per_queue = 100;
  host_mem.write_latency = 480;
  host_mem.read_latency = 480;
  backend.min_latency = 1;
  backend.max_latency = 2;
  boot();
  create_io_queues(16, 128, 64);
  for (int q = 1; q <= io_queues; q++) host.cq_withhold[q] = 1;
  start_done   = commands_done;
  traffic_stop = 0;
  for (int q = 1; q <= io_queues; q++)
  fork
    automatic int sqid = q;
    keep_depth(sqid, per_queue, 8'h00, 0, per_queue);
  join_none
  wait fork;

  // parked once the CQEs stop
  while (stable < 3000) begin
    @(posedge clk);
    if (model.cqes_checked != last_cqes) stable = 0;
    else stable++;
    last_cqes = model.cqes_checked;
  end
  expect_true(backend.dones_sent >= per_queue * io_queues,
              "drain_burst: back end did not finish every Flush while the CQs were full");
  foreach (cq_table[q])
    if (q != 0)
      expect_true(cq_table[q].tail == 63, $sformatf(
                  "drain_burst: CQ %0d holds %0d entries before the release", q, cq_table[q].tail));

  for (int q = 1; q <= io_queues; q++) begin
    host.cq_rung[q] = host.cq_head[q];
    addrs.push_back(host.cq_doorbell(q));
    datas.push_back(host.cq_head[q]);
  end
  $display("drain_burst: releasing %0d CQs at cycle %0d", io_queues, cycle);
  host.bar.write_burst(addrs, datas);
  for (int q = 1; q <= io_queues; q++) host.cq_withhold[q] = 0;
  settle(400000);
  expect_true(commands_done - start_done == per_queue * io_queues, $sformatf(
              "drain_burst: %0d of %0d commands completed",
              commands_done - start_done,
              per_queue * io_queues
              ));
  expect_true(model.stat_msix_aw.count + model.stat_msix_burst.count > 0,
              "drain_burst: no message latency measured");
  expect_true(model.msix_late == 0 && model.msix_unexpected == 0,
              "drain_burst: messages late or without a reason");
endtask

// Flushes that the back end finishes in 1 to 2 cycles, on one SQ fetched in bursts
task automatic test_flush_burst();
  int unsigned start_done;
  int unsigned total = 400;
  host_mem.read_latency = 480;
  host_mem.write_latency = 480;
  backend.min_latency = 1;
  backend.max_latency = 2;
  boot();
  host.create_pair(1, 64, 64);
  start_done   = commands_done;
  traffic_stop = 0;
  keep_depth(1, 48, 8'h00, 0, total);
  settle(200000);
  expect_true(commands_done - start_done == total, $sformatf(
              "flush_burst: %0d of %0d Flushes completed", commands_done - start_done, total));
  expect_true(
      model.sqhd_faults == 0, $sformatf(
      "flush_burst: %0d CQEs with an SQ head that does not cover their SQE", model.sqhd_faults));
endtask

// The last command is held at the back end until the shutdown request has been
// acknowledged by firmware, so its completion, with slow host write responses, is
// the last thing the shutdown waits for.
task automatic test_shn_open();
  nd_cmd c;
  bit [31:0] csts;
  u64 cqe_response = 0;
  u64 msix_response = 0;
  u64 complete_seen = 0;
  int open_at_complete = -1;
  int writes_after = 0;
  int polls = 0;
  boot();
  host.create_pair(1, 16, 16);
  repeat (200) @(posedge clk);
  host_mem.write_latency = 480;

  // the MSI-X response that follows the CQE response, and writes after shutdown
  fork
    forever begin
      @(posedge clk);
      if (host_awvalid && host_awready && complete_seen != 0) writes_after++;
      if (host_bvalid && host_bready) begin
        if (host_bid == WID_IRQ && cqe_response != 0 && msix_response == 0) msix_response = cycle;
      end
    end
  join_none

  backend.hold = 1;
  host.io(1, 8'h02, 64'h5_0000, 4096, 0, 1, c);
  while (backend.open_count() == 0) @(posedge clk);
  host.bar_write(BAR_CC, host.cc_value | (2'b01 << CC_SHN_LSB));
  while (firmware.shn_requests == 0) @(posedge clk);
  repeat (200) @(posedge clk);
  host.bar_read(BAR_CSTS, csts);
  expect_true(csts[CSTS_SHST_LSB+:2] == 2'b01, $sformatf(
              "shn_open: SHST %b with a command still at the back end", csts[CSTS_SHST_LSB+:2]));
  backend.hold = 0;
  while (!c.cqe_seen) @(posedge clk);
  do @(posedge clk); while (!(host_bvalid && host_bready && host_bid == WID_CQ));
  cqe_response = cycle;
  do begin
    host.bar_read(BAR_CSTS, csts);
    polls++;
  end while (csts[CSTS_SHST_LSB+:2] != SHST_DONE && polls < 20000);
  complete_seen = cycle;
  open_at_complete = model.open_writes();
  expect_true(csts[CSTS_SHST_LSB+:2] == SHST_DONE, "shn_open: shutdown did not complete");
  $display("shn_open: CQE response at %0d, SHST 10b read at %0d, MSI-X response at %0d",
           cqe_response, complete_seen, msix_response);
  expect_true(msix_response != 0 && msix_response < complete_seen, $sformatf(
              "shn_open: SHST 10b read at %0d, MSI-X response %0s",
              complete_seen,
              (msix_response == 0) ? "not yet seen" : $sformatf(
                  "at %0d", msix_response
              )
              ));
  expect_true(open_at_complete == 0, $sformatf(
              "shn_open: %0d host writes open when SHST read 10b", open_at_complete));
  host.wait_cmd(c);
  settle();
  expect_true(writes_after == 0, $sformatf(
              "shn_open: %0d host writes issued after shutdown completed", writes_after));
endtask

`include "nd_tests_data.svh"
// Back-to-back firmware register writes with B taken at once. The register
// map lets both slaves take one write per cycle, so 32 writes must end within
// a few cycles of 32. The transfer pointer words take effect only at a start.
task automatic test_fw_write_rate();
  localparam int WRITES = 32;
  logic [15:0] addrs[$];
  logic [31:0] datas[$];
  u64 start;
  u64 took;
  nd_cmd c;
  boot();
  host.create_pair(1, 16, 16);
  repeat (50) @(posedge clk);
  for (int i = 0; i < WRITES; i++) begin
    addrs.push_back(16'(FW_XFER_DPTR0 + 4 * (i % 4)));
    datas.push_back($urandom());
  end
  start = cycle;
  firmware.bus.write_burst(addrs, datas);
  took = cycle - start;
  $display("fw_write_rate: %0d firmware writes took %0d cycles", WRITES, took);
  expect_true(took <= WRITES + 4, $sformatf(
              "fw_write_rate: %0d back-to-back firmware writes took %0d cycles", WRITES, took));

  // the block still runs a command afterwards
  io_wait(1, 8'h02, 64'h100, 4096, 0, c);
  settle();
  expect_true(c.got_status == 0, "fw_write_rate: I/O status");
endtask

// ---------------------------------------------------------------------
// throughput with 1 us host latency
// ---------------------------------------------------------------------
// The window opens once every queue has held its depth and closes after at
// least 1,000 completions.
task automatic measure(bit [7:0] opcode, int unsigned bytes);
  localparam int unsigned WINDOW_COMMANDS = 1000;
  u64 start_cycle;
  u64 start_written;
  u64 start_read;
  int unsigned start_cqes;
  u64 elapsed;
  real written;
  real read;
  int unsigned cqes;
  string window;
  host_mem.read_latency = 480;
  host_mem.write_latency = 480;
  host_mem.log_writes = 0;
  max_cycles = 600000;
  boot();
  create_io_queues(16, 64, 64);
  traffic_stop = 0;
  queues_at_depth = 0;
  for (int q = 1; q <= io_queues; q++)
  fork
    automatic int sqid = q;
    feed_queue(sqid, 32, opcode, bytes, SHAPE_PRP);
  join_none
  wait (queues_at_depth == io_queues);
  start_cycle = cycle;
  start_written = model.data_write_bytes;
  start_read = model.data_read_bytes;
  start_cqes = model.cqes_checked;
  while (model.cqes_checked - start_cqes < WINDOW_COMMANDS) @(posedge clk);
  elapsed = cycle - start_cycle;
  written = real'(model.data_write_bytes - start_written) * 0.48 / real'(elapsed);
  read = real'(model.data_read_bytes - start_read) * 0.48 / real'(elapsed);
  cqes = model.cqes_checked - start_cqes;
  window = $sformatf(
      "%0d commands in %0d cycles from cycle %0d, when all %0d queues held 32",
      cqes,
      elapsed,
      start_cycle,
      io_queues
  );
  $display("FIGURE host writes %0.2f GB/s, host data reads %0.2f GB/s, %s", written, read, window);
  if (opcode == 8'h02 && bytes == 4096) begin
    $display("FIGURE 4 KiB reads: %0.2f GB/s of host writes over %s (target 13.8)", written,
             window);
    if (written < 13.8) fail($sformatf("target missed: 4 KiB reads at %0.2f GB/s", written));
  end else if (opcode == 8'h01) begin
    $display("FIGURE 4 KiB writes: %0.2f GB/s over %s (target 13.0)", read, window);
    if (read < 13.0) fail($sformatf("target missed: 4 KiB writes at %0.2f GB/s", read));
  end else begin
    real per = (cqes == 0) ? 1.0e9 : real'(elapsed) / cqes;
    $display("FIGURE 512 B reads: one command per %0.1f cycles over %s (target 48)", per, window);
    if (per > 48.0) fail($sformatf("target missed: 512 B reads at %0.1f cycles each", per));
  end
  traffic_stop = 1;
  wait fork;
  settle(200000);
  model.report();
  check_target(model.stat_cqe_aw);
  check_target(model.stat_msix_aw);
endtask

`include "nd_tests_irq.svh"
`include "nd_tests_sgl.svh"
`include "nd_tests_hold.svh"
`include "nd_tests_wrr.svh"
`include "nd_tests_sriov.svh"
`include "nd_tests_flr.svh"
`include "nd_tests_abort.svh"
`include "nd_tests_late.svh"
`include "nd_tests_turns.svh"
`include "nd_tests_vfturn.svh"
`include "nd_tests_review.svh"
`include "nd_tests_listseg.svh"
`include "nd_tests_msix.svh"
`include "nd_tests_cqesweep.svh"
`include "nd_tests_listcqe.svh"
`include "nd_tests_walkend.svh"
`include "nd_tests_bucketcqe.svh"

// ---------------------------------------------------------------------
// dispatch
// ---------------------------------------------------------------------
task automatic run_test(string name);
  case (name)
    "smoke": test_smoke();
    "identify": test_identify();
    "latency": test_latency();
    "latency_load": test_latency_load();
    "rw_prp": test_rw_prp();
    "random": test_random();
    "data_slverr": test_data_slverr();
    "prp_misaligned": test_prp_misaligned();
    "prp_list_chain": test_prp_list_chain();
    "prp_list_slverr": test_prp_list_slverr();
    "db_past_size": test_db_past_size();
    "sqe_fetch_err": test_sqe_fetch_err();
    "reset_traffic": test_reset_traffic();
    "cc_disable": test_cc_disable();
    "shutdown_aer": test_shutdown_aer();
    "qdel_overflow": test_qdel_overflow();
    "drain_in_flight": test_drain_in_flight();
    "sgl_bucket": test_sgl_bucket();
    "sq_reuse": test_sq_reuse();
    "cq_shared": test_cq_shared();
    "cq_shared_stretches": test_cq_shared_stretches();
    "msix_burst": test_msix_burst();
    "msix_mask": test_msix_mask();
    "msix_mask_race": test_msix_mask_race();
    "drain_burst": test_drain_burst();
    "flush_burst": test_flush_burst();
    "shn_open": test_shn_open();
    "fw_abort": test_fw_abort();
    "abort_completing": test_abort_completing();
    "urgent_latency": test_urgent_latency();
    "sq_batches": test_sq_batches();
    "db_offsets": test_db_offsets();
    "fw_write_rate": test_fw_write_rate();
    "tput_rd4k": measure(8'h02, 4096);
    "tput_wr4k": measure(8'h01, 4096);
    "tput_rd512": measure(8'h02, 512);
    "sgl_shapes": test_sgl_shapes();
    "sgl_errors": test_sgl_errors();
    "sgl_straddle": test_sgl_straddle();
    "sgl_last_segment": test_sgl_last_segment();
    "prp_list_lengths": test_prp_list_lengths();
    "random_known": test_random(1);
    "random_abort_race": test_random(0, 1);
    "random_wrr": random_run(0, 1, 0);
    "random_coal": random_run(0, 0, 0, 1);
    "tput_rd128k_prp": test_tput_list(8'h02, SHAPE_PRP_LINES);
    "tput_wr128k_prp": test_tput_list(8'h01, SHAPE_PRP_LINES);
    "tput_rd128k_sgl": test_tput_list(8'h02, SHAPE_SGL_4K);
    "tput_wr128k_sgl": test_tput_list(8'h01, SHAPE_SGL_4K);
    "coal_threshold": test_coal_threshold();
    "coal_timer": test_coal_timer();
    "coal_mix": test_coal_mix();
    "coal_mask": test_coal_mask();
    "coal_disable": test_coal_disable();
    "wrr_shares": test_wrr_shares();
    "wrr_shares_single": test_wrr_shares_single();
    "wrr_urgent": test_wrr_urgent();
    "rr_shares": test_rr_shares();
    "abort_data": test_abort_data();
    "qdel_inflight": test_qdel_inflight();
    "qdel_recreate": test_qdel_recreate();
    "flush_mix": test_flush_mix();
    "cc_disable_full": test_cc_disable_full(FILL_WRITES_AFTER);
    "cc_disable_mixed": test_cc_disable_full(FILL_WRITES_LAST);
    "sgl_read_fast": test_sgl_read_fast();
    "sgl_read_list_slverr": test_sgl_read_list_slverr();
    "sgl_read_cc_disable": test_sgl_read_cc_disable();
    "sgl_hold_full": test_sgl_hold_full();
    "sgl_hold_dispatch": test_sgl_hold_dispatch();
    "sgl_hold_all": test_sgl_hold_all();
    "sgl_hold_ccen": test_sgl_hold_ccen();
    "sgl_hold_sqdel": test_sgl_hold_sqdel();
    "sgl_write_cold": test_sgl_write_cold();
    "wrr_ab3_trickle": test_wrr_ab3_trickle();
    "wrr_ab0_weights": test_wrr_ab0_weights();
    "wrr_ab7_weights": test_wrr_ab7_weights();
    "wrr_drain_midround": test_wrr_drain_midround();
    "wrr_no_idle": test_wrr_no_idle();
    "wrr_latency": test_wrr_latency();
    default: begin
      bit found;
      run_sriov_test(name, found);
      if (!found) run_flr_test(name, found);
      if (!found) run_abort_test(name, found);
      if (!found) run_late_test(name, found);
      if (!found) run_turn_test(name, found);
      if (!found) run_vfturn_test(name, found);
      if (!found) run_review_test(name, found);
      if (!found) run_listseg_test(name, found);
      if (!found) run_msix_test(name, found);
      if (!found) run_cqesweep_test(name, found);
      if (!found) run_listcqe_test(name, found);
      if (!found) run_walkend_test(name, found);
      if (!found) run_bucketcqe_test(name, found);
      if (!found) $fatal(1, "unknown test %s", name);
    end
  endcase
endtask
