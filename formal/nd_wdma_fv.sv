// Data before finish: nd_wdma with eight tags between free models of the back
// end, the walker and host memory

module nd_wdma_fv (
    input logic clk,
    input logic any_start,
    input logic [2:0] any_tag,
    input logic [1:0] any_beats,
    input logic any_beat,
    input logic any_req_ready,
    input logic any_rsp,
    input logic [5:0] any_len,
    input logic [12:0] any_offset,
    input logic any_awready,
    input logic any_wready,
    input logic any_bvalid,
    input logic any_func
);

  localparam int NUM_IOQ = 1;
  localparam int NUM_TAGS = 8;
  localparam int NUM_RD = 4;
  localparam int TAG_W = 3;
  localparam int OUT_MAX = 8;

  logic boot = 1'b0;
  always_ff @(posedge clk) boot <= 1'b1;
  wire rst_n = boot;

  // DUT wiring
  logic d2h_tvalid;
  logic d2h_tready;
  logic d2h_tlast;
  logic [9:0] d2h_tid;
  logic seg_req_valid;
  logic seg_req_ready;
  logic [TAG_W-1:0] seg_req_tag;
  logic [12:0] seg_req_max;
  logic seg_rsp_valid;
  logic seg_rsp_ready;
  logic [63:0] seg_rsp_addr;
  logic [12:0] seg_rsp_len;
  logic seg_rsp_last;
  logic [5:0] seg_rsp_func;
  logic awvalid;
  logic awready;
  logic [63:0] awaddr;
  logic [5:0] awuser;
  logic [7:0] awlen;
  logic wvalid;
  logic wready;
  logic wlast;
  logic bvalid;
  logic fin_valid;
  logic [TAG_W-1:0] fin_tag;

  nd_wdma #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD)
  ) u_wdma (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_clear          (1'b0),
      .d2h_tvalid         (d2h_tvalid),
      .d2h_tready         (d2h_tready),
      .d2h_tdata          ('0),
      .d2h_tlast          (d2h_tlast),
      .d2h_tid            (d2h_tid),
      .regs_fws_tvalid    (1'b0),
      .regs_fws_tready    (),
      .regs_fws_tdata     ('0),
      .regs_fws_tlast     (1'b0),
      .regs_fws_tid       ('0),
      .tags_abort_vec     ('0),
      .ctl_func_stop      ('0),
      .wdma_seg_req_valid (seg_req_valid),
      .wdma_seg_req_ready (seg_req_ready),
      .wdma_seg_req_tag   (seg_req_tag),
      .wdma_seg_req_max   (seg_req_max),
      .wdma_seg_rsp_valid (seg_rsp_valid),
      .wdma_seg_rsp_ready (seg_rsp_ready),
      .wdma_seg_rsp_addr  (seg_rsp_addr),
      .wdma_seg_rsp_len   (seg_rsp_len),
      .wdma_seg_rsp_last  (seg_rsp_last),
      .wdma_seg_rsp_bucket(1'b0),
      .wdma_seg_rsp_err   (1'b0),
      .wdma_seg_rsp_sc    ('0),
      .wdma_seg_rsp_func  (seg_rsp_func),
      .wdma_awvalid       (awvalid),
      .wdma_awready       (awready),
      .wdma_awaddr        (awaddr),
      .wdma_awlen         (awlen),
      .wdma_awuser        (awuser),
      .wdma_wvalid        (wvalid),
      .wdma_wready        (wready),
      .wdma_wdata         (),
      .wdma_wstrb         (),
      .wdma_wlast         (wlast),
      .wdma_bvalid        (bvalid),
      .wdma_bresp         (2'b00),
      .wdma_fin_valid     (fin_valid),
      .wdma_fin_tag       (fin_tag),
      .wdma_fin_fw        (),
      .wdma_fin_err       (),
      .wdma_fin_sc        (),
      .wdma_idle          ()
  );

  // Tag states. A command is one packet of one to four beats whose buffer is
  // exactly as long, so the walk ends with the last byte of the packet.
  localparam logic [1:0] T_IDLE = 2'd0;
  localparam logic [1:0] T_SENDING = 2'd1;
  localparam logic [1:0] T_SENT = 2'd2;
  localparam logic [1:0] T_ENDED = 2'd3;
  logic [NUM_TAGS-1:0][1:0] state;
  logic [NUM_TAGS-1:0][7:0] bytes_left;
  logic [NUM_TAGS-1:0][3:0] outstanding;
  // function of each command, PF or VF 1, fixed while its tag is busy
  logic [NUM_TAGS-1:0] func_of_tag;

  // back end: one packet at a time, beats as the stream takes them
  logic pkt_active;
  logic [TAG_W-1:0] pkt_tag;
  logic [1:0] pkt_beats_left;
  wire pkt_start = rst_n && !pkt_active && any_start && state[any_tag] == T_IDLE;
  assign d2h_tvalid = pkt_active && any_beat;
  assign d2h_tid = {7'd0, pkt_tag};
  assign d2h_tlast = pkt_beats_left == 2'd0;
  wire beat_fire = d2h_tvalid && d2h_tready;

  // walker: one request at a time, answered with any length that fits both
  // the request and what is left of the buffer, at an address naming the tag
  logic rsp_pend;
  logic [TAG_W-1:0] rsp_tag;
  logic [12:0] rsp_max;
  assign seg_req_ready = rst_n && !rsp_pend && any_req_ready;
  wire req_fire = seg_req_valid && seg_req_ready;
  wire [7:0] rsp_left = bytes_left[rsp_tag];
  wire [12:0] rsp_fit = rsp_max < {5'd0, rsp_left} ? rsp_max : {5'd0, rsp_left};
  wire [12:0] rsp_len_pick = {7'd0, any_len} + 13'd1;
  assign seg_rsp_valid = rsp_pend && any_rsp;
  assign seg_rsp_len   = rsp_len_pick < rsp_fit ? rsp_len_pick : rsp_fit;
  assign seg_rsp_last  = seg_rsp_len == {5'd0, rsp_left};
  assign seg_rsp_addr  = {16'd0, rsp_tag, 32'd0, any_offset};
  assign seg_rsp_func  = {5'd0, func_of_tag[rsp_tag]};
  wire rsp_fire = seg_rsp_valid && seg_rsp_ready;

  // host memory: W behind its AW, B in order
  logic [TAG_W-1:0] b_fifo[OUT_MAX];
  logic [3:0] b_count;
  logic [3:0] w_owed;
  assign awready = b_count != 4'(OUT_MAX) && any_awready;
  wire aw_fire = awvalid && awready;
  wire [TAG_W-1:0] aw_tag = awaddr[47-:TAG_W];
  assign wready = any_wready;
  wire w_last_fire = wvalid && wready && wlast;
  assign bvalid = b_count != 4'd0 && w_owed < b_count && any_bvalid;
  wire [TAG_W-1:0] b_tag = b_fifo[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        state[t] <= T_IDLE;
        func_of_tag[t] <= 1'b0;
        bytes_left[t] <= '0;
        outstanding[t] <= '0;
      end
      pkt_active <= 1'b0;
      rsp_pend <= 1'b0;
      b_count <= '0;
      w_owed <= '0;
    end else begin
      if (pkt_start) begin
        pkt_active <= 1'b1;
        pkt_tag <= any_tag;
        func_of_tag[any_tag] <= any_func;
        pkt_beats_left <= any_beats;
        state[any_tag] <= T_SENDING;
        bytes_left[any_tag] <= {1'b0, any_beats, 5'd0} + 8'd32;
      end
      if (beat_fire) begin
        pkt_beats_left <= pkt_beats_left - 2'd1;
        if (d2h_tlast) begin
          pkt_active <= 1'b0;
          state[pkt_tag] <= T_SENT;
        end
      end

      if (req_fire) begin
        rsp_pend <= 1'b1;
        rsp_tag  <= seg_req_tag;
        rsp_max  <= seg_req_max;
      end
      if (rsp_fire) begin
        rsp_pend <= 1'b0;
        bytes_left[rsp_tag] <= bytes_left[rsp_tag] - seg_rsp_len[7:0];
        if (seg_rsp_last) state[rsp_tag] <= T_ENDED;
      end

      if (bvalid) begin
        for (int i = 0; i < OUT_MAX - 1; i++) b_fifo[i] <= b_fifo[i+1];
      end
      if (aw_fire) b_fifo[b_count-(bvalid?4'd1 : 4'd0)] <= aw_tag;
      b_count <= b_count + (aw_fire ? 4'd1 : 4'd0) - (bvalid ? 4'd1 : 4'd0);
      w_owed  <= w_owed + (aw_fire ? 4'd1 : 4'd0) - (w_last_fire ? 4'd1 : 4'd0);
      for (int t = 0; t < NUM_TAGS; t++) begin
        outstanding[t] <= outstanding[t] + (aw_fire && aw_tag == t ? 4'd1 : 4'd0) -
            (bvalid && b_tag == t ? 4'd1 : 4'd0);
      end

      if (fin_valid) state[fin_tag] <= T_IDLE;
    end
  end

  // ---- RTL state: strengthening invariants for the unbounded proofs ----
  // These name registers inside nd_wdma (the input slices, the packet being
  // received, the packet queue, the segment request, the segment queue, the
  // active segment and open burst of nd_wdma_pack, the AW queue of
  // nd_wdma_wr, and the slots, data-less end, finish register and write
  // errors of nd_wdma_track). They must follow any change to those units.
  wire skid_main_valid = u_wdma.u_d2h_skid.main_valid_q;
  wire skid_spare_valid = u_wdma.u_d2h_skid.spare_valid_q;
  wire [266:0] skid_main = u_wdma.u_d2h_skid.main_data_q;
  wire [266:0] skid_spare = u_wdma.u_d2h_skid.spare_data_q;
  wire fws_idle = !u_wdma.u_fws_skid.main_valid_q && !u_wdma.u_fws_skid.spare_valid_q &&
      !(u_wdma.in_busy_q && u_wdma.in_fw_q);
  wire [7:0] in_beats = u_wdma.in_beats_q;
  wire [TAG_W-1:0] in_tag = u_wdma.in_tag_q;
  wire [2:0] pkt_count = u_wdma.u_pkt_fifo.count_q;
  wire [1:0] pkt_rd_ptr = u_wdma.u_pkt_fifo.rd_ptr_q;
  logic [3:0][11:0] pkt_mem;
  for (genvar i = 0; i < 4; i++) begin : g_pkt_mem
    assign pkt_mem[i] = u_wdma.u_pkt_fifo.mem[i];
  end
  wire [12:0] rq_resv = u_wdma.rq_resv_q;
  wire rq_wait = u_wdma.rq_wait_q;
  wire rq_end = u_wdma.rq_end_q;
  wire req_valid = u_wdma.req_valid_q;
  wire [TAG_W-1:0] req_tag = u_wdma.req_tag_q;
  wire [12:0] req_max = u_wdma.req_max_q;
  wire [2:0] seg_count = u_wdma.u_seg_fifo.count_q;
  wire [1:0] seg_rd_ptr = u_wdma.u_seg_fifo.rd_ptr_q;
  logic [3:0][98:0] seg_mem;
  for (genvar i = 0; i < 4; i++) begin : g_seg_mem
    assign seg_mem[i] = u_wdma.u_seg_fifo.mem[i];
  end
  wire sg_valid = u_wdma.u_pack.sg_valid_q;
  wire [51:0] sg_page = u_wdma.u_pack.sg_page_q;
  wire [12:0] sg_left = u_wdma.u_pack.sg_left_q;
  wire sg_plain = !u_wdma.u_pack.sg_drop_q && !u_wdma.u_pack.sg_err_q && !u_wdma.u_pack.sg_stop_q;
  wire sg_last = u_wdma.u_pack.sg_last_q;
  wire [TAG_W-1:0] sg_tag = u_wdma.u_pack.sg_tag_q;
  wire [5:0] sg_func = u_wdma.u_pack.sg_func_q;
  wire bo_open = u_wdma.u_pack.bo_q;
  wire [63:0] bo_addr = u_wdma.u_pack.bo_addr_q;
  wire [3:0] aq_count = u_wdma.u_wr.u_aw_queue.count_q;
  wire [2:0] aq_rd_ptr = u_wdma.u_wr.u_aw_queue.rd_ptr_q;
  logic [7:0][88:0] aq_mem;
  for (genvar i = 0; i < 8; i++) begin : g_aq_mem
    assign aq_mem[i] = u_wdma.u_wr.u_aw_queue.mem[i];
  end
  wire [6:0] trk_count = u_wdma.u_wr.u_track.trk_count_q;
  wire [5:0] trk_rd_ptr = u_wdma.u_wr.u_track.trk_rd_ptr_q;
  wire [5:0] trk_wr_ptr = u_wdma.u_wr.u_track.trk_wr_ptr_q;
  wire trk_full = u_wdma.u_wr.u_track.trk_full_q;
  wire [63:0] trk_valid = u_wdma.u_wr.u_track.slot_valid_q;
  wire [63:0] trk_fin = u_wdma.u_wr.u_track.slot_fin_q;
  wire [63:0] trk_last = u_wdma.u_wr.u_track.slot_last_q;
  wire [63:0] trk_err = u_wdma.u_wr.u_track.slot_err_q;
  logic [63:0][TAG_W-1:0] trk_tag;
  for (genvar i = 0; i < 64; i++) begin : g_trk_tag
    assign trk_tag[i] = u_wdma.u_wr.u_track.slot_tag_q[i];
  end
  wire end_idle = !u_wdma.u_wr.u_track.end_read_q && !u_wdma.u_wr.u_track.end_check_q &&
      !u_wdma.u_wr.u_track.fin_reg_valid_q;
  wire wr_err_none = u_wdma.u_wr.u_track.wr_err_q == '0;
  // ---- end of RTL state ----

  // beats of the d2h slice
  wire [TAG_W-1:0] main_tag = skid_main[257+:TAG_W];
  wire main_last = skid_main[256];
  wire [TAG_W-1:0] spare_tag = skid_spare[257+:TAG_W];
  wire spare_last = skid_spare[256];
  wire in_open = in_beats != 8'd0;

  // Beats of the packet each tag is sending, from nd_wdma's input register
  // back to the back end model. A tag has at most one such packet.
  logic [NUM_TAGS-1:0][3:0] up_beats;
  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      up_beats[t] = (in_open && in_tag == t ? in_beats[3:0] : 4'd0) +
          (skid_main_valid && main_tag == t ? 4'd1 : 4'd0) +
          (skid_spare_valid && spare_tag == t ? 4'd1 : 4'd0) +
          (pkt_active && pkt_tag == t ? {2'd0, pkt_beats_left} + 4'd1 : 4'd0);
    end
  end

  // packet queue, head first
  logic [3:0] pkt_valid_at;
  logic [3:0][TAG_W-1:0] pkt_tag_at;
  logic [3:0][7:0] pkt_beats_at;
  always_comb begin
    for (int i = 0; i < 4; i++) begin
      pkt_valid_at[i] = i < pkt_count;
      pkt_tag_at[i]   = pkt_mem[2'(pkt_rd_ptr+i)][8+:TAG_W];
      pkt_beats_at[i] = pkt_mem[2'(pkt_rd_ptr+i)][7:0];
    end
  end
  wire rq_busy = req_valid || rq_wait;
  wire [TAG_W-1:0] head_tag = pkt_tag_at[0];
  wire [7:0] head_bytes = {pkt_beats_at[0][2:0], 5'd0};

  // Entries from the tracker head to the newest segment, oldest first:
  // tracker (0 to 7), AW queue (8 to 15), active segment (16), segment queue
  // (17 to 20). The entry that carries the last flag of a tag is its marker.
  localparam int SLOTS = 21;
  logic [SLOTS-1:0] slot_valid;
  logic [SLOTS-1:0][TAG_W-1:0] slot_tag;
  logic [SLOTS-1:0] slot_marker;
  logic [SLOTS-1:0] slot_shape_ok;
  always_comb begin
    for (int i = 0; i < 8; i++) begin
      logic [ 5:0] trk;
      logic [88:0] aw;
      trk = 6'(trk_rd_ptr + i);
      slot_valid[i] = i < trk_count;
      slot_tag[i] = trk_tag[trk];
      slot_marker[i] = trk_last[trk];
      slot_shape_ok[i] = !trk_err[trk] && (i >= b_count || trk_tag[trk] == b_fifo[i]);
      aw = aq_mem[3'(aq_rd_ptr+i)];
      slot_valid[8+i] = i < aq_count;
      slot_tag[8+i] = aw[11+:TAG_W];
      slot_marker[8+i] = aw[9];
      slot_shape_ok[8+i] = !aw[88] && !aw[8] && aw[18+45+:TAG_W] == aw[11+:TAG_W];
    end
    slot_valid[16] = sg_valid;
    slot_tag[16] = sg_tag;
    slot_marker[16] = sg_last;
    slot_shape_ok[16] = sg_plain && sg_left != '0 && sg_page[33+:TAG_W] == sg_tag &&
        (!bo_open || bo_addr[45+:TAG_W] == sg_tag);
    for (int i = 0; i < 4; i++) begin
      logic [98:0] seg;
      seg = seg_mem[2'(seg_rd_ptr+i)];
      slot_valid[17+i] = i < seg_count;
      slot_tag[17+i] = seg[88+:TAG_W];
      slot_marker[17+i] = seg[77];
      slot_shape_ok[17+i] = !seg[79] && !seg[78] && seg[76:64] != '0 &&
          seg[45+:TAG_W] == seg[88+:TAG_W];
    end
  end

  logic [NUM_TAGS-1:0] down_present;
  logic [NUM_TAGS-1:0] pkt_queued;
  logic [NUM_TAGS-1:0] pkt_waiting;
  always_comb begin
    down_present = '0;
    pkt_queued   = '0;
    pkt_waiting  = '0;
    for (int i = 0; i < SLOTS; i++) if (slot_valid[i]) down_present[slot_tag[i]] = 1'b1;
    for (int i = 0; i < 4; i++) begin
      if (pkt_valid_at[i]) pkt_queued[pkt_tag_at[i]] = 1'b1;
      if (pkt_valid_at[i] && i != 0) pkt_waiting[pkt_tag_at[i]] = 1'b1;
    end
  end

  // host memory model
  logic [NUM_TAGS-1:0][3:0] b_tag_count;
  always_comb begin
    for (int t = 0; t < NUM_TAGS; t++) begin
      b_tag_count[t] = '0;
      for (int i = 0; i < OUT_MAX; i++) begin
        if (i < b_count && b_fifo[i] == t) b_tag_count[t] = b_tag_count[t] + 4'd1;
      end
    end
  end
  wire inv_host_ok = b_count <= 4'(OUT_MAX) && outstanding == b_tag_count;
  always_comb begin
    if (rst_n) begin
      inv_host : assert (inv_host_ok);
    end
  end

  // The slots of the tracker are live exactly from the read pointer for the
  // count, and the write pointer and full flag follow.
  logic inv_track_ok;
  always_comb begin
    inv_track_ok = trk_count <= 7'd64 && trk_wr_ptr == 6'(trk_rd_ptr + trk_count[5:0]) &&
        trk_full == (trk_count == 7'd64);
    for (int i = 0; i < 64; i++) begin
      if (trk_valid[6'(trk_rd_ptr+i)] != (i < trk_count)) inv_track_ok = 1'b0;
    end
  end
  always_comb begin
    if (rst_n) begin
      inv_track : assert (inv_track_ok);
    end
  end

  // the back end model's packet and the beats in the d2h slice
  wire newest_valid = skid_main_valid;
  wire [TAG_W-1:0] newest_tag = skid_spare_valid ? spare_tag : main_tag;
  wire newest_last = skid_spare_valid ? spare_last : main_last;
  logic sending_ok;
  always_comb begin
    sending_ok = 1'b1;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if ((state[t] == T_SENDING) != (pkt_active && pkt_tag == t)) sending_ok = 1'b0;
    end
  end
  wire inv_input_ok = fws_idle && sending_ok && in_beats <= 8'd3 &&
      (!in_open || !skid_main_valid || main_tag == in_tag) &&
      (!skid_spare_valid || main_last || spare_tag == main_tag) &&
      (!skid_spare_valid || !main_last || spare_tag != main_tag) &&
      (!newest_valid || newest_last || (pkt_active && pkt_tag == newest_tag)) &&
      (!(newest_valid && newest_last && pkt_active) || pkt_tag != newest_tag) &&
      (!(skid_main_valid && main_last && pkt_active) || pkt_tag != main_tag) &&
      (newest_valid || !in_open || (pkt_active && pkt_tag == in_tag));
  always_comb begin
    if (rst_n) begin
      inv_input : assert (inv_input_ok);
    end
  end

  // a packet still coming in is the only trace of its tag
  logic inv_upstream_ok;
  always_comb begin
    inv_upstream_ok = 1'b1;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (up_beats[t] != '0 && !(up_beats[t] <= 4'd4 && bytes_left[t] == {1'b0, up_beats[t][2:0],
          5'd0} && (state[t] == T_SENDING || state[t] == T_SENT) && !pkt_queued[t] &&
          !down_present[t] && !(rq_busy && req_tag == t)))
        inv_upstream_ok = 1'b0;
    end
  end
  always_comb begin
    if (rst_n) begin
      inv_upstream : assert (inv_upstream_ok);
    end
  end

  // Packets behind the head are untouched and distinct, and the head is the
  // one the segment requests walk.
  logic inv_packets_ok;
  always_comb begin
    inv_packets_ok = 1'b1;
    for (int i = 0; i < 4; i++) begin
      if (pkt_valid_at[i] && (pkt_beats_at[i] == '0 || pkt_beats_at[i] > 8'd4))
        inv_packets_ok = 1'b0;
      if (pkt_valid_at[i] && i != 0 && !(state[pkt_tag_at[i]] == T_SENT &&
          bytes_left[pkt_tag_at[i]] == {pkt_beats_at[i][2:0], 5'd0} &&
          !down_present[pkt_tag_at[i]] && pkt_tag_at[i] != head_tag))
        inv_packets_ok = 1'b0;
      for (int j = 1; j < i; j++) begin
        if (pkt_valid_at[i] && pkt_tag_at[i] == pkt_tag_at[j]) inv_packets_ok = 1'b0;
      end
    end
  end
  always_comb begin
    if (rst_n) begin
      inv_packets : assert (inv_packets_ok);
    end
  end

  wire [7:0] head_left = bytes_left[head_tag];
  wire inv_request_ok = !(req_valid && rq_wait) && (rsp_pend == rq_wait) &&
      (!rsp_pend || (rsp_tag == req_tag && rsp_max == req_max)) &&
      (pkt_count != '0 || (!rq_busy && !rq_end && rq_resv == '0)) &&
      (!rq_end || (pkt_count != '0 && !rq_busy && state[head_tag] == T_ENDED)) &&
      (pkt_count == '0 || rq_end || (state[head_tag] == T_SENT && head_left != '0 &&
      (rq_busy ? (req_tag == head_tag && req_max == {5'd0, head_left} &&
      rq_resv == {5'd0, head_bytes}) :
      ({5'd0, head_left} + rq_resv == {5'd0, head_bytes}))));
  always_comb begin
    if (rst_n) begin
      inv_request : assert (inv_request_ok);
    end
  end

  // Every entry has the shape the models allow, its tag is open, a marker's
  // walk has ended, and no entry of a tag is newer than its marker.
  logic inv_entries_ok;
  always_comb begin
    inv_entries_ok = wr_err_none && end_idle && trk_fin == '0 && trk_count == {3'd0, b_count} &&
        (!bo_open || sg_valid);
    for (int i = 0; i < SLOTS; i++) begin
      if (slot_valid[i] && !(slot_shape_ok[i] && (state[slot_tag[i]] == T_SENT ||
          state[slot_tag[i]] == T_ENDED) && (!slot_marker[i] || state[slot_tag[i]] == T_ENDED)))
        inv_entries_ok = 1'b0;
      for (int j = i + 1; j < SLOTS; j++) begin
        if (slot_valid[i] && slot_marker[i] && slot_valid[j] && slot_tag[j] == slot_tag[i])
          inv_entries_ok = 1'b0;
      end
    end
  end
  always_comb begin
    if (rst_n) begin
      inv_entries : assert (inv_entries_ok);
    end
  end

  // Every queued segment, the active segment and every queued AW carry the
  // function of their tag.
  logic func_kept_ok;
  always_comb begin
    func_kept_ok = !sg_valid || sg_func == {5'd0, func_of_tag[sg_tag]};
    for (int i = 0; i < 8; i++) begin
      logic [88:0] aw;
      aw = aq_mem[3'(aq_rd_ptr+i)];
      if (i < aq_count && aw[82+:6] != {5'd0, func_of_tag[aw[11+:TAG_W]]}) func_kept_ok = 1'b0;
    end
    for (int i = 0; i < 4; i++) begin
      logic [98:0] seg;
      seg = seg_mem[2'(seg_rd_ptr+i)];
      if (i < seg_count && seg[92+:6] != {5'd0, func_of_tag[seg[88+:TAG_W]]}) func_kept_ok = 1'b0;
    end
  end
  always_comb begin
    if (rst_n) begin
      func_kept : assert (func_kept_ok);
    end
  end

  // A finish comes after the walk of its tag has ended, and no earlier than
  // the B response of every write of that tag. nd_wdma retires the last
  // write and presents the finish in the cycle its B arrives, so that B may
  // be in the same cycle. No write of a tag leaves between its finish and
  // the next packet of that tag.
  wire [3:0] fin_b_now = bvalid && b_tag == fin_tag ? 4'd1 : 4'd0;
  wire fin_ok = state[fin_tag] == T_ENDED && outstanding[fin_tag] == fin_b_now;
  wire aw_ok = state[aw_tag] != T_IDLE;

  finish_after_data :
  assert property (@(posedge clk) !(rst_n && fin_valid) || fin_ok);
  write_of_open_command :
  assert property (@(posedge clk) !(rst_n && aw_fire) || aw_ok);
  write_func :
  assert property (@(posedge clk) !(rst_n && aw_fire) || awuser == {5'd0, func_of_tag[aw_tag]});

  // a command written and finished
  finish_seen :
  cover property (@(posedge clk) rst_n && fin_valid && fin_ok);

endmodule
