// Device-to-host mover checks: handshakes, burst shape, AW behind its
// buffered beats, counters in range, nothing written for a stopped command

module nd_wdma_chk #(
    parameter int NUM_TAGS = 1024,
    localparam int TAG_W = $clog2(NUM_TAGS)
) (
    input logic clk,
    input logic rst_n,
    input logic d2h_tvalid,
    input logic d2h_tready,
    input logic [255:0] d2h_tdata,
    input logic d2h_tlast,
    input logic [9:0] d2h_tid,
    input logic regs_fws_tvalid,
    input logic regs_fws_tready,
    input logic [255:0] regs_fws_tdata,
    input logic regs_fws_tlast,
    input logic [TAG_W-1:0] regs_fws_tid,
    input logic wdma_seg_req_valid,
    input logic wdma_seg_req_ready,
    input logic [TAG_W-1:0] wdma_seg_req_tag,
    input logic [12:0] wdma_seg_req_max,
    input logic wdma_seg_rsp_valid,
    input logic wdma_seg_rsp_ready,
    input logic [5:0] wdma_seg_rsp_func,
    input logic wdma_awvalid,
    input logic wdma_awready,
    input logic [63:0] wdma_awaddr,
    input logic [7:0] wdma_awlen,
    input logic [5:0] wdma_awuser,
    input logic [TAG_W-1:0] aw_head_tag,
    input logic wdma_wvalid,
    input logic wdma_wready,
    input logic [255:0] wdma_wdata,
    input logic [31:0] wdma_wstrb,
    input logic wdma_wlast,
    input logic wdma_fin_valid,
    input logic [TAG_W-1:0] wdma_fin_tag,
    input logic wdma_fin_err,
    input logic [7:0] wdma_fin_sc,
    input logic wdma_idle,
    input logic bb_wr_en
);

  // handshakes
  nd_hs_chk #(
      .WIDTH(256 + 1 + 10),
      .CHECK_KNOWN(0)
  ) u_d2h (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(d2h_tvalid),
      .ready(d2h_tready),
      .data ({d2h_tdata, d2h_tlast, d2h_tid})
  );

  nd_hs_chk #(
      .WIDTH(256 + 1 + TAG_W),
      .CHECK_KNOWN(0)
  ) u_fws (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_fws_tvalid),
      .ready(regs_fws_tready),
      .data ({regs_fws_tdata, regs_fws_tlast, regs_fws_tid})
  );

  nd_hs_chk #(
      .WIDTH(TAG_W + 13)
  ) u_seg_req (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wdma_seg_req_valid),
      .ready(wdma_seg_req_ready),
      .data ({wdma_seg_req_tag, wdma_seg_req_max})
  );

  nd_hs_chk #(
      .WIDTH(64 + 8 + 6)
  ) u_aw (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wdma_awvalid),
      .ready(wdma_awready),
      .data ({wdma_awaddr, wdma_awlen, wdma_awuser})
  );

  // unwritten lanes of the burst buffer may be unknown behind a zero strobe
  nd_hs_chk #(
      .WIDTH(256 + 32 + 1),
      .CHECK_KNOWN(0)
  ) u_w (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wdma_wvalid),
      .ready(wdma_wready),
      .data ({wdma_wdata, wdma_wstrb, wdma_wlast})
  );

  seg_req_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    wdma_seg_req_valid |-> (wdma_seg_req_max != 13'd0) && (wdma_seg_req_max <= 13'd4096))
  else $error("%m: segment request of %0d bytes", wdma_seg_req_max);

  // one request at a time, so a response always has its request
  int seg_out;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) seg_out <= 0;
    else
      seg_out <= seg_out + int'(wdma_seg_req_valid && wdma_seg_req_ready) -
          int'(wdma_seg_rsp_valid && wdma_seg_rsp_ready);
  end

  seg_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seg_out >= 0) && (seg_out <= 1) && !(wdma_seg_rsp_ready && seg_out == 0))
  else $error("%m: %0d segment requests outstanding", seg_out);

  // A burst carries the function that the walker gave the segments of its
  // tag. Answers come in request order, one request at a time.
  logic [5:0] seg_func[NUM_TAGS];
  logic [TAG_W-1:0] req_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_tag_q <= '0;
    end else begin
      if (wdma_seg_req_valid && wdma_seg_req_ready) req_tag_q <= wdma_seg_req_tag;
      if (wdma_seg_rsp_valid && wdma_seg_rsp_ready) seg_func[req_tag_q] = wdma_seg_rsp_func;
    end
  end

  awuser_of_segment :
  assert property (@(posedge clk) disable iff (!rst_n)
    wdma_awvalid |-> wdma_awuser == seg_func[aw_head_tag])
  else
    $error(
        "%m: burst of tag %0d carries function %0d, its segments had %0d",
        aw_head_tag,
        wdma_awuser,
        seg_func[aw_head_tag]
    );

  // bursts stay in one 512-byte block
  burst_len :
  assert property (@(posedge clk) disable iff (!rst_n) wdma_awvalid |-> wdma_awlen <= 8'd15)
  else $error("%m: AWLEN %0d", wdma_awlen);

  burst_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    wdma_awvalid |-> ({1'b0, wdma_awaddr[8:5]} + {1'b0, wdma_awlen[3:0]}) <= 5'd15)
  else $error("%m: burst at %h of %0d beats crosses 512 bytes", wdma_awaddr, wdma_awlen + 1);

  // AW is shown only once every beat of its burst has been written into
  // the burst buffer, counted over all bursts
  longint beats_buffered;
  longint beats_addressed;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_buffered  <= 0;
      beats_addressed <= 0;
    end else begin
      beats_buffered <= beats_buffered + longint'(bb_wr_en);
      if (wdma_awvalid && wdma_awready) beats_addressed <= beats_addressed + wdma_awlen + 1;
    end
  end

  aw_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
    wdma_awvalid |-> beats_buffered >= beats_addressed + wdma_awlen + 1)
  else $error("%m: AW ahead of its buffered beats");

  // a burst's beats follow without gaps once it has started
  logic w_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) w_open <= 1'b0;
    else if (wdma_wvalid && wdma_wready) w_open <= !wdma_wlast;
  end

  w_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) w_open |-> wdma_wvalid)
  else $error("%m: gap inside a W burst");

  fin_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(wdma_fin_valid))
  else $error("%m: unknown finish valid");

  fin_known :
  assert property (@(posedge clk) disable iff (!rst_n) wdma_fin_valid |-> !$isunknown(
      {wdma_fin_tag, wdma_fin_err, wdma_fin_sc}
  ))
  else $error("%m: unknown finish");

  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    wdma_idle |-> !wdma_awvalid && !wdma_wvalid && !wdma_seg_req_valid)
  else $error("%m: idle with a transaction pending");

