// nd_wdma against a walker model, back-end and firmware packet sources and a
// host memory slave, with every written byte and every finish checked

module tb;

  parameter int NUM_IOQ = 128;
  parameter int NUM_TAGS = 64;
  parameter int NUM_RD = 48;
  parameter int NUM_CMDS = 240;
  parameter int PERF_CMDS = 64;
  parameter int NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  localparam int STOP_BATCH = 40;
  localparam int STOP_FIRST = NUM_CMDS + PERF_CMDS;
  localparam int DIRECTED_FIRST = STOP_FIRST + 2 * STOP_BATCH;
  localparam int DIRECTED_CMDS = 400;
  localparam int ALL_CMDS = DIRECTED_FIRST + DIRECTED_CMDS;
  // a command whose end is dropped finishes within this many cycles of its
  // last beat, leaving out the cycles the ports held it up
  localparam int END_BOUND = 80;
  localparam int MAX_ACTIVE = 16;
  localparam int REGION_SHIFT = 24;
  localparam int WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ctl_clear = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  logic d2h_tvalid = 1'b0;
  logic d2h_tready;
  logic [DATA_W-1:0] d2h_tdata = '0;
  logic d2h_tlast = 1'b0;
  logic [BE_TAG_W-1:0] d2h_tid = '0;
  logic fws_tvalid = 1'b0;
  logic fws_tready;
  logic [DATA_W-1:0] fws_tdata = '0;
  logic fws_tlast = 1'b0;
  logic [TAG_W-1:0] fws_tid = '0;
  logic [NUM_TAGS-1:0] abort_vec = '0;
  logic [NUM_FUNC-1:0] func_stop = '0;
  logic seg_req_valid;
  logic seg_req_ready = 1'b0;
  logic [TAG_W-1:0] seg_req_tag;
  logic [SEG_W-1:0] seg_req_max;
  logic seg_rsp_valid = 1'b0;
  logic seg_rsp_ready;
  logic [ADDR_W-1:0] seg_rsp_addr = '0;
  logic [SEG_W-1:0] seg_rsp_len = '0;
  logic seg_rsp_last = 1'b0;
  logic seg_rsp_bucket = 1'b0;
  logic seg_rsp_err = 1'b0;
  logic [SC_W-1:0] seg_rsp_sc = '0;
  logic [FUNC_W-1:0] seg_rsp_func = '0;
  logic awvalid;
  logic awready = 1'b0;
  logic [ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [AXI_USER_W-1:0] awuser;
  logic wvalid;
  logic wready = 1'b0;
  logic [DATA_W-1:0] wdata;
  logic [STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid = 1'b0;
  logic [1:0] bresp = 2'b00;
  logic fin_valid;
  logic [TAG_W-1:0] fin_tag;
  logic fin_fw;
  logic fin_err;
  logic [SC_W-1:0] fin_sc;
  logic idle;

  nd_wdma #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_clear          (ctl_clear),
      .d2h_tvalid         (d2h_tvalid),
      .d2h_tready         (d2h_tready),
      .d2h_tdata          (d2h_tdata),
      .d2h_tlast          (d2h_tlast),
      .d2h_tid            (d2h_tid),
      .regs_fws_tvalid    (fws_tvalid),
      .regs_fws_tready    (fws_tready),
      .regs_fws_tdata     (fws_tdata),
      .regs_fws_tlast     (fws_tlast),
      .regs_fws_tid       (fws_tid),
      .tags_abort_vec     (abort_vec),
      .ctl_func_stop      (func_stop),
      .wdma_seg_req_valid (seg_req_valid),
      .wdma_seg_req_ready (seg_req_ready),
      .wdma_seg_req_tag   (seg_req_tag),
      .wdma_seg_req_max   (seg_req_max),
      .wdma_seg_rsp_valid (seg_rsp_valid),
      .wdma_seg_rsp_ready (seg_rsp_ready),
      .wdma_seg_rsp_addr  (seg_rsp_addr),
      .wdma_seg_rsp_len   (seg_rsp_len),
      .wdma_seg_rsp_last  (seg_rsp_last),
      .wdma_seg_rsp_bucket(seg_rsp_bucket),
      .wdma_seg_rsp_err   (seg_rsp_err),
      .wdma_seg_rsp_sc    (seg_rsp_sc),
      .wdma_seg_rsp_func  (seg_rsp_func),
      .wdma_awvalid       (awvalid),
      .wdma_awready       (awready),
      .wdma_awaddr        (awaddr),
      .wdma_awlen         (awlen),
      .wdma_awuser        (awuser),
      .wdma_wvalid        (wvalid),
      .wdma_wready        (wready),
      .wdma_wdata         (wdata),
      .wdma_wstrb         (wstrb),
      .wdma_wlast         (wlast),
      .wdma_bvalid        (bvalid),
      .wdma_bresp         (bresp),
      .wdma_fin_valid     (fin_valid),
      .wdma_fin_tag       (fin_tag),
      .wdma_fin_fw        (fin_fw),
      .wdma_fin_err       (fin_err),
      .wdma_fin_sc        (fin_sc),
      .wdma_idle          (idle)
  );

  // ---------------------------------------------------------------------
  // commands: each is a transfer described by pieces of host memory, in
  // stream order, every piece either data or bit bucket

  typedef struct {
    longint addr;
    int len;
    int off;
    bit bucket;
  } piece_t;

  piece_t pieces[ALL_CMDS][$];
  int cmd_tag[ALL_CMDS];
  logic [FUNC_W-1:0] cmd_func[ALL_CMDS];
  int cmd_len[ALL_CMDS];
  bit cmd_fw[ALL_CMDS];
  int cmd_err_at[ALL_CMDS];
  logic [7:0] cmd_err_sc[ALL_CMDS];
  bit cmd_abort[ALL_CMDS];
  int cmd_abort_delay[ALL_CMDS];
  bit cmd_slverr_ok[ALL_CMDS];
  int cmd_sent[ALL_CMDS];
  int cmd_epoch[ALL_CMDS];
  longint cmd_start[ALL_CMDS];

  int walk_pos[ALL_CMDS];
  bit walk_err_given[ALL_CMDS];
  bit walk_done[ALL_CMDS];
  bit aborted[ALL_CMDS];
  bit slverr_hit[ALL_CMDS];
  bit fin_seen[ALL_CMDS];
  int bursts_open[ALL_CMDS];
  longint last_beat_at[ALL_CMDS];
  longint held_at_last[ALL_CMDS];
  longint last_b_shown[ALL_CMDS];
  bit end_dropped[ALL_CMDS];
  bit dir_dropped[ALL_CMDS];
  bit late_seen[ALL_CMDS];
  int b_lat[ALL_CMDS];
  longint b_hold_until[ALL_CMDS];
  byte unsigned wr_count[ALL_CMDS][];
  longint beat_at[ALL_CMDS][];
  longint abort_at[ALL_CMDS];
  longint slverr_at[ALL_CMDS];
  bit stop_hit[ALL_CMDS];
  longint stop_hit_at[ALL_CMDS];

  int tag_owner[NUM_TAGS];
  int active_cmds = 0;
  int fins = 0;
  int errors = 0;
  longint cycle = 0;
  longint aw_count = 0;
  longint b_count = 0;
  bit perf = 1'b0;
  int issued = 0;
  int epoch = 0;
  int dropped = 0;
  int be_queue[$];
  int fw_queue[$];
  int live_cmds[$];

  // Cycles that the end bound leaves out: a W beat or an AW shown and not
  // taken, a segment request that waits for the walker, and a beat taken
  // from the other source, whose packet goes in whole ahead of the
  // command's last beats. Index 0 counts for back-end commands, 1 for
  // firmware ones.
  longint held_cycles[2] = '{0, 0};

  // test knobs, changed in phases
  int gap_pct = 20;
  int aw_stall_pct = 20;
  int w_stall_pct = 10;
  int b_lat_min = 10;
  int b_lat_max = 300;
  int walk_stall_pct = 20;
  int walk_lat_min = 1;
  int walk_lat_max = 6;
  int slverr_pct = 30;
  int func_lo = 0;
  int func_hi = NUM_VF;

  function automatic logic [7:0] pattern(int inst, int off);
    return 8'((inst * 37) ^ (off * 7) ^ (off >> 8) ^ 8'h5a);
  endfunction

  function automatic logic [DATA_W-1:0] beat_data(int inst, int off);
    logic [DATA_W-1:0] data;
    for (int lane = 0; lane < STRB_W; lane++) begin
      data[lane*8+:8] = (off + lane < cmd_len[inst]) ? pattern(inst, off + lane) : 8'($urandom());
    end
    return data;
  endfunction

  function automatic longint end_bound(int inst);
    return last_beat_at[inst] + END_BOUND + (held_cycles[cmd_fw[inst]] - held_at_last[inst]);
  endfunction

  function automatic int min2(int a, int b);
    return (a < b) ? a : b;
  endfunction

  // pieces of a new command, placed in its own region of host memory
  task automatic gen_cmd(int inst, bit fw, bit aligned);
    longint cursor;
    int pos;
    int style;
    int len;
    bit bucket;
    piece_t piece;

    pieces[inst].delete();
    cmd_fw[inst] = fw;
    if (fw) cmd_len[inst] = $urandom_range(1, 4096);
    else if (aligned) cmd_len[inst] = 4096;
    else cmd_len[inst] = 512 * $urandom_range(1, 16);
    cursor = (longint'(inst) + 1) << REGION_SHIFT;
    cursor += longint'($urandom_range(0, 3071)) << 12;
    style = aligned ? 0 : $urandom_range(0, 9);
    pos   = 0;
    if (style < 4) begin
      // PRP: PRP1 with a dword offset, then whole pages
      if (!aligned && $urandom_range(1)) cursor += 4 * $urandom_range(0, 1023);
      while (pos < cmd_len[inst]) begin
        len   = min2(cmd_len[inst] - pos, 4096 - int'(cursor % 4096));
        piece = '{addr: cursor, len: len, off: pos, bucket: 1'b0};
        pieces[inst].push_back(piece);
        pos += len;
        cursor = ((cursor >> 12) + 1 + $urandom_range(0, 3)) << 12;
      end
    end else begin
      // SGL: data blocks and bit buckets of random dword lengths
      while (pos < cmd_len[inst]) begin
        len = 4 * $urandom_range(1, 700);
        if ($urandom_range(3) == 0) len = 4 * $urandom_range(1, 8);
        len = min2(len, cmd_len[inst] - pos);
        bucket = ($urandom_range(99) < 15);
        if (style == 9) bucket = 1'b1;
        if (style == 8 && pos + len == cmd_len[inst]) bucket = 1'b1;
        cursor += 4 * $urandom_range(0, 64);
        piece = '{addr: cursor, len: len, off: pos, bucket: bucket};
        pieces[inst].push_back(piece);
        pos += len;
        cursor += len;
      end
    end

    cmd_err_at[inst] = -1;
    cmd_abort[inst] = 1'b0;
    cmd_slverr_ok[inst] = 1'b0;
    if (!perf) begin
      if ($urandom_range(99) < 8) begin
        cmd_err_at[inst] = 4 * $urandom_range(0, (cmd_len[inst] - 1) / 4);
        cmd_err_sc[inst] = ($urandom_range(1)) ? SC_PRP_OFFSET : SC_SGL_DATA_LEN;
      end else if ($urandom_range(99) < 10) begin
        cmd_slverr_ok[inst] = 1'b1;
      end
      if ($urandom_range(99) < 7) begin
        cmd_abort[inst] = 1'b1;
        cmd_abort_delay[inst] = $urandom_range(0, 1500);
      end
    end

    start_cmd(inst);
  endtask

  // walk, write and finish state of a new command
  function automatic void start_cmd(int inst);
    walk_pos[inst] = 0;
    walk_err_given[inst] = 1'b0;
    walk_done[inst] = 1'b0;
    aborted[inst] = 1'b0;
    slverr_hit[inst] = 1'b0;
    fin_seen[inst] = 1'b0;
    stop_hit[inst] = 1'b0;
    bursts_open[inst] = 0;
    last_beat_at[inst] = -1;
    last_b_shown[inst] = -1;
    end_dropped[inst] = 1'b0;
    dir_dropped[inst] = 1'b0;
    late_seen[inst] = 1'b0;
    b_lat[inst] = -1;
    b_hold_until[inst] = 0;
    cmd_sent[inst] = 0;
    cmd_start[inst] = cycle;
    cmd_epoch[inst] = epoch;
    wr_count[inst] = new[cmd_len[inst]];
    beat_at[inst] = new[(cmd_len[inst] + 31) / 32];
    live_cmds.push_back(inst);
  endfunction

  // stream offset of a host byte of a data piece, or -1
  function automatic int data_offset(int inst, longint addr);
    for (int i = 0; i < pieces[inst].size(); i++) begin
      if (!pieces[inst][i].bucket && addr >= pieces[inst][i].addr &&
          addr < pieces[inst][i].addr + pieces[inst][i].len) begin
        return pieces[inst][i].off + int'(addr - pieces[inst][i].addr);
      end
    end
    return -1;
  endfunction

  function automatic int owner_of(longint addr);
    longint region = (addr >> REGION_SHIFT) - 1;
    if (region < 0 || region >= ALL_CMDS) return -1;
    return int'(region);
  endfunction

  // ---------------------------------------------------------------------
  // command issue

  // a function in the range of the test phase whose stop is low
  function automatic logic [FUNC_W-1:0] pick_func();
    int func;
    do func = $urandom_range(func_hi, func_lo); while (func_stop[func]);
    return FUNC_W'(func);
  endfunction

  task automatic issue_cmds(int first, int count, bit aligned);
    int tag;
    int fw_pct = aligned ? 0 : 25;
    for (int inst = first; inst < first + count; inst++) begin
      while (active_cmds >= MAX_ACTIVE) @(posedge clk);
      do tag = $urandom_range(0, NUM_TAGS - 1); while (tag_owner[tag] >= 0);
      tag_owner[tag] = inst;
      cmd_tag[inst]  = tag;
      cmd_func[inst] = pick_func();
      gen_cmd(inst, ($urandom_range(99) < fw_pct), aligned);
      active_cmds++;
      issued++;
      if (cmd_fw[inst]) fw_queue.push_back(inst);
      else be_queue.push_back(inst);
      if (!perf && $urandom_range(3) == 0) repeat ($urandom_range(1, 40)) @(posedge clk);
    end
  endtask

  // Back end and firmware sources. Inputs change at the falling edge, where
  // ready already holds its value for the next rising edge, so every
  // simulator sees the same handshakes.
  task automatic send_beats(bit fw, int inst, int off, int nbytes, bit last_packet);
    int beats = (nbytes + 31) / 32;
    int my_epoch = epoch;
    for (int beat = 0; beat < beats; beat++) begin
      @(negedge clk);
      if (epoch != my_epoch) break;
      while (!perf && $urandom_range(
          99
      ) < gap_pct) begin
        if (fw) fws_tvalid = 1'b0;
        else d2h_tvalid = 1'b0;
        @(negedge clk);
      end
      if (fw) begin
        fws_tvalid = 1'b1;
        fws_tdata  = beat_data(inst, off + 32 * beat);
        fws_tlast  = (beat == beats - 1);
        fws_tid    = TAG_W'(cmd_tag[inst]);
        while (!fws_tready && epoch == my_epoch) @(negedge clk);
      end else begin
        d2h_tvalid = 1'b1;
        d2h_tdata  = beat_data(inst, off + 32 * beat);
        d2h_tlast  = (beat == beats - 1);
        d2h_tid    = BE_TAG_W'(cmd_tag[inst]);
        while (!d2h_tready && epoch == my_epoch) @(negedge clk);
      end
      if (epoch != my_epoch) break;
      beat_at[inst][off/32+beat] = cycle;
      if (last_packet && beat == beats - 1) begin
        last_beat_at[inst] = cycle;
        held_at_last[inst] = held_cycles[fw];
      end
    end
  endtask

  // packets of the directed cases, in the order given
  typedef enum int {
    PKT_DATA,
    PKT_IDLE,
    PKT_ABORT
  } pkt_kind_t;

  typedef struct {
    pkt_kind_t kind;
    int inst;
    int bytes;
  } pkt_t;

  pkt_t be_script[$];

  task automatic send_scripted();
    pkt_t pkt = be_script.pop_front();
    case (pkt.kind)
      PKT_IDLE: begin
        @(negedge clk);
        d2h_tvalid = 1'b0;
        repeat (pkt.bytes) @(posedge clk);
      end
      PKT_ABORT: begin
        cmd_abort[pkt.inst] = 1'b1;
        cmd_abort_delay[pkt.inst] = int'(cycle - cmd_start[pkt.inst]);
      end
      default: begin
        send_beats(1'b0, pkt.inst, cmd_sent[pkt.inst], pkt.bytes,
                   cmd_sent[pkt.inst] + pkt.bytes == cmd_len[pkt.inst]);
        cmd_sent[pkt.inst] += pkt.bytes;
      end
    endcase
  endtask

  initial begin : back_end
    int pick;
    int inst;
    int nbytes;
    forever begin
      @(posedge clk);
      while (be_script.size() > 0) send_scripted();
      while (be_queue.size() > 0) begin
        pick   = perf ? 0 : $urandom_range(0, be_queue.size() - 1);
        inst   = be_queue[pick];
        nbytes = perf ? 4096 : 32 * $urandom_range(1, 128);
        if ($urandom_range(3) == 0) nbytes = 4096;
        nbytes = min2(nbytes, cmd_len[inst] - cmd_sent[inst]);
        send_beats(1'b0, inst, cmd_sent[inst], nbytes, cmd_sent[inst] + nbytes == cmd_len[inst]);
        if (cmd_epoch[inst] != epoch) continue;
        cmd_sent[inst] += nbytes;
        if (cmd_sent[inst] == cmd_len[inst]) be_queue.delete(pick);
        else if (perf) begin
          be_queue.delete(pick);
          be_queue.push_back(inst);
        end
      end
      @(negedge clk);
      d2h_tvalid = 1'b0;
    end
  end

  initial begin : firmware
    int inst;
    forever begin
      @(posedge clk);
      while (fw_queue.size() > 0) begin
        inst = fw_queue.pop_front();
        send_beats(1'b1, inst, 0, cmd_len[inst], 1'b1);
        cmd_sent[inst] = cmd_len[inst];
      end
      @(negedge clk);
      fws_tvalid = 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // walker: in-order segments with random latency

  typedef struct {
    longint ready_at;
    logic [ADDR_W-1:0] addr;
    int len;
    bit last;
    bit bucket;
    bit err;
    logic [7:0] sc;
    logic [FUNC_W-1:0] func;
  } seg_t;

  seg_t seg_q[$];

  function automatic seg_t walk(int inst, int max);
    seg_t seg;
    int   pos = walk_pos[inst];
    int   left = cmd_len[inst] - pos;
    seg = '{
        ready_at: 0,
        addr: '0,
        len: 0,
        last: 1'b0,
        bucket: 1'b0,
        err: 1'b0,
        sc: 8'h00,
        func: '0
    };
    if (walk_done[inst] || left <= 0) begin
      $error("segment request for tag %0d past the end of its transfer", cmd_tag[inst]);
      errors++;
      return seg;
    end
    if (max < 1 || max > 4096) begin
      $error("segment request with req_max %0d", max);
      errors++;
    end
    if (walk_err_given[inst] || (cmd_err_at[inst] >= 0 && pos >= cmd_err_at[inst])) begin
      seg.err = 1'b1;
      seg.sc = cmd_err_sc[inst];
      seg.len = min2(max, left);
      walk_err_given[inst] = 1'b1;
    end else if (abort_vec[cmd_tag[inst]] || func_stop[cmd_func[inst]]) begin
      seg.bucket = 1'b1;
      seg.len = min2(max, left);
    end else begin
      for (int i = 0; i < pieces[inst].size(); i++) begin
        if (pos >= pieces[inst][i].off && pos < pieces[inst][i].off + pieces[inst][i].len) begin
          seg.addr = pieces[inst][i].addr + (pos - pieces[inst][i].off);
          seg.len = min2(max, pieces[inst][i].off + pieces[inst][i].len - pos);
          seg.len = min2(seg.len, 4096 - int'(seg.addr % 4096));
          seg.bucket = pieces[inst][i].bucket;
        end
      end
      if (cmd_err_at[inst] >= 0) seg.len = min2(seg.len, cmd_err_at[inst] - pos);
    end
    seg.last = (pos + seg.len == cmd_len[inst]);
    if (seg.last) end_dropped[inst] = seg.bucket || seg.err;
    walk_pos[inst]  = pos + seg.len;
    walk_done[inst] = seg.last;
    return seg;
  endfunction

  bit rsp_showing = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (seg_req_valid && seg_req_ready) begin
        automatic int   inst = tag_owner[seg_req_tag];
        automatic seg_t seg;
        if (inst < 0) begin
          $error("segment request for free tag %0d", seg_req_tag);
          errors++;
        end else begin
          seg = walk(inst, int'(seg_req_max));
          seg.func = cmd_func[inst];
          seg.ready_at = cycle + (perf ? 2 : $urandom_range(walk_lat_min, walk_lat_max));
          seg_q.push_back(seg);
        end
      end
      if (seg_rsp_valid && seg_rsp_ready) begin
        void'(seg_q.pop_front());
        rsp_showing = 1'b0;
      end
      seg_req_ready <= perf || ($urandom_range(99) >= walk_stall_pct);
      if (!rsp_showing && seg_q.size() > 0 && seg_q[0].ready_at <= cycle) begin
        rsp_showing = 1'b1;
        seg_rsp_valid  <= 1'b1;
        seg_rsp_addr   <= seg_q[0].addr;
        seg_rsp_len    <= SEG_W'(seg_q[0].len);
        seg_rsp_last   <= seg_q[0].last;
        seg_rsp_bucket <= seg_q[0].bucket;
        seg_rsp_err    <= seg_q[0].err;
        seg_rsp_sc     <= seg_q[0].sc;
        seg_rsp_func   <= seg_q[0].func;
      end else if (!rsp_showing) begin
        seg_rsp_valid <= 1'b0;
      end
    end else begin
      seg_q.delete();
      rsp_showing = 1'b0;
      seg_rsp_valid <= 1'b0;
      seg_req_ready <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------
  // host memory slave

  typedef struct {
    longint addr;
    int beats;
    int owner;
  } aw_t;

  typedef struct {
    longint ready_at;
    bit err;
    int owner;
  } b_t;

  aw_t aw_q[$];
  b_t b_q[$];
  int w_beat = 0;
  bit w_in_burst = 1'b0;
  longint last_b_at = 0;
  longint w_beats_seen = 0;
  longint perf_first_w = -1;
  longint perf_last_w = -1;
  longint perf_w_beats = 0;

  task automatic serve_writes();
    if (rst_n) begin
      // address
      if (awvalid && awready) begin
        automatic aw_t aw;
        automatic longint start = longint'(awaddr);
        aw.addr  = start;
        aw.beats = int'(awlen) + 1;
        aw.owner = owner_of(start);
        if (awlen > 15) begin
          $error("burst of %0d beats", awlen + 1);
          errors++;
        end
        if (((start & ~longint'(31)) + 32 * aw.beats) > ((start | 511) + 1)) begin
          $error("burst at %h of %0d beats crosses a 512-byte boundary", start, aw.beats);
          errors++;
        end
        if (aw.owner < 0 || fin_seen[aw.owner]) begin
          $error("write at %h belongs to no command in flight", start);
          errors++;
        end else begin
          if (awuser !== cmd_func[aw.owner]) begin
            $error("burst at %h carries function %0d, its command's is %0d", start, awuser,
                   cmd_func[aw.owner]);
            errors++;
          end
          bursts_open[aw.owner]++;
        end
        aw_q.push_back(aw);
        aw_count++;
      end
      awready <= perf || ($urandom_range(99) >= aw_stall_pct);

      // data, which must run without gaps once a burst has started
      if (w_in_burst && !wvalid) begin
        $error("gap in a W burst");
        errors++;
      end
      if (wvalid && wready) begin
        if (aw_q.size() == 0) begin
          $error("W beat ahead of its AW");
          errors++;
        end else begin
          automatic longint base = (aw_q[0].addr & ~longint'(31)) + 32 * w_beat;
          for (int lane = 0; lane < STRB_W; lane++) begin
            if (wstrb[lane]) begin
              automatic longint addr = base + lane;
              automatic int inst = owner_of(addr);
              automatic int off = (inst >= 0) ? data_offset(inst, addr) : -1;
              if (base + lane < aw_q[0].addr) begin
                $error("strobe below the burst start %h", aw_q[0].addr);
                errors++;
              end
              if (off < 0) begin
                $error("write to %h outside every data buffer", addr);
                errors++;
              end else begin
                if (wdata[lane*8+:8] !== pattern(inst, off)) begin
                  $error("byte %0d of command %0d written as %h, expected %h", off, inst,
                         wdata[lane*8+:8], pattern(inst, off));
                  errors++;
                end
                wr_count[inst][off]++;
                if (aborted[inst] && beat_at[inst][off/32] > abort_at[inst] + 1) begin
                  $error("byte %0d of command %0d arrived after its abort mark and was written",
                         off, inst);
                  errors++;
                end
                if (stop_hit[inst] && beat_at[inst][off/32] > stop_hit_at[inst] + 1) begin
                  $error(
                      "byte %0d of command %0d arrived after its function stopped and was written",
                      off, inst);
                  errors++;
                end
                if (slverr_hit[inst] && beat_at[inst][off/32] > slverr_at[inst] + 4) begin
                  $error("byte %0d of command %0d arrived after a write error and was written",
                         off, inst);
                  errors++;
                end
              end
            end
          end
          if (wlast !== (w_beat == aw_q[0].beats - 1)) begin
            $error("WLAST on beat %0d of %0d", w_beat, aw_q[0].beats);
            errors++;
          end
          w_beats_seen++;
          if (perf) begin
            if (perf_first_w < 0) perf_first_w = cycle;
            perf_last_w = cycle;
            perf_w_beats++;
          end
          if (w_beat == aw_q[0].beats - 1) begin
            automatic b_t b;
            b.owner = aw_q[0].owner;
            b.err = (b.owner >= 0) && cmd_slverr_ok[b.owner] && ($urandom_range(99) < slverr_pct);
            b.ready_at = cycle + (perf ? 480 : $urandom_range(b_lat_min, b_lat_max));
            if (b.owner >= 0 && b_lat[b.owner] >= 0) b.ready_at = cycle + b_lat[b.owner];
            if (b.ready_at <= last_b_at) b.ready_at = last_b_at + 1;
            last_b_at = b.ready_at;
            b_q.push_back(b);
            void'(aw_q.pop_front());
            w_beat = 0;
            w_in_burst = 1'b0;
          end else begin
            w_beat++;
            w_in_burst = 1'b1;
          end
        end
      end
      // as in the write mux, W of a burst is taken only after its AW
      wready <= (aw_q.size() > 0) && (perf || ($urandom_range(99) >= w_stall_pct));

      // responses in order, one per cycle
      bvalid <= 1'b0;
      if (b_q.size() > 0 && b_q[0].ready_at <= cycle &&
          (b_q[0].owner < 0 || b_hold_until[b_q[0].owner] <= cycle)) begin
        automatic b_t b = b_q.pop_front();
        bvalid <= 1'b1;
        bresp  <= b.err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
        if (b.owner >= 0) begin
          bursts_open[b.owner]--;
          last_b_shown[b.owner] = cycle + 1;
          if (b.err && !slverr_hit[b.owner]) begin
            slverr_hit[b.owner] = 1'b1;
            slverr_at[b.owner]  = cycle;
          end
        end
        b_count++;
      end
    end else begin
      aw_q.delete();
      b_q.delete();
      b_count = aw_count;
      w_beat = 0;
      w_in_burst = 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------
  // finishes against the model

  int count_end_dropped = 0;
  int count_end_on_b = 0;
  longint end_worst = 0;
  int count_fw = 0;
  int count_walk_err = 0;
  int count_wr_err = 0;
  int count_abort = 0;
  int count_bucket_end = 0;
  int count_stopped = 0;
  int count_stop_short = 0;

  task automatic check_fin(int inst);
    bit exp_err;
    logic [7:0] exp_sc;
    int limit;
    int data_bytes = 0;
    int bytes_written = 0;

    if (slverr_hit[inst]) begin
      exp_err = 1'b1;
      exp_sc  = SC_DATA_XFER_ERR;
    end else if (walk_err_given[inst]) begin
      exp_err = 1'b1;
      exp_sc  = cmd_err_sc[inst];
    end else begin
      exp_err = 1'b0;
      exp_sc  = SC_SUCCESS;
    end
    if (fin_fw !== cmd_fw[inst] || fin_err !== exp_err || (exp_err && fin_sc !== exp_sc)) begin
      $error("finish of command %0d tag %0d: fw %b err %b sc %h, expected fw %b err %b sc %h",
             inst, cmd_tag[inst], fin_fw, fin_err, fin_sc, cmd_fw[inst], exp_err, exp_sc);
      errors++;
    end
    if (!walk_done[inst]) begin
      $error("command %0d finished before its last segment was asked for", inst);
      errors++;
    end
    if (bursts_open[inst] != 0) begin
      $error("command %0d finished with %0d writes outstanding", inst, bursts_open[inst]);
      errors++;
    end
    // The finish waits only for the command's own writes. One whose last
    // write response comes after the end bound finishes in that cycle.
    if (last_b_shown[inst] >= end_bound(inst) && last_b_shown[inst] != cycle) begin
      $error("command %0d finished in cycle %0d, its last write response was in %0d", inst, cycle,
             last_b_shown[inst]);
      errors++;
    end
    if (!end_dropped[inst] && !dir_dropped[inst] && !aborted[inst] && !stop_hit[inst] &&
        !slverr_hit[inst] && last_b_shown[inst] != cycle) begin
      $error(
          "command %0d ends in a write and finished in cycle %0d, its last write response was in %0d",
          inst, cycle, last_b_shown[inst]);
      errors++;
    end

    if (end_dropped[inst] || dir_dropped[inst]) begin
      count_end_dropped++;
      if (last_b_shown[inst] == cycle) count_end_on_b++;
      else if (cycle - end_bound(inst) + END_BOUND > end_worst)
        end_worst = cycle - end_bound(inst) + END_BOUND;
    end

    count_fw += cmd_fw[inst];
    count_walk_err += walk_err_given[inst];
    count_wr_err += slverr_hit[inst];
    count_abort += aborted[inst];
    count_stopped += stop_hit[inst];
    count_bucket_end += pieces[inst][pieces[inst].size()-1].bucket;

    // a clean command writes each data byte once, an error stops at its byte
    limit = (cmd_err_at[inst] >= 0) ? cmd_err_at[inst] : cmd_len[inst];
    for (int i = 0; i < pieces[inst].size(); i++) begin
      for (
          int off = pieces[inst][i].off; off < pieces[inst][i].off + pieces[inst][i].len; off++
      ) begin
        automatic int count = wr_count[inst][off];
        if (!pieces[inst][i].bucket && off < limit) begin
          data_bytes++;
          bytes_written += count;
        end
        if (count > 1) begin
          $error("byte %0d of command %0d written %0d times", off, inst, count);
          errors++;
        end else if (!aborted[inst] && !slverr_hit[inst] && !stop_hit[inst]) begin
          if (!pieces[inst][i].bucket && off < limit && count != 1) begin
            $error("byte %0d of command %0d never written", off, inst);
            errors++;
          end else if (off >= limit && count != 0) begin
            $error("byte %0d of command %0d written after its walk failed", off, inst);
            errors++;
          end
        end
        if (errors > 20) $fatal(1, "too many errors");
      end
    end
    count_stop_short += stop_hit[inst] && (bytes_written < data_bytes);
  endtask

  // finishes, and abort marks held until the tag's finish
  // A command whose end is dropped has no last write to finish on. Once its
  // own writes have all been answered and the end bound has passed, it is
  // due, and a cycle that then carries no finish at all is one it lost.
  function automatic bit end_due(int inst);
    return (end_dropped[inst] || dir_dropped[inst]) && walk_done[inst] &&
        last_beat_at[inst] >= 0 && bursts_open[inst] == 0 && cycle >= end_bound(inst);
  endfunction

  task automatic watch_ends();
    automatic
    bit
    held = (wvalid && !wready) || (awvalid && !awready) ||
        (seg_req_valid && !seg_req_ready) || (seg_rsp_ready && !seg_rsp_valid);
    if (held || (fws_tvalid && fws_tready)) held_cycles[0]++;
    if (held || (d2h_tvalid && d2h_tready)) held_cycles[1]++;
    if (!fin_valid) begin
      foreach (live_cmds[i]) begin
        automatic int inst = live_cmds[i];
        if (!late_seen[inst] && end_due(inst)) begin
          $error(
              "command %0d ends in a dropped segment and was due in cycle %0d, cycle %0d has no finish",
              inst, end_bound(inst), cycle);
          late_seen[inst] = 1'b1;
          errors++;
        end
      end
    end
  endtask

  function automatic void drop_live(int inst);
    foreach (live_cmds[i]) begin
      if (live_cmds[i] == inst) begin
        live_cmds.delete(i);
        return;
      end
    end
  endfunction

  task automatic take_finishes();
    if (rst_n) begin
      cycle <= cycle + 1;
      watch_ends();
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        automatic int inst = tag_owner[tag];
        if (inst >= 0 && cmd_abort[inst] && !fin_seen[inst] &&
            cycle >= cmd_start[inst] + cmd_abort_delay[inst]) begin
          abort_vec[tag] <= 1'b1;
          if (!aborted[inst]) abort_at[inst] = cycle;
          aborted[inst] = 1'b1;
        end
      end
      if (fin_valid) begin
        automatic int inst = tag_owner[fin_tag];
        if (inst < 0 || fin_seen[inst]) begin
          $error("finish for tag %0d with no command in flight", fin_tag);
          errors++;
        end else begin
          check_fin(inst);
          fin_seen[inst] = 1'b1;
          drop_live(inst);
          tag_owner[fin_tag] = -1;
          abort_vec[fin_tag] <= 1'b0;
          active_cmds--;
          fins++;
        end
      end
    end else begin
      abort_vec <= '0;
    end
  endtask

  // One process for the finishes and the host memory, the finishes first, so
  // that they see the write responses as they stood before the edge and the
  // host memory sees the finishes of this edge.
  always @(posedge clk) begin
    take_finishes();
    serve_writes();
  end

  // Function stops. Every command of a stopped function that has not
  // finished, including one still queued at the back end, runs on as an
  // aborted one: its packet is taken whole, no byte of it that arrives after
  // the stop is written, it still finishes, and the commands of the other
  // functions write every byte as before.
  int stop_same_cycle = 0;

  task automatic stop_funcs(logic [63:0] mask);
    for (int func = 0; func < NUM_FUNC; func++) if (mask[func]) func_stop[func] = 1'b1;
    foreach (tag_owner[tag]) begin
      automatic int inst = tag_owner[tag];
      if (inst >= 0 && mask[cmd_func[inst]] && !stop_hit[inst]) begin
        stop_hit[inst] = 1'b1;
        stop_hit_at[inst] = cycle;
      end
    end
  endtask

  // raise the stops in a cycle in which a beat of func is buffered for a write
  task automatic stop_at_write(int func, logic [63:0] mask);
    int waited = 0;
    @(negedge clk);
    while (!(dut.u_pack.go_write && dut.u_pack.sg_func_q == FUNC_W'(func)) && waited < 200000) begin
      @(negedge clk);
      waited++;
    end
    if (waited < 200000) stop_same_cycle++;
    stop_funcs(mask);
  endtask

  task automatic release_stops(logic [63:0] mask);
    bit busy;
    do begin
      @(posedge clk);
      busy = 1'b0;
      foreach (tag_owner[tag]) begin
        if (tag_owner[tag] >= 0 && mask[cmd_func[tag_owner[tag]]]) busy = 1'b1;
      end
    end while (busy);
    @(negedge clk);
    for (int func = 0; func < NUM_FUNC; func++) if (mask[func]) func_stop[func] = 1'b0;
  endtask

  task automatic stop_batch(int first, int func, logic [63:0] mask);
    func_lo = 0;
    func_hi = 4;
    fork
      issue_cmds(first, STOP_BATCH, 1'b0);
      begin
        repeat (150) @(posedge clk);
        stop_at_write(func, mask);
      end
    join
    while (fins + dropped < first + STOP_BATCH) @(posedge clk);
    release_stops(mask);
  endtask

  // Reset in mid-traffic: every command in flight is dropped, and no input
  // may be taken while the reset is on or in the cycle after it.
  task automatic reset_in_traffic();
    @(negedge clk);
    rst_n = 1'b0;
    epoch++;
    for (int inst = 0; inst < issued; inst++) begin
      if (!fin_seen[inst]) begin
        fin_seen[inst] = 1'b1;
        dropped++;
      end
    end
    foreach (tag_owner[tag]) tag_owner[tag] = -1;
    live_cmds.delete();
    be_queue.delete();
    fw_queue.delete();
    active_cmds = 0;
    d2h_tvalid  = 1'b1;
    fws_tvalid  = 1'b1;
    repeat (4) begin
      @(negedge clk);
      if (d2h_tready || fws_tready || awvalid || wvalid || seg_req_valid || fin_valid) begin
        $error("wdma takes or starts a transfer in reset");
        errors++;
      end
    end
    d2h_tvalid = 1'b0;
    fws_tvalid = 1'b0;
    rst_n = 1'b1;
    if (d2h_tready || fws_tready) begin
      $error("wdma takes input in the first cycle after reset");
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------
  // directed cases of commands whose end is dropped

  int next_inst = DIRECTED_FIRST;
  int count_forward = 0;
  int count_flag = 0;
  int count_load = 0;
  int count_direct = 0;
  int count_load_waits = 0;
  int count_load_behind = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      count_forward += dut.u_wr.u_track.end_forward;
      count_flag += dut.u_wr.u_track.end_flag;
      count_load += dut.u_wr.u_track.end_load;
      count_direct += dut.u_wr.u_track.end_direct;
      count_load_waits += dut.u_wr.u_track.end_checking && !dut.u_wr.u_track.end_mine &&
          dut.u_wr.u_track.fin_reg_valid_q && dut.u_wr.u_track.retire_fin;
      count_load_behind += dut.u_wr.u_track.end_load && dut.u_wr.u_track.fin_reg_valid_q;
    end
  end

  // A command of data pieces (positive lengths) and bit buckets (negative),
  // each piece in host memory a little past the one before.
  function automatic int dir_cmd(int shape[$]);
    int inst = next_inst++;
    int tag;
    int pos = 0;
    longint cursor = (longint'(inst) + 1) << REGION_SHIFT;
    piece_t piece;
    do tag = $urandom_range(0, NUM_TAGS - 1); while (tag_owner[tag] >= 0);
    tag_owner[tag] = inst;
    cmd_tag[inst]  = tag;
    cmd_func[inst] = pick_func();
    cmd_fw[inst]   = 1'b0;
    pieces[inst].delete();
    foreach (shape[i]) begin
      automatic int len = (shape[i] < 0) ? -shape[i] : shape[i];
      piece = '{addr: cursor, len: len, off: pos, bucket: shape[i] < 0};
      pieces[inst].push_back(piece);
      pos += len;
      cursor += len + 64;
    end
    cmd_len[inst] = pos;
    cmd_err_at[inst] = -1;
    cmd_abort[inst] = 1'b0;
    cmd_slverr_ok[inst] = 1'b0;
    start_cmd(inst);
    active_cmds++;
    return inst;
  endfunction

  function automatic void send(int inst, int bytes);
    be_script.push_back('{kind: PKT_DATA, inst: inst, bytes: bytes});
  endfunction

  task automatic finish_case(string name, int first, int max_cycles = 20000);
    longint start = cycle;
    bit open;
    do begin
      @(posedge clk);
      open = 1'b0;
      for (int inst = first; inst < next_inst; inst++) if (!fin_seen[inst]) open = 1'b1;
    end while (open && cycle < start + max_cycles);
    if (open) begin
      $error("%s: commands left unfinished", name);
      errors++;
    end
    repeat (20) @(posedge clk);
  endtask

  // two Reads, each a data block and a bucket, answered in consecutive cycles
  task automatic case_pair();
    int first = next_inst;
    int a = dir_cmd('{512, -512});
    int b = dir_cmd('{512, -512});
    b_hold_until[a] = cycle + 400;
    b_hold_until[b] = cycle + 400;
    send(a, 1024);
    send(b, 1024);
    finish_case("pair", first);
  endtask

  // A's write answered at once, the later writes of B held
  task automatic case_hold();
    int first = next_inst;
    int a = dir_cmd('{512, -512});
    int b = dir_cmd('{1024});
    b_lat[a] = 2;
    b_hold_until[b] = cycle + 1000;
    send(a, 512);
    send(b, 512);
    send(a, 512);
    send(b, 512);
    finish_case("hold", first);
  endtask

  // A's write answered before, during and after the check of its end, with
  // a held write of X between A's write and A's bucket
  task automatic case_meet(int latency);
    int first = next_inst;
    int a = dir_cmd('{512, -512});
    int x = dir_cmd('{512});
    b_lat[a] = latency;
    b_hold_until[x] = cycle + 400;
    send(a, 512);
    send(x, 512);
    send(a, 512);
    finish_case("meet", first);
  endtask

  // ends with no write in flight: all bucket, a short bucket, aborted from
  // the start, behind a held write
  task automatic case_no_write();
    int first = next_inst;
    int x = dir_cmd('{512});
    int d1 = dir_cmd('{-1024});
    int d2 = dir_cmd('{-32});
    int d3 = dir_cmd('{512, 512});
    b_hold_until[x] = cycle + 600;
    cmd_abort[d3] = 1'b1;
    cmd_abort_delay[d3] = 0;
    send(x, 512);
    send(d1, 1024);
    send(d2, 32);
    send(d3, 1024);
    finish_case("no_write", first);
  endtask

  // data-less ends back to back in the AW queue, behind a held write
  task automatic case_back_to_back();
    int first = next_inst;
    int x = dir_cmd('{512});
    int a = dir_cmd('{256, -256});
    int d1 = dir_cmd('{-64});
    int d2 = dir_cmd('{-64});
    int d3 = dir_cmd('{-96});
    b_hold_until[x] = cycle + 600;
    b_lat[a] = 2;
    send(x, 512);
    send(a, 512);
    send(d1, 64);
    send(d2, 64);
    send(d3, 96);
    finish_case("back_to_back", first);
  endtask

  // Twelve Reads whose responses are let go, one a cycle, as the first of
  // two data-less ends starts its check, so the register is full while
  // retires report finishes and the second end waits behind it. A held
  // write of X follows the Reads.
  task automatic case_busy();
    int first = next_inst;
    int reads[12];
    int x;
    int d1;
    int d2;
    foreach (reads[i]) begin
      reads[i] = dir_cmd('{512});
      b_hold_until[reads[i]] = longint'(1) << 40;
    end
    x = dir_cmd('{512});
    d1 = dir_cmd('{-64});
    d2 = dir_cmd('{-64});
    b_hold_until[x] = cycle + 2000;
    foreach (reads[i]) send(reads[i], 512);
    send(x, 512);
    be_script.push_back('{kind: PKT_IDLE, inst: 0, bytes: 300});
    send(d1, 64);
    send(d2, 64);
    while (!dut.u_wr.u_track.end_read_q) @(posedge clk);
    foreach (reads[i]) b_hold_until[reads[i]] = cycle;
    finish_case("busy", first);
  endtask

  // a walk error, a write error and an abort end a command behind a held write
  task automatic case_errors();
    int first = next_inst;
    int x = dir_cmd('{512, 512, 512});
    int e1 = dir_cmd('{512, 512});
    int e2 = dir_cmd('{512, 512});
    int e3 = dir_cmd('{512, 512});
    b_hold_until[x] = cycle + 1500;
    cmd_err_at[e1] = 512;
    cmd_err_sc[e1] = SC_SGL_DATA_LEN;
    cmd_slverr_ok[e2] = 1'b1;
    b_lat[e2] = 2;
    dir_dropped[e2] = 1'b1;
    send(e1, 512);
    send(e2, 512);
    send(x, 512);
    send(e3, 512);
    send(x, 512);
    be_script.push_back('{kind: PKT_IDLE, inst: 0, bytes: 80});
    be_script.push_back('{kind: PKT_ABORT, inst: e3, bytes: 0});
    send(e1, 512);
    send(e2, 512);
    send(x, 512);
    be_script.push_back('{kind: PKT_IDLE, inst: 0, bytes: 4});
    send(e3, 512);
    finish_case("errors", first);
    if (!walk_err_given[e1] || !slverr_hit[e2] || !aborted[e3] || !end_dropped[e1] ||
        !end_dropped[e3]) begin
      $error("errors: case not reached");
      errors++;
    end
  endtask

  // a controller-reset clear while the unit is idle, and traffic in the
  // first cycle after it
  task automatic clear_idle();
    while (!idle) @(posedge clk);
    @(negedge clk);
    ctl_clear = 1'b1;
    @(negedge clk);
    ctl_clear = 1'b0;
  endtask

  task automatic directed();
    int forward_before;
    gap_pct = 0;
    aw_stall_pct = 0;
    w_stall_pct = 0;
    walk_stall_pct = 0;
    walk_lat_min = 2;
    walk_lat_max = 2;
    b_lat_min = 10;
    b_lat_max = 10;
    slverr_pct = 100;
    func_lo = 0;
    func_hi = 0;

    case_pair();
    case_hold();
    forward_before = count_forward;
    for (int latency = 1; latency <= 64; latency++) case_meet(latency);
    if (count_forward == forward_before) begin
      $error("meet: no data-less end met the retire of its slot in its check");
      errors++;
    end
    case_no_write();
    case_back_to_back();
    case_busy();
    case_errors();
    clear_idle();
    case_hold();
    case_no_write();
    clear_idle();
    case_pair();

    $display(
        "directed: %0d flags, %0d forwarded, %0d direct finishes, %0d register finishes, %0d ends waiting on a retire finish, %0d loads behind a leaving finish",
        count_flag, count_forward, count_direct, count_load, count_load_waits, count_load_behind);
    if (count_flag == 0 || count_direct == 0 || count_load == 0 || count_load_waits == 0 ||
        count_load_behind == 0) begin
      $error("directed: a finish path was not reached");
      errors++;
    end
  endtask

  initial begin
    #(2 * WATCHDOG);
    $fatal(1, "watchdog: %0d of %0d commands finished", fins, issued);
  end

  initial begin
    longint perf_cycles;
    foreach (tag_owner[tag]) tag_owner[tag] = -1;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // random traffic, with a reset somewhere in the first third
    issue_cmds(0, NUM_CMDS / 3, 1'b0);
    repeat ($urandom_range(0, 400)) @(posedge clk);
    reset_in_traffic();
    issue_cmds(NUM_CMDS / 3, NUM_CMDS - NUM_CMDS / 3, 1'b0);
    while (fins + dropped < NUM_CMDS) @(posedge clk);
    repeat (50) @(posedge clk);
    if (!idle) begin
      $error("wdma_idle low after every command finished");
      errors++;
    end

    // full rate: 4 KiB page-aligned reads, 1 us write responses
    perf = 1'b1;
    issue_cmds(NUM_CMDS, PERF_CMDS, 1'b1);
    while (fins + dropped < NUM_CMDS + PERF_CMDS) @(posedge clk);
    repeat (50) @(posedge clk);
    perf_cycles = perf_last_w - perf_first_w + 1;
    $display("full rate: %0d W beats in %0d cycles (%0d%%)", perf_w_beats, perf_cycles,
             perf_w_beats * 100 / perf_cycles);
    if (perf_w_beats * 100 < 90 * perf_cycles) begin
      $error("W carries data in fewer than 90%% of cycles");
      errors++;
    end
    perf = 1'b0;

    // stops: function 2 alone while 0, 1, 3 and 4 run, then 1, 3 and 4
    // together in one cycle
    if (NUM_VF >= 4) begin
      stop_batch(STOP_FIRST, 2, 64'h04);
      stop_batch(STOP_FIRST + STOP_BATCH, 1, 64'h1a);
      repeat (50) @(posedge clk);
      $display(
          "stops: %0d commands of stopped functions, %0d with bytes left unwritten, %0d stops in a write cycle",
          count_stopped, count_stop_short, stop_same_cycle);
      if (stop_same_cycle != 2 || count_stop_short < 2) begin
        $error("stop cases not reached");
        errors++;
      end
    end
    directed();
    repeat (50) @(posedge clk);
    if (!idle) begin
      $error("wdma_idle low at the end");
      errors++;
    end
    $display(
        "dropped ends: %0d, %0d finished with their last write response, worst %0d cycles from the last beat",
        count_end_dropped, count_end_on_b, end_worst);

    $display(
        "commands: %0d firmware, %0d walk errors, %0d write errors, %0d aborted, %0d end in a bucket, %0d dropped by reset",
        count_fw, count_walk_err, count_wr_err, count_abort, count_bucket_end, dropped);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
