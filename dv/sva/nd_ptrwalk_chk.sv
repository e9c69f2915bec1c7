// Pointer walker checks: handshakes, answers in request order, list reads

module nd_ptrwalk_chk #(
    parameter int NUM_TAGS = 1024,
    localparam int TAG_W = $clog2(NUM_TAGS)
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_clear,
    input logic tags_pwl_valid,
    input logic tags_pwl_ready,
    input logic [TAG_W-1:0] tags_pwl_tag,
    input logic [127:0] tags_pwl_dptr,
    input logic tags_pwl_sgl,
    input logic [18:0] tags_pwl_len,
    input logic tags_pwl_hold,
    input logic ptrwalk_first_valid,
    input logic [TAG_W-1:0] ptrwalk_first_tag,
    input logic regs_pwl_valid,
    input logic regs_pwl_ready,
    input logic [TAG_W-1:0] regs_pwl_tag,
    input logic [127:0] regs_pwl_dptr,
    input logic regs_pwl_sgl,
    input logic [18:0] regs_pwl_len,
    input logic rdma_seg_req_valid,
    input logic rdma_seg_req_ready,
    input logic [TAG_W-1:0] rdma_seg_req_tag,
    input logic [12:0] rdma_seg_req_max,
    input logic rdma_seg_rsp_valid,
    input logic rdma_seg_rsp_ready,
    input logic [63:0] rdma_seg_rsp_addr,
    input logic [12:0] rdma_seg_rsp_len,
    input logic rdma_seg_rsp_last,
    input logic rdma_seg_rsp_bucket,
    input logic rdma_seg_rsp_err,
    input logic [7:0] rdma_seg_rsp_sc,
    input logic wdma_seg_req_valid,
    input logic wdma_seg_req_ready,
    input logic [TAG_W-1:0] wdma_seg_req_tag,
    input logic [12:0] wdma_seg_req_max,
    input logic wdma_seg_rsp_valid,
    input logic wdma_seg_rsp_ready,
    input logic [63:0] wdma_seg_rsp_addr,
    input logic [12:0] wdma_seg_rsp_len,
    input logic wdma_seg_rsp_last,
    input logic wdma_seg_rsp_bucket,
    input logic wdma_seg_rsp_err,
    input logic [7:0] wdma_seg_rsp_sc,
    input logic ptrwalk_arvalid,
    input logic ptrwalk_arready,
    input logic [7:0] ptrwalk_arid,
    input logic [63:0] ptrwalk_araddr,
    input logic [7:0] ptrwalk_arlen,
    input logic ptrwalk_rvalid,
    input logic [7:0] rd_rid,
    input logic rd_rlast,
    input logic ptrwalk_idle,
    input logic list_beat_wr,
    input logic copy_wr_en,
    input logic copy_done,
    input logic [4:0] copy_id,
    input logic [31:0] walk_used,
    input logic [31:0] walk_queued,
    input logic fill_take,
    input logic [TAG_W-1:0] fill_tag,
    input logic [4:0] fill_id,
    input logic id_new,
    input logic [4:0] id_new_index,
    input logic [TAG_W-1:0] id_new_tag,
    input logic load_w4,
    input logic [TAG_W-1:0] load_tag_w4,
    input logic rdma_fin_valid,
    input logic [TAG_W-1:0] rdma_fin_tag,
    input logic [TAG_W-1:0] ar_tag,
    input logic ar_stop,
    input logic ar_abort,
    input logic [TAG_W-1:0] ptrwalk_artag
);

  localparam int RSP_W = 64 + 13 + 3 + 8;

  // handshakes
  nd_hs_chk #(
      .WIDTH(TAG_W + 128 + 1 + 19 + 1)
  ) u_tags_pwl (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(tags_pwl_valid),
      .ready(tags_pwl_ready),
      .data ({tags_pwl_tag, tags_pwl_dptr, tags_pwl_sgl, tags_pwl_len, tags_pwl_hold})
  );

  nd_hs_chk #(
      .WIDTH(TAG_W + 128 + 1 + 19)
  ) u_regs_pwl (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_pwl_valid),
      .ready(regs_pwl_ready),
      .data ({regs_pwl_tag, regs_pwl_dptr, regs_pwl_sgl, regs_pwl_len})
  );

  nd_hs_chk #(
      .WIDTH(TAG_W + 13)
  ) u_rdma_req (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(rdma_seg_req_valid),
      .ready(rdma_seg_req_ready),
      .data ({rdma_seg_req_tag, rdma_seg_req_max})
  );

  nd_hs_chk #(
      .WIDTH(TAG_W + 13)
  ) u_wdma_req (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(wdma_seg_req_valid),
      .ready(wdma_seg_req_ready),
      .data ({wdma_seg_req_tag, wdma_seg_req_max})
  );

  nd_hs_chk #(
      .WIDTH(RSP_W)
  ) u_rdma_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .valid(rdma_seg_rsp_valid),
      .ready(rdma_seg_rsp_ready),
      .data({
        rdma_seg_rsp_addr,
        rdma_seg_rsp_len,
        rdma_seg_rsp_last,
        rdma_seg_rsp_bucket,
        rdma_seg_rsp_err,
        rdma_seg_rsp_sc
      })
  );

  nd_hs_chk #(
      .WIDTH(RSP_W)
  ) u_wdma_rsp (
      .clk(clk),
      .rst_n(rst_n),
      .valid(wdma_seg_rsp_valid),
      .ready(wdma_seg_rsp_ready),
      .data({
        wdma_seg_rsp_addr,
        wdma_seg_rsp_len,
        wdma_seg_rsp_last,
        wdma_seg_rsp_bucket,
        wdma_seg_rsp_err,
        wdma_seg_rsp_sc
      })
  );

  // The list read address follows the handshake rules, except that a read
  // waiting on AR may be withdrawn (End of a walk, below).
  wire [79:0] ar_payload = {ptrwalk_arid, ptrwalk_araddr, ptrwalk_arlen};

  ar_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ptrwalk_arvalid))
  else $error("%m: list read valid is unknown");

  ar_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) ptrwalk_arvalid |-> !$isunknown(
      ptrwalk_arready
  ))
  else $error("%m: list read ready is unknown while valid");

  ar_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ptrwalk_arvalid && !ptrwalk_arready |=> $stable(
      ar_payload
  ))
  else $error("%m: list read payload changed before ready");

  ar_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) ptrwalk_arvalid |-> !$isunknown(ar_payload))
  else $error("%m: list read payload is unknown while valid");

  // Requests waiting for their answer, oldest first. The queues take
  // nonblocking writes because the end-of-walk block reads slot 0 at the same
  // edge as an answer shifts it out.
  localparam int PEND_MAX = 4;
  logic [12:0] rdma_max_q[PEND_MAX];
  logic [12:0] wdma_max_q[PEND_MAX];
  logic [TAG_W-1:0] rdma_tag_q[PEND_MAX];
  logic [TAG_W-1:0] wdma_tag_q[PEND_MAX];
  int rdma_count;
  int wdma_count;
  logic [12:0] rdma_oldest;
  logic [12:0] wdma_oldest;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdma_count <= 0;
      wdma_count <= 0;
    end else if (ctl_clear) begin
      rdma_count <= 0;
      wdma_count <= 0;
    end else begin
      automatic int rdma_next = rdma_count;
      automatic int wdma_next = wdma_count;
      if (rdma_seg_rsp_valid && rdma_seg_rsp_ready && rdma_next != 0) begin
        for (int i = 0; i < PEND_MAX - 1; i++) begin
          rdma_max_q[i] <= rdma_max_q[i+1];
          rdma_tag_q[i] <= rdma_tag_q[i+1];
        end
        rdma_next--;
      end
      if (wdma_seg_rsp_valid && wdma_seg_rsp_ready && wdma_next != 0) begin
        for (int i = 0; i < PEND_MAX - 1; i++) begin
          wdma_max_q[i] <= wdma_max_q[i+1];
          wdma_tag_q[i] <= wdma_tag_q[i+1];
        end
        wdma_next--;
      end
      if (rdma_seg_req_valid && rdma_seg_req_ready && rdma_next < PEND_MAX) begin
        rdma_max_q[rdma_next] <= rdma_seg_req_max;
        rdma_tag_q[rdma_next] <= rdma_seg_req_tag;
        rdma_next++;
      end
      if (wdma_seg_req_valid && wdma_seg_req_ready && wdma_next < PEND_MAX) begin
        wdma_max_q[wdma_next] <= wdma_seg_req_max;
        wdma_tag_q[wdma_next] <= wdma_seg_req_tag;
        wdma_next++;
      end
      rdma_count <= rdma_next;
      wdma_count <= wdma_next;
    end
  end

  assign rdma_oldest = rdma_max_q[0];
  assign wdma_oldest = wdma_max_q[0];

  rdma_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rdma_count < PEND_MAX)
  else $error("%m: rdma requests pile up without answers");

  wdma_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wdma_count < PEND_MAX)
  else $error("%m: wdma requests pile up without answers");

  rdma_rsp_asked :
  assert property (@(posedge clk) disable iff (!rst_n) rdma_seg_rsp_valid |-> rdma_count != 0)
  else $error("%m: rdma answer with no request waiting");

  wdma_rsp_asked :
  assert property (@(posedge clk) disable iff (!rst_n) wdma_seg_rsp_valid |-> wdma_count != 0)
  else $error("%m: wdma answer with no request waiting");

  rdma_rsp_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdma_seg_rsp_valid |-> rdma_seg_rsp_len != 0 && rdma_seg_rsp_len <= rdma_oldest)
  else $error("%m: rdma segment length %0d for max %0d", rdma_seg_rsp_len, rdma_oldest);

  wdma_rsp_len :
  assert property (@(posedge clk) disable iff (!rst_n)
    wdma_seg_rsp_valid |-> wdma_seg_rsp_len != 0 && wdma_seg_rsp_len <= wdma_oldest)
  else $error("%m: wdma segment length %0d for max %0d", wdma_seg_rsp_len, wdma_oldest);

  // a segment that touches the host stays in one page, an error one touches nothing
  rdma_rsp_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdma_seg_rsp_valid && !rdma_seg_rsp_bucket |-> {1'b0, rdma_seg_rsp_addr[11:0]} + rdma_seg_rsp_len <= 13'h1000)
  else $error("%m: rdma segment crosses a page");

  wdma_rsp_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    wdma_seg_rsp_valid && !wdma_seg_rsp_bucket |-> {1'b0, wdma_seg_rsp_addr[11:0]} + wdma_seg_rsp_len <= 13'h1000)
  else $error("%m: wdma segment crosses a page");

  rdma_err_bucket :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdma_seg_rsp_valid && rdma_seg_rsp_err |-> rdma_seg_rsp_bucket && rdma_seg_rsp_sc != 8'h00)
  else $error("%m: rdma error segment without bucket or status");

  wdma_err_bucket :
  assert property (@(posedge clk) disable iff (!rst_n)
    wdma_seg_rsp_valid && wdma_seg_rsp_err |-> wdma_seg_rsp_bucket && wdma_seg_rsp_sc != 8'h00)
  else $error("%m: wdma error segment without bucket or status");

  // list reads: one line, own source, an ID is never reused while it is out
  logic [63:0] ids_out;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ids_out <= '0;
    end else begin
      if (ptrwalk_rvalid && rd_rlast) ids_out[rd_rid[5:0]] <= 1'b0;
      if (ptrwalk_arvalid && ptrwalk_arready) ids_out[ptrwalk_arid[5:0]] <= 1'b1;
    end
  end

  ar_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    ptrwalk_arvalid |-> ptrwalk_arlen == 8'd1 && ptrwalk_araddr[5:0] == 6'd0 && ptrwalk_arid[7:6] == 2'd1)
  else $error("%m: list read is not one aligned 64-byte line of this source");

  ar_id_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    ptrwalk_arvalid && ptrwalk_arready |-> !ids_out[ptrwalk_arid[5:0]])
  else $error("%m: list read ID %h reused while outstanding", ptrwalk_arid);

  r_id_out :
  assert property (@(posedge clk) disable iff (!rst_n) ptrwalk_rvalid |-> ids_out[rd_rid[5:0]])
  else $error("%m: list read data for ID %h that is not outstanding", rd_rid);

  idle_means_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ptrwalk_idle |-> ids_out == '0 && !ptrwalk_arvalid)
  else $error("%m: idle with list reads outstanding");

  // prefetched lines: a copy takes the line store only in a cycle without a
  // list beat, and only for a walk fetch that put no read on the bus
  copy_port_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(list_beat_wr && copy_wr_en))
  else $error("%m: pool copy and list beat write the line store in one cycle");

  copy_for_local :
  assert property (@(posedge clk) disable iff (!rst_n)
    copy_done |-> walk_used[copy_id] && !walk_queued[copy_id])
  else $error("%m: pool copy for fetch %0d, which is free or reads from the host", copy_id);

  // a clear comes only once the list reads have drained
  clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_clear |-> ptrwalk_idle)
  else $error("%m: clear with list reads outstanding");

  // a mover asks only for tags that have been loaded since reset
  logic [NUM_TAGS-1:0] loaded;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded <= '0;
    end else begin
      if (tags_pwl_valid && tags_pwl_ready) loaded[tags_pwl_tag] <= 1'b1;
      if (regs_pwl_valid && regs_pwl_ready) loaded[regs_pwl_tag] <= 1'b1;
    end
  end

  // Held loads: exactly one report each, after a fill of a line that the
  // walk read since its load, or for a first descriptor that fails at load
  // without one. A walk starts at the load's w4, and each read ID carries the
  // walk of its tag at allocation, so a late fill of an earlier walk on a
  // reused tag does not count.
  localparam int LOST_AFTER = 32;
  logic [NUM_TAGS-1:0] hold_open;
  logic [NUM_TAGS-1:0] hold_filled;
  logic [NUM_TAGS-1:0] hold_bad;
  int unsigned walk_of_tag[NUM_TAGS];
  int unsigned walk_of_id[32];
  int idle_open;

  wire hold_load = tags_pwl_valid && tags_pwl_ready && tags_pwl_hold;
  wire [3:0] sgl1_type = tags_pwl_dptr[127:124];
  wire [31:0] sgl1_len = tags_pwl_dptr[95:64];
  wire sgl1_lines = tags_pwl_sgl && (sgl1_type == 4'h2 || sgl1_type == 4'h3) &&
      tags_pwl_dptr[123:120] == 4'h0 && sgl1_len != 0 && sgl1_len[3:0] == 4'h0 &&
      tags_pwl_dptr[2:0] == 3'd0 && tags_pwl_len != 0;
  wire tags_load = tags_pwl_valid && tags_pwl_ready;
  wire regs_load = regs_pwl_valid && regs_pwl_ready;
  wire fill_current = walk_of_id[fill_id] == walk_of_tag[fill_tag];

  always @(posedge clk) begin
    if (id_new) begin
      walk_of_id[id_new_index] <= walk_of_tag[id_new_tag] +
          ((load_w4 && load_tag_w4 == id_new_tag) ? 1 : 0);
    end
    if (load_w4) walk_of_tag[load_tag_w4] <= walk_of_tag[load_tag_w4] + 1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_open <= '0;
      hold_filled <= '0;
      hold_bad <= '0;
      idle_open <= 0;
    end else if (ctl_clear) begin
      hold_open <= '0;
      idle_open <= 0;
    end else begin
      if (fill_take && fill_current) hold_filled[fill_tag] <= 1'b1;
      if (ptrwalk_first_valid) hold_open[ptrwalk_first_tag] <= 1'b0;
      if (hold_load) begin
        hold_open[tags_pwl_tag]   <= 1'b1;
        hold_filled[tags_pwl_tag] <= 1'b0;
        hold_bad[tags_pwl_tag]    <= !sgl1_lines;
      end
      idle_open <= (ptrwalk_idle && hold_open != '0) ? idle_open + 1 : 0;
    end
  end

  first_of_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ptrwalk_first_valid |-> hold_open[ptrwalk_first_tag])
  else
    $error(
        "%m: first-line report of tag %0d, which has no held load waiting",
        $sampled(
            ptrwalk_first_tag
        )
    );

  first_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    ptrwalk_first_valid |-> hold_filled[ptrwalk_first_tag] || hold_bad[ptrwalk_first_tag])
  else
    $error("%m: tag %0d reported before any line of its walk came in", $sampled(ptrwalk_first_tag));

  held_not_reloaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    (tags_load |-> !hold_open[tags_pwl_tag]) and (regs_load |-> !hold_open[regs_pwl_tag]))
  else $error("%m: a tag loaded again before its held load was reported");

  held_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n) idle_open < LOST_AFTER)
  else $error("%m: walker idle while a held load waits for its report");

  clear_without_held :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_clear |-> hold_open == '0)
  else $error("%m: clear while a held load waits for its report");

  // End of a walk: its last or first error segment is presented to a mover,
  // or nd_rdma finishes the tag. From the second cycle after that no list
  // read of the tag, walk or prefetch, is presented or left waiting on AR
  // until the tag's next load has passed w4. A read taken before may still
  // return.
  logic [NUM_TAGS-1:0] walk_ended;
  logic [NUM_TAGS-1:0] walk_ended_two;
  logic rdma_rsp_seen;
  logic wdma_rsp_seen;
  logic ar_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_ended <= '0;
      walk_ended_two <= '0;
      rdma_rsp_seen <= 1'b0;
      wdma_rsp_seen <= 1'b0;
      ar_held <= 1'b0;
    end else begin
      automatic logic [NUM_TAGS-1:0] ended_next = walk_ended;
      if (rdma_seg_rsp_valid && !rdma_rsp_seen && (rdma_seg_rsp_last || rdma_seg_rsp_err))
        ended_next[rdma_tag_q[0]] = 1'b1;
      if (wdma_seg_rsp_valid && !wdma_rsp_seen && (wdma_seg_rsp_last || wdma_seg_rsp_err))
        ended_next[wdma_tag_q[0]] = 1'b1;
      if (rdma_fin_valid) ended_next[rdma_fin_tag] = 1'b1;
      if (load_w4) ended_next[load_tag_w4] = 1'b0;
      walk_ended <= ended_next;
      walk_ended_two <= walk_ended & ended_next;
      rdma_rsp_seen <= rdma_seg_rsp_valid && !rdma_seg_rsp_ready;
      wdma_rsp_seen <= wdma_seg_rsp_valid && !wdma_seg_rsp_ready;
      ar_held <= ptrwalk_arvalid && !ptrwalk_arready;
    end
  end

  // A read that waits on AR is withdrawn only once its walk ends, its tag is
  // loaded again at w4, its function stops or (prefetch) its tag is marked.
  // The walker sees the end at w4, up to two cycles before the segment shows
  // at the mover port, so a withdrawal for the end is checked two cycles on.
  logic [TAG_W-1:0] held_tag;
  logic held_cause;
  logic [1:0] cut_wait;
  logic [TAG_W-1:0] cut_tag[2];

  always @(posedge clk) begin
    held_tag   <= ar_tag;
    held_cause <= (load_w4 && load_tag_w4 == ar_tag) || ar_stop || (ptrwalk_arid[5] && ar_abort);
    cut_tag[0] <= held_tag;
    cut_tag[1] <= cut_tag[0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cut_wait <= 2'b00;
    end else begin
      cut_wait[0] <= ar_held && !ptrwalk_arvalid && !held_cause && !walk_ended[held_tag];
      cut_wait[1] <= cut_wait[0] && !walk_ended[cut_tag[0]];
    end
  end

  ar_withdrawn_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) cut_wait[1] |-> walk_ended[cut_tag[1]])
  else $error("%m: list read of tag %0d withdrawn while its walk goes on", $sampled(cut_tag[1]));

  // the tag beside the address is the one whose list the read is of
  artag_of_read :
  assert property (@(posedge clk) disable iff (!rst_n) ptrwalk_arvalid |-> ptrwalk_artag == ar_tag)
  else
    $error(
        "%m: list read %h carries tag %0d, its read ID belongs to tag %0d",
        ptrwalk_araddr,
        ptrwalk_artag,
        ar_tag
    );

  no_list_read_after_walk :
  assert property (@(posedge clk) disable iff (!rst_n) ptrwalk_arvalid |-> !walk_ended_two[ar_tag])
  else
    $error(
        "%m: list read %h of tag %0d after its walk ended",
        $sampled(
            ptrwalk_araddr
        ),
        $sampled(
            ar_tag
        )
    );

  rdma_req_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    rdma_seg_req_valid |-> loaded[rdma_seg_req_tag])
  else $error("%m: rdma request for tag %0d that was never loaded", rdma_seg_req_tag);

  wdma_req_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    wdma_seg_req_valid |-> loaded[wdma_seg_req_tag])
  else $error("%m: wdma request for tag %0d that was never loaded", wdma_seg_req_tag);