endmodule

// Packing: bytes of a command that is aborted, failed or of a stopped
// function stop being buffered
module nd_wdma_pack_chk #(
    parameter int NUM_TAGS = 1024,
    parameter int NUM_VF = 32,
    parameter int BB_DEPTH = 64,
    localparam int NUM_FUNC = NUM_VF + 1,
    localparam int TAG_W = $clog2(NUM_TAGS)
) (
    input logic clk,
    input logic rst_n,
    input logic go_write,
    input logic push_burst,
    input logic cut_close,
    input logic [TAG_W-1:0] sg_tag_q,
    input logic [5:0] sg_func_q,
    input logic [NUM_FUNC-1:0] func_stop,
    input logic [NUM_TAGS-1:0] abort_vec,
    input logic [NUM_TAGS-1:0] wr_err_vec,
    input logic [$clog2(BB_DEPTH+1)-1:0] bb_used_q,
    input logic bb_free
);

  // a mark seen on the active tag stops its beats from the next cycle on
  logic stop_seen_q;
  logic [TAG_W-1:0] tag_seen_q;
  always_ff @(posedge clk) begin
    stop_seen_q <= abort_vec[sg_tag_q] || wr_err_vec[sg_tag_q];
    tag_seen_q  <= sg_tag_q;
  end

  no_write_when_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
    stop_seen_q && (tag_seen_q == sg_tag_q) |-> !go_write)
  else $error("%m: beat buffered for stopped tag %0d", sg_tag_q);

  // No beat is buffered, and so no burst queued for its AW, for a function
  // whose stop was high in the cycle before. Only the close of a burst
  // holding beats buffered before the stop may still be queued.
  logic [63:0] func_stop_seen_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) func_stop_seen_q <= '0;
    else func_stop_seen_q <= 64'(func_stop);
  end

  no_write_after_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
    func_stop_seen_q[sg_func_q] |-> !go_write && !(push_burst && !cut_close))
  else $error("%m: beat buffered for function %0d after its stop", sg_func_q);

  buffer_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bb_used_q <= BB_DEPTH) && !(go_write && bb_used_q == BB_DEPTH) &&
        !(bb_free && bb_used_q == 0 && !go_write))
  else $error("%m: burst buffer count %0d out of range", bb_used_q);

endmodule

