// Realigns device-to-host data to host addresses. We keep the current input
// beat in a register and look at the queue head as the next one, so every
// output beat is one rotate of the two. Each segment becomes bursts that end
// at 512-byte host boundaries, written whole into the burst buffer before the
// burst is queued. Dropped segments are consumed at one beat per cycle.

module nd_wdma_pack (
    clk,
    rst_n,
    func_stop,
    seg_valid,
    seg_ready,
    seg_data,
    dat_valid,
    dat_ready,
    dat_data,
    abort_vec,
    wr_err_vec,
    bb_wr_en,
    bb_wr_addr,
    bb_wr_data,
    bb_free,
    aq_valid,
    aq_ready,
    aq_data,
    wq_valid,
    wq_ready,
    wq_data,
    pack_idle
);

  parameter NUM_TAGS = 1024;
  parameter NUM_VF = 32;
  parameter BB_DEPTH = 64;

  localparam NUM_IOQ = 128;
  localparam NUM_RD = 48;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  localparam BEAT_SHIFT = 5;
  localparam BEAT_BYTES = 32;
  localparam FUNC_SEL_W = 1 << FUNC_W;
  localparam BB_AW = $clog2(BB_DEPTH);
  localparam BB_CNT_W = $clog2(BB_DEPTH + 1);
  localparam BURST_BEATS_W = 4;
  localparam BURST_BYTES_W = 10;
  localparam PAGE_W = ADDR_W - PAGE_SHIFT;
  localparam SEG_FIFO_W = ADDR_W + SEG_W + 1 + 1 + 1 + SC_W + TAG_W + 1 + FUNC_W + 1;
  localparam AQ_W = 1 + FUNC_W + ADDR_W + BURST_BEATS_W + TAG_W + 1 + 1 + 1 + SC_W;
  localparam WQ_W = BB_AW + BURST_BEATS_W + BEAT_SHIFT + BEAT_SHIFT;
  localparam [BB_CNT_W-1:0] BB_FULL = BB_DEPTH[BB_CNT_W-1:0];
  localparam [5:0] BEAT_BYTES_6 = 6'd32;

  input wire clk;
  input wire rst_n;
  input wire [NUM_FUNC-1:0] func_stop;
  input wire seg_valid;
  output wire seg_ready;
  input wire [SEG_FIFO_W-1:0] seg_data;
  input wire dat_valid;
  output wire dat_ready;
  input wire [DATA_W:0] dat_data;
  input wire [NUM_TAGS-1:0] abort_vec;
  input wire [NUM_TAGS-1:0] wr_err_vec;
  output wire bb_wr_en;
  output wire [BB_AW-1:0] bb_wr_addr;
  output wire [DATA_W-1:0] bb_wr_data;
  input wire bb_free;
  output wire aq_valid;
  input wire aq_ready;
  output wire [AQ_W-1:0] aq_data;
  output wire wq_valid;
  input wire wq_ready;
  output wire [WQ_W-1:0] wq_data;
  output wire pack_idle;

  // segment queue fields
  wire [ADDR_W-1:0] seg_addr = seg_data[0+:ADDR_W];
  wire [SEG_W-1:0] seg_len = seg_data[ADDR_W+:SEG_W];
  wire seg_last = seg_data[ADDR_W+SEG_W];
  wire seg_bucket = seg_data[ADDR_W+SEG_W+1];
  wire seg_err = seg_data[ADDR_W+SEG_W+2];
  wire [SC_W-1:0] seg_sc = seg_data[ADDR_W+SEG_W+3+:SC_W];
  wire [TAG_W-1:0] seg_tag = seg_data[ADDR_W+SEG_W+3+SC_W+:TAG_W];
  wire seg_fw = seg_data[ADDR_W+SEG_W+3+SC_W+TAG_W];
  wire [FUNC_W-1:0] seg_func = seg_data[ADDR_W+SEG_W+4+SC_W+TAG_W+:FUNC_W];
  wire seg_pkt_end = seg_data[SEG_FIFO_W-1];

  // active segment
  reg sg_valid_q;
  reg [PAGE_W-1:0] sg_page_q;
  reg [SEG_W-1:0] sg_off_q;
  reg [SEG_W-1:0] sg_left_q;
  reg sg_drop_q;
  reg sg_last_q;
  reg sg_err_q;
  reg [SC_W-1:0] sg_sc_q;
  reg [TAG_W-1:0] sg_tag_q;
  reg sg_fw_q;
  reg [FUNC_W-1:0] sg_func_q;
  reg sg_pkt_end_q;

  // input window
  reg cur_valid_q;
  reg cur_last_q;
  reg [DATA_W-1:0] cur_data_q;
  reg [4:0] rp_q;
  reg skip_q;
  wire [DATA_W-1:0] nxt_data = dat_data[DATA_W-1:0];

  // open burst
  reg bo_q;
  reg [ADDR_W-1:0] bo_addr_q;
  reg [BB_AW-1:0] bo_ptr_q;
  reg [BURST_BYTES_W-1:0] bo_bytes_q;
  reg [BURST_BEATS_W-1:0] bo_beats_q;
  reg [BB_AW-1:0] bb_wp_q;
  reg [BB_CNT_W-1:0] bb_used_q;

  // bytes taken this cycle
  wire [4:0] host_lane = sg_off_q[4:0];
  wire [5:0] write_space = BEAT_BYTES_6 - {1'b0, host_lane};
  wire [5:0] drop_space = BEAT_BYTES_6 - {1'b0, rp_q};
  wire [5:0] space = sg_drop_q ? drop_space : write_space;
  wire left_fits = (sg_left_q <= {{(SEG_W - 6) {1'b0}}, space});
  wire [5:0] take = left_fits ? sg_left_q[5:0] : space;
  wire [6:0] rp_sum = {2'b00, rp_q} + {1'b0, take};
  wire need_nxt = !sg_drop_q && (rp_sum > {1'b0, BEAT_BYTES_6});
  wire [SEG_W-1:0] off_next = sg_off_q + {{(SEG_W - 6) {1'b0}}, take};
  wire burst_end = (off_next[BLOCK_SHIFT-1:0] == {BLOCK_SHIFT{1'b0}}) || left_fits;
  wire seg_end = left_fits;

  // An abort mark or a write error met in mid-segment drops the rest of it,
  // and an open burst is closed first with the beats it already has.
  reg sg_stop_q;
  wire sg_cut = sg_valid_q && !sg_drop_q && sg_stop_q;
  wire cut_close = sg_cut && bo_q;
  wire cut_done = sg_cut && (!bo_q || (aq_ready && wq_ready));

  // a write beat needs the window, a buffer entry and, at a burst end, both queues
  wire bb_room = (bb_used_q != BB_FULL);
  wire run = sg_valid_q && !skip_q && (cur_valid_q || (sg_left_q == {SEG_W{1'b0}}));
  wire go_write = run && !sg_drop_q && !sg_cut && (!need_nxt || dat_valid) && bb_room &&
      (!burst_end || (aq_ready && wq_ready));
  wire go_drop = run && sg_drop_q && (!(seg_end && sg_last_q) || aq_ready);
  wire go = go_write || go_drop;
  wire sg_finish = go && seg_end;

  // input consumption
  wire natural_pop = go && (rp_sum >= {1'b0, BEAT_BYTES_6});
  wire natural_end = (rp_sum == {1'b0, BEAT_BYTES_6}) && cur_last_q;
  wire skip_pop = skip_q && cur_valid_q;
  wire cur_pop = natural_pop || skip_pop;
  wire skip_set = sg_finish && sg_pkt_end_q && !natural_end;

  assign dat_ready = !cur_valid_q || cur_pop;

  // A stopped function counts as an abort mark on each of its tags.
  reg [FUNC_SEL_W-1:0] stop_all;
  integer func;

  always @(*) begin
    stop_all = {FUNC_SEL_W{1'b0}};
    for (func = 0; func < NUM_FUNC; func = func + 1) begin
      stop_all[func] = func_stop[func];
    end
  end

  // next segment
  wire sg_load = seg_valid && (!sg_valid_q || sg_finish);
  wire seg_drop = seg_bucket || seg_err || abort_vec[seg_tag] || wr_err_vec[seg_tag] ||
      stop_all[seg_func] || (seg_len == {SEG_W{1'b0}});

  assign seg_ready = sg_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sg_valid_q   <= 1'b0;
      sg_off_q     <= {SEG_W{1'b0}};
      sg_left_q    <= {SEG_W{1'b0}};
      sg_drop_q    <= 1'b0;
      sg_last_q    <= 1'b0;
      sg_err_q     <= 1'b0;
      sg_pkt_end_q <= 1'b0;
    end else begin
      if (sg_load) begin
        sg_valid_q   <= 1'b1;
        sg_off_q     <= {1'b0, seg_addr[PAGE_SHIFT-1:0]};
        sg_left_q    <= seg_len;
        sg_drop_q    <= seg_drop;
        sg_last_q    <= seg_last;
        sg_err_q     <= seg_err;
        sg_pkt_end_q <= seg_pkt_end;
      end else if (sg_finish) begin
        sg_valid_q <= 1'b0;
      end else if (cut_done) begin
        sg_drop_q <= 1'b1;
      end else if (go) begin
        sg_off_q  <= off_next;
        sg_left_q <= sg_left_q - {{(SEG_W - 6) {1'b0}}, take};
      end
    end
  end

  // The mark of the active tag is sampled into a flop, off the write path,
  // so a mid-segment stop takes effect one cycle after the mark.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sg_stop_q <= 1'b0;
    end else begin
      sg_stop_q <= !sg_load && (abort_vec[sg_tag_q] || wr_err_vec[sg_tag_q] || stop_all[sg_func_q]);
    end
  end

  always @(posedge clk) begin
    if (sg_load) begin
      sg_page_q <= seg_addr[ADDR_W-1:PAGE_SHIFT];
      sg_sc_q   <= seg_sc;
      sg_tag_q  <= seg_tag;
      sg_fw_q   <= seg_fw;
      sg_func_q <= seg_func;
    end
  end

  // window registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      cur_last_q  <= 1'b0;
      rp_q        <= 5'd0;
      skip_q      <= 1'b0;
    end else begin
      if (dat_ready) begin
        cur_valid_q <= dat_valid;
        cur_last_q  <= dat_data[DATA_W];
      end
      if (skip_pop) begin
        rp_q <= 5'd0;
        if (cur_last_q) begin
          skip_q <= 1'b0;
        end
      end else if (go) begin
        rp_q <= rp_sum[4:0];
      end
      if (skip_set) begin
        skip_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (dat_ready && dat_valid) begin
      cur_data_q <= nxt_data;
    end
  end

  // Bytes below rp come from the next beat, then one rotate puts stream
  // byte rp at host lane host_lane.
  reg [DATA_W-1:0] merged;
  reg [DATA_W-1:0] rotated;
  integer lane;
  wire [4:0] rot_bytes = rp_q - host_lane;

  always @(*) begin
    for (lane = 0; lane < BEAT_BYTES; lane = lane + 1) begin
      merged[lane*8+:8] = (lane >= rp_q) ? cur_data_q[lane*8+:8] : nxt_data[lane*8+:8];
    end
    rotated = merged;
    if (rot_bytes[0]) rotated = {rotated[7:0], rotated[DATA_W-1:8]};
    if (rot_bytes[1]) rotated = {rotated[15:0], rotated[DATA_W-1:16]};
    if (rot_bytes[2]) rotated = {rotated[31:0], rotated[DATA_W-1:32]};
    if (rot_bytes[3]) rotated = {rotated[63:0], rotated[DATA_W-1:64]};
    if (rot_bytes[4]) rotated = {rotated[127:0], rotated[DATA_W-1:128]};
  end

  assign bb_wr_en   = go_write;
  assign bb_wr_addr = bb_wp_q;
  assign bb_wr_data = rotated;

  // burst assembly
  wire [ADDR_W-1:0] beat_addr = {sg_page_q, sg_off_q[PAGE_SHIFT-1:0]};
  wire [ADDR_W-1:0] burst_addr = bo_q ? bo_addr_q : beat_addr;
  wire [BB_AW-1:0] burst_ptr = bo_q ? bo_ptr_q : bb_wp_q;
  wire [5:0] burst_take = sg_cut ? 6'd0 : take;
  wire [BURST_BYTES_W-1:0] burst_bytes = (bo_q ? bo_bytes_q : {BURST_BYTES_W{1'b0}}) +
      {{(BURST_BYTES_W - 6) {1'b0}}, burst_take};
  wire [BURST_BEATS_W-1:0] burst_beats_m1 = !bo_q ? {BURST_BEATS_W{1'b0}} :
      sg_cut ? bo_beats_q - 1'b1 : bo_beats_q;
  wire [BEAT_SHIFT-1:0] burst_end_lane = burst_addr[BEAT_SHIFT-1:0] + burst_bytes[BEAT_SHIFT-1:0];
  wire push_burst = (go_write && burst_end) || (cut_close && cut_done);
  wire push_dataless = go_drop && seg_end && sg_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bo_q       <= 1'b0;
      bo_bytes_q <= {BURST_BYTES_W{1'b0}};
      bo_beats_q <= {BURST_BEATS_W{1'b0}};
      bb_wp_q    <= {BB_AW{1'b0}};
      bb_used_q  <= {BB_CNT_W{1'b0}};
    end else begin
      if (cut_close && cut_done) begin
        bo_q <= 1'b0;
      end
      if (go_write) begin
        bb_wp_q <= bb_wp_q + 1'b1;
        if (burst_end) begin
          bo_q <= 1'b0;
        end else begin
          bo_q       <= 1'b1;
          bo_bytes_q <= burst_bytes;
          bo_beats_q <= burst_beats_m1 + 1'b1;
        end
      end
      if (go_write && !bb_free) begin
        bb_used_q <= bb_used_q + 1'b1;
      end else if (!go_write && bb_free) begin
        bb_used_q <= bb_used_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (go_write && !bo_q) begin
      bo_addr_q <= beat_addr;
      bo_ptr_q  <= bb_wp_q;
    end
  end

  assign aq_valid = push_burst || push_dataless;
  assign aq_data = {
    push_dataless,
    sg_func_q,
    burst_addr,
    burst_beats_m1,
    sg_tag_q,
    sg_fw_q,
    sg_last_q && seg_end && !sg_cut,
    sg_err_q,
    sg_sc_q
  };
  assign wq_valid = push_burst;
  assign wq_data = {burst_ptr, burst_beats_m1, burst_addr[BEAT_SHIFT-1:0], burst_end_lane};

  assign pack_idle = !sg_valid_q && !cur_valid_q && !skip_q && !bo_q &&
      (bb_used_q == {BB_CNT_W{1'b0}});

endmodule