endmodule

bind nd_ptrwalk nd_ptrwalk_chk #(
    .NUM_TAGS(NUM_TAGS)
) u_ptrwalk_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctl_clear(ctl_clear),
    .tags_pwl_valid(tags_pwl_valid),
    .tags_pwl_ready(tags_pwl_ready),
    .tags_pwl_tag(tags_pwl_tag),
    .tags_pwl_dptr(tags_pwl_dptr),
    .tags_pwl_sgl(tags_pwl_sgl),
    .tags_pwl_len(tags_pwl_len),
    .tags_pwl_hold(tags_pwl_hold),
    .ptrwalk_first_valid(ptrwalk_first_valid),
    .ptrwalk_first_tag(ptrwalk_first_tag),
    .regs_pwl_valid(regs_pwl_valid),
    .regs_pwl_ready(regs_pwl_ready),
    .regs_pwl_tag(regs_pwl_tag),
    .regs_pwl_dptr(regs_pwl_dptr),
    .regs_pwl_sgl(regs_pwl_sgl),
    .regs_pwl_len(regs_pwl_len),
    .rdma_seg_req_valid(rdma_seg_req_valid),
    .rdma_seg_req_ready(rdma_seg_req_ready),
    .rdma_seg_req_tag(rdma_seg_req_tag),
    .rdma_seg_req_max(rdma_seg_req_max),
    .rdma_seg_rsp_valid(rdma_seg_rsp_valid),
    .rdma_seg_rsp_ready(rdma_seg_rsp_ready),
    .rdma_seg_rsp_addr(rdma_seg_rsp_addr),
    .rdma_seg_rsp_len(rdma_seg_rsp_len),
    .rdma_seg_rsp_last(rdma_seg_rsp_last),
    .rdma_seg_rsp_bucket(rdma_seg_rsp_bucket),
    .rdma_seg_rsp_err(rdma_seg_rsp_err),
    .rdma_seg_rsp_sc(rdma_seg_rsp_sc),
    .wdma_seg_req_valid(wdma_seg_req_valid),
    .wdma_seg_req_ready(wdma_seg_req_ready),
    .wdma_seg_req_tag(wdma_seg_req_tag),
    .wdma_seg_req_max(wdma_seg_req_max),
    .wdma_seg_rsp_valid(wdma_seg_rsp_valid),
    .wdma_seg_rsp_ready(wdma_seg_rsp_ready),
    .wdma_seg_rsp_addr(wdma_seg_rsp_addr),
    .wdma_seg_rsp_len(wdma_seg_rsp_len),
    .wdma_seg_rsp_last(wdma_seg_rsp_last),
    .wdma_seg_rsp_bucket(wdma_seg_rsp_bucket),
    .wdma_seg_rsp_err(wdma_seg_rsp_err),
    .wdma_seg_rsp_sc(wdma_seg_rsp_sc),
    .ptrwalk_arvalid(ptrwalk_arvalid),
    .ptrwalk_arready(ptrwalk_arready),
    .ptrwalk_arid(ptrwalk_arid),
    .ptrwalk_araddr(ptrwalk_araddr),
    .ptrwalk_arlen(ptrwalk_arlen),
    .ptrwalk_rvalid(ptrwalk_rvalid),
    .rd_rid(rd_rid),
    .rd_rlast(rd_rlast),
    .ptrwalk_idle(ptrwalk_idle),
    .list_beat_wr(u_fetch.r_write),
    .copy_wr_en(u_ahead.copy_wr_en),
    .copy_done(u_ahead.copy_done),
    .copy_id(u_ahead.copy_id),
    .walk_used(u_fetch.used_q),
    .walk_queued(u_fetch.queued_q),
    .fill_take(fill_take),
    .fill_tag(fill_tag),
    .fill_id(u_fetch.done_id),
    .id_new(u_fetch.new_valid),
    .id_new_index(u_fetch.free_id),
    .id_new_tag(u_fetch.new_tag),
    .load_w4(u_pipe.valid_w4 && u_pipe.type_w4 == OP_LOAD),
    .load_tag_w4(u_pipe.tag_w4),
    .rdma_fin_valid(rdma_fin_valid),
    .rdma_fin_tag(rdma_fin_tag),
    .ar_tag(ptrwalk_arid[5] ? u_ahead.tag_q[ptrwalk_arid[4:3]] : u_fetch.tag_q[ptrwalk_arid[4:0]]),
    .ar_stop(ctl_func_stop[ptrwalk_aruser]),
    .ar_abort(tags_abort_vec[ptrwalk_arid[5] ? u_ahead.tag_q[ptrwalk_arid[4:3]] :
        u_fetch.tag_q[ptrwalk_arid[4:0]]]),
    .ptrwalk_artag(ptrwalk_artag)
);

