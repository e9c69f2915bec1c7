// List prefetch of the pointer walker. SGL walks are queued in load order, and
// for up to STREAMS of them at a time the list is read ahead of the walk into a
// pool of lines, following each Segment descriptor as soon as its line is in.
// When the walk then asks for the line that is next in its tag's stream, the
// line is copied from the pool into the tag's line slot instead of being read
// from the host. A stream that falls out of step with its walk is dropped, so
// no walk ever depends on the prefetch.

module nd_ptrwalk_ahead (
    clk,
    rst_n,
    clear,
    load_valid,
    load_tag,
    load_sgl,
    gone_vec,
    end_valid,
    end_tag,
    fin_valid,
    fin_tag,
    ctl_func_stop,
    req_valid,
    req_take,
    req_tag,
    res_valid,
    res_list_addr,
    res_list_len,
    res_list_last,
    res_list_phase,
    res_fetch_state,
    res_sgl,
    res_fail,
    res_rem_zero,
    res_abort,
    res_func,
    alloc_valid,
    alloc_tag,
    alloc_slot,
    alloc_line,
    alloc_id,
    alloc_hit,
    ar_valid,
    ar_take,
    ar_index,
    ar_line,
    ar_func,
    ar_tag,
    r_valid,
    r_index,
    r_data,
    r_err,
    r_last,
    port_free,
    copy_wr_en,
    copy_wr_addr,
    copy_wr_data,
    copy_done,
    copy_id,
    copy_err,
    ent_gone,
    ahead_idle
);

  parameter NUM_TAGS = 1024;
  parameter NUM_IDS = 32;
  parameter STREAMS = 2;
  parameter DEPTH = 16;
  parameter NUM_FUNC = 33;

  `include "nd_defs.vh"
  `include "nd_ptrwalk_defs.vh"

  localparam TAG_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;
  localparam ID_W = (NUM_IDS > 1) ? $clog2(NUM_IDS) : 1;
  localparam LINE_AW = TAG_W + 2;
  localparam STREAM_W = (STREAMS > 1) ? $clog2(STREAMS) : 1;
  localparam SLOT_W = $clog2(DEPTH);
  localparam ENTRIES = STREAMS * DEPTH;
  localparam ENT_W = $clog2(ENTRIES);
  localparam CNT_W = SLOT_W + 1;
  localparam LINES_W = SGL_LEN_W - LINE_SHIFT + 1;
  localparam QCNT_W = TAG_W + 1;
  localparam TIMER_W = 15;
  localparam RETRY_W = 6;
  localparam [LINE_SHIFT-1:0] LINE_MASK = {LINE_SHIFT{1'b1}};
  // The next line address counts up in two halves, the carry taken from a
  // compare, to keep a 58-bit increment out of one cycle.
  localparam LINE_LO_W = HALF_W - LINE_SHIFT;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire load_valid;
  input wire [TAG_W-1:0] load_tag;
  input wire load_sgl;
  input wire [NUM_TAGS-1:0] gone_vec;
  input wire end_valid;
  input wire [TAG_W-1:0] end_tag;
  input wire fin_valid;
  input wire [TAG_W-1:0] fin_tag;
  input wire [NUM_FUNC-1:0] ctl_func_stop;
  output wire req_valid;
  input wire req_take;
  output wire [TAG_W-1:0] req_tag;
  input wire res_valid;
  input wire [ADDR_W-1:0] res_list_addr;
  input wire [SGL_LEN_W-1:0] res_list_len;
  input wire res_list_last;
  input wire res_list_phase;
  input wire [FST_W-1:0] res_fetch_state;
  input wire res_sgl;
  input wire res_fail;
  input wire res_rem_zero;
  input wire res_abort;
  input wire [FUNC_W-1:0] res_func;
  input wire alloc_valid;
  input wire [TAG_W-1:0] alloc_tag;
  input wire alloc_slot;
  input wire [LINE_ADDR_W-1:0] alloc_line;
  input wire [ID_W-1:0] alloc_id;
  output wire alloc_hit;
  output wire ar_valid;
  input wire ar_take;
  output wire [ENT_W-1:0] ar_index;
  output wire [LINE_ADDR_W-1:0] ar_line;
  output wire [FUNC_W-1:0] ar_func;
  output wire [TAG_W-1:0] ar_tag;
  input wire r_valid;
  input wire [ENT_W-1:0] r_index;
  input wire [DATA_W-1:0] r_data;
  input wire r_err;
  input wire r_last;
  input wire port_free;
  output wire copy_wr_en;
  output wire [LINE_AW-1:0] copy_wr_addr;
  output wire [DATA_W-1:0] copy_wr_data;
  output wire copy_done;
  output wire [ID_W-1:0] copy_id;
  output wire copy_err;
  output wire [ENTRIES-1:0] ent_gone;
  output wire ahead_idle;

  // ---------------------------------------------------------------------
  // queue of SGL loads, oldest first

  reg [TAG_W-1:0] q_wr_ptr_q;
  reg [TAG_W-1:0] q_rd_ptr_q;
  reg [QCNT_W-1:0] q_count_q;
  reg q_read_q;
  reg cand_valid_q;
  reg [TAG_W-1:0] cand_tag_q;
  reg cand_asked_q;
  reg [RETRY_W-1:0] retry_q;
  wire [TAG_W-1:0] q_rd_data;

  // Loads are registered once, off the pick of the walk pipeline.
  reg loaded_q;
  reg loaded_sgl_q;
  reg [TAG_W-1:0] loaded_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else begin
      loaded_q <= load_valid && !clear;
    end
  end

  always @(posedge clk) begin
    loaded_sgl_q <= load_sgl;
    loaded_tag_q <= load_tag;
  end

  wire q_push = loaded_q && loaded_sgl_q && (q_count_q != NUM_TAGS[QCNT_W-1:0]);
  wire q_pop = !cand_valid_q && !q_read_q && (q_count_q != {QCNT_W{1'b0}});

  nd_ram_1r1w #(
      .WIDTH(TAG_W),
      .DEPTH(NUM_TAGS)
  ) u_queue (
      .clk    (clk),
      .wr_en  (q_push),
      .wr_addr(q_wr_ptr_q),
      .wr_data(loaded_tag_q),
      .wr_mask({TAG_W{1'b1}}),
      .rd_en  (q_pop),
      .rd_addr(q_rd_ptr_q),
      .rd_data(q_rd_data)
  );

  // ---------------------------------------------------------------------
  // stream and entry state

  reg [STREAMS-1:0] live_q;
  reg [STREAMS-1:0] dead_q;
  reg [TAG_W-1:0] tag_q[0:STREAMS-1];
  reg [FUNC_W-1:0] func_q[0:STREAMS-1];
  reg [FUNC_W-1:0] start_func_q;
  reg [STREAMS-1:0] seg_on_q;
  reg [STREAMS-1:0] seg_last_q;
  reg [STREAMS-1:0] wait_ptr_q;
  reg [STREAMS-1:0] parse_q;
  reg [STREAMS-1:0] parse_bad_q;
  reg [STREAMS-1:0] ptr_out_q;
  reg [STREAMS-1:0] ptr_err_q;
  reg [SLOT_W-1:0] ptr_slot_q[0:STREAMS-1];
  reg [STREAMS-1:0] stream_abort_q;
  reg [LINE_ADDR_W-1:0] next_line_q[0:STREAMS-1];
  reg [LINES_W-1:0] lines_q[0:STREAMS-1];
  reg [1:0] ptr_pos_q[0:STREAMS-1];
  reg [DESC_W-1:0] desc_q[0:STREAMS-1];
  reg [SLOT_W-1:0] tail_q[0:STREAMS-1];
  reg [SLOT_W-1:0] match_q[0:STREAMS-1];
  reg [SLOT_W-1:0] copy_q[0:STREAMS-1];
  reg [SLOT_W-1:0] head_q[0:STREAMS-1];
  reg [CNT_W-1:0] count_q[0:STREAMS-1];
  reg [CNT_W-1:0] unmatched_q[0:STREAMS-1];
  reg [TIMER_W-1:0] timer_q[0:STREAMS-1];
  reg [STREAM_W-1:0] issue_ptr_q;

  reg [ENTRIES-1:0] ent_pend_q;
  reg [ENTRIES-1:0] ent_beat_q;
  reg [ENTRIES-1:0] ent_in_q;
  reg [ENTRIES-1:0] ent_err_q;
  reg [ENTRIES-1:0] ent_att_q;
  reg [ENTRIES-1:0] ent_copied_q;
  reg [ENTRIES-1:0] ent_slot_q;
  reg [ID_W-1:0] ent_id_q[0:ENTRIES-1];
  reg [LINE_ADDR_W-1:0] ent_line_q[0:ENTRIES-1];

  // OP_AHEAD result, registered
  reg start_valid_q;
  reg [ADDR_W-1:0] start_addr_q;
  reg [SGL_LEN_W-1:0] start_len_q;
  reg start_last_q;
  reg start_ok_q;
  reg start_retry_q;

  // copy of one pool line into a line slot
  reg copy_busy_q;
  reg [STREAM_W-1:0] copy_stream_q;
  reg copy_beat_q;
  reg copy_rd_q;
  reg copy_rd_beat_q;

  integer s;

  // stop bit of a stream's function
  function stop_of;
    input [NUM_FUNC-1:0] stop;
    input [FUNC_W-1:0] func;
    integer index;
    begin
      stop_of = 1'b0;
      for (index = 0; index < NUM_FUNC; index = index + 1) begin
        if (func == index[FUNC_W-1:0]) stop_of = stop[index];
      end
    end
  endfunction


  // ---------------------------------------------------------------------
  // stream picks

  reg [STREAMS-1:0] free_vec;
  reg [STREAMS-1:0] issue_vec;
  reg [STREAMS-1:0] same_tag_vec;
  reg [STREAMS-1:0] tag_hit_vec;
  reg [STREAMS-1:0] line_ok_vec;
  reg [STREAMS-1:0] copy_vec;
  reg [STREAMS-1:0] leave_vec;

  always @(*) begin
    for (s = 0; s < STREAMS; s = s + 1) begin
      free_vec[s] = !live_q[s];
      issue_vec[s] = live_q[s] && !dead_q[s] && seg_on_q[s] &&
          (count_q[s] != DEPTH[CNT_W-1:0]) && !stream_abort_q[s];
      same_tag_vec[s] = live_q[s] && (tag_q[s] == cand_tag_q);
      tag_hit_vec[s] = live_q[s] && !dead_q[s] && (tag_q[s] == alloc_tag);
      line_ok_vec[s] = (unmatched_q[s] != {CNT_W{1'b0}}) &&
          (ent_line_q[{s[STREAM_W-1:0], match_q[s]}] == alloc_line);
      copy_vec[s] = ent_att_q[{s[STREAM_W-1:0], copy_q[s]}] && !ent_copied_q[
          {s[STREAM_W-1:0], copy_q[s]}] && ent_in_q[{s[STREAM_W-1:0], copy_q[s]}];
      // the oldest entry leaves once copied, or once its stream is dropped
      leave_vec[s] = (count_q[s] != {CNT_W{1'b0}}) &&
          (ent_copied_q[{s[STREAM_W-1:0], head_q[s]}] ||
           (dead_q[s] && !ent_att_q[{s[STREAM_W-1:0], head_q[s]}] &&
            !ent_pend_q[{s[STREAM_W-1:0], head_q[s]}]));
    end
  end

  wire free_found;
  wire [STREAM_W-1:0] free_stream;
  wire issue_found;
  wire [STREAM_W-1:0] issue_stream;
  wire copy_found;
  wire [STREAM_W-1:0] copy_pick;

  nd_ffs #(
      .WIDTH(STREAMS)
  ) u_free (
      .in_vec(free_vec),
      .found (free_found),
      .index (free_stream)
  );

  nd_rr_pick #(
      .WIDTH(STREAMS)
  ) u_issue (
      .req  (issue_vec),
      .ptr  (issue_ptr_q),
      .found(issue_found),
      .index(issue_stream)
  );

  nd_ffs #(
      .WIDTH(STREAMS)
  ) u_copy (
      .in_vec(copy_vec),
      .found (copy_found),
      .index (copy_pick)
  );

  // ---------------------------------------------------------------------
  // walk ahead request

  assign req_valid = cand_valid_q && !cand_asked_q && free_found && (retry_q == {RETRY_W{1'b0}});
  assign req_tag   = cand_tag_q;

  // A stream starts at the walk's own fetch position, in a segment at an even
  // qword, so its lines are exactly the ones the walk asks for next. A walk
  // whose next segment is not known yet is asked again a little later.
  wire res_usable = res_sgl && !res_fail && !res_rem_zero && !res_abort;
  wire [SGL_LEN_W:0] start_end = {1'b0, start_len_q} +
      {{(SGL_LEN_W - LINE_SHIFT + 1) {1'b0}}, start_addr_q[LINE_SHIFT-1:0]} +
      {{(SGL_LEN_W - LINE_SHIFT + 1) {1'b0}}, LINE_MASK};
  wire [LINES_W-1:0] start_lines = start_end[SGL_LEN_W:LINE_SHIFT];
  wire [LINE_SHIFT-1:0] unused_start_end = start_end[LINE_SHIFT-1:0];
  wire [1:0] start_pos = start_addr_q[5:4] + start_len_q[5:4] - 2'd1;
  wire start_now = start_valid_q && start_ok_q && !(|same_tag_vec) && free_found;

  // ---------------------------------------------------------------------
  // next segment, from the pointer at the end of the last one

  reg [STREAMS-1:0] seg_good_vec;
  reg [LINES_W-1:0] seg_lines[0:STREAMS-1];
  reg [1:0] seg_pos[0:STREAMS-1];
  reg [SGL_LEN_W:0] seg_end;
  reg [LINE_SHIFT-1:0] unused_seg_end[0:STREAMS-1];

  always @(*) begin
    for (s = 0; s < STREAMS; s = s + 1) begin
      seg_good_vec[s] = !parse_bad_q[s] && (desc_q[s][SGL_SUBTYPE_LSB+:4] == 4'd0) &&
          ((desc_q[s][SGL_TYPE_LSB+:4] == SGL_TYPE_SEG) ||
           (desc_q[s][SGL_TYPE_LSB+:4] == SGL_TYPE_LAST)) &&
          (desc_q[s][SGL_LEN_LSB+:SGL_LEN_W] != {SGL_LEN_W{1'b0}}) &&
          (desc_q[s][SGL_LEN_LSB+:4] == 4'd0) && (desc_q[s][SGL_ADDR_LSB+:4] == 4'd0);
      seg_end = {1'b0, desc_q[s][SGL_LEN_LSB+:SGL_LEN_W]} +
          {{(SGL_LEN_W - LINE_SHIFT + 1) {1'b0}}, desc_q[s][SGL_ADDR_LSB+:LINE_SHIFT]} +
          {{(SGL_LEN_W - LINE_SHIFT + 1) {1'b0}}, LINE_MASK};
      seg_lines[s] = seg_end[SGL_LEN_W:LINE_SHIFT];
      unused_seg_end[s] = seg_end[LINE_SHIFT-1:0];
      seg_pos[s] = desc_q[s][SGL_ADDR_LSB+4+:2] + desc_q[s][SGL_LEN_LSB+4+:2] - 2'd1;
    end
  end

  // ---------------------------------------------------------------------
  // list reads

  assign ar_valid = issue_found;
  assign ar_index = {issue_stream, tail_q[issue_stream]};
  assign ar_line  = next_line_q[issue_stream];
  assign ar_func  = func_q[issue_stream];
  assign ar_tag   = tag_q[issue_stream];

  // Each stream has at most one read out for a line with a pointer in it.
  reg [STREAMS-1:0] ptr_beat_vec;

  always @(*) begin
    for (s = 0; s < STREAMS; s = s + 1) begin
      ptr_beat_vec[s] = r_valid && ptr_out_q[s] && (r_index == {s[STREAM_W-1:0], ptr_slot_q[s]});
    end
  end

  // ---------------------------------------------------------------------
  // walk asks for a line

  wire alloc_found;
  wire [STREAM_W-1:0] alloc_stream;

  nd_ffs #(
      .WIDTH(STREAMS)
  ) u_alloc (
      .in_vec(tag_hit_vec),
      .found (alloc_found),
      .index (alloc_stream)
  );

  assign alloc_hit = alloc_valid && alloc_found && line_ok_vec[alloc_stream];
  wire alloc_miss = alloc_valid && alloc_found && !line_ok_vec[alloc_stream];
  wire [ENT_W-1:0] alloc_entry = {alloc_stream, match_q[alloc_stream]};

  // ---------------------------------------------------------------------
  // pool copies into the line store, on cycles without a list beat

  wire [ENT_W-1:0] copy_entry = {copy_stream_q, copy_q[copy_stream_q]};
  wire copy_start = !copy_busy_q && copy_found;
  wire copy_read = copy_busy_q && !copy_rd_q && port_free;
  wire copy_last = copy_rd_q && copy_rd_beat_q;
  wire [DATA_W-1:0] pool_rd_data;

  nd_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(2 * ENTRIES)
  ) u_pool (
      .clk    (clk),
      .wr_en  (r_valid),
      .wr_addr({r_index, ent_beat_q[r_index]}),
      .wr_data(r_data),
      .wr_mask({DATA_W{1'b1}}),
      .rd_en  (copy_read),
      .rd_addr({copy_entry, copy_beat_q}),
      .rd_data(pool_rd_data)
  );

  assign copy_wr_en   = copy_rd_q;
  assign copy_wr_addr = {tag_q[copy_stream_q], ent_slot_q[copy_entry], copy_rd_beat_q};
  assign copy_wr_data = pool_rd_data;
  assign copy_done    = copy_last;
  assign copy_id      = ent_id_q[copy_entry];
  assign copy_err     = ent_err_q[copy_entry];

  // ---------------------------------------------------------------------
  // queue and candidate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_wr_ptr_q <= {TAG_W{1'b0}};
      q_rd_ptr_q <= {TAG_W{1'b0}};
      q_count_q <= {QCNT_W{1'b0}};
      q_read_q <= 1'b0;
      cand_valid_q <= 1'b0;
      cand_tag_q <= {TAG_W{1'b0}};
      cand_asked_q <= 1'b0;
      retry_q <= {RETRY_W{1'b0}};
      start_valid_q <= 1'b0;
      start_ok_q <= 1'b0;
      start_retry_q <= 1'b0;
    end else if (clear) begin
      q_wr_ptr_q <= {TAG_W{1'b0}};
      q_rd_ptr_q <= {TAG_W{1'b0}};
      q_count_q <= {QCNT_W{1'b0}};
      q_read_q <= 1'b0;
      cand_valid_q <= 1'b0;
      cand_asked_q <= 1'b0;
      retry_q <= {RETRY_W{1'b0}};
      start_valid_q <= 1'b0;
      start_ok_q <= 1'b0;
      start_retry_q <= 1'b0;
    end else begin
      if (q_push) q_wr_ptr_q <= q_wr_ptr_q + 1'b1;
      if (q_pop) q_rd_ptr_q <= q_rd_ptr_q + 1'b1;
      q_count_q <= q_count_q + {{(QCNT_W - 1) {1'b0}}, q_push} - {{(QCNT_W - 1) {1'b0}}, q_pop};
      q_read_q  <= q_pop;
      if (q_read_q) begin
        cand_valid_q <= 1'b1;
        cand_tag_q   <= q_rd_data;
      end
      if (req_take) cand_asked_q <= 1'b1;
      if (retry_q != {RETRY_W{1'b0}}) retry_q <= retry_q - 1'b1;

      start_valid_q <= res_valid;
      start_ok_q <= res_valid && res_usable && (res_fetch_state == FST_ACTIVE) && !res_list_phase;
      start_retry_q <= res_valid && res_usable && (res_fetch_state == FST_WAIT);
      if (start_valid_q) begin
        cand_asked_q <= 1'b0;
        if (start_retry_q) begin
          retry_q <= {RETRY_W{1'b1}};
        end else begin
          cand_valid_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (res_valid) begin
      start_addr_q <= res_list_addr;
      start_len_q  <= res_list_len;
      start_last_q <= res_list_last;
      start_func_q <= res_func;
    end
  end

  // ---------------------------------------------------------------------
  // streams

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= {STREAMS{1'b0}};
      dead_q <= {STREAMS{1'b0}};
      seg_on_q <= {STREAMS{1'b0}};
      seg_last_q <= {STREAMS{1'b0}};
      wait_ptr_q <= {STREAMS{1'b0}};
      parse_q <= {STREAMS{1'b0}};
      parse_bad_q <= {STREAMS{1'b0}};
      issue_ptr_q <= {STREAM_W{1'b0}};
      for (s = 0; s < STREAMS; s = s + 1) begin
        tail_q[s] <= {SLOT_W{1'b0}};
        match_q[s] <= {SLOT_W{1'b0}};
        copy_q[s] <= {SLOT_W{1'b0}};
        head_q[s] <= {SLOT_W{1'b0}};
        count_q[s] <= {CNT_W{1'b0}};
        unmatched_q[s] <= {CNT_W{1'b0}};
        timer_q[s] <= {TIMER_W{1'b0}};
      end
      ent_pend_q <= {ENTRIES{1'b0}};
      ent_beat_q <= {ENTRIES{1'b0}};
      ent_in_q <= {ENTRIES{1'b0}};
      ent_err_q <= {ENTRIES{1'b0}};
      ptr_out_q <= {STREAMS{1'b0}};
      ptr_err_q <= {STREAMS{1'b0}};
      stream_abort_q <= {STREAMS{1'b0}};
      ent_att_q <= {ENTRIES{1'b0}};
      ent_copied_q <= {ENTRIES{1'b0}};
      copy_busy_q <= 1'b0;
      copy_stream_q <= {STREAM_W{1'b0}};
      copy_beat_q <= 1'b0;
      copy_rd_q <= 1'b0;
      copy_rd_beat_q <= 1'b0;
    end else if (clear) begin
      live_q <= {STREAMS{1'b0}};
      dead_q <= {STREAMS{1'b0}};
      seg_on_q <= {STREAMS{1'b0}};
      wait_ptr_q <= {STREAMS{1'b0}};
      parse_q <= {STREAMS{1'b0}};
      ptr_out_q <= {STREAMS{1'b0}};
      stream_abort_q <= {STREAMS{1'b0}};
      for (s = 0; s < STREAMS; s = s + 1) begin
        tail_q[s] <= {SLOT_W{1'b0}};
        match_q[s] <= {SLOT_W{1'b0}};
        copy_q[s] <= {SLOT_W{1'b0}};
        head_q[s] <= {SLOT_W{1'b0}};
        count_q[s] <= {CNT_W{1'b0}};
        unmatched_q[s] <= {CNT_W{1'b0}};
      end
      ent_pend_q <= {ENTRIES{1'b0}};
      ent_in_q <= {ENTRIES{1'b0}};
      ent_att_q <= {ENTRIES{1'b0}};
      ent_copied_q <= {ENTRIES{1'b0}};
      copy_busy_q <= 1'b0;
      copy_rd_q <= 1'b0;
    end else begin
      for (s = 0; s < STREAMS; s = s + 1) begin
        // The abort mark and the over bit are looked up a cycle late, because
        // they are indexed by the stream's tag. The end of the walk at w4 and
        // the finish of nd_rdma are compared at once. The bit stays set until
        // the stream starts again, so that a read still held for the stream
        // is dropped even once its tag has been loaded again.
        stream_abort_q[s] <= stream_abort_q[s] || gone_vec[tag_q[s]] || stop_of(
            ctl_func_stop, func_q[s]
        ) || (end_valid && end_tag == tag_q[s]) || (fin_valid && fin_tag == tag_q[s]);

        // start from the walk's position
        if (start_now && free_stream == s[STREAM_W-1:0]) begin
          live_q[s] <= 1'b1;
          dead_q[s] <= 1'b0;
          seg_on_q[s] <= 1'b1;
          seg_last_q[s] <= start_last_q;
          wait_ptr_q[s] <= 1'b0;
          parse_q[s] <= 1'b0;
          ptr_out_q[s] <= 1'b0;
          stream_abort_q[s] <= gone_vec[cand_tag_q] || stop_of(
              ctl_func_stop, start_func_q
          ) || (end_valid && end_tag == cand_tag_q) || (fin_valid && fin_tag == cand_tag_q);
          timer_q[s] <= {TIMER_W{1'b0}};
          tail_q[s] <= {SLOT_W{1'b0}};
          match_q[s] <= {SLOT_W{1'b0}};
          copy_q[s] <= {SLOT_W{1'b0}};
          head_q[s] <= {SLOT_W{1'b0}};
        end

        // Drop the stream when its walk goes elsewhere, ends, is aborted or
        // its tag is loaded again, or nothing of it is taken for a long time.
        if (live_q[s] && !dead_q[s]) begin
          timer_q[s] <= timer_q[s] + 1'b1;
          if ((alloc_miss && alloc_stream == s[STREAM_W-1:0]) || (loaded_q && loaded_tag_q == tag_q[s]) ||
              stream_abort_q[s] || (timer_q[s] == {TIMER_W{1'b1}})) begin
            dead_q[s] <= 1'b1;
          end
        end

        // a line read goes out
        if (ar_take && issue_stream == s[STREAM_W-1:0]) begin
          tail_q[s] <= tail_q[s] + 1'b1;
          if (lines_q[s] == {{(LINES_W - 1) {1'b0}}, 1'b1}) begin
            seg_on_q[s]   <= 1'b0;
            wait_ptr_q[s] <= !seg_last_q[s];
            ptr_out_q[s]  <= !seg_last_q[s];
            ptr_err_q[s]  <= 1'b0;
          end
        end

        // the pointer to the next segment
        if (ptr_beat_vec[s] && r_err) begin
          ptr_err_q[s] <= 1'b1;
        end
        parse_q[s] <= ptr_beat_vec[s] && r_last;
        if (ptr_beat_vec[s] && r_last) begin
          ptr_out_q[s]   <= 1'b0;
          parse_bad_q[s] <= ptr_err_q[s] || r_err;
        end
        if (parse_q[s] && live_q[s] && !dead_q[s]) begin
          wait_ptr_q[s] <= 1'b0;
          seg_on_q[s]   <= seg_good_vec[s];
          seg_last_q[s] <= (desc_q[s][SGL_TYPE_LSB+:4] == SGL_TYPE_LAST);
        end

        // the walk takes the next line
        if (alloc_hit && alloc_stream == s[STREAM_W-1:0]) begin
          match_q[s] <= match_q[s] + 1'b1;
          timer_q[s] <= {TIMER_W{1'b0}};
        end

        if (copy_last && copy_stream_q == s[STREAM_W-1:0]) begin
          copy_q[s] <= copy_q[s] + 1'b1;
        end

        if (leave_vec[s]) begin
          head_q[s] <= head_q[s] + 1'b1;
        end

        // A live stream is done once its list has ended and every line is out.
        if (live_q[s] && count_q[s] == {CNT_W{1'b0}} && (dead_q[s] ||
            (!seg_on_q[s] && !wait_ptr_q[s] && !parse_q[s]))) begin
          live_q[s] <= 1'b0;
          dead_q[s] <= 1'b0;
        end
      end

      if (issue_found && ar_take) issue_ptr_q <= issue_stream + 1'b1;

      // counts of entries held and not yet taken by the walk
      for (s = 0; s < STREAMS; s = s + 1) begin
        count_q[s] <= count_q[s] + {{SLOT_W{1'b0}}, ar_take && issue_stream == s[STREAM_W-1:0]} -
            {{SLOT_W{1'b0}}, leave_vec[s]};
        unmatched_q[s] <= unmatched_q[s] +
            {{SLOT_W{1'b0}}, ar_take && issue_stream == s[STREAM_W-1:0]} -
            {{SLOT_W{1'b0}}, alloc_hit && alloc_stream == s[STREAM_W-1:0]} -
            {{SLOT_W{1'b0}}, leave_vec[s] && !ent_att_q[{s[STREAM_W-1:0], head_q[s]}]};
      end

      // entries
      if (ar_take) begin
        ent_pend_q[ar_index] <= 1'b1;
        ent_beat_q[ar_index] <= 1'b0;
        ent_in_q[ar_index] <= 1'b0;
        ent_err_q[ar_index] <= 1'b0;
        ent_att_q[ar_index] <= 1'b0;
        ent_copied_q[ar_index] <= 1'b0;
      end
      if (r_valid) begin
        ent_beat_q[r_index] <= 1'b1;
        ent_err_q[r_index]  <= ent_err_q[r_index] || r_err;
        if (r_last) begin
          ent_pend_q[r_index] <= 1'b0;
          ent_in_q[r_index]   <= 1'b1;
        end
      end
      if (alloc_hit) begin
        ent_att_q[alloc_entry] <= 1'b1;
      end
      if (copy_last) begin
        ent_copied_q[copy_entry] <= 1'b1;
      end
      for (s = 0; s < STREAMS; s = s + 1) begin
        if (leave_vec[s]) begin
          ent_att_q[{s[STREAM_W-1:0], head_q[s]}] <= 1'b0;
          ent_copied_q[{s[STREAM_W-1:0], head_q[s]}] <= 1'b0;
          ent_in_q[{s[STREAM_W-1:0], head_q[s]}] <= 1'b0;
        end
      end

      // copy, two reads of the pool and two writes of the line store
      if (copy_start) begin
        copy_busy_q   <= 1'b1;
        copy_stream_q <= copy_pick;
        copy_beat_q   <= 1'b0;
      end
      if (copy_read) begin
        copy_beat_q <= 1'b1;
      end
      copy_rd_q <= copy_read;
      copy_rd_beat_q <= copy_beat_q;
      if (copy_last) begin
        copy_busy_q <= 1'b0;
      end
    end
  end

  // stream datapath, meaningful only while the control state above says so
  always @(posedge clk) begin
    for (s = 0; s < STREAMS; s = s + 1) begin
      if (start_now && free_stream == s[STREAM_W-1:0]) begin
        tag_q[s] <= cand_tag_q;
        func_q[s] <= start_func_q;
        next_line_q[s] <= start_addr_q[ADDR_W-1:LINE_SHIFT];
        lines_q[s] <= start_lines;
        ptr_pos_q[s] <= start_pos;
      end else if (parse_q[s]) begin
        next_line_q[s] <= desc_q[s][SGL_ADDR_LSB+LINE_SHIFT+:LINE_ADDR_W];
        lines_q[s] <= seg_lines[s];
        ptr_pos_q[s] <= seg_pos[s];
      end else if (ar_take && issue_stream == s[STREAM_W-1:0]) begin
        next_line_q[s][LINE_LO_W-1:0] <= next_line_q[s][LINE_LO_W-1:0] + 1'b1;
        if (&next_line_q[s][LINE_LO_W-1:0]) begin
          next_line_q[s][LINE_ADDR_W-1:LINE_LO_W] <= next_line_q[s][LINE_ADDR_W-1:LINE_LO_W] + 1'b1;
        end
        lines_q[s] <= lines_q[s] - 1'b1;
      end
      if (ar_take && issue_stream == s[STREAM_W-1:0]) begin
        ptr_slot_q[s] <= tail_q[s];
      end
      if (ptr_beat_vec[s] && (r_last == ptr_pos_q[s][1])) begin
        desc_q[s] <= ptr_pos_q[s][0] ? r_data[DESC_W+:DESC_W] : r_data[0+:DESC_W];
      end
    end
  end

  always @(posedge clk) begin
    if (ar_take) begin
      ent_line_q[ar_index] <= next_line_q[issue_stream];
    end
    if (alloc_hit) begin
      ent_id_q[alloc_entry]   <= alloc_id;
      ent_slot_q[alloc_entry] <= alloc_slot;
    end
  end

  // a read of a stream whose walk is over, aborted or stopped is not sent
  genvar entry;

  generate
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin : g_gone
      assign ent_gone[entry] = stream_abort_q[entry/DEPTH];
    end
  endgenerate

  assign ahead_idle = !(|ent_pend_q) && !copy_busy_q;

endmodule
