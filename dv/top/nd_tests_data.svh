// Data pointer tests: SGL shapes and errors, list-fed throughput, random mix

localparam bit [14:0] ST_SGL_TYPE = 15'h0011;
localparam bit [14:0] ST_SGL_COUNT = 15'h000E;
localparam bit [14:0] ST_SGL_LENGTH = 15'h000F;
localparam bit [14:0] ST_SGL_LAST = 15'h000D;
localparam bit [14:0] ST_XFER = 15'h0004;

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
// PRP lists of every length
// ---------------------------------------------------------------------
// Every transfer from 1 to 64 pages (the MDTS of 256 KiB), so every list
// length from 2 to 63 entries, with the list starting at a random entry of its
// page so that it chains at every position.
task automatic test_prp_list_lengths();
  nd_cmd c;
  boot();
  host.create_pair(1, 16, 16);
  for (int pages = 1; pages <= 64; pages++) begin
    c = host.new_cmd(1, (pages % 2) ? 8'h02 : 8'h01);
    host.build_rw(c, 64'h80_0000 + 1024 * pages, pages * PAGE, 0, $urandom_range(1, 0
                  ) ? $urandom_range(64, 2) : 0);
    host.submit(c);
    if (pages % 4 == 0) host.wait_cmd(c);
  end
  // with a PRP1 offset the transfer reaches a 65th page
  for (int i = 0; i < 4; i++) begin
    c = host.new_cmd(1, i[0] ? 8'h01 : 8'h02);
    host.build_rw(c, 64'h81_0000 + 1024 * i, 64 * PAGE, 4 * $urandom_range(1023, 1), $urandom_range(
                  64, 2));
    host.submit(c);
  end
  settle(400000);
endtask

// ---------------------------------------------------------------------
// random mix
// ---------------------------------------------------------------------
// Shapes that fail on the design as it stands (dv/known_issues.rst) are drawn
// only with +SGL_KNOWN.
bit draw_known;
int unsigned random_abort_count;
nd_cmd random_cmds[$];

// mostly short transfers, with one in twenty at the MDTS of 512 blocks
function automatic int unsigned random_blocks();
  int draw = $urandom_range(19, 0);
  if (draw < 9) return $urandom_range(8, 1);
  if (draw < 17) return $urandom_range(64, 9);
  if (draw == 17) return 512;
  return $urandom_range(511, 65);
endfunction