// Refused refills: pending bits, the retry register and retries in the walk
// pipeline
module nd_ptrwalk_refill_chk #(
    parameter int NUM_TAGS = 1024,
    parameter int WS_BITS = 276,
    localparam int TAG_W = $clog2(NUM_TAGS)
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_clear,
    input logic [NUM_TAGS-1:0] gone_vec,
    input logic op_valid_w0,
    input logic [2:0] op_type_w0,
    input logic [TAG_W-1:0] op_tag_w0,
    input logic [3:0] busy_valid,
    input logic [4*TAG_W-1:0] busy_tags,
    input logic [4*3-1:0] busy_types,
    input logic [NUM_TAGS-1:0] pending,
    input logic write_valid,
    input logic [TAG_W-1:0] write_tag,
    input logic cand_valid,
    input logic [TAG_W-1:0] cand_tag,
    input logic note_valid,
    input logic note_refused,
    input logic [TAG_W-1:0] note_tag,
    input logic [2:0] note_type,
    input logic id_free,
    input logic [WS_BITS-1:0] state_read_w1,
    input logic [WS_BITS-1:0] state_w4,
    input logic [WS_BITS-1:0] state_write_w4,
    input logic fetch_w4,
    input logic first_push,
    input logic first_report
);

  `include "nd_defs.vh"
  `include "nd_ptrwalk_defs.vh"

  if (WS_BITS != WS_W) begin : g_width
    $error("%m: walk state is %0d bits, the checker expects %0d", WS_W, WS_BITS);
  end

  // The watched refill must start, or be dropped, within this many cycles
  // in which a read ID is free. The microarchitecture document derives it
  // (Pointer walker, Refused refills).
  localparam int REFILL_BOUND = 8 * NUM_TAGS + 2;

  // Nothing of an earlier walk is left at a load. A bit that the write
  // register rewrites in this cycle no longer counts.
  logic retry_in_pipe;
  wire  stale_bit = pending[op_tag_w0] && !(write_valid && write_tag == op_tag_w0);

  always_comb begin
    retry_in_pipe = 1'b0;
    for (int stage = 0; stage < 4; stage++) begin
      if (busy_valid[stage] && busy_types[stage*3+:3] == OP_RETRY &&
          busy_tags[stage*TAG_W+:TAG_W] == op_tag_w0) begin
        retry_in_pipe = 1'b1;
      end
    end
  end

  refill_none_at_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_valid_w0 && op_type_w0 == OP_LOAD |->
      !stale_bit && !(cand_valid && cand_tag == op_tag_w0) && !retry_in_pipe)
  else $error("%m: load of tag %0d while a refill of its last walk is pending", op_tag_w0);

  // one refused refill watched until it starts or is dropped
  logic watch_on;
  logic [TAG_W-1:0] watch_tag;
  int watch_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_on   <= 1'b0;
      watch_free <= 0;
    end else if (ctl_clear) begin
      watch_on   <= 1'b0;
      watch_free <= 0;
    end else if (!watch_on) begin
      if (note_valid && note_refused) begin
        watch_on   <= 1'b1;
        watch_tag  <= note_tag;
        watch_free <= 0;
      end
    end else if ((note_valid && note_tag == watch_tag && !note_refused) || gone_vec[watch_tag]) begin
      watch_on <= 1'b0;
    end else if (id_free) begin
      watch_free <= watch_free + 1;
    end
  end

  refill_progress :
  assert property (@(posedge clk) disable iff (!rst_n) watch_free <= REFILL_BOUND)
  else
    $error(
        "%m: refused refill of tag %0d waits past %0d cycles with a free ID",
        watch_tag,
        REFILL_BOUND
    );

  // retry state changes
  logic [WS_W-1:0] state_w2;
  logic [WS_W-1:0] state_w3;
  logic [WS_W-1:0] state_at_w4;
  logic [WS_W-1:0] fetch_mask;

  always @(posedge clk) begin
    state_w2 <= state_read_w1;
    state_w3 <= state_w2;
    state_at_w4 <= state_w3;
  end

  always_comb begin
    fetch_mask = '0;
    fetch_mask[WS_FS] = 1'b1;
    fetch_mask[WS_SLOTS_LSB+SL_W*state_w4[WS_FS]+:SL_W] = '1;
    fetch_mask[WS_FL_LSB+:SGL_LEN_W] = '1;
    fetch_mask[WS_FSTATE_LSB+:FST_W] = '1;
    fetch_mask[WS_FA_LSB+:ADDR_W] = '1;
  end

  wire retry_w4 = note_valid && note_type == OP_RETRY;

  refill_retry_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    retry_w4 |-> ((state_write_w4 ^ state_at_w4) & ~(fetch_w4 ? fetch_mask : '0)) == '0)
  else $error("%m: retry of tag %0d changed the walk state beyond its fetch", note_tag);

  refill_retry_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) retry_w4 |-> !first_push && !first_report)
  else $error("%m: retry of tag %0d started or reported first lines", note_tag);

