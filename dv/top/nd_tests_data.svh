// Data pointer tests: SGL shapes and errors, list-fed throughput, random mix

localparam bit [14:0] ST_SGL_TYPE = 15'h0011;
localparam bit [14:0] ST_SGL_COUNT = 15'h000E;
localparam bit [14:0] ST_SGL_LENGTH = 15'h000F;
localparam bit [14:0] ST_SGL_LAST = 15'h000D;
localparam bit [14:0] ST_XFER = 15'h0004;

localparam bit [3:0] SGL_DATA = 4'h0;
localparam bit [3:0] SGL_BUCKET = 4'h1;
localparam bit [3:0] SGL_SEGMENT = 4'h2;
localparam bit [3:0] SGL_LAST = 4'h3;

// segment placement
localparam int PLACE_PAGE = 0;  // at the start of a page
localparam int PLACE_LINE = 1;  // runs from the end of a 64-byte line into the next
localparam int PLACE_CROSS = 2;  // runs from the end of a page into the next
localparam int PLACE_QWORD_LINE = 3;  // first descriptor across a 64-byte line
localparam int PLACE_QWORD_CROSS = 4;  // one descriptor across a page boundary

// Lists and page-crossing buffers come from a region of their own that is
// never reused, so an injected error range never meets a later command.
u64 region_next = 64'h0000_0020_0000_0000;

