// Checker of nd_tags: channel handshakes, tag ownership, one record per
// completion and per-queue counts

module nd_tags_chk #(
    parameter int NUM_IOQ  = 128,
    parameter int NUM_TAGS = 1024,
    parameter int NUM_VF   = 32
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_clear,
    input logic [NUM_VF:0] ctl_func_stop,
    input logic sqfetch_sqe_valid,
    input logic sqfetch_sqe_ready,
    input logic [7:0] sqfetch_sqe_qid,
    input logic [15:0] sqfetch_sqe_cid,
    input logic [5:0] sqfetch_sqe_func,
    input logic sqfetch_cnt_inc_valid,
    input logic [7:0] sqfetch_cnt_inc_qid,
    input logic [3:0] sqfetch_cnt_inc_cnt,
    input logic sqfetch_cnt_dec_valid,
    input logic [7:0] sqfetch_cnt_dec_qid,
    input logic [3:0] sqfetch_cnt_dec_cnt,
    input logic alloc_avail,
    input logic alloc_take,
    input logic [$clog2(NUM_TAGS)-1:0] alloc_tag,
    input logic s1_busy,
    input logic tags_pwl_valid,
    input logic tags_pwl_ready,
    input logic [$clog2(NUM_TAGS)-1:0] tags_pwl_tag,
    input logic [18:0] tags_pwl_len,
    input logic tags_pwl_hold,
    input logic ptrwalk_first_valid,
    input logic [$clog2(NUM_TAGS)-1:0] ptrwalk_first_tag,
    input logic tags_rjob_valid,
    input logic tags_rjob_ready,
    input logic [$clog2(NUM_TAGS)-1:0] tags_rjob_tag,
    input logic [18:0] tags_rjob_len,
    input logic tags_mb_valid,
    input logic tags_mb_ready,
    input logic [$clog2(NUM_TAGS)-1:0] tags_mb_tag,
    input logic regs_xfer_start_valid,
    input logic [$clog2(NUM_TAGS)-1:0] regs_xfer_start_tag,
    input logic be_cmd_valid,
    input logic be_cmd_ready,
    input logic [9:0] be_cmd_tag,
    input logic be_cmd_read,
    input logic be_cmd_write,
    input logic be_cmd_flush,
    input logic be_done_valid,
    input logic be_done_ready,
    input logic [9:0] be_done_tag,
    input logic regs_post_valid,
    input logic regs_post_ready,
    input logic [$clog2(NUM_TAGS)-1:0] regs_post_tag,
    input logic regs_abort_valid,
    input logic regs_abort_ready,
    input logic regs_abort_by_cid,
    input logic [7:0] regs_abort_sqid,
    input logic [15:0] regs_abort_cid,
    input logic mark_valid,
    input logic [$clog2(NUM_TAGS)-1:0] mark_tag,
    input logic mark_del,
    input logic new_write,
    input logic [$clog2(NUM_TAGS)-1:0] new_tag,
    input logic new_mark,
    input logic new_mark_del,
    input logic tags_rec_valid,
    input logic tags_rec_ready,
    input logic tags_rec_replay,
    input logic [$clog2(NUM_TAGS)-1:0] tags_rec_tag,
    input logic [14:0] tags_rec_status,
    input logic cq_rpl_valid,
    input logic cq_rpl_ready,
    input logic [$clog2(NUM_TAGS)-1:0] cq_rpl_tag,
    input logic cq_free_valid,
    input logic [$clog2(NUM_TAGS)-1:0] cq_free_tag,
    input logic drop_free_valid,
    input logic [$clog2(NUM_TAGS)-1:0] drop_free_tag,
    input logic tags_free_valid,
    input logic tags_idle,
    input logic [NUM_IOQ:0] tags_qidle
);

  localparam int TAG_W = $clog2(NUM_TAGS);
  localparam int NUM_Q = NUM_IOQ + 1;

  // handshakes
  nd_hs_chk #(
      .WIDTH(1)
  ) u_sqe_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sqfetch_sqe_valid),
      .ready(sqfetch_sqe_ready),
      .data (1'b0)
  );

  nd_hs_chk #(
      .WIDTH(TAG_W + 19)
  ) u_pwl_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(tags_pwl_valid),
      .ready(tags_pwl_ready),
      .data ({tags_pwl_tag, tags_pwl_len})
  );

  nd_hs_chk #(
      .WIDTH(TAG_W + 19)
  ) u_rjob_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(tags_rjob_valid),
      .ready(tags_rjob_ready),
      .data ({tags_rjob_tag, tags_rjob_len})
  );

  nd_hs_chk #(
      .WIDTH(TAG_W)
  ) u_mb_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(tags_mb_valid),
      .ready(tags_mb_ready),
      .data (tags_mb_tag)
  );

  nd_hs_chk #(
      .WIDTH(13)
  ) u_be_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(be_cmd_valid),
      .ready(be_cmd_ready),
      .data ({be_cmd_tag, be_cmd_read, be_cmd_write, be_cmd_flush})
  );

  nd_hs_chk #(
      .WIDTH(TAG_W)
  ) u_post_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_post_valid),
      .ready(regs_post_ready),
      .data (regs_post_tag)
  );

  nd_hs_chk #(
      .WIDTH(1)
  ) u_abort_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_abort_valid),
      .ready(regs_abort_ready),
      .data (1'b0)
  );

  nd_hs_chk #(
      .WIDTH(TAG_W + 16)
  ) u_rec_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(tags_rec_valid),
      .ready(tags_rec_ready),
      .data ({tags_rec_tag, tags_rec_replay, tags_rec_status})
  );

  nd_hs_chk #(
      .WIDTH(TAG_W)
  ) u_rpl_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(cq_rpl_valid),
      .ready(cq_rpl_ready),
      .data (cq_rpl_tag)
  );

  // Both sides are sampled here, not cut by disable iff. At the top the block's
  // reset comes from a synchronizer flop on this same edge, and disable iff
  // would see the released reset beside the sampled low ready.
  done_always_taken :
  assert property (@(posedge clk) rst_n |-> be_done_ready)
  else $error("%m: be_done_ready low outside reset");

  be_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) be_cmd_valid |-> $onehot(
      {be_cmd_read, be_cmd_write, be_cmd_flush}
  ))
  else $error("%m: back end command is not one-hot");

  // An SQE only comes with a tag credit, so a free tag is always there.
  alloc_never_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
      sqfetch_sqe_valid && !s1_busy && !ctl_clear |-> alloc_avail)
  else $error("%m: SQE offered with no free tag");

  // tag ownership and records
  logic [NUM_TAGS-1:0] in_use;
  logic [NUM_TAGS-1:0] at_back_end;
  logic [NUM_TAGS-1:0] pointer_loaded;
  logic [NUM_TAGS-1:0] record_taken;
  logic [NUM_TAGS-1:0] replay_asked;
  logic [NUM_TAGS-1:0] with_firmware;
  logic [NUM_TAGS-1:0] held;
  logic [NUM_TAGS-1:0] first_seen;
  logic [NUM_TAGS-1:0] stopped;
  logic [NUM_VF:0] stop_before;
  int unsigned queue_count[NUM_Q];

  // An SQE taken a cycle after the stop bit of its function was high is
  // dropped: it reaches neither the mailbox, the walker nor the back end,
  // and its tag is freed without a record.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stop_before <= '0;
    else stop_before <= ctl_func_stop;
  end

  wire take_stopped = int'(sqfetch_sqe_func) <= NUM_VF && stop_before[sqfetch_sqe_func];

  drop_never_dispatched :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(tags_mb_valid && tags_mb_ready && stopped[tags_mb_tag]) &&
      !(tags_pwl_valid && tags_pwl_ready && stopped[tags_pwl_tag]) &&
      !(be_cmd_valid && be_cmd_ready && stopped[be_cmd_tag[$clog2(
      NUM_TAGS
  )-1:0]]))
  else $error("%m: SQE of a stopped function dispatched");

  drop_free_never_meets_cq_free :
  assert property (@(posedge clk) disable iff (!rst_n) drop_free_valid |-> !cq_free_valid)
  else $error("%m: drop free in the cycle of a free from nd_cq");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_use <= '0;
      at_back_end <= '0;
      pointer_loaded <= '0;
      record_taken <= '0;
      replay_asked <= '0;
      with_firmware <= '0;
      held <= '0;
      first_seen <= '0;
      stopped <= '0;
    end else if (ctl_clear) begin
      stopped <= '0;
      assert (in_use == '0)
      else $error("%m: clear with tags in use");
    end else begin
      if (alloc_take) begin
        assert (!in_use[alloc_tag])
        else $error("%m: tag %0d allocated twice", alloc_tag);
        in_use[alloc_tag]  <= 1'b1;
        stopped[alloc_tag] <= take_stopped;
      end
      if (drop_free_valid) begin
        assert (in_use[drop_free_tag] && stopped[drop_free_tag] && !record_taken[drop_free_tag] &&
                !at_back_end[drop_free_tag] && !with_firmware[drop_free_tag])
        else $error("%m: drop free of tag %0d, whose SQE was not dropped", drop_free_tag);
        in_use[drop_free_tag]  <= 1'b0;
        stopped[drop_free_tag] <= 1'b0;
      end
      if (tags_pwl_valid && tags_pwl_ready) begin
        assert (in_use[tags_pwl_tag])
        else $error("%m: pointer load for free tag %0d", tags_pwl_tag);
        pointer_loaded[tags_pwl_tag] <= 1'b1;
        if (tags_pwl_hold) begin
          assert (!held[tags_pwl_tag])
          else $error("%m: second hold load for tag %0d", tags_pwl_tag);
          held[tags_pwl_tag] <= 1'b1;
        end
      end
      // a held Read leaves once, after the one report of its first line,
      // which may come in the cycle of its load
      if (ptrwalk_first_valid) begin
        assert ((held[ptrwalk_first_tag] || (tags_pwl_valid && tags_pwl_ready && tags_pwl_hold &&
                 tags_pwl_tag == ptrwalk_first_tag)) && !first_seen[ptrwalk_first_tag])
        else $error("%m: first line report for tag %0d, which waits for none", ptrwalk_first_tag);
        first_seen[ptrwalk_first_tag] <= 1'b1;
      end
      // firmware transfers start before the post of their command
      if (tags_mb_valid && tags_mb_ready) with_firmware[tags_mb_tag] <= 1'b1;
      if (regs_xfer_start_valid) begin
        assert (with_firmware[regs_xfer_start_tag])
        else $error("%m: transfer start for tag %0d not held by firmware", regs_xfer_start_tag);
      end
      if (regs_post_valid && regs_post_ready) begin
        assert (with_firmware[regs_post_tag])
        else $error("%m: post for tag %0d not held by firmware", regs_post_tag);
        with_firmware[regs_post_tag] <= 1'b0;
      end
      if (be_cmd_valid && be_cmd_ready) begin
        assert (in_use[be_cmd_tag[TAG_W-1:0]] && !at_back_end[be_cmd_tag[TAG_W-1:0]])
        else $error("%m: back end command for tag %0d not in use or already there", be_cmd_tag);
        assert (be_cmd_flush || pointer_loaded[be_cmd_tag[TAG_W-1:0]])
        else $error("%m: back end command for tag %0d before its pointer", be_cmd_tag);
        at_back_end[be_cmd_tag[TAG_W-1:0]] <= 1'b1;
        if (held[be_cmd_tag[TAG_W-1:0]]) begin
          assert (first_seen[be_cmd_tag[TAG_W-1:0]])
          else $error("%m: held Read on tag %0d at the back end before its report", be_cmd_tag);
          held[be_cmd_tag[TAG_W-1:0]] <= 1'b0;
          first_seen[be_cmd_tag[TAG_W-1:0]] <= 1'b0;
        end
      end
      if (be_done_valid) begin
        assert (at_back_end[be_done_tag[TAG_W-1:0]])
        else $error("%m: done for tag %0d not at the back end", be_done_tag);
        at_back_end[be_done_tag[TAG_W-1:0]] <= 1'b0;
      end
      if (tags_rec_valid && tags_rec_ready) begin
        if (tags_rec_replay) begin
          assert (record_taken[tags_rec_tag] && replay_asked[tags_rec_tag])
          else $error("%m: replay of tag %0d that was not asked for", tags_rec_tag);
          replay_asked[tags_rec_tag] <= 1'b0;
        end else begin
          assert (in_use[tags_rec_tag] && !record_taken[tags_rec_tag])
          else $error("%m: second record for tag %0d", tags_rec_tag);
          record_taken[tags_rec_tag] <= 1'b1;
        end
      end
      if (cq_rpl_valid && cq_rpl_ready) begin
        assert (record_taken[cq_rpl_tag])
        else $error("%m: replay asked for tag %0d with no record", cq_rpl_tag);
        replay_asked[cq_rpl_tag] <= 1'b1;
      end
      if (cq_free_valid) begin
        assert (in_use[cq_free_tag] && record_taken[cq_free_tag] && !at_back_end[cq_free_tag])
        else $error("%m: free of tag %0d before its record", cq_free_tag);
        in_use[cq_free_tag] <= 1'b0;
        record_taken[cq_free_tag] <= 1'b0;
        pointer_loaded[cq_free_tag] <= 1'b0;
      end
    end
  end

  // A firmware abort marks only tags whose SQE was taken before the cycle in
  // which the request was taken, and a tag leaves that set when it is freed.
  logic [NUM_TAGS-1:0] abort_named;
  logic [NUM_TAGS-1:0] abort_named_now;

  assign abort_named_now = (regs_abort_valid && regs_abort_ready) ? in_use : abort_named;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_named <= '0;
    end else if (ctl_clear) begin
      abort_named <= '0;
    end else begin
      automatic logic [NUM_TAGS-1:0] next = abort_named_now;
      if (cq_free_valid) next[cq_free_tag] = 1'b0;
      if (drop_free_valid) next[drop_free_tag] = 1'b0;
      abort_named <= next;
    end
  end

  scan_marks_named :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear)
      mark_valid && !mark_del |-> abort_named[mark_tag])
  else $error("%m: firmware abort marks tag %0d, taken after the request", mark_tag);

  new_marks_named :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear)
      new_write && new_mark && !new_mark_del |-> abort_named_now[new_tag])
  else $error("%m: firmware abort marks new entry %0d, taken after the request", new_tag);

  // nd_rdma pairs each Write handshake with its next H2D packet, so Writes
  // must reach the back end in the order of their H2D jobs.
  logic [TAG_W-1:0] write_jobs[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_jobs.delete();
    end else if (ctl_clear) begin
      write_jobs_done :
      assert (write_jobs.size() == 0)
      else $error("%m: clear with %0d Writes whose H2D job is queued", write_jobs.size());
      write_jobs.delete();
    end else begin
      if (be_cmd_valid && be_cmd_ready && be_cmd_write) begin
        write_in_job_order :
        assert (write_jobs.size() != 0 && write_jobs[0] == be_cmd_tag[TAG_W-1:0])
        else $error("%m: Write on tag %0d out of the order of its H2D job", be_cmd_tag);
        if (write_jobs.size() != 0) void'(write_jobs.pop_front());
      end
      if (tags_rjob_valid && tags_rjob_ready) write_jobs.push_back(tags_rjob_tag);
    end
  end

  // A tag freed in cycle t is already free in t + 1, but still counted.
  idle_means_no_tags :
  assert property (@(posedge clk) disable iff (!rst_n) tags_idle |-> in_use == '0)
  else $error("%m: tags_idle with tags in use");

  // Per-queue counts take each event one cycle after it arrives, and a free
  // one cycle after tags_free. A registered raise already counts as busy.
  logic free_late;
  logic [7:0] free_late_qid;
  logic free_later;
  logic [7:0] free_later_qid;
  logic inc_late;
  logic [7:0] inc_late_qid;
  int inc_late_cnt;
  logic dec_late;
  logic [7:0] dec_late_qid;
  int dec_late_cnt;
  logic [7:0] tag_sqid[NUM_TAGS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_late  <= 1'b0;
      free_later <= 1'b0;
      inc_late   <= 1'b0;
      dec_late   <= 1'b0;
    end else begin
      free_late <= (cq_free_valid || drop_free_valid) && !ctl_clear;
      free_late_qid <= tag_sqid[cq_free_valid?cq_free_tag : drop_free_tag];
      free_later <= free_late && !ctl_clear;
      free_later_qid <= free_late_qid;
      inc_late <= sqfetch_cnt_inc_valid && !ctl_clear;
      inc_late_qid <= sqfetch_cnt_inc_qid;
      inc_late_cnt <= sqfetch_cnt_inc_cnt;
      dec_late <= sqfetch_cnt_dec_valid && !ctl_clear;
      dec_late_qid <= sqfetch_cnt_dec_qid;
      dec_late_cnt <= sqfetch_cnt_dec_cnt;
      if (sqfetch_sqe_valid && sqfetch_sqe_ready) tag_sqid[alloc_tag] <= sqfetch_sqe_qid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NUM_Q; q++) queue_count[q] <= 0;
    end else if (ctl_clear) begin
      for (int q = 0; q < NUM_Q; q++) queue_count[q] <= 0;
    end else begin
      for (int q = 0; q < NUM_Q; q++) begin
        automatic int next = queue_count[q];
        if (inc_late && inc_late_qid == q) next += inc_late_cnt;
        if (dec_late && dec_late_qid == q) next -= dec_late_cnt;
        if (free_later && free_later_qid == q) next -= 1;
        assert (next >= 0)
        else $error("%m: count of queue %0d below zero", q);
        queue_count[q] <= (next < 0) ? 0 : next;
        assert (tags_qidle[q] == (queue_count[q] == 0 && !(inc_late && inc_late_qid == q)))
        else $error("%m: tags_qidle[%0d] is %0b with count %0d", q, tags_qidle[q], queue_count[q]);
      end
      assert (tags_free_valid == free_late)
      else $error("%m: tags_free does not follow the free");
    end
  end

  // A firmware abort names an SQE that holds a tag but has no table entry yet
  // when the request is taken, so that entry must go in marked, in the cycle
  // of the request or later.
  logic [15:0] tag_cid[NUM_TAGS];
  logic [NUM_TAGS-1:0] entered;
  logic [NUM_TAGS-1:0] new_named;
  logic [NUM_TAGS-1:0] new_named_now;

  always_comb begin
    new_named_now = new_named;
    if (regs_abort_valid && regs_abort_ready) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (in_use[t] && !entered[t] && tag_sqid[t] == regs_abort_sqid &&
            (!regs_abort_by_cid || tag_cid[t] == regs_abort_cid))
          new_named_now[t] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entered   <= '0;
      new_named <= '0;
    end else if (ctl_clear) begin
      entered   <= '0;
      new_named <= '0;
    end else begin
      automatic logic [NUM_TAGS-1:0] next_entered = entered;
      automatic logic [NUM_TAGS-1:0] next_named = new_named_now;
      if (new_write) begin
        next_entered[new_tag] = 1'b1;
        next_named[new_tag]   = 1'b0;
      end
      if (cq_free_valid) begin
        next_entered[cq_free_tag] = 1'b0;
        next_named[cq_free_tag]   = 1'b0;
      end
      if (drop_free_valid) begin
        next_entered[drop_free_tag] = 1'b0;
        next_named[drop_free_tag]   = 1'b0;
      end
      entered   <= next_entered;
      new_named <= next_named;
      if (sqfetch_sqe_valid && sqfetch_sqe_ready) tag_cid[alloc_tag] <= sqfetch_sqe_cid;
    end
  end

  new_entry_named_marked :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear)
      new_write && new_named_now[new_tag] && !stopped[new_tag] |-> new_mark)
  else
    $error(
        "%m: new entry %0d, named by the firmware abort taken before its write, is not marked",
        new_tag
    );