endmodule

bind nd_ptrwalk nd_ptrwalk_refill_chk #(
    .NUM_TAGS(NUM_TAGS)
) u_ptrwalk_refill_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctl_clear     (ctl_clear),
    .gone_vec      (walk_gone),
    .op_valid_w0   (op_valid_w0),
    .op_type_w0    (op_type_w0),
    .op_tag_w0     (op_tag_w0),
    .busy_valid    (busy_valid),
    .busy_tags     (busy_tags),
    .busy_types    ({u_pipe.type_w4, u_pipe.type_w3, u_pipe.type_w2, u_pipe.type_w1}),
    .pending       (u_refill.pending_q),
    .write_valid   (u_refill.write_valid_q),
    .write_tag     (u_refill.write_tag_q),
    .cand_valid    (u_refill.cand_valid_q),
    .cand_tag      (u_refill.cand_tag_q),
    .note_valid    (refill_note),
    .note_refused  (refill_refused),
    .note_tag      (alloc_tag),
    .note_type     (u_pipe.type_w4),
    .id_free       (alloc_ready),
    .state_read_w1 (u_pipe.st_rd_data),
    .state_w4      (u_pipe.st_w4),
    .state_write_w4(u_pipe.st_wr_data),
    .fetch_w4      (u_pipe.fetch_w4),
    .first_push    (first_push_valid),
    .first_report  (first_report_valid)
);