function automatic u64 take_region(int unsigned bytes);
  u64 base = region_next;
  region_next += (u64'((bytes + PAGE - 1) / PAGE) + 1) * PAGE;
  return base;
endfunction

function automatic bit [127:0] sgl_make(bit [3:0] dtype, u64 addr, int unsigned len,
                                        bit [3:0] subtype = 4'h0);
  return {dtype, subtype, 24'h0, 32'(len), addr};
endfunction

function automatic void sgl_put(u64 at, bit [127:0] desc);
  mem_wr64(at, desc[63:0]);
  mem_wr64(at + 8, desc[127:64]);
endfunction

function automatic void sgl_in_sqe(nd_cmd c, bit [127:0] desc);
  c.prp1 = desc[63:0];
  c.prp2 = desc[127:64];
endfunction

function automatic void sgl_start(nd_cmd c, u64 slba, int unsigned bytes);
  c.slba  = slba;
  c.bytes = bytes;
  c.nlb   = bytes / 512 - 1;
  c.kind  = (c.opcode == 8'h02) ? DATA_READ : DATA_WRITE;
  c.psdt  = 2'b01;
endfunction

function automatic u64 segment_place(int place);
  case (place)
    PLACE_LINE: return take_region(PAGE) + 64 * $urandom_range(60, 0) + 48;
    PLACE_CROSS: return take_region(2 * PAGE) + PAGE - 16 * $urandom_range(4, 1);
    PLACE_QWORD_LINE: return take_region(PAGE) + 64 * $urandom_range(60, 0) + 56;
    PLACE_QWORD_CROSS: return take_region(2 * PAGE) + PAGE - 8 - 16 * $urandom_range(3, 0);
    default: return take_region(PAGE);
  endcase
endfunction

// data blocks of at most piece bytes for a transfer of bytes, in pages of the
// host driver or, with across set, each across a page boundary
function automatic void data_blocks(nd_cmd c, int unsigned bytes, int unsigned piece, bit across,
                                    ref bit [127:0] descs[$]);
  int unsigned left = bytes;
  while (left > 0) begin
    int unsigned len = (left < piece) ? left : piece;
    u64 addr;
    if (across) begin
      addr = take_region(len + PAGE) + PAGE - 4 * $urandom_range((len - 4) / 4, 1);
    end else begin
      u64 page = host.alloc_page();
      c.alloc.push_back(page);
      addr = page + 4 * $urandom_range((PAGE - len) / 4, 0);
    end
    descs.push_back(sgl_make(SGL_DATA, addr, len));
    left -= len;
  end
endfunction

// Descriptors in segments of at most per_segment entries. Every segment but
// the last ends with a Segment descriptor, or a Last Segment descriptor for
// the one before the last, and SGL1 points at the first.
function automatic void sgl_link(nd_cmd c, bit [127:0] descs[$], int per_segment, int place);
  int total = descs.size();
  int segments = (total + per_segment - 1) / per_segment;
  int counts[$];
  u64 places[$];
  int index = 0;
  for (int s = 0; s < segments; s++) begin
    counts.push_back(
        (total - s * per_segment < per_segment) ? total - s * per_segment : per_segment);
    places.push_back(segment_place(place));
  end
  for (int s = 0; s < segments; s++) begin
    for (int i = 0; i < counts[s]; i++) sgl_put(places[s] + 16 * i, descs[index+i]);
    index += counts[s];
    if (s < segments - 1) begin
      bit last_next = (s + 1 == segments - 1);
      int next_entries = counts[s+1] + (last_next ? 0 : 1);
      sgl_put(places[s] + 16 * counts[s], sgl_make(
              last_next ? SGL_LAST : SGL_SEGMENT, places[s+1], 16 * next_entries));
    end
  end
  sgl_in_sqe(c, sgl_make(
             (segments == 1) ? SGL_LAST : SGL_SEGMENT,
             places[0],
             16 * (counts[0] + ((segments == 1) ? 0 : 1))
             ));
endfunction

task automatic sgl_run(nd_cmd c, bit [14:0] status, string what);
  host.submit(c);
  host.wait_cmd(c);
  expect_true(c.exp_status == status, $sformatf(
              "%s: the model predicts %h, the test expects %h", what, c.exp_status, status));
  expect_true(c.got_status == status, $sformatf(
              "%s: status %h, expected %h", what, c.got_status, status));
endtask

function automatic bit cmd_error_event(nd_cmd c, bit [14:0] status);
  return has_event(EV_CMD_ERR, 56'h7F_FFFF_FFFF_0000, {status, 16'(c.cid), 8'(c.sqid), 16'h0});
endfunction

// ---------------------------------------------------------------------
// SGL shapes
// ---------------------------------------------------------------------
task automatic test_sgl_shapes();
  nd_cmd c;
  bit [127:0] descs[$];
  u64 lba = 64'h60_0000;
  bit [7:0] ops[2] = '{8'h02, 8'h01};
  boot();
  host.create_pair(1, 32, 32);
  foreach (ops[o]) begin
    string name = (ops[o] == 8'h02) ? "Read" : "Write";

    // one data block in the SQE, inside a page and across three pages
    c = host.new_cmd(1, ops[o]);
    sgl_start(c, lba, 512);
    descs.delete();
    data_blocks(c, 512, 512, 0, descs);
    sgl_in_sqe(c, descs[0]);
    sgl_run(c, 0, {name, " with one data block"});
    lba += 64;
    c = host.new_cmd(1, ops[o]);
    sgl_start(c, lba, 12288);
    sgl_in_sqe(c, sgl_make(
               SGL_DATA, take_region(4 * PAGE) + 2048 + 4 * $urandom_range(255, 1), 12288));
    sgl_run(c, 0, {name, " with one data block across pages"});
    lba += 64;

    // Segment, Segment, Last Segment
    c = host.new_cmd(1, ops[o]);
    sgl_start(c, lba, 16384);
    descs.delete();
    data_blocks(c, 16384, 2048, 0, descs);
    sgl_link(c, descs, 3, PLACE_PAGE);
    sgl_run(c, 0, {name, " through three segments"});
    lba += 64;

    // descriptors across list lines, then across host pages with data blocks
    // that cross pages too
    c = host.new_cmd(1, ops[o]);
    sgl_start(c, lba, 12288);
    descs.delete();
    data_blocks(c, 12288, 1024, 0, descs);
    sgl_link(c, descs, 5, PLACE_LINE);
    sgl_run(c, 0, {name, " with descriptors across list lines"});
    lba += 64;
    c = host.new_cmd(1, ops[o]);
    sgl_start(c, lba, 20480);
    descs.delete();
    data_blocks(c, 20480, 2560, 1, descs);
    sgl_link(c, descs, 4, PLACE_CROSS);
    sgl_run(c, 0, {name, " with segments and data across pages"});
    lba += 64;

    // a long single segment whose descriptors span many lines
    c = host.new_cmd(1, ops[o]);
    sgl_start(c, lba, 32768);
    descs.delete();
    data_blocks(c, 32768, 512, 0, descs);
    sgl_link(c, descs, 64, PLACE_LINE);
    sgl_run(c, 0, {name, " with 64 descriptors in one segment"});
    lba += 64;

    // bit buckets first, in the middle and last; a Write skips them
    c = host.new_cmd(1, ops[o]);
    sgl_start(c, lba, 6144);
    descs.delete();
    descs.push_back(sgl_make(SGL_BUCKET, 0, 1024));
    data_blocks(c, 2048, 2048, 0, descs);
    descs.push_back(sgl_make(SGL_BUCKET, 0, 512));
    data_blocks(c, (ops[o] == 8'h02) ? 2048 : 4096, 2048, 1, descs);
    descs.push_back(sgl_make(SGL_BUCKET, 0, (ops[o] == 8'h02) ? 512 : 4096));
    sgl_link(c, descs, 3, PLACE_PAGE);
    sgl_run(c, 0, {name, " with bit buckets"});
    lba += 64;
  end

  // a Read that goes wholly into bit buckets writes nothing
  begin
    int unsigned written_before = model.data_bytes_checked;
    c = host.new_cmd(1, 8'h02);
    sgl_start(c, lba, 4096);
    descs = '{sgl_make(SGL_BUCKET, 0, 1024), sgl_make(SGL_BUCKET, 0, 3072)};
    sgl_link(c, descs, 2, PLACE_LINE);
    sgl_run(c, 0, "Read into bit buckets only");
    expect_true(model.data_bytes_checked == written_before,
                "sgl_shapes: bucket-only Read wrote data");
    lba += 64;
  end

  // a bit bucket in the SQE of a Write counts as length 0
  c = host.new_cmd(1, 8'h01);
  sgl_start(c, lba, 2048);
  sgl_in_sqe(c, sgl_make(SGL_BUCKET, 0, 2048));
  host.submit(c);
  host.wait_cmd(c);
  expect_true(c.got_status == c.exp_status, "sgl_shapes: Write with only a bit bucket");
  settle();
endtask

// Segments at qword addresses that are not 16-byte aligned, so descriptors
// straddle a list line or a host page. Interface: dword aligned addresses.
task automatic test_sgl_straddle();
  nd_cmd c;
  bit [127:0] descs[$];
  u64 lba = 64'h68_0000;
  boot();
  host.create_pair(1, 32, 32);
  for (int i = 0; i < 4; i++) begin
    c = host.new_cmd(1, (i % 2) ? 8'h01 : 8'h02);
    sgl_start(c, lba, 12288);
    descs.delete();
    data_blocks(c, 12288, 1024, i >= 2, descs);
    sgl_link(c, descs, 5, (i < 2) ? PLACE_QWORD_LINE : PLACE_QWORD_CROSS);
    sgl_run(c, 0, $sformatf(
            "%s with descriptors across a %s",
            (i % 2) ? "Write" : "Read",
            (i < 2) ? "list line" : "host page"
            ));
    lba += 64;
  end
  settle();
endtask

// ---------------------------------------------------------------------
// SGL errors
// ---------------------------------------------------------------------
task automatic test_sgl_errors();
  nd_cmd c;
  nd_cmd failed[$];
  bit [14:0] codes[$];
  bit [127:0] descs[$];
  u64 lba = 64'h70_0000;
  u64 at;
  boot();
  host.create_pair(1, 32, 32);

  // unsupported or reserved type, and a subtype other than Address
  c = host.new_cmd(1, 8'h02);
  sgl_start(c, lba, 4096);
  sgl_in_sqe(c, sgl_make(4'h4, host.alloc_page(), 4096));
  sgl_run(c, ST_SGL_TYPE, "keyed data block in the SQE");
  failed.push_back(c);
  codes.push_back(ST_SGL_TYPE);
  c = host.new_cmd(1, 8'h01);
  sgl_start(c, lba + 64, 8192);
  descs.delete();
  data_blocks(c, 4096, 4096, 0, descs);
  descs.push_back(sgl_make(4'hF, host.alloc_page(), 4096));
  sgl_link(c, descs, 4, PLACE_PAGE);
  sgl_run(c, ST_SGL_TYPE, "vendor type after a data block");
  failed.push_back(c);
  codes.push_back(ST_SGL_TYPE);
  c = host.new_cmd(1, 8'h02);
  sgl_start(c, lba + 128, 8192);
  descs.delete();
  data_blocks(c, 4096, 1024, 0, descs);
  descs.push_back(sgl_make(4'h6, host.alloc_page(), 4096));
  sgl_link(c, descs, 2, PLACE_LINE);
  sgl_run(c, ST_SGL_TYPE, "reserved type in the third segment");
  failed.push_back(c);
  codes.push_back(ST_SGL_TYPE);
  c = host.new_cmd(1, 8'h02);
  sgl_start(c, lba + 192, 4096);
  sgl_in_sqe(c, sgl_make(SGL_DATA, host.alloc_page(), 4096, 4'h1));
  sgl_run(c, ST_SGL_TYPE, "data block with the Offset subtype");
  failed.push_back(c);
  codes.push_back(ST_SGL_TYPE);

  // shorter than the transfer
  c = host.new_cmd(1, 8'h02);
  sgl_start(c, lba + 256, 4096);
  sgl_in_sqe(c, sgl_make(SGL_DATA, host.alloc_page(), 2048));
  sgl_run(c, ST_SGL_LENGTH, "one data block of half the transfer");
  failed.push_back(c);
  codes.push_back(ST_SGL_LENGTH);
  c = host.new_cmd(1, 8'h01);
  sgl_start(c, lba + 320, 16384);
  descs.delete();
  data_blocks(c, 12288, 2048, 0, descs);
  descs.push_back(sgl_make(SGL_BUCKET, 0, 4096));
  sgl_link(c, descs, 3, PLACE_PAGE);
  sgl_run(c, ST_SGL_LENGTH, "Write whose chain ends short behind a bit bucket");
  failed.push_back(c);
  codes.push_back(ST_SGL_LENGTH);
  c = host.new_cmd(1, 8'h02);
  sgl_start(c, lba + 384, 8192);
  descs.delete();
  data_blocks(c, 6144, 2048, 0, descs);
  sgl_link(c, descs, 2, PLACE_CROSS);
  sgl_run(c, ST_SGL_LENGTH, "Read whose chain ends short");
  failed.push_back(c);
  codes.push_back(ST_SGL_LENGTH);

  // longer than the transfer is cut at the transfer length
  c = host.new_cmd(1, 8'h02);
  sgl_start(c, lba + 448, 4096);
  sgl_in_sqe(c, sgl_make(SGL_DATA, take_region(2 * PAGE) + 1024, 6144));
  sgl_run(c, 0, "one data block longer than the transfer");
  c = host.new_cmd(1, 8'h01);
  sgl_start(c, lba + 512, 8192);
  descs.delete();
  data_blocks(c, 16384, 2048, 0, descs);
  sgl_link(c, descs, 3, PLACE_PAGE);
  sgl_run(c, 0, "chain that goes on past the transfer");

  // malformed chains
  c = host.new_cmd(1, 8'h02);
  sgl_start(c, lba + 576, 4096);
  sgl_in_sqe(c, sgl_make(SGL_LAST, segment_place(PLACE_PAGE), 0));
  sgl_run(c, ST_SGL_COUNT, "Last Segment of length 0 in the SQE");
  failed.push_back(c);
  codes.push_back(ST_SGL_COUNT);
  c = host.new_cmd(1, 8'h01);
  sgl_start(c, lba + 640, 8192);
  at = segment_place(PLACE_PAGE);
  descs.delete();
  data_blocks(c, 2048, 2048, 0, descs);
  sgl_put(at, descs[0]);
  sgl_put(at + 16, sgl_make(SGL_SEGMENT, segment_place(PLACE_PAGE), 40));
  sgl_in_sqe(c, sgl_make(SGL_SEGMENT, at, 32));
  sgl_run(c, ST_SGL_COUNT, "Segment descriptor of 40 bytes");
  failed.push_back(c);
  codes.push_back(ST_SGL_COUNT);

  // the fetch of a segment fails
  c = host.new_cmd(1, 8'h02);
  sgl_start(c, lba + 768, 16384);
  descs.delete();
  data_blocks(c, 16384, 2048, 0, descs);
  sgl_link(c, descs, 3, PLACE_PAGE);
  // the second segment sits alone in its page
  add_err_range(mem_rd64(c.prp1 + 48) & ~u64'(4095), PAGE, 1, 0);
  sgl_run(c, ST_XFER, "SLVERR on the second segment of a Read");
  failed.push_back(c);
  codes.push_back(ST_XFER);
  c = host.new_cmd(1, 8'h01);
  sgl_start(c, lba + 832, 8192);
  descs.delete();
  data_blocks(c, 8192, 2048, 0, descs);
  sgl_link(c, descs, 8, PLACE_LINE);
  add_err_range(c.prp1 & ~u64'(4095), PAGE, 1, 0, 2'b11);
  sgl_run(c, ST_XFER, "DECERR on the only segment of a Write");
  failed.push_back(c);
  codes.push_back(ST_XFER);
  err_ranges.delete();

  // the tags and the walker carry on
  for (int i = 0; i < 4; i++) begin
    c = host.new_cmd(1, (i % 2) ? 8'h01 : 8'h02);
    sgl_start(c, lba + 896 + 64 * i, 8192);
    descs.delete();
    data_blocks(c, 8192, 1024, 0, descs);
    sgl_link(c, descs, 3, PLACE_CROSS);
    sgl_run(c, 0, "command after the errors");
  end
  settle();
  wait_events();
  foreach (failed[i])
    expect_true(cmd_error_event(failed[i], codes[i]), $sformatf(
                "sgl_errors: no error event for CID %0d with status %h", failed[i].cid, codes[i]));
endtask

// A Last Segment that holds a Segment descriptor. The interface names no
// status for it, and the NVMe base specification gives Invalid SGL Last
// Segment Descriptor.
task automatic test_sgl_last_segment();
  nd_cmd c;
  bit [127:0] descs[$];
  u64 lba = 64'h78_0000;
  u64 at;
  boot();
  host.create_pair(1, 16, 16);
  for (int i = 0; i < 2; i++) begin
    c = host.new_cmd(1, i ? 8'h01 : 8'h02);
    sgl_start(c, lba + 64 * i, 8192);
    at = segment_place(PLACE_LINE);
    descs.delete();
    data_blocks(c, 8192, 2048, 0, descs);
    sgl_put(at, descs[0]);
    sgl_put(at + 16, sgl_make(i ? SGL_LAST : SGL_SEGMENT, segment_place(PLACE_PAGE), 48));
    sgl_in_sqe(c, sgl_make(SGL_LAST, at, 32));
    sgl_run(c, ST_SGL_LAST, $sformatf(
            "%s descriptor inside the last segment", i ? "Last Segment" : "Segment"));
  end
  io_wait(1, 8'h02, lba + 256, 4096, 0, c);
  settle();
  wait_events();
endtask

// ---------------------------------------------------------------------
// throughput
// ---------------------------------------------------------------------
localparam int SHAPE_PRP = 0;  // PRP1, PRP2 or a list page, as the host driver builds them
localparam int SHAPE_PRP_LINES = 1;  // lists that start in the last entry of a line and chain
localparam int SHAPE_SGL_4K = 2;  // segments of 4 KiB data blocks

int unsigned queues_at_depth;

function automatic void build_shape(nd_cmd c, u64 slba, int unsigned bytes, int shape);
  bit [127:0] descs[$];
  int per_segment[3] = '{3, 7, 8};
  case (shape)
    // 25 free entries put the first one at byte 56 of a line and chain after 24
    SHAPE_PRP_LINES: host.build_rw(c, slba, bytes, 0, $urandom_range(1, 0) ? 25 : 0);
    SHAPE_SGL_4K: begin
      sgl_start(c, slba, bytes);
      data_blocks(c, bytes, PAGE, 0, descs);
      sgl_link(c, descs, per_segment[$urandom_range(2, 0)], $urandom_range(1, 0
               ) ? PLACE_LINE : PLACE_PAGE);
    end
    default: host.build_rw(c, slba, bytes, 0);
  endcase
endfunction

// keep a queue at its depth until told to stop, and count it once it gets there
task automatic feed_queue(int sqid, int depth, bit [7:0] opcode, int unsigned bytes, int shape);
  nd_cmd inflight[$];
  bit counted = 0;
  while (!traffic_stop) begin
    for (int i = inflight.size() - 1; i >= 0; i--) if (inflight[i].reaped) inflight.delete(i);
    if (inflight.size() < depth) begin
      nd_cmd c = host.new_cmd(sqid, opcode);
      build_shape(c, random_lba(), bytes, shape);
      host.submit(c);
      inflight.push_back(c);
      traffic_issued++;
      if (!counted && inflight.size() == depth) begin
        counted = 1;
        queues_at_depth++;
      end
    end else begin
      @(posedge clk);
    end
  end
endtask

// 128 KiB commands on 16 queues at depth 32 with 1 us host latency, with the
// back end sending whole 4 KiB packets of every open Read in random order
task automatic test_tput_list(bit [7:0] opcode, int shape);
  u64 window = (opcode == 8'h02) ? 240000 : 60000;
  u64 start_cycle;
  u64 start_bytes;
  real rate;
  string what = (shape == SHAPE_SGL_4K) ? "SGL segments of 4 KiB blocks" : "PRP lists";
  nd_cmd c;
  host_mem.read_latency = 480;
  host_mem.write_latency = 480;
  host_mem.log_writes = 0;
  backend.min_packet_beats = 128;
  backend.max_packet_beats = 128;
  backend.d2h_window = NUM_TAGS;
  max_cycles = 2000000;
  boot();
  create_io_queues(16, 64, 64);
  traffic_stop = 0;
  queues_at_depth = 0;
  list_watch = 1;
  fork
    begin
      for (int q = 1; q <= io_queues; q++)
      fork
        automatic int sqid = q;
        feed_queue(sqid, 32, opcode, 131072, shape);
      join_none
      wait (queues_at_depth == io_queues);
      repeat (2000) @(posedge clk);
      list_waits = 0;
      list_wait_cycles = 0;
      list_later_lines = 0;
      list_answers = 0;
      list_answer_cycles = 0;
      list_answer_max = 0;
      list_first_waits = 0;
      start_cycle = cycle;
      start_bytes = (opcode == 8'h02) ? model.data_write_bytes : model.data_read_bytes;
      repeat (window) @(posedge clk);
      rate = real'(((opcode == 8'h02) ? model.data_write_bytes : model.data_read_bytes) -
                   start_bytes) * 0.48 / real'(cycle - start_cycle);
      list_watch = 0;
      // 64 MiB are still open, so the run ends with a reset rather than a drain
      rst_n = 0;
      disable fork;
    end
  join
  traffic_stop = 1;
  forget_all();
  host.free_pages.delete();
  $display("FIGURE 128 KiB %0s through %0s: %0.2f GB/s of host %0s over %0d cycles from cycle %0d",
           (opcode == 8'h02) ? "reads" : "writes", what, rate,
           (opcode == 8'h02) ? "writes" : "data reads", window, start_cycle);
  $display(
      "FIGURE list waits: %0d segment requests waited %0d cycles on a list line; %0d answers came from a later line",
      list_waits, list_wait_cycles, list_later_lines);
  $display(
      "FIGURE segment answers: %0d, %0.1f cycles from request on average, at most %0d; %0d requests came before their command's first list line",
      list_answers, (list_answers == 0) ? 0.0 : real'(list_answer_cycles) / list_answers,
      list_answer_max, list_first_waits);
  if (list_waits != 0)
    fail($sformatf(
         "tput list: %0d segment requests waited on a list line in steady state", list_waits));
  if (list_later_lines == 0) fail("tput list: no answer came from a later list line");

  // the same shape end to end after the reset
  backend.min_packet_beats = 1;
  boot();
  host.create_pair(1, 16, 16);
  for (int i = 0; i < 4; i++) begin
    c = host.new_cmd(1, opcode);
    build_shape(c, random_lba(), 131072, shape);
    host.submit(c);
  end
  settle();
endtask