endmodule

bind nd_tags nd_tags_chk #(
    .NUM_IOQ (NUM_IOQ),
    .NUM_TAGS(NUM_TAGS),
    .NUM_VF  (NUM_VF)
) u_nd_tags_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctl_clear            (ctl_clear),
    .ctl_func_stop        (ctl_func_stop),
    .sqfetch_sqe_valid    (sqfetch_sqe_valid),
    .sqfetch_sqe_ready    (sqfetch_sqe_ready),
    .sqfetch_sqe_qid      (sqfetch_sqe_qid),
    .sqfetch_sqe_cid      (sqfetch_sqe_data[31:16]),
    .sqfetch_sqe_func     (sqfetch_sqe_func),
    .sqfetch_cnt_inc_valid(sqfetch_cnt_inc_valid),
    .sqfetch_cnt_inc_qid  (sqfetch_cnt_inc_qid),
    .sqfetch_cnt_inc_cnt  (sqfetch_cnt_inc_cnt),
    .sqfetch_cnt_dec_valid(sqfetch_cnt_dec_valid),
    .sqfetch_cnt_dec_qid  (sqfetch_cnt_dec_qid),
    .sqfetch_cnt_dec_cnt  (sqfetch_cnt_dec_cnt),
    .alloc_avail          (tags_alloc_avail),
    .alloc_take           (tags_alloc_take),
    .alloc_tag            (tags_alloc_tag),
    .s1_busy              (tags_s1_busy),
    .tags_pwl_valid       (tags_pwl_valid),
    .tags_pwl_ready       (tags_pwl_ready),
    .tags_pwl_tag         (tags_pwl_tag),
    .tags_pwl_len         (tags_pwl_len),
    .tags_pwl_hold        (tags_pwl_hold),
    .ptrwalk_first_valid  (ptrwalk_first_valid),
    .ptrwalk_first_tag    (ptrwalk_first_tag),
    .tags_rjob_valid      (tags_rjob_valid),
    .tags_rjob_ready      (tags_rjob_ready),
    .tags_rjob_tag        (tags_rjob_tag),
    .tags_rjob_len        (tags_rjob_len),
    .tags_mb_valid        (tags_mb_valid),
    .tags_mb_ready        (tags_mb_ready),
    .tags_mb_tag          (tags_mb_tag),
    .regs_xfer_start_valid(regs_xfer_start_valid),
    .regs_xfer_start_tag  (regs_xfer_start_tag),
    .be_cmd_valid         (be_cmd_valid),
    .be_cmd_ready         (be_cmd_ready),
    .be_cmd_tag           (be_cmd_tag),
    .be_cmd_read          (be_cmd_read),
    .be_cmd_write         (be_cmd_write),
    .be_cmd_flush         (be_cmd_flush),
    .be_done_valid        (be_done_valid),
    .be_done_ready        (be_done_ready),
    .be_done_tag          (be_done_tag),
    .regs_post_valid      (regs_post_valid),
    .regs_post_ready      (regs_post_ready),
    .regs_post_tag        (regs_post_tag),
    .regs_abort_valid     (regs_abort_valid),
    .regs_abort_ready     (regs_abort_ready),
    .regs_abort_by_cid    (regs_abort_by_cid),
    .regs_abort_sqid      (regs_abort_sqid),
    .regs_abort_cid       (regs_abort_cid),
    .mark_valid           (tags_mark_valid),
    .mark_tag             (tags_mark_tag),
    .mark_del             (tags_mark_del),
    .new_write            (tags_new_valid && tags_new_grant),
    .new_tag              (tags_new_tag),
    .new_mark             (tags_new_scan_mark),
    .new_mark_del         (tags_new_scan_del),
    .tags_rec_valid       (tags_rec_valid),
    .tags_rec_ready       (tags_rec_ready),
    .tags_rec_replay      (tags_rec_replay),
    .tags_rec_tag         (tags_rec_tag),
    .tags_rec_status      (tags_rec_status),
    .cq_rpl_valid         (cq_rpl_valid),
    .cq_rpl_ready         (cq_rpl_ready),
    .cq_rpl_tag           (cq_rpl_tag),
    .cq_free_valid        (cq_free_valid),
    .cq_free_tag          (cq_free_tag),
    .drop_free_valid      (tags_drop_free_valid),
    .drop_free_tag        (tags_drop_free_tag),
    .tags_free_valid      (tags_free_valid),
    .tags_idle            (tags_idle),
    .tags_qidle           (tags_qidle)
);