// First lines of held loads: one pending bit per tag, and the wait of every
// first line for its read ID
module nd_ptrwalk_first_wait_chk #(
    parameter int NUM_TAGS = 1024,
    localparam int TAG_W = $clog2(NUM_TAGS)
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_clear,
    input logic push_valid,
    input logic push_two,
    input logic [TAG_W-1:0] push_tag,
    input logic take,
    input logic [TAG_W-1:0] take_tag,
    input logic take_second,
    input logic id_free,
    input logic first_room,
    input logic [NUM_TAGS-1:0] pending,
    input logic pick_valid,
    input logic [TAG_W-1:0] pick_tag,
    input logic head_valid,
    input logic [TAG_W-1:0] head_tag
);

  // A line waits at most LINE_WAIT counted cycles after the line issued
  // before it, HEAD_WAIT of them in the head register, and a tag pushed into
  // an empty pick reaches the head register PICK_DELAY cycles later. Counted cycles have a free read ID and fewer
  // than 16 first lines out. The microarchitecture document derives both
  // (Pointer walker, Refused refills).
  localparam int LINE_WAIT = 13;
  localparam int PICK_DELAY = 2;
  localparam int HEAD_WAIT = 11;

  // A tag's bit is set only while it has none, is not being taken and is not
  // in the head register, because its lines keep its slots busy until their
  // fills pass.
  first_push_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_valid |-> !pending[push_tag] && !(pick_valid && pick_tag == push_tag) &&
      !(head_valid && head_tag == push_tag))
  else $error("%m: first lines of tag %0d pushed while its last ones wait", push_tag);

  // Counted cycles and issued lines since reset, and where each stood at a
  // tag's push or first line.
  longint unsigned counted;
  longint unsigned issued;
  longint unsigned counted_at[NUM_TAGS];
  longint unsigned issued_at[NUM_TAGS];
  bit waiting[NUM_TAGS];
  longint unsigned wait_now;
  longint unsigned ahead_now;
  longint unsigned wait_max;
  longint unsigned ahead_max;
  longint unsigned second_max;
  int unsigned watched;

  wire counted_now = id_free && first_room;

  always_comb begin
    wait_now  = counted - counted_at[take_tag];
    ahead_now = issued - issued_at[take_tag];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted <= 0;
      issued  <= 0;
      foreach (waiting[t]) waiting[t] <= 1'b0;
    end else if (ctl_clear) begin
      foreach (waiting[t]) waiting[t] <= 1'b0;
    end else begin
      counted <= counted + (counted_now ? 1 : 0);
      issued  <= issued + (take ? 1 : 0);
      if (take) begin
        if (take_second) begin
          if (wait_now > second_max) second_max = wait_now;
        end else if (waiting[take_tag]) begin
          waiting[take_tag] <= 1'b0;
          watched++;
          if (wait_now > wait_max) wait_max = wait_now;
          if (ahead_now > ahead_max) ahead_max = ahead_now;
        end
        counted_at[take_tag] <= counted + (counted_now ? 1 : 0);
      end
      if (push_valid) begin
        waiting[push_tag]    <= 1'b1;
        counted_at[push_tag] <= counted + (counted_now ? 1 : 0);
        issued_at[push_tag]  <= issued + (take ? 1 : 0);
      end
    end
  end

  first_line_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && !take_second && waiting[take_tag] |->
      wait_now <= LINE_WAIT * (ahead_now + 1) + PICK_DELAY && ahead_now <= 2 * NUM_TAGS)
  else
    $error(
        "%m: first line of held tag %0d waited %0d cycles with a free ID behind %0d lines",
        $sampled(
            take_tag
        ),
        $sampled(
            wait_now
        ),
        $sampled(
            ahead_now
        )
    );

  second_line_wait :
  assert property (@(posedge clk) disable iff (!rst_n) take && take_second |-> wait_now < HEAD_WAIT)
  else
    $error(
        "%m: second first line of tag %0d waited %0d cycles with a free ID",
        $sampled(
            take_tag
        ),
        $sampled(
            wait_now
        )
    );

  final begin
    $display(
        "first lines: %0d held loads, longest wait %0d counted cycles, most lines ahead %0d, longest second line %0d",
        watched, wait_max, ahead_max, second_max);
  end

