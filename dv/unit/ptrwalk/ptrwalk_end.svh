// List reads after the end of a walk, included in tb

// Commands whose list lines are watched once they have ended. A list line
// of such a command may be on AR up to a cycle after the end and never
// later, whether it is new there or has waited, and the lines past the
// transfer that only a slow line points to are never read at all.
cmd_t end_watched[$];
u64 end_beyond[u64];
int end_late_reads;
int end_beyond_reads;
int end_slow_after;
int end_ahead_reads;
int end_withdrawn;
int end_tag_checks;
bit end_ar_waiting;
bit end_wait_flagged;

function automatic bit end_late_line(u64 line, output cmd_t late);
  foreach (end_watched[i]) begin
    if (end_watched[i].ended_at != 0 && cycle > end_watched[i].ended_at + 1) begin
      foreach (end_watched[i].list_lines[k]) begin
        if (end_watched[i].list_lines[k] == line) begin
          late = end_watched[i];
          return 1;
        end
      end
    end
  end
  return 0;
endfunction

// the tag beside a list read is that of the command whose list holds the line
function automatic void end_check_tag(u64 line);
  foreach (end_watched[i]) begin
    foreach (end_watched[i].list_lines[k]) begin
      if (end_watched[i].list_lines[k] == line) begin
        end_tag_checks++;
        if (int'(artag) != end_watched[i].tag)
          fail($sformatf(
               "%s tag %0d: list line %h read with tag %0d",
               end_watched[i].name,
               end_watched[i].tag,
               line,
               artag
               ));
        return;
      end
    end
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    end_ar_waiting   = 0;
    end_wait_flagged = 0;
  end else begin
    if (arvalid && arready) end_check_tag(araddr & ~64'd63);
    if (end_ar_waiting && !arvalid) end_withdrawn++;
    if (arvalid && end_ar_waiting && !end_wait_flagged) begin
      cmd_t late;
      if (end_late_line(araddr & ~64'd63, late)) begin
        end_late_reads++;
        end_wait_flagged = 1;
        fail($sformatf(
             "%s tag %0d: list line %h still waits on AR at cycle %0d, its walk ended at %0d",
             late.name,
             late.tag,
             araddr & ~64'd63,
             cycle,
             late.ended_at
             ));
      end
    end
    if (!arvalid || arready) end_wait_flagged = 0;
    if (arvalid && !end_ar_waiting) begin
      automatic u64 line = araddr & ~64'd63;
      if (end_beyond.exists(line)) begin
        end_beyond_reads++;
        fail($sformatf(
             "list line %h past the transfer of %s read at cycle %0d",
             line,
             cmd_of_beyond(
                 line
             ),
             cycle
             ));
      end
      foreach (end_watched[i]) begin
        automatic cmd_t c = end_watched[i];
        foreach (c.list_lines[k]) begin
          if (c.list_lines[k] == line && arid[5]) end_ahead_reads++;
        end
        if (c.ended_at != 0 && cycle > c.ended_at + 1) begin
          foreach (c.list_lines[k]) begin
            if (c.list_lines[k] == line) begin
              end_late_reads++;
              fail($sformatf(
                   "%s tag %0d: list line %h read at cycle %0d, its walk ended at %0d",
                   c.name,
                   c.tag,
                   line,
                   cycle,
                   c.ended_at
                   ));
            end
          end
        end
      end
    end
    end_ar_waiting = arvalid && !arready;
  end
end

function automatic string cmd_of_beyond(u64 line);
  foreach (end_watched[i]) begin
    foreach (end_watched[i].list_lines[k]) begin
      if (end_watched[i].list_lines[k] == line) return end_watched[i].name;
    end
  end
  return "a watched command";
endfunction

// a fresh run of lines for one list, apart from every other list
function automatic u64 end_lines(int count);
  u64 at = ((next_seg + 63) & ~64'd63) + 128;
  next_seg = at + 64 * count + 128;
  return at;
endfunction

function automatic void end_desc(cmd_t c, u64 at, bit [127:0] d);
  wr_desc(at, d);
  c.add_list_qword(at, 0);
  c.add_list_qword(at + 8, 0);
endfunction

// A transfer carried by 'carry' segments of two data blocks each, the last
// of them starting 48 bytes into a line, so that its pointer to the next
// segment lies in the line after. Two more segments follow that hold only
// blocks past the transfer. The line of the first of them answers late,
// and the line of the second must never be read.
function automatic cmd_t make_end_list(int unsigned len, int carry, bit h2d, output u64 slow,
                                       output u64 beyond);
  cmd_t c = new();
  u64 base = end_lines(2 * carry + 4);
  u64 seg_at[$];
  int unsigned piece = (len / (2 * carry)) & ~32'd3;
  int unsigned left = len;
  u64 a;

  for (int s = 0; s < carry - 1; s++) seg_at.push_back(base + 64 * s);
  seg_at.push_back(base + 64 * (carry - 1) + 48);
  slow   = base + 64 * (carry + 1);
  beyond = base + 64 * (carry + 3);
  seg_at.push_back(slow);
  seg_at.push_back(beyond);

  c.sgl = 1;
  c.len = len;
  c.h2d = h2d;
  for (int s = 0; s < carry + 2; s++) begin
    for (int k = 0; k < 2; k++) begin
      int unsigned bytes = (s >= carry) ? 256 : (s == carry - 1 && k == 1) ? left : piece;
      a = alloc_bytes(bytes);
      end_desc(c, seg_at[s] + 16 * k, desc(T_DATA, 0, bytes, a));
      if (s < carry) begin
        c.add_region(a, bytes);
        left -= bytes;
      end
    end
    if (s + 1 < carry + 2) begin
      end_desc(c, seg_at[s] + 32, desc(
               (s + 2 == carry + 2) ? T_LAST : T_SEG, 0, (s + 2 == carry + 2) ? 32 : 48, seg_at[s+1]
               ));
    end
  end
  c.dptr = desc(T_SEG, 0, 48, seg_at[0]);
  c.expect_sc = SC_OK;
  c.check_sc = 1;
  return c;
endfunction

// nd_rdma finishes a Write that stopped asking, as it does after a failed
// data read, and the tag goes back to the free list at once.
task automatic finish_early(cmd_t c);
  wait_stopped(c);
  repeat ($urandom_range(0, 40)) @(posedge clk);
  // A finish is raised only once no other is on the port, because a rise in
  // the step in which the last one falls rests on the order of two writes of
  // fin_valid, which the coverage simulator does not keep.
  while (fin_valid) @(posedge clk);
  fin_tag   <= c.tag[TAG_W-1:0];
  fin_valid <= 1;
  @(posedge clk);
  fin_valid <= 0;
  c.ended_at = cycle;
  c.check_sc = 0;
  c.stop_at  = -1;
  finish_cmd(c);
endtask

// The prefetch looks at SGL walks in load order, so a watched command waits
// until the walks loaded before it have been looked at and every stream is
// free.
task automatic ahead_queue_empty();
  for (int waited = 0; waited < 100000; waited++) begin
    if (dut.u_ahead.q_count_q == 0 && !dut.u_ahead.cand_valid_q && dut.u_ahead.live_q == 0) break;
    @(posedge clk);
  end
endtask

// The command after a watched one takes its tag while the late line is
// still out, so a fill of the old walk meets the new one.
task automatic end_reuse(bit h2d);
  cmd_t next = make_sgl(4096 + 4 * $urandom_range(0, 1024), h2d, 10, 1024, 0, SF_NONE);
  submit(next, "list after a late line", h2d);
endtask

// Writes on PRP lists are refused their next line while holders keep every
// walk read ID, and nd_rdma finishes each of them while the refill still
// waits. The IDs come back only after the last finish, so a refill that
// survives the finish can only go out after the end of its walk.
task automatic finish_while_refused(output int finished);
  cmd_t holders[$];
  cmd_t writes [$];
  cmd_t walks  [$];
  finished = 0;
  make_holders(holders);
  for (int i = 0; i < 4; i++) writes.push_back(make_list_walk("write finished while refused", 1));
  walks = {holders, writes};
  prepare(walks);
  hold_every_id(holders);
  refuse(writes);

  foreach (writes[i]) begin
    if (!refused_by.exists(writes[i].want_line)) continue;
    end_watched.push_back(writes[i]);
    finish_early(writes[i]);
    drop_refusal(writes[i].want_line);
    finished++;
  end
  repeat (100) @(posedge clk);

  release_all();
  finish_walks(holders, "holders of the refused writes");
  wait_idle();
endtask

task automatic lists_after_end();
  int unsigned old_min = lat_min;
  int unsigned old_max = lat_max;
  int unsigned old_ready = ar_ready_pct;
  u64 slow;
  u64 beyond;
  int count = 0;
  int refused_fins;
  lat_min = 10;
  lat_max = 60;

  // Reads, Writes and held Reads whose last segment comes long before the
  // late line, paced so the prefetch reads ahead of the walk. In the later
  // rounds the next command takes the tag while the late line is out.
  for (int round = 0; round < 6; round++) begin
    cmd_t c;
    bit   h2d = (round % 3 == 1);
    int   carry = (round % 3 == 2) ? 7 : 3 + round % 3;
    if (round % 3 == 2) begin
      c = make_end_list(2048, carry, 0, slow, beyond);
      c.hold = 1;
      plan_first(c);
    end else begin
      c = make_end_list(1024, carry, h2d, slow, beyond);
    end
    c.pace = 200;
    line_delay[slow] = 1500 + 400 * carry;
    end_beyond[beyond] = 1;
    end_watched.push_back(c);
    ahead_queue_empty();
    submit(c, $sformatf("list past a late line %0d", round), h2d);
    reuse_pct = (round >= 3) ? 100 : 0;
    drain("list past a late line");
    end_reuse(round % 2);
    drain("list after a late line");
    wait_idle();
    if (c.ended_at + 1000 < cycle) end_slow_after++;
    line_delay.delete(slow);
    count++;
  end

  // Writes that stop asking early and are finished by nd_rdma, SGL and
  // PRP, with the read address channel slow enough that reads queue up
  reuse_pct = 100;
  lat_min = 300;
  lat_max = 500;
  ar_ready_pct = 30;
  for (int round = 0; round < 8; round++) begin
    cmd_t c;
    if (round % 2 == 0) begin
      u64 list;
      c = make_prp(262144, 0, 8 * $urandom_range(0, 7), PF_NONE);
      list = c.dptr[127:64];
      for (int k = 0; k < 9; k++) c.list_lines.push_back((list & ~64'd63) + 64 * k);
    end else begin
      c = make_end_list(8192, 5, 1, slow, beyond);
      end_beyond.delete(beyond);
    end
    c.stop_at = 1 + round % 3;
    end_watched.push_back(c);
    ahead_queue_empty();
    submit(c, $sformatf("write stopped early %0d", round), 1);
    fork
      automatic cmd_t fc = c;
      finish_early(fc);
    join_none
    drain("write stopped early");
    end_reuse(1);
    drain("write after an early finish");
    count++;
  end
  wait_idle();

  // Reads and Writes whose lists run on past the transfer, with the host
  // holding AR ready low for 200 to 2,000 cycles at a time. A stall also
  // starts as the last line that a transfer needs is read, so that the read
  // of the line after it still waits on AR when the walk ends.
  reuse_pct = 0;
  lat_min = 10;
  lat_max = 60;
  ar_ready_pct = 90;
  end_withdrawn = 0;
  ar_stall_on = 1;
  fork
    begin
      while (ar_stall_on) begin
        ar_stall = 0;
        repeat ($urandom_range(100, 600)) @(posedge clk);
        ar_stall = ar_stall_on;
        repeat ($urandom_range(200, 2000)) @(posedge clk);
      end
      ar_stall = 0;
    end
  join_none
  for (int round = 0; round < 16; round++) begin
    cmd_t c;
    bit   h2d = (round % 4 == 3);
    c = make_end_list((round % 2) ? 2048 : 1024, 3 + round % 3, h2d, slow, beyond);
    end_beyond.delete(beyond);
    stall_after[slow-64] = 1;
    end_watched.push_back(c);
    submit(c, $sformatf("list under AR stalls %0d", round), h2d);
    repeat ($urandom_range(0, 400)) @(posedge clk);
    count++;
  end
  drain("list under AR stalls");
  stall_after.delete();
  ar_stall_on = 0;
  wait (!ar_stall);
  wait_idle();

  // Writes finished with their refill refused
  finish_while_refused(refused_fins);
  count += refused_fins;

  ar_ready_pct = old_ready;
  reuse_pct = 0;
  lat_min = old_min;
  lat_max = old_max;
  $display(
      "end of walks: %0d watched commands, %0d ended before their late line came back, %0d of their lines read ahead, %0d waiting reads withdrawn",
      count, end_slow_after, end_ahead_reads, end_withdrawn);
  $display("end of walks: %0d Writes finished by nd_rdma with a refused refill waiting",
           refused_fins);
  $display("end of walks: %0d list reads of watched commands checked for their tag",
           end_tag_checks);
  if (end_tag_checks == 0) fail("no list read of a watched command was checked for its tag");
  if (end_slow_after == 0) fail("no late line came back after the end of its walk");
  if (refused_fins == 0) fail("no Write was finished while its refill was refused");
  if (end_ahead_reads == 0) fail("no line of a watched list was read ahead");
  if (end_withdrawn == 0) fail("no waiting list read was withdrawn at the end of its walk");
  end_watched.delete();
  end_beyond.delete();
endtask