// The registered flags of a fresh record match the per-tag flags while the
// record shows.
module nd_tags_join_chk #(
    parameter int NUM_TAGS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_clear,
    input logic tags_rec_valid_q,
    input logic tags_rec_replay_q,
    input logic tags_rec_due_q,
    input logic tags_rec_late_q,
    input logic [$clog2(NUM_TAGS)-1:0] tags_rec_tag_q,
    input logic [2:0] tags_rec_code_q,
    input logic [NUM_TAGS-1:0] tags_join_err_q,
    input logic [NUM_TAGS-1:0] tags_join_err_wdma_q,
    input logic [NUM_TAGS-1:0] tags_join_abort_q,
    input logic [NUM_TAGS-1:0] tags_join_abort_del_q,
    input logic [NUM_TAGS-1:0] tags_join_live_q,
    input logic tags_new_write,
    input logic [$clog2(NUM_TAGS)-1:0] new_tag,
    input logic tags_read_en,
    input logic [$clog2(NUM_TAGS)-1:0] tags_read_tag,
    input logic list_valid,
    input logic [$clog2(NUM_TAGS)-1:0] list_tag,
    input logic list_wait_valid,
    input logic list_wait_free,
    input logic list_wait_in,
    input logic [1:0] list_wait_lost,
    input logic list_second_valid,
    input logic list_second_free,
    input logic list_push
);

  logic live_err;
  logic live_abort;
  logic [2:0] live_code;

  assign live_err = tags_join_err_q[tags_rec_tag_q];
  assign live_abort = tags_join_abort_q[tags_rec_tag_q];
  assign live_code = {
    live_err,
    live_err ? tags_join_err_wdma_q[tags_rec_tag_q] : live_abort,
    !live_err && live_abort && tags_join_abort_del_q[tags_rec_tag_q]
  };

  record_flags :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear)
    tags_rec_valid_q && !tags_rec_replay_q && tags_join_live_q[tags_rec_tag_q] |->
        tags_rec_code_q == live_code)
  else
    $error(
        "%m: record of tag %0d carries flags %b, the tag has %b",
        tags_rec_tag_q,
        tags_rec_code_q,
        live_code
    );

  // the record table keeps no bypass for the fields of a new entry
  new_entry_unread :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(tags_new_write && tags_read_en && new_tag == tags_read_tag))
  else $error("%m: tag %0d read in the cycle of its new entry", new_tag);

  // A CQE never goes ahead of a list read of its command on the host port,
  // so no table read of any kind starts for the tag of that read.
  no_read_of_listed_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    tags_read_en |-> !(list_valid && list_tag == tags_read_tag))
  else $error("%m: completion read of tag %0d while its list read waits on AR", tags_read_tag);

  // One list read waits on AR at a time, so every tag in the list wait
  // register has been released when the next one comes in, and the second
  // entry is used only behind a released first one.
  list_wait_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    list_wait_in && list_wait_valid |-> list_wait_free)
  else $error("%m: list wait register taken while its tag still waits");

  list_second_behind :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear)
    list_second_valid |-> list_wait_free && (!list_wait_in || list_second_free))
  else $error("%m: second list wait entry in use while the first or itself still waits");

  // A third tag needs two more list reads taken by the host after the first
  // entry was released, and the first entry loses the cycle of each, so it
  // has lost two cycles at the read port once the push is done.
  list_push_late :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear) list_push |=> list_wait_lost[1])
  else $error("%m: list wait entry pushed out before the first entry lost two cycles");

  record_late_due :
  assert property (@(posedge clk) disable iff (!rst_n || ctl_clear)
    tags_rec_valid_q && (tags_rec_late_q || tags_rec_replay_q) |->
        tags_rec_due_q == !tags_rec_replay_q)
  else $error("%m: record of tag %0d late but not due, or a replay marked", tags_rec_tag_q);