endmodule

bind nd_ptrwalk nd_ptrwalk_first_wait_chk #(
    .NUM_TAGS(NUM_TAGS)
) u_ptrwalk_first_wait_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .ctl_clear  (ctl_clear),
    .push_valid (first_push_valid),
    .push_two   (first_push_two),
    .push_tag   (first_push_tag),
    .take       (first_issue_take),
    .take_tag   (first_issue_tag),
    .take_second(u_first.head_second_q),
    .id_free    (u_fetch.free_found),
    .first_room (u_fetch.first_room),
    .pending    (u_first.pend_q),
    .pick_valid (u_first.take_q),
    .pick_tag   (u_first.take_tag_q),
    .head_valid (u_first.head_valid_q),
    .head_tag   (u_first.head_tag_q)
);

// The function of every list read of a walk is the one its tag was loaded
// with, from either load port.
module nd_ptrwalk_func_chk #(
    parameter int NUM_TAGS = 1024,
    localparam int TAG_W = $clog2(NUM_TAGS)
) (
    input logic clk,
    input logic rst_n,
    input logic tags_pwl_valid,
    input logic tags_pwl_ready,
    input logic [TAG_W-1:0] tags_pwl_tag,
    input logic [5:0] tags_pwl_func,
    input logic regs_pwl_valid,
    input logic regs_pwl_ready,
    input logic [TAG_W-1:0] regs_pwl_tag,
    input logic [5:0] regs_pwl_func,
    input logic arvalid,
    input logic arready,
    input logic [7:0] arid,
    input logic [5:0] aruser,
    input logic [TAG_W-1:0] read_tag
);

  logic [5:0] loaded_func[NUM_TAGS];
  logic loaded[NUM_TAGS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TAGS; t++) loaded[t] <= 1'b0;
    end else begin
      if (tags_pwl_valid && tags_pwl_ready) begin
        loaded[tags_pwl_tag] <= 1'b1;
        loaded_func[tags_pwl_tag] <= tags_pwl_func;
      end
      if (regs_pwl_valid && regs_pwl_ready) begin
        loaded[regs_pwl_tag] <= 1'b1;
        loaded_func[regs_pwl_tag] <= regs_pwl_func;
      end
    end
  end

  list_read_function :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid && arready && !arid[5] && loaded[read_tag] |-> aruser == loaded_func[read_tag])
  else
    $error(
        "%m: list read of tag %0d with function %0d, loaded with %0d",
        read_tag,
        aruser,
        loaded_func[read_tag]
    );

  list_read_function_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> $stable(aruser))
  else $error("%m: user bits of a waiting list read changed");