// Write tracker: slots follow the pointers, one finish per retire, and a
// data-less end finishes only after every write of its tag
module nd_wdma_track_chk #(
    parameter int NUM_TAGS = 1024,
    localparam int TAG_W = $clog2(NUM_TAGS)
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_clear,
    input logic push,
    input logic [TAG_W-1:0] push_tag,
    input logic [6:0] trk_count_q,
    input logic [63:0] slot_valid_q,
    input logic [63:0] slot_last_q,
    input logic [63:0] slot_fin_q,
    input logic retire,
    input logic retire_fin,
    input logic head_last,
    input logic head_fin,
    input logic end_valid,
    input logic end_read_q,
    input logic end_check_q,
    input logic [TAG_W-1:0] end_tag_q,
    input logic [5:0] end_slot_q,
    input logic end_live,
    input logic end_flag,
    input logic end_forward,
    input logic end_attach,
    input logic end_load,
    input logic end_leave,
    input logic end_take,
    input logic fin_reg_valid_q,
    input logic wdma_bvalid,
    input logic wdma_fin_valid,
    input logic track_idle
);

  tracker_range :
  assert property (@(posedge clk) disable iff (!rst_n) trk_count_q <= 7'd64)
  else $error("%m: tracker holds %0d entries", trk_count_q);

  slots_counted :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(slot_valid_q) == trk_count_q)
  else $error("%m: %0d live slots for %0d entries", $countones(slot_valid_q), trk_count_q);

  response_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) wdma_bvalid |-> trk_count_q != 7'd0)
  else $error("%m: write response with no tracker entry");

  // a retire reports at most one finish
  one_finish_per_retire :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> $countones(
      {head_last, head_fin, end_forward}
  ) <= 1)
  else $error("%m: retire carries last %b, flag %b, forward %b", head_last, head_fin, end_forward);

  flag_only_on_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_flag |-> slot_valid_q[end_slot_q] && !slot_last_q[end_slot_q] && !slot_fin_q[end_slot_q])
  else $error("%m: finish flag set on slot %0d that is dead or already finishes", end_slot_q);

  flag_never_dead :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_fin_q & ~slot_valid_q) == '0)
  else $error("%m: finish flag on a dead slot");

  forward_is_attach :
  assert property (@(posedge clk) disable iff (!rst_n) end_forward |-> end_attach && retire)
  else $error("%m: forwarded finish without its attach");

  // the AW queue head holds the entry and no AW passes it
  end_held :
  assert property (@(posedge clk) disable iff (!rst_n) end_read_q || end_check_q |-> end_valid && !push)
  else $error("%m: data-less end left the AW queue head, or an AW was pushed past it");

  take_after_check :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_take |-> end_check_q && (end_attach != end_leave))
  else $error("%m: data-less end taken outside its check");

  register_not_overwritten :
  assert property (@(posedge clk) disable iff (!rst_n) end_load |-> !fin_reg_valid_q || !retire_fin)
  else $error("%m: finish register loaded while its finish waits");

  // Writes in flight, in host order, kept apart from the RTL. A data-less
  // end that finishes without a slot must find none of its tag.
  logic [TAG_W-1:0] in_flight[$];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight.delete();
    end else begin
      if (retire) void'(in_flight.pop_front());
      if (push) in_flight.push_back(push_tag);
    end
  end

  function automatic bit tag_in_flight(logic [TAG_W-1:0] tag);
    foreach (in_flight[i]) if (in_flight[i] == tag) return 1'b1;
    return 1'b0;
  endfunction

  register_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) end_leave |-> !tag_in_flight(end_tag_q))
  else $error("%m: data-less end of tag %0d finishes with a write of its tag in flight", end_tag_q);

  clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_clear |-> track_idle)
  else $error("%m: ctl_clear while the tracker is busy");

  idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    track_idle |-> slot_valid_q == '0 && !fin_reg_valid_q && !end_read_q && !end_check_q &&
        !wdma_fin_valid)
  else $error("%m: idle with tracker state left");

endmodule

bind nd_wdma nd_wdma_chk #(
    .NUM_TAGS(NUM_TAGS)
) u_nd_wdma_chk (
    .*,
    .aw_head_tag(u_wr.aw_head_tag)
);

bind nd_wdma_pack nd_wdma_pack_chk #(
    .NUM_TAGS(NUM_TAGS),
    .NUM_VF  (NUM_VF),
    .BB_DEPTH(BB_DEPTH)
) u_nd_wdma_pack_chk (.*);

bind nd_wdma_track nd_wdma_track_chk #(.NUM_TAGS(NUM_TAGS)) u_nd_wdma_track_chk (.*);