endmodule

// Held Reads: a park finds its tag not held, a report its tag not yet
// reported, and every take a tag that is held and reported. A controller
// clear finds the hold empty.
module nd_tags_hold_chk #(
    parameter int NUM_TAGS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_clear,
    input logic park_valid,
    input logic [$clog2(NUM_TAGS)-1:0] park_tag,
    input logic tags_hold_first_valid_q,
    input logic [$clog2(NUM_TAGS)-1:0] tags_hold_first_tag_q,
    input logic [NUM_TAGS-1:0] tags_hold_held_q,
    input logic [NUM_TAGS-1:0] tags_hold_reported_q,
    input logic tags_hold_take,
    input logic [$clog2(NUM_TAGS)-1:0] tags_hold_pick_tag,
    input logic tags_hold_take_q,
    input logic [$clog2(NUM_TAGS)-1:0] tags_hold_take_tag_q,
    input logic tags_hold_back_valid_q,
    input logic out_take
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); park_of_tag_not_held :
  assert property (park_valid |-> !tags_hold_held_q[park_tag])
  else $error("%m: park of tag %0d, which is held already", park_tag);

  one_report_per_hold :
  assert property (tags_hold_first_valid_q |-> !tags_hold_reported_q[tags_hold_first_tag_q])
  else $error("%m: second report for tag %0d", tags_hold_first_tag_q);

  take_of_ready_tag :
  assert property (tags_hold_take |->
      tags_hold_held_q[tags_hold_pick_tag] && tags_hold_reported_q[tags_hold_pick_tag])
  else $error("%m: take of tag %0d, which is not held and reported", tags_hold_pick_tag);

  // The bits of a take are cleared a cycle later, and no take falls in between.
  take_two_cycles_apart :
  assert property (tags_hold_take_q |-> !tags_hold_take &&
      tags_hold_held_q[tags_hold_take_tag_q] && tags_hold_reported_q[tags_hold_take_tag_q])
  else $error("%m: take in the cycle after a take");

  take_with_room :
  assert property (tags_hold_take |-> !tags_hold_back_valid_q || out_take)
  else $error("%m: take with the read-back register full");

  clear_finds_hold_empty :
  assert property (ctl_clear |-> tags_hold_held_q == '0 && tags_hold_reported_q == '0 &&
      !tags_hold_first_valid_q && !tags_hold_take_q && !tags_hold_back_valid_q)
  else $error("%m: controller clear with held Reads");

