// Top-level tests of abort scope, H2D order and reserved register bits

localparam bit [31:0] FW_ARB_FIELDS = 32'hFFFF_FF07;  // AB, LPW, MPW and HPW

function automatic bit at_backend(nd_cmd c);
  foreach (backend.in_flight[tag]) if (backend.in_flight[tag].slba == c.slba) return 1;
  return 0;
endfunction

task automatic abort_and_wait(bit [31:0] request);
  bit [31:0] status;
  firmware.write(FW_ABORT_REQ, request);
  do firmware.read(FW_ABORT_STATUS, status); while (status[FW_ABORT_BUSY_BIT]);
endtask

// Abort requests for an empty SQ 1 while eight Reads run on SQ 2. Four Reads
// written into SQ 1 after BUSY reads 0 were not there when the request was
// taken, so they must end with the back end status.
task automatic test_abort_late_sq();
  int unsigned delays[] = '{0, 100, 200, 300};
  int unsigned failed = 0;
  nd_cmd late[$];
  boot();
  host.create_pair(1, 32, 32);
  host.create_pair(2, 32, 32);
  traffic_stop = 0;
  fork
    keep_depth(2, 8, 8'h02, 512, 1 << 30);
  join_none
  repeat (500) @(posedge clk);

  foreach (delays[d]) begin
    int unsigned good = 0;
    abort_and_wait(32'h0000_0001);
    repeat (delays[d]) @(posedge clk);
    late.delete();
    for (int i = 0; i < 4; i++) begin
      nd_cmd c = host.new_cmd(1, 8'h02);
      host.build_rw(c, 64'h5_0000 + 64 * (4 * d + i), 512, 0);
      host.submit(c, 0);
      late.push_back(c);
    end
    host.ring_sq(1);
    foreach (late[i]) host.wait_cmd(late[i]);

    foreach (late[i]) begin
      if (late[i].got_status == late[i].exp_status) good++;
      else
        $display(
            "abort_late_sq: delay %0d, CID %0d status %h, expected %h",
            delays[d],
            late[i].cid,
            late[i].got_status,
            late[i].exp_status
        );
    end
    $display("FIGURE abort then submit after %0d cycles: %0d of 4 Reads with their own status",
             delays[d], good);
    failed += 4 - good;
  end

  traffic_stop = 1;
  wait fork;
  expect_true(failed == 0, $sformatf(
              "abort_late_sq: %0d of 16 Reads submitted after the request did not end with their own status",
              failed
              ));
  settle();
endtask

// Eight Reads and Read A of SQ 1 wait at the back end. Firmware aborts A by
// CID, A is released once BUSY reads 0, and Read B reuses the CID of A once
// A is reaped. A may end either way, B must end with its own status, which
// is a media error in odd rounds.
task automatic test_abort_cid_reuse();
  int unsigned rounds = 12;
  int unsigned b_good = 0;
  int unsigned a_aborted = 0;
  u64 lba = 64'h6_0000;
  boot();
  host.create_pair(1, 32, 32);

  for (int r = 0; r < rounds; r++) begin
    nd_cmd others[$];
    nd_cmd a;
    nd_cmd b;

    // eight Reads and A held at the back end
    for (int i = 0; i < 9; i++) begin
      nd_cmd c = host.new_cmd(1, 8'h02);
      host.build_rw(c, lba, 512, 0);
      lba += 64;
      backend.hold_lba[c.slba] = 1;
      host.submit(c);
      if (i < 8) others.push_back(c);
      else a = c;
    end
    a.abort_ok   = 1;
    a.partial_ok = 1;
    foreach (others[i]) while (!at_backend(others[i])) @(posedge clk);
    while (!at_backend(a)) @(posedge clk);
    repeat (50) @(posedge clk);

    firmware.write(FW_ABORT_CID, a.cid);
    abort_and_wait(32'h0001_0001);
    backend.hold_lba.delete(a.slba);
    host.wait_cmd(a);
    if (a.got_status == 15'h0007) a_aborted++;

    // B takes the CID that A has just given back
    b = host.new_cmd(1, 8'h02);
    b.cid = a.cid;
    if (r % 2) be_status_by_lba[lba] = ST_MEDIA_READ;
    host.build_rw(b, lba, 512, 0);
    lba += 64;
    host.submit(b);
    host.wait_cmd(b);
    $display("abort_cid_reuse: round %0d, CID %0d, A status %h, B status %h, B expected %h", r,
             a.cid, a.got_status, b.got_status, b.exp_status);
    if (b.got_status == b.exp_status) b_good++;

    foreach (others[i]) backend.hold_lba.delete(others[i].slba);
    foreach (others[i]) host.wait_cmd(others[i]);
  end

  $display(
      "FIGURE abort by CID then CID reused: B with its own status in %0d of %0d rounds, A aborted in %0d",
      b_good, rounds, a_aborted);
  expect_true(
      b_good == rounds, $sformatf(
      "abort_cid_reuse: B ended with another status in %0d of %0d rounds", rounds - b_good, rounds
      ));
  settle();
endtask

// One 4 KiB Write while the back end holds be_cmd_ready and h2d_tready low.
// The back end model also fails on every early cycle, in every test.
task automatic test_h2d_before_cmd();
  int unsigned window = 1500;
  int unsigned early = 0;
  int unsigned waiting = 0;
  int tag;
  nd_cmd c;
  boot();
  host.create_pair(1, 32, 32);
  backend.cmd_ready_pct = 0;
  backend.h2d_ready_pct = 0;
  repeat (4) @(posedge clk);

  host.io(1, 8'h01, 64'h7_8000, 4096, 0, 1, c);
  while (!be_cmd_valid) @(posedge clk);
  tag = be_cmd_tag;
  expect_true(be_cmd_write, "h2d_before_cmd: the first command presented is not the Write");
  repeat (window) begin
    @(posedge clk);
    if (be_cmd_valid && be_cmd_tag == tag) waiting++;
    if (h2d_tvalid) early++;
  end
  $display(
      "FIGURE H2D before its command: h2d_tvalid in %0d of %0d cycles, tag %0d presented in %0d",
      early, window, tag, waiting);
  expect_true(waiting == window, "h2d_before_cmd: the Write left the command port while not ready");
  expect_true(early == 0, $sformatf(
              "h2d_before_cmd: h2d_tvalid high in %0d cycles before the command handshake", early));

  backend.cmd_ready_pct = 100;
  backend.h2d_ready_pct = 100;
  host.wait_cmd(c);
  expect_true(backend.h2d_bytes == 4096, $sformatf(
              "h2d_before_cmd: the back end took %0d H2D bytes", backend.h2d_bytes));
  settle();
endtask

// Bits 7:3 of FW_ARB are reserved and read 0, the fields read back as written
task automatic test_fw_arb_reserved();
  bit [31:0] patterns[] = '{
      32'h0000_00F8,
      32'h0000_0008,
      32'h0000_0080,
      32'hFFFF_FFFF,
      32'h0302_01FB,
      32'hA5A5_A5A5,
      32'h0000_0000
  };
  int unsigned wrong = 0;
  nd_cmd c;
  boot();
  host.create_pair(1, 32, 32);

  foreach (patterns[i]) begin
    bit [31:0] value;
    bit [31:0] expected = patterns[i] & FW_ARB_FIELDS;
    firmware.write(FW_ARB, patterns[i]);
    firmware.read(FW_ARB, value);
    $display("fw_arb_reserved: wrote %h, read %h, expected %h", patterns[i], value, expected);
    if (value != expected) wrong++;
  end
  $display("FIGURE FW_ARB reserved bits: %0d of %0d patterns read back wrong", wrong,
           patterns.size());
  expect_true(wrong == 0, $sformatf(
              "fw_arb_reserved: %0d of %0d writes read back with other bits", wrong, patterns.size()
              ));

  firmware.write(FW_ARB, FW_ARB_RESET);
  io_wait(1, 8'h02, 64'h7_9000, 4096, 0, c);
  settle();
endtask

task automatic run_abort_test(string name, output bit found);
  found = 1;
  case (name)
    "abort_late_sq": test_abort_late_sq();
    "abort_cid_reuse": test_abort_cid_reuse();
    "h2d_before_cmd": test_h2d_before_cmd();
    "fw_arb_reserved": test_fw_arb_reserved();
    default: found = 0;
  endcase
endtask