endmodule

bind nd_ptrwalk nd_ptrwalk_func_chk #(
    .NUM_TAGS(NUM_TAGS)
) u_ptrwalk_func_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .tags_pwl_valid(tags_pwl_valid),
    .tags_pwl_ready(tags_pwl_ready),
    .tags_pwl_tag  (tags_pwl_tag),
    .tags_pwl_func (tags_pwl_func),
    .regs_pwl_valid(regs_pwl_valid),
    .regs_pwl_ready(regs_pwl_ready),
    .regs_pwl_tag  (regs_pwl_tag),
    .regs_pwl_func (regs_pwl_func),
    .arvalid       (ptrwalk_arvalid),
    .arready       (ptrwalk_arready),
    .arid          (ptrwalk_arid),
    .aruser        (ptrwalk_aruser),
    .read_tag      (u_fetch.tag_q[ptrwalk_arid[4:0]])
);

// Stop of a function: no list, prefetch or first-line read of a function is
// presented or waiting on AR when its stop bit was high two cycles before,
// and the busy bit of a function is set while a read of it waits on AR or is
// outstanding.
module nd_ptrwalk_stop_chk #(
    parameter  int NUM_VF   = 32,
    localparam int NUM_FUNC = NUM_VF + 1
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_clear,
    input logic [NUM_FUNC-1:0] ctl_func_stop,
    input logic ptrwalk_arvalid,
    input logic ptrwalk_arready,
    input logic [7:0] ptrwalk_arid,
    input logic [5:0] ptrwalk_aruser,
    input logic ptrwalk_rvalid,
    input logic [7:0] rd_rid,
    input logic rd_rlast,
    input logic [NUM_FUNC-1:0] ptrwalk_func_busy,
    input logic ar_reg_valid,
    input logic [5:0] ar_reg_func
);

  logic [NUM_FUNC-1:0] stop_one;
  logic [NUM_FUNC-1:0] stop_two;
  logic [63:0] out;
  logic [5:0] out_func[64];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_one <= '0;
      stop_two <= '0;
      out <= '0;
    end else begin
      stop_one <= ctl_func_stop;
      stop_two <= stop_one;
      if (ptrwalk_rvalid && rd_rlast) out[rd_rid[5:0]] <= 1'b0;
      if (ptrwalk_arvalid && ptrwalk_arready) begin
        out[ptrwalk_arid[5:0]] <= 1'b1;
        out_func[ptrwalk_arid[5:0]] <= ptrwalk_aruser;
      end
    end
  end

  no_read_of_stopped_function :
  assert property (@(posedge clk) disable iff (!rst_n)
      ptrwalk_arvalid && int'(ptrwalk_aruser) < NUM_FUNC |-> !stop_two[ptrwalk_aruser])
  else $error("%m: list read of function %0d two cycles after its stop", ptrwalk_aruser);

  always @(posedge clk) begin
    if (rst_n) begin
      if (ptrwalk_arvalid && int'(ptrwalk_aruser) < NUM_FUNC && !ptrwalk_func_busy[ptrwalk_aruser])
        $error("%m: list read of function %0d on AR without its busy bit", ptrwalk_aruser);
      for (int id = 0; id < 64; id++) begin
        if (out[id] && int'(out_func[id]) < NUM_FUNC && !ptrwalk_func_busy[out_func[id]])
          $error(
              "%m: list read %0d of function %0d outstanding without its busy bit", id, out_func[id]
          );
      end
    end
  end

  busy_clears :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_clear |=> ptrwalk_func_busy == '0)
  else $error("%m: function busy after a clear");

  // A busy bit needs a read of its function on AR or outstanding, now or in
  // one of the two cycles before. A read withdrawn from AR, or one that never
  // showed because its end came as it was loaded, still sits in the address
  // register until it has ended, and counts as well.
  logic [NUM_FUNC-1:0] need;
  logic [NUM_FUNC-1:0] need_one;
  logic [NUM_FUNC-1:0] need_two;

  always_comb begin
    need = '0;
    if (ptrwalk_arvalid && int'(ptrwalk_aruser) < NUM_FUNC) need[ptrwalk_aruser] = 1'b1;
    if (ar_reg_valid && int'(ar_reg_func) < NUM_FUNC) need[ar_reg_func] = 1'b1;
    for (int id = 0; id < 64; id++) begin
      if (out[id] && int'(out_func[id]) < NUM_FUNC) need[out_func[id]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      need_one <= '0;
      need_two <= '0;
    end else begin
      need_one <= need;
      need_two <= need_one;
    end
  end

  busy_needs_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ptrwalk_func_busy & ~(need | need_one | need_two)) == '0)
  else
    $error(
        "%m: function busy %h with no read of it", ptrwalk_func_busy & ~(need | need_one | need_two)
    );

endmodule

bind nd_ptrwalk nd_ptrwalk_stop_chk #(
    .NUM_VF(NUM_VF)
) u_ptrwalk_stop_chk (
    .*,
    .ar_reg_valid(u_fetch.ar_valid_q),
    .ar_reg_func (u_fetch.ar_func_q)
);