endmodule

// Dispatch of held Reads against the back end port. A held Read is at the
// port within BOUND counted cycles of its report, no tag goes to the back end
// while its held bit is set, and a command that is not held meets at most one
// held Read at the port between its ready cycle in S1 and its own handshake,
// none when S2 was empty then and the back end stayed ready.
module nd_tags_dispatch_chk #(
    parameter int NUM_TAGS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_clear,
    input logic ptrwalk_first_valid,
    input logic [$clog2(NUM_TAGS)-1:0] ptrwalk_first_tag,
    input logic be_cmd_valid,
    input logic be_cmd_ready,
    input logic [9:0] be_cmd_tag,
    input logic tags_rjob_valid,
    input logic tags_s1_ready,
    input logic [$clog2(NUM_TAGS)-1:0] tags_s1_tag_q,
    input logic tags_s1_to_s2,
    input logic tags_hold_to_s2,
    input logic tags_s2_valid_q,
    input logic [NUM_TAGS-1:0] held
);

  localparam int TAG_W = $clog2(NUM_TAGS);
  localparam int BOUND = 3 * NUM_TAGS + 5;
  localparam int PORT_BOUND = 4 * NUM_TAGS + 6;

  wire be_fire = be_cmd_valid && be_cmd_ready;
  wire [TAG_W-1:0] be_tag = be_cmd_tag[TAG_W-1:0];

  // S2 loads no other command while a Write in it queues its H2D job. The
  // bound of the interface counts that cycle too.
  wire port_counted = !be_cmd_valid || be_cmd_ready;
  wire counted = port_counted && !tags_rjob_valid;

  int unsigned wait_cycles[int];
  int unsigned port_cycles[int];
  int unsigned longest_wait;

  no_back_end_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) be_fire |-> !held[be_tag])
  else $error("%m: back end command for tag %0d while its held bit is set", be_tag);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_cycles.delete();
      port_cycles.delete();
      longest_wait = 0;
    end else begin
      int done[$];
      if (ctl_clear) begin
        wait_cycles.delete();
        port_cycles.delete();
      end
      foreach (wait_cycles[tag]) begin
        if (be_cmd_valid && int'(be_tag) == tag) begin
          if (wait_cycles[tag] > longest_wait) longest_wait = wait_cycles[tag];
          done.push_back(tag);
        end else begin
          assert (wait_cycles[tag] < BOUND)
          else
            $error(
                "%m: held Read on tag %0d not at the back end %0d counted cycles after its report",
                tag,
                BOUND
            );
          assert (port_cycles[tag] < PORT_BOUND)
          else
            $error(
                "%m: held Read on tag %0d not at the back end %0d port cycles after its report",
                tag,
                PORT_BOUND
            );
          if (counted) wait_cycles[tag]++;
          if (port_counted) port_cycles[tag]++;
        end
      end
      foreach (done[i]) begin
        wait_cycles.delete(done[i]);
        port_cycles.delete(done[i]);
      end
      if (ptrwalk_first_valid) begin
        wait_cycles[int'(ptrwalk_first_tag)] = 0;
        port_cycles[int'(ptrwalk_first_tag)] = 0;
      end
    end
  end

  // S2 content and the commands that wait for their handshake
  typedef struct {
    int tag;
    int held_met;
    bit quiet;
  } fresh_t;
  fresh_t fresh[$];
  logic s2_held;
  logic s1_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh.delete();
      s2_held <= 1'b0;
      s1_seen <= 1'b0;
    end else if (ctl_clear) begin
      fresh.delete();
      s2_held <= 1'b0;
      s1_seen <= 1'b0;
    end else begin
      if (tags_s1_ready && !s1_seen) begin
        fresh_t f;
        f.tag = int'(tags_s1_tag_q);
        f.held_met = 0;
        f.quiet = !tags_s2_valid_q;
        fresh.push_back(f);
      end
      s1_seen <= tags_s1_ready && !tags_s1_to_s2;
      if (!be_cmd_ready) foreach (fresh[i]) fresh[i].quiet = 1'b0;
      if (be_fire && s2_held) begin
        foreach (fresh[i]) fresh[i].held_met++;
      end else if (be_fire) begin
        assert (fresh.size() != 0 && fresh[0].tag == int'(be_tag))
        else $error("%m: back end command for tag %0d out of the order of S1", be_tag);
        if (fresh.size() != 0) begin
          assert (fresh[0].held_met <= 1)
          else
            $error(
                "%m: command on tag %0d met %0d held Reads at the back end after it was ready",
                be_tag,
                fresh[0].held_met
            );
          assert (!fresh[0].quiet || fresh[0].held_met == 0)
          else $error("%m: command on tag %0d met a held Read at an idle, ready back end", be_tag);
          void'(fresh.pop_front());
        end
      end
      if (tags_hold_to_s2) s2_held <= 1'b1;
      else if (tags_s1_to_s2) s2_held <= 1'b0;
    end
  end

  final
    if (longest_wait != 0)
      $display(
          "held Reads: longest wait %0d counted cycles from report to the back end, bound %0d",
          longest_wait,
          BOUND
      );

endmodule

// The command table has no write bypass, so no read may meet a write of its
// address in any of the three tables.
module nd_tags_record_chk #(
    parameter int NUM_TAGS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic tags_read_en,
    input logic [$clog2(NUM_TAGS)-1:0] tags_read_tag,
    input logic tags_ra_wr_en,
    input logic [$clog2(NUM_TAGS)-1:0] tags_ra_wr_addr,
    input logic tags_rb_wr_en,
    input logic [$clog2(NUM_TAGS)-1:0] tags_rb_wr_addr,
    input logic wdma_err_write,
    input logic [$clog2(NUM_TAGS)-1:0] ev_wdma_tag
);

  read_never_meets_write :
  assert property (@(posedge clk) disable iff (!rst_n) tags_read_en |->
      !(tags_ra_wr_en && tags_ra_wr_addr == tags_read_tag) &&
      !(tags_rb_wr_en && tags_rb_wr_addr == tags_read_tag) &&
      !(wdma_err_write && ev_wdma_tag == tags_read_tag))
  else $error("%m: read of tag %0d in the cycle of its table write", tags_read_tag);

endmodule

// The flags and the record sit in two parts of the join, so the checker is
// bound to the join and reaches into both.
bind nd_tags_join nd_tags_join_chk #(
    .NUM_TAGS(NUM_TAGS)
) u_nd_tags_join_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctl_clear            (ctl_clear),
    .tags_rec_valid_q     (u_record.tags_rec_valid_q),
    .tags_rec_replay_q    (u_record.tags_rec_replay_q),
    .tags_rec_due_q       (u_record.tags_rec_due_q),
    .tags_rec_late_q      (u_record.tags_rec_late_q),
    .tags_rec_tag_q       (u_record.tags_rec_tag_q),
    .tags_rec_code_q      (u_record.tags_rec_code_q),
    .tags_join_err_q      (u_finish.tags_join_err_q),
    .tags_join_err_wdma_q (u_finish.tags_join_err_wdma_q),
    .tags_join_abort_q    (u_finish.tags_join_abort_q),
    .tags_join_abort_del_q(u_finish.tags_join_abort_del_q),
    .tags_join_live_q     (u_finish.tags_join_live_q),
    .tags_new_write       (u_finish.tags_new_write),
    .new_tag              (new_tag),
    .tags_read_en         (u_record.tags_read_en),
    .tags_read_tag        (u_record.tags_read_tag),
    .list_valid           (u_event.tags_ev_list_valid_q),
    .list_tag             (u_event.tags_ev_list_tag_q),
    .list_wait_valid      (u_finish.tags_list_wait_valid_q),
    .list_wait_free       (u_finish.tags_list_wait_free),
    .list_wait_in         (u_finish.tags_list_wait_in),
    .list_wait_lost       (u_finish.tags_list_wait_lost_q),
    .list_second_valid    (u_finish.tags_list_second_valid_q),
    .list_second_free     (u_finish.tags_list_second_free),
    .list_push            (u_finish.tags_list_push)
);

bind nd_tags_hold nd_tags_hold_chk #(.NUM_TAGS(NUM_TAGS)) u_nd_tags_hold_chk (.*);

bind nd_tags_dispatch nd_tags_dispatch_chk #(
    .NUM_TAGS(NUM_TAGS)
) u_nd_tags_dispatch_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctl_clear          (ctl_clear),
    .ptrwalk_first_valid(ptrwalk_first_valid),
    .ptrwalk_first_tag  (ptrwalk_first_tag),
    .be_cmd_valid       (be_cmd_valid),
    .be_cmd_ready       (be_cmd_ready),
    .be_cmd_tag         (be_cmd_tag),
    .tags_rjob_valid    (tags_rjob_valid),
    .tags_s1_ready      (tags_s1_ready),
    .tags_s1_tag_q      (tags_s1_tag_q),
    .tags_s1_to_s2      (tags_s1_to_s2),
    .tags_hold_to_s2    (tags_hold_to_s2),
    .tags_s2_valid_q    (tags_s2_valid_q),
    .held               (u_hold.tags_hold_held_q)
);