// One SGL drawn from the shapes and errors of the directed tests. Error ranges
// go on the never reused region only.
function automatic void random_sgl(nd_cmd c, u64 slba, int unsigned bytes);
  bit [127:0] descs[$];
  int places[$] = '{PLACE_PAGE, PLACE_LINE, PLACE_CROSS};
  int unsigned piece = 4 * $urandom_range(1024, 16);
  int kind = $urandom_range(15, 0);
  bit is_write = (c.opcode == 8'h01);
  sgl_start(c, slba, bytes);
  if (draw_known)
    places = '{PLACE_PAGE, PLACE_LINE, PLACE_CROSS, PLACE_QWORD_LINE, PLACE_QWORD_CROSS};
  if (kind == 0 && bytes <= 65536) begin
    // one block in the SQE, maybe longer than the transfer
    u64 addr = take_region(bytes + 2 * PAGE) + 4 * $urandom_range(1023, 0);
    sgl_in_sqe(c, sgl_make(SGL_DATA, addr, bytes + 512 * $urandom_range(1, 0)));
    return;
  end
  if ($urandom_range(3, 0) == 0)
    descs.push_back(sgl_make(SGL_BUCKET, 0, 4 * $urandom_range(256, 1)));
  data_blocks(c, bytes, piece, $urandom_range(3, 0) == 0, descs);
  if (!is_write && descs.size() > 1 && $urandom_range(2, 0) == 0) begin
    // turn one block into a bit bucket
    int pick = $urandom_range(descs.size() - 1, 0);
    descs[pick][127:124] = SGL_BUCKET;
  end
  case (kind)
    1: descs.push_back(sgl_make(SGL_DATA, host.alloc_page(), 4096));  // longer
    2: begin  // short
      void'(descs.pop_back());
      if (descs.size() == 0) descs.push_back(sgl_make(SGL_BUCKET, 0, 0));
    end
    3: begin  // unsupported type or subtype
      int at = $urandom_range(descs.size() - 1, 0);
      bit [3:0] types[5] = '{4'h4, 4'h5, 4'h6, 4'hE, 4'hF};
      if ($urandom_range(1, 0)) descs[at][127:124] = types[$urandom_range(4, 0)];
      else descs[at][123:120] = 4'h1;
    end
    default: ;
  endcase
  sgl_link(c, descs, $urandom_range(8, 1), places[$urandom_range(places.size()-1, 0)]);
  if (kind == 4) begin  // a segment of zero or 40 bytes
    c.prp2[31:0] = $urandom_range(1, 0) ? 0 : 40;
  end
  if (kind == 5 && c.prp1 >= 64'h0000_0020_0000_0000)  // the first segment fails to read
    add_err_range(c.prp1 & ~u64'(63), 64, 1, 0, $urandom_range(1, 0) ? 2'b10 : 2'b11);
  if (kind == 6) begin  // a data block fails in the host
    int pick = $urandom_range(descs.size() - 1, 0);
    if (descs[pick][127:124] == SGL_DATA && descs[pick][63:0] >= 64'h0000_0020_0000_0000)
      add_err_range(descs[pick][63:0], descs[pick][95:64], !is_write ? 0 : 1, !is_write);
  end
  if (kind == 7 && draw_known) begin  // a Segment descriptor in the last segment
    u64 at = segment_place(PLACE_PAGE);
    sgl_put(at, descs[0]);
    sgl_put(at + 16, sgl_make(SGL_SEGMENT, segment_place(PLACE_PAGE), 16));
    sgl_in_sqe(c, sgl_make(SGL_LAST, at, 32));
  end
endfunction

// keep a queue at its depth with commands of every kind until max_count are issued
task automatic random_mix(int sqid, int depth, int unsigned max_count);
  nd_cmd inflight[$];
  int unsigned issued = 0;
  while (issued < max_count) begin
    for (int i = inflight.size() - 1; i >= 0; i--) if (inflight[i].reaped) inflight.delete(i);
    if (inflight.size() < depth) begin
      bit [7:0] op = ($urandom_range(9, 0) == 0) ? 8'h00 : $urandom_range(2, 1);
      nd_cmd c = host.new_cmd(sqid, op);
      u64 lba = random_lba();
      if (op == 8'h00) host.build_rw(c, lba, 0, 0);
      else if ($urandom_range(2, 0) == 0) random_sgl(c, lba, 512 * random_blocks());
      else
        host.build_rw(c, lba, 512 * random_blocks(), random_offset(), $urandom_range(1, 0
                      ) ? $urandom_range(64, 2) : 0);
      if ($urandom_range(19, 0) == 0)
        be_status_by_lba[c.slba] = (op == 8'h02) ? ST_MEDIA_READ : ST_MEDIA_WRITE_DNR;
      host.submit(c);
      inflight.push_back(c);
      random_cmds.push_back(c);
      issued++;
      traffic_issued++;
    end else begin
      @(posedge clk);
    end
  end
endtask

function automatic void random_tally();
  int unsigned tally[string];
  foreach (random_cmds[i]) begin
    bit [7:0] sc = random_cmds[i].got_status[7:0];
    string key;
    if (!random_cmds[i].reaped) key = "not reaped";
    else if (random_cmds[i].got_status == 0) key = "good";
    else if (random_cmds[i].got_status[10:8] != 0) key = "media error";
    else if (sc == 8'h07) key = "aborted";
    else if (sc == 8'h04) key = "transfer error";
    else key = $sformatf("status %h", sc);
    tally[key]++;
  end
  foreach (tally[key]) $display("random: %0d commands %s", tally[key], key);
endfunction

// Firmware aborts of single commands now and then, until traffic_stop. A
// firmware waits for BUSY to clear before it writes the next command ID,
// unless race is set.
task automatic random_aborts(bit race);
  while (!traffic_stop) begin
    nd_cmd open[$];
    nd_cmd c;
    bit [31:0] status;
    repeat (race ? $urandom_range(3000, 300) : $urandom_range(12000, 3000)) @(posedge clk);
    foreach (commands[k])
    if (!commands[k].admin && !commands[k].cqe_seen && !commands[k].lost)
      open.push_back(commands[k]);
    if (open.size() == 0 || traffic_stop) continue;
    c = open[$urandom_range(open.size()-1, 0)];
    c.abort_ok = 1;
    c.partial_ok = 1;
    if (!race) do firmware.read(FW_ABORT_STATUS, status); while (status[FW_ABORT_BUSY_BIT]);
    firmware.write(FW_ABORT_CID, c.cid);
    firmware.write(FW_ABORT_REQ, c.sqid | (1 << 16));
    random_abort_count++;
  end
endtask

// Every data pointer shape and error, firmware aborts, media errors, SLVERR
// and back-pressure on the host and back end ports, with D2H packets of the
// open Reads interleaved at random.
//   +RANDOM_WRR   weighted round robin with a random class per SQ
//   +SGL_KNOWN    the SGL shapes of the known issues too (random_known)
//   +RANDOM_COAL  interrupt coalescing on random vectors (random_coal)
task automatic random_run(bit known = 0, bit wrr = 0, bit abort_race = 0, bit coal = 0);
  int unsigned count = 40;
  int unsigned per_queue[int];
  int unsigned total = 0;
  bit [1:0] classes[4] = '{QPRIO_URGENT, QPRIO_HIGH, QPRIO_MEDIUM, QPRIO_LOW};
  wrr = wrr || $test$plusargs("RANDOM_WRR");
  coal = coal || $test$plusargs("RANDOM_COAL");
  draw_known = known || $test$plusargs("SGL_KNOWN");
  max_cycles = 3000000;
  boot();
  if (wrr) begin
    host.bar_write(BAR_CC, 0);
    repeat (400) @(posedge clk);
    forget_all();
    host.forget();
    host.enable(32, 1, 0);
    io_queues = (3 < NUM_IOQ) ? 3 : NUM_IOQ;
    for (int q = 1; q <= io_queues; q++) begin
      host.create_cq(q, 8, q, 1);
      host.create_sq(q, 16, q, classes[$urandom_range(3, 0)]);
    end
  end else begin
    create_io_queues(3, 16, 8);
  end
  // With coalescing, a few more commands per queue leave a count open at the
  // end for the timer.
  for (int q = 1; q <= io_queues; q++) begin
    per_queue[q] = count + (coal ? $urandom_range(7, 1) : 0);
    total += per_queue[q];
  end
  if (coal) random_coal_setup();
  set_backpressure(60);
  host_mem.read_latency = $urandom_range(200, 10);
  host_mem.write_latency = $urandom_range(200, 10);
  backend.max_packet_beats = $urandom_range(128, 4);
  backend.d2h_window = $urandom_range(1, 0) ? NUM_TAGS : $urandom_range(8, 1);
  traffic_stop = 0;
  fork
    random_aborts(abort_race);
  join_none
  for (int q = 1; q <= io_queues; q++)
  fork
    automatic int sqid = q;
    random_mix(sqid, 6, per_queue[sqid]);
  join_none
  while (traffic_issued < total) @(posedge clk);
  traffic_stop = 1;
  wait fork;
  settle(1000000);
  if (coal) wait_coal_idle();
  $display("random: %0d firmware aborts, D2H window %0d, packets of up to %0d beats",
           random_abort_count, backend.d2h_window, backend.max_packet_beats);
  random_tally();
  expect_true(commands_done >= total, "random: not every command completed");
  if (coal) begin
    $display("random: %0d coalesced messages (%0d threshold, %0d timer), %0d MSI-X in all",
             model.coal_messages, model.coal_threshold_messages, model.coal_timer_messages,
             model.msix_checked);
    expect_true(model.coal_faults == 0, "random: coalescing faults");
    expect_true(model.coal_messages > 0, "random: no coalesced message");
  end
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
  list_first_cmd = null;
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

      // nd_rdma starts the first Write as soon as it is loaded, before any of
      // its list can be read ahead, and a list of short segments then comes in
      // at one segment per host read. The window opens once that Write is done.
      if (opcode == 8'h01) begin
        while (list_first_cmd == null || !list_first_cmd.cqe_seen) @(posedge clk);
        $display("tput list: first Write SQ %0d CID %0d done at cycle %0d", list_first_cmd.sqid,
                 list_first_cmd.cid, list_first_cmd.cqe_cycle);
      end
      list_waits = 0;
      list_chain_waits = 0;
      list_wait_log.delete();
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
      "FIGURE list waits by chain limit: %0d outside the limit, %0d chain-limited (pointer line less than %0d + %0d cycles before the wait)",
      list_waits - list_chain_waits, list_chain_waits, list_read_cycles, LIST_CHAIN_MARGIN);
  foreach (list_wait_log[i]) begin
    nd_list_wait w = list_wait_log[i];
    string note = list_wait_text(w);
    $display(
        "FIGURE list wait %0d: %s request of SQ %0d CID %0d at %0d, list line 0x%0h at %0d, %0d cycles, %s",
        i + 1, w.mover, w.sqid, w.cid, w.start, w.line, w.ready, w.ready - w.start, note);
  end
  $display(
      "FIGURE segment answers: %0d, %0.1f cycles from request on average, at most %0d; %0d requests came before their command's first list line",
      list_answers, (list_answers == 0) ? 0.0 : real'(list_answer_cycles) / list_answers,
      list_answer_max, list_first_waits);
  // A run of one SGL Read's packets can outrun its chain of segments, which
  // comes in at one segment per host read, so those waits are only reported.
  if (opcode == 8'h02 && shape == SHAPE_SGL_4K) begin
    if (list_waits != list_chain_waits)
      fail($sformatf(
           "tput list: %0d segment requests waited on a list line outside the chain limit",
           list_waits - list_chain_waits
           ));
  end else if (list_waits != 0) begin
    fail($sformatf(
         "tput list: %0d segment requests waited on a list line in steady state", list_waits));
  end

  // A Read with a Segment SGL1 reaches the back end only once its first list
  // line is on chip, so no segment request of it can come before that line.
  if (opcode == 8'h02 && shape == SHAPE_SGL_4K) begin
    $display("FIGURE 128 KiB SGL reads: %0.2f GB/s of host writes (target 13.8)", rate);
    $display("FIGURE 128 KiB SGL reads: %0d chain-limited list waits", list_chain_waits);
    if (rate < 13.8) fail($sformatf("target missed: 128 KiB SGL reads at %0.2f GB/s", rate));
    if (list_first_waits != 0)
      fail($sformatf(
           "tput list: %0d segment requests came before their command's first list line",
           list_first_waits
           ));
  end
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
