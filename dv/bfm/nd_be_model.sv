// Flash back end: commands, H2D and D2H streams, done

module nd_be_model
  import nd_tb_pkg::*;
#(
    parameter int NUM_TAGS = 1024
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         cmd_valid,
    output logic         cmd_ready,
    input  logic [  9:0] cmd_tag,
    input  logic [  5:0] cmd_func,
    input  logic         cmd_read,
    input  logic         cmd_write,
    input  logic         cmd_flush,
    input  logic [ 31:0] cmd_nsid,
    input  logic [ 63:0] cmd_slba,
    input  logic [ 15:0] cmd_nlb,
    input  logic         cmd_fua,
    input  logic [ 18:0] cmd_bytes,
    input  logic         h2d_tvalid,
    output logic         h2d_tready,
    input  logic [255:0] h2d_tdata,
    input  logic [ 31:0] h2d_tkeep,
    input  logic         h2d_tlast,
    input  logic [  9:0] h2d_tid,
    input  logic         h2d_tuser,
    output logic         d2h_tvalid,
    input  logic         d2h_tready,
    output logic [255:0] d2h_tdata,
    output logic         d2h_tlast,
    output logic [  9:0] d2h_tid,
    output logic         done_valid,
    input  logic         done_ready,
    output logic [  9:0] done_tag,
    output logic [ 14:0] done_status
);

  int unsigned cmd_ready_pct = 100;
  int unsigned h2d_ready_pct = 100;
  int unsigned d2h_valid_pct = 100;
  int unsigned min_latency = 4;
  int unsigned max_latency = 60;
  int unsigned max_packet_beats = 128;
  int unsigned min_packet_beats = 1;
  int unsigned d2h_window = 8;
  bit d2h_in_turn = 0;  // the oldest Read first, and to the back of the line after each packet
  bit hold = 0;  // hold every D2H packet and done until released
  bit hold_lba[u64];  // hold the D2H packets and done of commands at these LBAs

  // long windows of cmd_ready low, off while cmd_stall_max is 0
  int unsigned cmd_stall_min = 0;
  int unsigned cmd_stall_max = 0;
  int unsigned cmd_open_min = 1;
  int unsigned cmd_open_max = 1;
  u64 cmd_stall_until;
  u64 cmd_open_until;
  int unsigned cmd_stalls;
  int unsigned cmd_stall_longest;

  // Data read before a stop can fill the 24 KiB reorder buffer of nd_rdma and a
  // beat or two behind it, so a Write of a stopped function with more than this
  // left at its x + 6 cannot end in full without host reads after the stop.
  localparam int unsigned STOP_BUFFER_BYTES = 24 * 1024 + 64;

  class nd_be_cmd;
    int tag;
    bit read;
    bit write;
    bit flush;
    int unsigned nsid;
    u64 slba;
    int nlb;
    bit fua;
    int unsigned bytes;
    int unsigned sent;  // D2H bytes sent
    int unsigned packet_left;  // beats left in the open packet
    int unsigned got;  // H2D bytes taken
    u64 start;
    bit data_done;
    bit h2d_cut;
    int func;
    bit stop_seen;
    int unsigned got_at_stop;
  endclass

  class nd_done;
    int tag;
    bit [14:0] status;
    u64 due;
  endclass

  nd_be_cmd in_flight[int];
  nd_be_cmd d2h_pending[$];
  nd_be_cmd h2d_expected[$];
  nd_be_cmd d2h_open;
  nd_done done_queue[$];
  int unsigned commands_seen;
  int unsigned reads_seen;
  int unsigned writes_seen;
  int unsigned flushes_seen;
  int unsigned dones_sent;
  int unsigned h2d_cut_count;
  int unsigned h2d_cut_by_func[int];
  int unsigned full_after_stop;
  u64 last_done_by_func[int];
  u64 done_cycle_by_tag[int];
  u64 h2d_bytes;
  u64 d2h_bytes;
  int h2d_early_tag = -1;

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99, 0) < pct);
  endfunction

  function automatic void schedule_done(nd_be_cmd c);
    nd_done d = new();
    d.tag = c.tag;
    d.status = be_status_by_lba.exists(c.slba) ? be_status_by_lba[c.slba] : 15'h0000;
    d.due = cycle + $urandom_range(max_latency, min_latency);
    done_queue.push_back(d);
  endfunction

  function automatic bit [255:0] d2h_beat(nd_be_cmd c);
    bit [255:0] beat;
    for (int b = 0; b < 32; b++)
    beat[8*b+:8] = pattern_byte(SALT_READ + c.nsid, lba_byte(c.slba, c.sent + b));
    return beat;
  endfunction

  function automatic void take_command();
    nd_be_cmd c = new();
    c.tag   = cmd_tag;
    c.read  = cmd_read;
    c.write = cmd_write;
    c.flush = cmd_flush;
    c.nsid  = cmd_nsid;
    c.slba  = cmd_slba;
    c.nlb   = cmd_nlb;
    c.fua   = cmd_fua;
    c.bytes = cmd_bytes;
    c.func  = cmd_func;
    c.start = cycle + $urandom_range(max_latency, min_latency);
    commands_seen++;
    if (cmd_tag >= NUM_TAGS) fail($sformatf("back end: tag %0d out of range", cmd_tag));
    if (in_flight.exists(cmd_tag))
      fail($sformatf("back end: tag %0d dispatched again before its done", cmd_tag));
    if ((cmd_read + cmd_write + cmd_flush) != 1)
      fail($sformatf(
           "back end: tag %0d opcode not one-hot (%b%b%b)", cmd_tag, cmd_read, cmd_write, cmd_flush
           ));
    if (!cmd_flush && cmd_bytes != (cmd_nlb + 1) * 512)
      fail($sformatf("back end: tag %0d has %0d bytes for NLB %0d", cmd_tag, cmd_bytes, cmd_nlb));
    if (cmd_flush && cmd_bytes != 0)
      fail($sformatf("back end: Flush tag %0d has %0d bytes", cmd_tag, cmd_bytes));
    in_flight[cmd_tag] = c;
    if (cmd_read) begin
      reads_seen++;
      d2h_pending.push_back(c);
      be_d2h_given_by_lba[c.slba]  = 0;
      be_read_taken_by_lba[c.slba] = cycle;
    end else if (cmd_write) begin
      writes_seen++;
      h2d_expected.push_back(c);
      // a Write's done may come before its data has arrived
      if ($urandom_range(3, 0) == 0) schedule_done(c);
    end else begin
      flushes_seen++;
      schedule_done(c);
    end
  endfunction

  function automatic void take_h2d();
    nd_be_cmd c;
    int unsigned remaining;
    bit [31:0] keep_expected;
    if (h2d_expected.size() == 0) begin
      fail($sformatf("back end: H2D beat for tag %0d with no Write outstanding", h2d_tid));
      return;
    end
    c = h2d_expected[0];
    if (h2d_tid != c.tag)
      fail($sformatf(
           "back end: H2D beat for tag %0d, expected tag %0d (dispatch order)", h2d_tid, c.tag));
    remaining = c.bytes - c.got;
    keep_expected = (remaining >= 32) ? 32'hFFFF_FFFF : ((32'h1 << remaining) - 1);
    if (h2d_tkeep != keep_expected && !(h2d_tlast && h2d_tuser))
      fail($sformatf(
           "back end: tag %0d TKEEP %h at byte %0d, expected %h",
           c.tag,
           h2d_tkeep,
           c.got,
           keep_expected
           ));
    if (!h2d_tuser)
      for (int b = 0; b < 32; b++) begin
        byte unsigned want;
        if (!keep_expected[b]) continue;
        want = pattern_byte(SALT_WRITE + c.nsid, lba_byte(c.slba, c.got + b));
        if (h2d_tdata[8*b+:8] !== want) begin
          fail($sformatf(
               "back end: tag %0d H2D byte %0d is %h, expected %h",
               c.tag,
               c.got + b,
               h2d_tdata[8*b+:8],
               want
               ));
          break;
        end
      end
    c.got += (remaining >= 32) ? 32 : remaining;
    h2d_bytes += (remaining >= 32) ? 32 : remaining;
    if (h2d_tuser && !h2d_tlast)
      fail($sformatf("back end: tag %0d TUSER set on a beat that is not last", c.tag));
    if (h2d_tlast) begin
      if (h2d_tuser) begin
        c.h2d_cut = 1;
        h2d_cut_count++;
        h2d_cut_by_func[c.func]++;
      end else if (c.got != c.bytes) begin
        fail($sformatf("back end: tag %0d TLAST after %0d of %0d bytes", c.tag, c.got, c.bytes));
      end else if (c.stop_seen && c.bytes - c.got_at_stop > STOP_BUFFER_BYTES) begin
        full_after_stop++;
        fail($sformatf(
             "back end: tag %0d of stopped function %0d ended in full without TUSER at %0d, %0d of %0d bytes had come at its stop",
             c.tag,
             c.func,
             cycle,
             c.got_at_stop,
             c.bytes
             ));
      end
      void'(h2d_expected.pop_front());
      c.data_done = 1;
      begin
        bit scheduled = 0;
        foreach (done_queue[i]) if (done_queue[i].tag == c.tag) scheduled = 1;
        // a done already on the port has left the queue but not yet the table
        if (done_valid && done_tag == c.tag) scheduled = 1;
        if (!scheduled && in_flight.exists(c.tag) && in_flight[c.tag] == c) schedule_done(c);
      end
    end else if (c.got >= c.bytes) begin
      fail($sformatf("back end: tag %0d H2D runs past %0d bytes without TLAST", c.tag, c.bytes));
    end
  endfunction

  function automatic bit held(int tag);
    if (hold) return 1;
    return in_flight.exists(tag) && hold_lba.exists(in_flight[tag].slba);
  endfunction

  // A back end may file H2D data under the tag of its last command handshake,
  // so a beat presented before the handshake of its own Write is an error. A
  // beat in the cycle of the handshake is taken as after it.
  function automatic void check_h2d_command();
    foreach (h2d_expected[i])
    if (h2d_expected[i].tag == h2d_tid) begin
      h2d_early_tag = -1;
      return;
    end
    if (h2d_tid != h2d_early_tag)
      fail($sformatf("back end: H2D valid for tag %0d before the handshake of its Write", h2d_tid));
    h2d_early_tag = h2d_tid;
  endfunction

  // A stall window is drawn at the end of each open window.
  function automatic bit cmd_stalled();
    int unsigned stall;
    if (cmd_stall_max == 0) return 0;
    if (cycle >= cmd_open_until) begin
      stall = $urandom_range(cmd_stall_max, cmd_stall_min);
      cmd_stall_until = cycle + stall;
      cmd_open_until = cmd_stall_until + $urandom_range(cmd_open_max, cmd_open_min);
      cmd_stalls++;
      if (stall > cmd_stall_longest) cmd_stall_longest = stall;
    end
    return cycle < cmd_stall_until;
  endfunction

  function automatic nd_be_cmd pick_d2h();
    nd_be_cmd eligible[$];
    if (hold) return null;
    // interleave among the oldest few Reads, as a flash back end with a few dies busy would
    foreach (d2h_pending[i]) begin
      if (hold_lba.exists(d2h_pending[i].slba)) continue;
      if (d2h_pending[i].start <= cycle) eligible.push_back(d2h_pending[i]);
      if (eligible.size() >= d2h_window) break;
    end
    if (eligible.size() == 0) return null;
    if (d2h_in_turn) return eligible[0];
    return eligible[$urandom_range(eligible.size()-1, 0)];
  endfunction

  function automatic void clear_state();
    in_flight.delete();
    d2h_pending.delete();
    h2d_expected.delete();
    d2h_open = null;
    done_queue.delete();
    h2d_early_tag = -1;
    be_d2h_given_by_lba.delete();
  endfunction

  initial begin
    cmd_ready = 0;
    h2d_tready = 0;
    d2h_tvalid = 0;
    d2h_tdata = 0;
    d2h_tlast = 0;
    d2h_tid = 0;
    done_valid = 0;
    done_tag = 0;
    done_status = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_state();
      cmd_ready  <= 0;
      h2d_tready <= 0;
      d2h_tvalid <= 0;
      d2h_tlast  <= 0;
      done_valid <= 0;
    end else begin
      if (cmd_valid && cmd_ready) take_command();
      if (h2d_tvalid) check_h2d_command();
      else h2d_early_tag = -1;

      // the H2D bytes of each Write of a stopped function at its x + 6
      if (func_stop_at.num() > 0)
        foreach (h2d_expected[i])
        if (!h2d_expected[i].stop_seen && func_stop_at.exists(
                h2d_expected[i].func
            ) && cycle >= func_stop_at[h2d_expected[i].func] + STOP_PORT_LAG) begin
          h2d_expected[i].stop_seen   = 1;
          h2d_expected[i].got_at_stop = h2d_expected[i].got;
        end
      if (h2d_tvalid && h2d_tready) take_h2d();

      // D2H, one packet at a time
      if (d2h_tvalid && d2h_tready) begin
        d2h_open.sent += 32;
        d2h_bytes += 32;
        d2h_open.packet_left--;
        be_d2h_given_by_lba[d2h_open.slba] = d2h_open.sent;
        if (d2h_open.sent >= d2h_open.bytes) begin
          be_d2h_end_by_lba[d2h_open.slba] = cycle;
          if (bucket_read_by_lba.exists(d2h_open.slba)) begin
            be_bucket_end_lba.push_back(d2h_open.slba);
            be_bucket_end_cycle.push_back(cycle);
            be_bucket_end_given.push_back(be_d2h_given_by_lba);
          end
          be_d2h_given_by_lba.delete(d2h_open.slba);
          foreach (d2h_pending[i])
          if (d2h_pending[i] == d2h_open) begin
            d2h_pending.delete(i);
            break;
          end
          schedule_done(d2h_open);
          d2h_open = null;
        end else if (d2h_open.packet_left == 0) begin
          if (d2h_in_turn)
            foreach (d2h_pending[i])
            if (d2h_pending[i] == d2h_open) begin
              d2h_pending.delete(i);
              d2h_pending.push_back(d2h_open);
              break;
            end
          d2h_open = null;
        end
      end
      if (!(d2h_tvalid && !d2h_tready)) begin
        if (d2h_open == null) begin
          d2h_open = pick_d2h();
          if (d2h_open != null) begin
            automatic int unsigned beats_left = (d2h_open.bytes - d2h_open.sent + 31) / 32;
            automatic int unsigned beats = $urandom_range(max_packet_beats, min_packet_beats);
            d2h_open.packet_left = (beats < beats_left) ? beats : beats_left;
          end
        end
        if (d2h_open != null && chance(d2h_valid_pct)) begin
          d2h_tvalid <= 1;
          d2h_tdata <= d2h_beat(d2h_open);
          d2h_tid <= d2h_open.tag;
          d2h_tlast <= (d2h_open.packet_left == 1);
        end else begin
          d2h_tvalid <= 0;
          d2h_tlast  <= 0;
        end
      end

      // done, exactly one per tag
      if (done_valid && done_ready) begin
        if (!in_flight.exists(done_tag))
          fail($sformatf("back end: second done for tag %0d", done_tag));
        else begin
          be_done_cycle_by_lba[in_flight[done_tag].slba] = cycle;
          last_done_by_func[in_flight[done_tag].func] = cycle;
          done_cycle_by_tag[done_tag] = cycle;
        end
        in_flight.delete(done_tag);
        dones_sent++;
      end
      if (!(done_valid && !done_ready)) begin
        automatic int pick = -1;
        foreach (done_queue[i])
        if (done_queue[i].due <= cycle && !held(done_queue[i].tag)) begin
          pick = i;
          break;
        end
        if (pick >= 0) begin
          done_valid <= 1;
          done_tag <= done_queue[pick].tag;
          done_status <= done_queue[pick].status;
          done_queue.delete(pick);
        end else begin
          done_valid <= 0;
        end
      end

      cmd_ready  <= chance(cmd_ready_pct) && !cmd_stalled();
      h2d_tready <= chance(h2d_ready_pct);
    end
  end

  function automatic int unsigned open_count();
    return in_flight.size();
  endfunction

endmodule