bind nd_tags_record nd_tags_record_chk #(.NUM_TAGS(NUM_TAGS)) u_nd_tags_record_chk (.*);

// Per-function counts and barrier of nd_tags_func against a shadow of the
// events it takes: every count, the firmware count, and the old count as
// the tags and SQEs of the function that carry the old epoch outside
// firmware.
module nd_tags_func_chk #(
    parameter int NUM_TAGS = 1024,
    parameter int NUM_VF = 32,
    localparam int NUM_FUNC = NUM_VF + 1,
    localparam int CNT_W = $clog2(NUM_TAGS) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_clear,
    input logic sqfetch_cnt_inc_valid,
    input logic [5:0] sqfetch_cnt_inc_func,
    input logic [3:0] sqfetch_cnt_inc_cnt,
    input logic sqfetch_cnt_dec_valid,
    input logic [5:0] sqfetch_cnt_dec_func,
    input logic sqfetch_cnt_dec_epoch,
    input logic [3:0] sqfetch_cnt_dec_cnt,
    input logic tags_free_valid_q,
    input logic [5:0] tags_free_func_q,
    input logic tags_free_epoch_q,
    input logic tags_free_mb_q,
    input logic tags_mb_valid_q,
    input logic [5:0] tags_mb_func_q,
    input logic tags_mb_epoch_q,
    input logic [NUM_FUNC-1:0] tags_func_epoch,
    input logic [NUM_FUNC-1:0] tags_func_barrier,
    input logic [NUM_FUNC*CNT_W-1:0] tags_func_count
);

  int held[NUM_FUNC][2];
  int in_fw[NUM_FUNC];
  logic [CNT_W-1:0] old_count[NUM_FUNC];
  logic [CNT_W-1:0] fw_count[NUM_FUNC];
  logic epoch[NUM_FUNC];
  logic rearm[NUM_FUNC];

  for (genvar f = 0; f < NUM_FUNC; f++) begin : g_tap
    assign old_count[f] = g_func[f].tags_old_count_q;
    assign fw_count[f] = g_func[f].tags_fw_count_q;
    assign epoch[f] = g_func[f].tags_epoch_q;
    assign rearm[f] = g_func[f].tags_rearm_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        held[f][0] = 0;
        held[f][1] = 0;
        in_fw[f]   = 0;
      end
    end else if (ctl_clear) begin
      for (int f = 0; f < NUM_FUNC; f++) begin
        held[f][0] = 0;
        held[f][1] = 0;
        in_fw[f]   = 0;
      end
    end else begin
      // the state reached by the last edge against the shadow
      for (int f = 0; f < NUM_FUNC; f++) begin
        automatic int total = held[f][0] + held[f][1] + in_fw[f];
        if (int'(tags_func_count[f*CNT_W+:CNT_W]) != total)
          $error(
              "%m: function %0d count %0d, shadow %0d", f, tags_func_count[f*CNT_W+:CNT_W], total
          );
        if (int'(fw_count[f]) != in_fw[f])
          $error("%m: function %0d firmware count %0d, shadow %0d", f, fw_count[f], in_fw[f]);
        if (int'(old_count[f]) != held[f][!epoch[f]])
          $error(
              "%m: function %0d old count %0d, %0d held with the old epoch outside firmware",
              f,
              old_count[f],
              held[f][!epoch[f]]
          );
        if (tags_func_barrier[f] && held[f][!epoch[f]] != 0)
          $error("%m: function %0d barrier set with tags of the old epoch", f);
      end

      // this cycle's events
      if (sqfetch_cnt_inc_valid && sqfetch_cnt_inc_func < NUM_FUNC)
        held[sqfetch_cnt_inc_func][tags_func_epoch[sqfetch_cnt_inc_func]] += sqfetch_cnt_inc_cnt;
      if (sqfetch_cnt_dec_valid && sqfetch_cnt_dec_func < NUM_FUNC)
        held[sqfetch_cnt_dec_func][sqfetch_cnt_dec_epoch] -= sqfetch_cnt_dec_cnt;
      if (tags_mb_valid_q && tags_mb_func_q < NUM_FUNC) begin
        held[tags_mb_func_q][tags_mb_epoch_q] -= 1;
        in_fw[tags_mb_func_q] += 1;
      end
      if (tags_free_valid_q && tags_free_func_q < NUM_FUNC) begin
        if (tags_free_mb_q) in_fw[tags_free_func_q] -= 1;
        else held[tags_free_func_q][tags_free_epoch_q] -= 1;
      end
    end
  end

endmodule

bind nd_tags_func nd_tags_func_chk #(
    .NUM_TAGS(NUM_TAGS),
    .NUM_VF  (NUM_VF)
) u_nd_tags_func_chk (.*);
