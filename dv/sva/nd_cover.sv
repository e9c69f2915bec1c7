// Cover points of the test plan, bound into the units

// a signal renamed in the RTL must stop the build, not become a new net
`default_nettype none

// completion engine
module nd_cq_cover (
    input logic clk,
    input logic rst_n,
    input logic post,
    input logic park,
    input logic replay,
    input logic phase,
    input logic phase_next,
    input logic head_doorbell
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_cq_wrap_phase :
  cover property (post && phase_next != phase);
  c_cq_park :
  cover property (park);
  c_cq_replay_post :
  cover property (post && replay);
  c_cq_park_head_doorbell :
  cover property (park && head_doorbell);
endmodule

bind nd_cq nd_cq_cover u_nd_cq_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .post         (cq_post_c2),
    .park         (cq_park_c2),
    .replay       (cq_replay_c2),
    .phase        (cq_phase_c2),
    .phase_next   (cq_phase_next_c2),
    .head_doorbell(cq_db_hit_c2)
);

// arbiter grants
module nd_sqarb_cover (
    input logic clk,
    input logic rst_n,
    input logic grant,
    input logic [3:0] burst,
    input logic [1:0] credit_class,
    input logic round_start,
    input logic [2:0] candidates,
    input logic [2:0] in_flight,
    input logic [2:0] refund,
    input logic [2:0] weighted_take,
    input logic take,
    input logic round_end,
    input logic fresh_round,
    input logic vf_debt_take,
    input logic admin_yields
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_sqarb_burst_8 :
  cover property (grant && burst == 4'd8);
  c_sqarb_burst_1 :
  cover property (grant && burst == 4'd1);
  c_sqarb_urgent_grant :
  cover property (grant && credit_class == 2'd1);
  c_sqarb_round_start_in_flight :
  cover property (round_start && |(in_flight & ~candidates));
  c_sqarb_refund_at_grant :
  cover property (|(refund & weighted_take));
  c_sqarb_round_end :
  cover property (take && round_end && !fresh_round);
  c_sqarb_fresh_round :
  cover property (take && round_end && fresh_round);
  c_sqarb_vf_debt :
  cover property (vf_debt_take);
  c_sqarb_admin_yields_to_urgent :
  cover property (take && admin_yields);
endmodule

bind nd_sqarb nd_sqarb_cover u_nd_sqarb_cover (
    .clk(clk),
    .rst_n(rst_n),
    .grant(sqarb_gnt_valid),
    .burst(sqarb_gnt_burst),
    .credit_class(sqarb_gnt_cls),
    .round_start(wrr_start),
    .candidates(wrr_cand),
    .in_flight(wrr_busy_q),
    .refund(wrr_refund_q),
    .weighted_take(wrr_take),
    .take(take),
    .round_end(round_end),
    .fresh_round(fresh_round),
    .vf_debt_take(vf_debt_take),
    .admin_yields(cand_valid_q[4] && credit_adm && admin_last_q && ok_urgent)
);

// fetch bursts cut to the quota room
module nd_sqfetch_room_cover (
    input logic clk,
    input logic rst_n,
    input logic sized,
    input logic [3:0] ring,
    input logic [3:0] room
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_sqfetch_room_cut :
  cover property (sized && room != 0 && room < ring);
  c_sqfetch_room_zero :
  cover property (sized && room == 0 && ring != 0);
endmodule

bind nd_sqfetch nd_sqfetch_room_cover u_nd_sqfetch_room_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .sized(sz_valid_q),
    .ring (sz_ring),
    .room (sz_room_sat)
);

// write data responses and function stops
module nd_wdma_cover (
    input logic clk,
    input logic rst_n,
    input logic bvalid,
    input logic [1:0] bresp,
    input logic [63:0] stop,
    input logic go_write,
    input logic go_drop,
    input logic cut_close,
    input logic cut_done,
    input logic [5:0] func
);
  logic [63:0] stop_q;
  always_ff @(posedge clk) stop_q <= stop;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_wdma_slverr :
  cover property (bvalid && bresp == 2'b10);
  c_wdma_stop_with_write :
  cover property (go_write && stop[func] && !stop_q[func]);
  c_wdma_stop_drops :
  cover property (go_drop && stop[func]);
  c_wdma_stop_closes_burst :
  cover property (cut_close && cut_done && stop[func]);
  c_wdma_stops_together :
  cover property ($countones(stop & ~stop_q) > 1);
endmodule

bind nd_wdma nd_wdma_cover u_nd_wdma_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .bvalid   (wdma_bvalid),
    .bresp    (wdma_bresp),
    .stop     (64'(ctl_func_stop)),
    .go_write (u_pack.go_write),
    .go_drop  (u_pack.go_drop),
    .cut_close(u_pack.cut_close),
    .cut_done (u_pack.cut_done),
    .func     (u_pack.sg_func_q)
);

// aborts
module nd_tags_cover (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic idle,
    input logic abort_all,
    input logic abort_one
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_tags_abort_all :
  cover property (abort_all);
  c_tags_clear_in_use :
  cover property (clear && !idle);
  c_tags_abort_command :
  cover property (abort_one);
endmodule

bind nd_tags nd_tags_cover u_nd_tags_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (ctl_clear),
    .idle     (tags_idle),
    .abort_all(ctl_abort_all),
    .abort_one(regs_abort_valid)
);

// function counts and barriers
module nd_tags_func_cover #(
    parameter int NUM_VF = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_VF:0] tags_func_room_io,
    input logic [NUM_VF:0] tags_func_room_admin,
    input logic [NUM_VF:0] tags_func_barrier,
    input logic tags_barrier_valid_q,
    input logic [5:0] tags_barrier_func_q,
    input logic tags_free_valid_q,
    input logic [5:0] tags_free_func_q,
    input logic tags_mb_valid_q,
    input logic [5:0] tags_mb_func_q,
    input logic sqfetch_cnt_inc_valid,
    input logic [5:0] sqfetch_cnt_inc_func
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_tags_admin_room_only :
  cover property (|(tags_func_room_admin & ~tags_func_room_io));
  c_tags_write_meets_free :
  cover property (tags_barrier_valid_q && tags_free_valid_q &&
                  tags_free_func_q == tags_barrier_func_q);
  c_tags_write_meets_mailbox :
  cover property (tags_barrier_valid_q && tags_mb_valid_q && tags_mb_func_q == tags_barrier_func_q);
  c_tags_write_meets_fetch :
  cover property (tags_barrier_valid_q && sqfetch_cnt_inc_valid &&
                  sqfetch_cnt_inc_func == tags_barrier_func_q);
  c_tags_barrier_waits :
  cover property (tags_barrier_valid_q ##3 !tags_func_barrier[tags_barrier_func_q] [* 20]);
endmodule

bind nd_tags_func nd_tags_func_cover #(.NUM_VF(NUM_VF)) u_nd_tags_func_cover (.*);

// read data responses and function stops
// SQEs of stopped functions dropped at decode
module nd_tags_stop_cover (
    input logic clk,
    input logic rst_n,
    input logic tags_sqe_take,
    input logic tags_stop_q,
    input logic tags_s1_valid_q,
    input logic tags_s1_drop_q,
    input logic tags_s1_written_q,
    input logic cq_free_valid
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_tags_stop_drop :
  cover property (tags_sqe_take && tags_stop_q);
  c_tags_stop_drop_waits :
  cover property (tags_s1_valid_q && tags_s1_drop_q && tags_s1_written_q && cq_free_valid);
  c_tags_stop_rise_at_take :
  cover property (tags_sqe_take && !tags_stop_q ##1 tags_stop_q);
endmodule

bind nd_tags_dispatch nd_tags_stop_cover u_nd_tags_stop_cover (.*);

// read data responses
module nd_rdma_cover (
    input logic clk,
    input logic rst_n,
    input logic rvalid,
    input logic [1:0] rresp,
    input logic [63:0] stop,
    input logic fire_read,
    input logic fire_stop,
    input logic [5:0] func,
    input logic h2d_cut
);
  logic [63:0] stop_q;
  always_ff @(posedge clk) stop_q <= stop;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_rdma_slverr :
  cover property (rvalid && rresp == 2'b10);
  c_rdma_stop_with_read :
  cover property (fire_read && stop[func] && !stop_q[func]);
  c_rdma_stop_ends_job :
  cover property (fire_stop && stop_q[func]);
  c_rdma_stops_together :
  cover property ($countones(stop & ~stop_q) > 1);
  c_rdma_stop_cut :
  cover property (h2d_cut && stop != 0);
endmodule

bind nd_rdma nd_rdma_cover u_nd_rdma_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .rvalid   (rdma_rvalid),
    .rresp    (rd_rresp),
    .stop     (64'(ctl_func_stop)),
    .fire_read(u_issue.fire_read),
    .fire_stop(u_issue.fire_stop),
    .func     (u_issue.sg_func_q),
    .h2d_cut  (h2d_tvalid && h2d_tready && h2d_tuser)
);

// reads of stopped functions ended without the bus
module nd_ptrwalk_stop_cover (
    input logic clk,
    input logic rst_n,
    input logic drop_found,
    input logic ahead_drop,
    input logic ar_load,
    input logic [31:0] stop_q,
    input logic [4:0] pick_id,
    input logic [31:0] first_q,
    input logic [4:0] drop_id
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_walk_stop_read_ended :
  cover property (drop_found);
  c_walk_stop_first_line :
  cover property (drop_found && first_q[drop_id]);
  c_walk_stop_prefetch_read :
  cover property (ahead_drop);
  c_walk_stop_read_at_rise :
  cover property (ar_load ##1 stop_q[$past(pick_id)]);
endmodule

bind nd_ptrwalk_fetch nd_ptrwalk_stop_cover u_nd_ptrwalk_stop_cover (.*);

// segments the walker hands to the movers
module nd_ptrwalk_cover (
    input logic clk,
    input logic rst_n,
    input logic read_take,
    input logic read_bucket,
    input logic read_err,
    input logic [7:0] read_status,
    input logic write_take,
    input logic write_bucket,
    input logic write_err,
    input logic [7:0] write_status
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire read_fail = read_take && read_err;
  wire write_fail = write_take && write_err;

  c_walk_bucket_read :
  cover property (read_take && read_bucket);
  c_walk_bucket_write :
  cover property (write_take && write_bucket);
  c_walk_data_xfer_err :
  cover property (read_fail && read_status == 8'h04 || write_fail && write_status == 8'h04);
  c_walk_sgl_num_desc :
  cover property (read_fail && read_status == 8'h0E || write_fail && write_status == 8'h0E);
  c_walk_sgl_data_len :
  cover property (read_fail && read_status == 8'h0F || write_fail && write_status == 8'h0F);
  c_walk_sgl_type :
  cover property (read_fail && read_status == 8'h11 || write_fail && write_status == 8'h11);
  c_walk_prp_offset :
  cover property (read_fail && read_status == 8'h13 || write_fail && write_status == 8'h13);
endmodule

bind nd_ptrwalk nd_ptrwalk_cover u_nd_ptrwalk_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .read_take   (rdma_seg_rsp_valid && rdma_seg_rsp_ready),
    .read_bucket (rdma_seg_rsp_bucket),
    .read_err    (rdma_seg_rsp_err),
    .read_status (rdma_seg_rsp_sc),
    .write_take  (wdma_seg_rsp_valid && wdma_seg_rsp_ready),
    .write_bucket(wdma_seg_rsp_bucket),
    .write_err   (wdma_seg_rsp_err),
    .write_status(wdma_seg_rsp_sc)
);

// interrupts
module nd_irq_cover #(
    parameter int NUM_Q = 129
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_Q-1:0] pending,
    input logic [NUM_Q-1:0] mask,
    input logic message
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // a pending bit whose mask has just cleared, and a message soon after. The
  // pending output shows only masked vectors, so the bit is taken a cycle back.
  c_irq_pending_unmask :
  cover property (|($past(pending) & ~mask) ##[1:16] message);
endmodule

bind nd_irq nd_irq_cover #(
    .NUM_Q(NUM_Q)
) u_nd_irq_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .pending(irq_pba),
    .mask   (regs_msix_mask),
    .message(irq_awvalid)
);

// list walks
module nd_ptrwalk_pipe_cover (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic sgl,
    input logic chain
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_walk_prp_chain :
  cover property (valid && !sgl && chain);
  c_walk_sgl_chain :
  cover property (valid && sgl && chain);
endmodule

bind nd_ptrwalk_pipe nd_ptrwalk_pipe_cover u_nd_ptrwalk_pipe_cover (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(valid_w3),
    .sgl  (u_size.sgl_w3),
    .chain(u_size.cand_chain_w3)
);

// first list lines of held Reads
module nd_ptrwalk_first_cover #(
    parameter int NUM_TAGS = 1024,
    localparam int TAG_W = $clog2(NUM_TAGS),
    localparam int GROUP = (NUM_TAGS > 32) ? 32 : NUM_TAGS
) (
    input logic clk,
    input logic rst_n,
    input logic report_on_error,
    input logic hold_qword7,
    input logic [4:0] first_ids,
    input logic pick_take,
    input logic [TAG_W-1:0] pick_tag,
    input logic [NUM_TAGS-1:0] pending,
    input logic late_take
);
  // last tag taken in each group, so a take at or below it wrapped the
  // group's pointer
  int last_bit[NUM_TAGS/GROUP];
  bit taken_once[NUM_TAGS/GROUP];
  wire [31:0] pick_group = pick_tag / GROUP;
  wire [31:0] pick_bit = pick_tag % GROUP;

  always @(posedge clk) begin
    if (pick_take) begin
      last_bit[pick_group]   <= pick_bit;
      taken_once[pick_group] <= 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_walk_first_on_error :
  cover property (report_on_error);
  c_walk_first_qword7 :
  cover property (hold_qword7);
  c_walk_first_ids_cap :
  cover property (first_ids == 5'd16);
  c_walk_first_pick_wrap :
  cover property (pick_take && taken_once[pick_group] && pick_bit <= last_bit[pick_group]);
  c_walk_first_many_pending :
  cover property ($countones(pending) > 32);
  c_walk_first_late :
  cover property (late_take);
endmodule

bind nd_ptrwalk nd_ptrwalk_first_cover #(
    .NUM_TAGS(NUM_TAGS)
) u_nd_ptrwalk_first_cover (
    .clk(clk),
    .rst_n(rst_n),
    .report_on_error(u_pipe.valid_w2 && u_pipe.u_decide.first_done_w2 && u_pipe.err_w2),
    .hold_qword7(tags_pwl_valid && tags_pwl_ready && tags_pwl_hold && tags_pwl_dptr[5:3] == 3'd7),
    .first_ids(u_fetch.first_count_q),
    .pick_take(u_first.pick_take),
    .pick_tag(u_first.pick_tag),
    .pending(u_first.pend_q),
    .late_take(u_fetch.first_take && u_fetch.first_late && !u_fetch.first_turn_q)
);

// submission bursts
module nd_sqfetch_cover (
    input logic clk,
    input logic rst_n,
    input logic sized,
    input logic [15:0] size,
    input logic [15:0] tail,
    input logic [15:0] fhead,
    input logic [3:0] fetch,
    input logic rvalid,
    input logic [1:0] rresp
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire wrapped = tail < fhead;
  wire [16:0] to_wrap = {1'b0, size} + 17'd1 - {1'b0, fhead};
  wire [16:0] present = wrapped ? to_wrap + {1'b0, tail} : {1'b0, tail} - {1'b0, fhead};

  // the burst ends at the last slot and entries wait after the wrap
  c_sqfetch_wrap_split :
  cover property (sized && wrapped && tail != 16'd0 && {13'd0, fetch} == to_wrap);
  c_sqfetch_burst_cap :
  cover property (sized && fetch == 4'd8 && present > 17'd8);
  c_sqfetch_slverr :
  cover property (rvalid && rresp == 2'b10);
endmodule

bind nd_sqfetch nd_sqfetch_cover u_nd_sqfetch_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .sized (sz_valid_q && sz_ctx_valid_q),
    .size  (sz_size_q),
    .tail  (sz_tail_q),
    .fhead (sz_fhead_q),
    .fetch (sz_fetch),
    .rvalid(sqfetch_rvalid),
    .rresp (rd_rresp)
);

// function stop in the arbiter and the fetch
module nd_sqarb_stop_cover (
    input logic clk,
    input logic rst_n,
    input logic stopped_work,
    input logic stopped_candidate,
    input logic busy_fall
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_sqarb_stop_rung_sq :
  cover property (stopped_work);
  c_sqarb_stop_candidate_passed :
  cover property (stopped_candidate);
  c_sqarb_stop_busy_fall :
  cover property (busy_fall);
endmodule

bind nd_sqarb nd_sqarb_stop_cover u_nd_sqarb_stop_cover (
    .clk(clk),
    .rst_n(rst_n),
    .stopped_work(|(qctx_sq_work & stop_sq_q)),
    .stopped_candidate(|((cand_onehot[4] | cand_onehot[5] | cand_onehot[6]) & stop_sq_q)),
    .busy_fall(|(sqarb_func_busy & ~func_busy_d & ctl_func_stop))
);

module nd_sqfetch_stop_cover (
    input logic clk,
    input logic rst_n,
    input logic f2_retired,
    input logic ar_dropped,
    input logic read_dropped
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_sqfetch_stop_f2 :
  cover property (f2_retired);
  c_sqfetch_stop_queued_ar :
  cover property (ar_dropped);
  c_sqfetch_stop_read_dropped :
  cover property (read_dropped);
endmodule

bind nd_sqfetch nd_sqfetch_stop_cover u_nd_sqfetch_stop_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .f2_retired  (f2_valid_q && f2_stop_q && f2_fetch_q != 4'd0),
    .ar_dropped  (ar_queue_valid && ar_hide),
    .read_dropped(head_err && head_stopped)
);

// tag credits
module nd_sqarb_credit_cover (
    input logic clk,
    input logic rst_n,
    input logic wrr,
    input logic pool_empty,
    input logic admin_reserve_used,
    input logic urgent_reserve_used
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_sqarb_pool_empty_reserves :
  cover property (wrr && pool_empty && admin_reserve_used && urgent_reserve_used);
endmodule

bind nd_sqarb nd_sqarb_credit_cover u_nd_sqarb_credit_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .wrr                (wrr_mode),
    .pool_empty         (tag_free == 0),
    .admin_reserve_used (tag_adm_rsv == 0),
    .urgent_reserve_used(tag_urg_rsv == 0)
);

// the state an abort mark finds a command in
module nd_tags_join_cover #(
    parameter int NUM_TAGS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic new_write,
    input logic new_mark,
    input logic mark_valid,
    input logic [$clog2(NUM_TAGS)-1:0] mark_tag,
    input logic [NUM_TAGS-1:0] live,
    input logic [NUM_TAGS-1:0] wait_be,
    input logic [NUM_TAGS-1:0] wait_mover,
    input logic [NUM_TAGS-1:0] wait_post,
    input logic [NUM_TAGS-1:0] xfer
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire waiting = wait_be[mark_tag] || wait_mover[mark_tag] || wait_post[mark_tag] || xfer[mark_tag];

  c_tags_abort_on_entry :
  cover property (new_write && new_mark);
  c_tags_abort_data_moving :
  cover property (mark_valid && live[mark_tag] && wait_mover[mark_tag]);
  c_tags_abort_backend_only :
  cover property (mark_valid && live[mark_tag] && wait_be[mark_tag] && !wait_mover[mark_tag]);
  c_tags_abort_firmware_held :
  cover property (mark_valid && live[mark_tag] && wait_post[mark_tag]);
  c_tags_abort_firmware_transfer :
  cover property (mark_valid && live[mark_tag] && xfer[mark_tag]);
  c_tags_abort_completing :
  cover property (mark_valid && live[mark_tag] && !waiting);
endmodule

bind nd_tags_finish nd_tags_join_cover #(
    .NUM_TAGS(NUM_TAGS)
) u_nd_tags_join_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .new_write (tags_new_write),
    .new_mark  (new_mark),
    .mark_valid(mark_valid),
    .mark_tag  (mark_tag),
    .live      (tags_join_live_q),
    .wait_be   (tags_join_wait_be_q),
    .wait_mover(tags_join_wait_mover_q),
    .wait_post (tags_join_wait_post_q),
    .xfer      (tags_join_xfer_h2d_q | tags_join_xfer_d2h_q)
);

// held SGL Reads
module nd_tags_hold_cover #(
    parameter int NUM_TAGS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_TAGS-1:0] held,
    input logic report_at_park,
    input logic take,
    input logic [$clog2(NUM_TAGS)-1:0] take_tag,
    input logic contest,
    input logic report_of_aborted
);
  localparam int GROUP = (NUM_TAGS > 32) ? 32 : NUM_TAGS;

  // a take below the last take of its group, after the pointer wrapped
  int   last_bit[NUM_TAGS/GROUP];
  logic wrap;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (last_bit[g]) last_bit[g] = -1;
      wrap <= 1'b0;
    end else begin
      wrap <= take && int'(take_tag % GROUP) < last_bit[take_tag/GROUP];
      if (take) last_bit[take_tag/GROUP] = int'(take_tag % GROUP);
    end
  end

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_tags_hold_all_but_one :
  cover property ($countones(held) >= NUM_TAGS - 1);
  c_tags_hold_report_at_park :
  cover property (report_at_park);
  c_tags_hold_pointer_wrap :
  cover property (wrap);
  c_tags_hold_turn :
  cover property (contest);
  c_tags_hold_aborted :
  cover property (report_of_aborted);
endmodule

bind nd_tags nd_tags_hold_cover #(
    .NUM_TAGS(NUM_TAGS)
) u_nd_tags_hold_cover (
    .clk(clk),
    .rst_n(rst_n),
    .held(u_dispatch.u_hold.tags_hold_held_q),
    .report_at_park   (u_dispatch.tags_s1_park && ptrwalk_first_valid &&
                       ptrwalk_first_tag == u_dispatch.tags_s1_tag_q),
    .take(u_dispatch.u_hold.tags_hold_take),
    .take_tag(u_dispatch.u_hold.tags_hold_pick_tag),
    .contest(u_dispatch.tags_contest),
    .report_of_aborted(ptrwalk_first_valid && tags_abort_vec[ptrwalk_first_tag])
);

// list fetch responses
module nd_ptrwalk_list_cover (
    input logic clk,
    input logic rst_n,
    input logic rvalid,
    input logic [1:0] rresp
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_walk_list_slverr :
  cover property (rvalid && rresp == 2'b10);
endmodule

bind nd_ptrwalk nd_ptrwalk_list_cover u_nd_ptrwalk_list_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .rvalid(ptrwalk_rvalid),
    .rresp (rd_rresp)
);

// refused refills tried again
module nd_ptrwalk_refill_cover #(
    parameter int NUM_TAGS = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic retry_w4,
    input logic fetch_w4,
    input logic refused_w4,
    input logic abort_clear,
    input logic [NUM_TAGS-1:0] pending,
    input logic write_valid,
    input logic write_set,
    input logic retry_full,
    input logic retry_busy,
    input logic first_take
);
  // a bit set, a write that sets one, the retry register or a retry in w1 to w4
  wire refused_waiting = |pending || (write_valid && write_set) || retry_full || retry_busy;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_walk_refill_retry_fetch :
  cover property (retry_w4 && fetch_w4);
  c_walk_refill_retry_refused :
  cover property (retry_w4 && refused_w4);
  c_walk_refill_abort_clear :
  cover property (abort_clear);
  c_walk_refill_first_turn :
  cover property (first_take && refused_waiting);
endmodule

bind nd_ptrwalk nd_ptrwalk_refill_cover #(
    .NUM_TAGS(NUM_TAGS)
) u_nd_ptrwalk_refill_cover (
    .clk(clk),
    .rst_n(rst_n),
    .retry_w4(retry_done),
    .fetch_w4(u_pipe.fetch_w4),
    .refused_w4(refill_refused),
    .abort_clear(|(u_refill.pending_q & tags_abort_vec)),
    .pending(u_refill.pending_q),
    .write_valid(u_refill.write_valid_q),
    .write_set(u_refill.write_set_q),
    .retry_full(u_refill.cand_valid_q),
    .retry_busy (|(busy_valid & {u_pipe.type_w4 == OP_RETRY, u_pipe.type_w3 == OP_RETRY,
        u_pipe.type_w2 == OP_RETRY, u_pipe.type_w1 == OP_RETRY})),
    .first_take(first_issue_take)
);

// CQE write responses
module nd_cq_resp_cover (
    input logic clk,
    input logic rst_n,
    input logic bvalid,
    input logic [1:0] bresp
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_cq_slverr :
  cover property (bvalid && bresp == 2'b10);
endmodule

bind nd_cq nd_cq_resp_cover u_nd_cq_resp_cover (
    .clk   (clk),
    .rst_n (rst_n),
    .bvalid(cq_bvalid),
    .bresp (cq_bresp)
);

// coalescing and MSI-X write responses
module nd_irq_coal_cover (
    input logic clk,
    input logic rst_n,
    input logic event_fire,
    input logic coalesced,
    input logic at_threshold,
    input logic timer_expired,
    input logic bvalid,
    input logic [1:0] bresp
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_irq_coal_threshold :
  cover property (event_fire && coalesced && at_threshold);
  c_irq_coal_timer :
  cover property (timer_expired);
  c_irq_slverr :
  cover property (bvalid && bresp == 2'b10);
endmodule

bind nd_irq nd_irq_coal_cover u_nd_irq_coal_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .event_fire   (irq_fire_ev),
    .coalesced    (irq_ev_coal),
    .at_threshold (irq_ev_at_thr),
    .timer_expired(irq_sw_expire),
    .bvalid       (irq_bvalid),
    .bresp        (irq_bresp)
);

// firmware event queue
module nd_regs_evq_cover (
    input logic clk,
    input logic rst_n,
    input logic overflow
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_regs_event_overflow :
  cover property ($rose(overflow));
endmodule

bind nd_regs_evq nd_regs_evq_cover u_nd_regs_evq_cover (
    .clk     (clk),
    .rst_n   (rst_n),
    .overflow(evq_ovf)
);

// shutdown
module nd_ctl_cover (
    input logic clk,
    input logic rst_n,
    input logic [1:0] shst,
    input logic tags_idle,
    input logic tags_hw_idle
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // shutdown complete while firmware still holds a command
  c_ctl_shutdown_fw_tag :
  cover property (shst == 2'b10 && tags_hw_idle && !tags_idle);
endmodule

bind nd_ctl nd_ctl_cover u_nd_ctl_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .shst        (ctl_csts_shst),
    .tags_idle   (tags_idle),
    .tags_hw_idle(tags_hw_idle)
);

// host transactions and commands of virtual functions, at the ports of nd_top
module nd_top_func_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        bar_awvalid,
    input logic        bar_awready,
    input logic [13:0] bar_awaddr,
    input logic [ 5:0] bar_awuser,
    input logic        host_arvalid,
    input logic        host_arready,
    input logic [ 7:0] host_arid,
    input logic [ 5:0] host_aruser,
    input logic        host_awvalid,
    input logic        host_awready,
    input logic [ 7:0] host_awid,
    input logic [ 5:0] host_awuser,
    input logic        be_cmd_valid,
    input logic        be_cmd_ready,
    input logic [ 5:0] be_cmd_func
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // a doorbell of a VF
  c_top_vf_doorbell :
  cover property (bar_awvalid && bar_awready && bar_awuser != 0 && bar_awaddr[13:12] == 2'd1);

  // SQE fetch, list fetch and data read of a VF
  c_top_vf_sqe_fetch :
  cover property (host_arvalid && host_arready && host_aruser != 0 && host_arid[7:6] == 2'd0);
  c_top_vf_list_fetch :
  cover property (host_arvalid && host_arready && host_aruser != 0 && host_arid[7:6] == 2'd1);
  c_top_vf_data_read :
  cover property (host_arvalid && host_arready && host_aruser != 0 && host_arid[7:6] == 2'd2);

  // MSI-X, CQE and data write of a VF
  c_top_vf_msix :
  cover property (host_awvalid && host_awready && host_awuser != 0 && host_awid == 8'h01);
  c_top_vf_cqe :
  cover property (host_awvalid && host_awready && host_awuser != 0 && host_awid == 8'h02);
  c_top_vf_data_write :
  cover property (host_awvalid && host_awready && host_awuser != 0 && host_awid == 8'h03);

  // a back end command of a VF
  c_top_vf_command :
  cover property (be_cmd_valid && be_cmd_ready && be_cmd_func != 0);
endmodule

bind nd_top nd_top_func_cover u_nd_top_func_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .bar_awvalid (bar_awvalid),
    .bar_awready (bar_awready),
    .bar_awaddr  (bar_awaddr),
    .bar_awuser  (bar_awuser),
    .host_arvalid(host_arvalid),
    .host_arready(host_arready),
    .host_arid   (host_arid),
    .host_aruser (host_aruser),
    .host_awvalid(host_awvalid),
    .host_awready(host_awready),
    .host_awid   (host_awid),
    .host_awuser (host_awuser),
    .be_cmd_valid(be_cmd_valid),
    .be_cmd_ready(be_cmd_ready),
    .be_cmd_func (be_cmd_func)
);

// functions in nd_regs
module nd_regs_func_cover (
    input logic clk,
    input logic rst_n,
    input logic move,
    input logic refused,
    input logic barrier_rise,
    input logic vf_commit
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_regs_vector_move :
  cover property (move);
  c_regs_move_refused_bound :
  cover property (refused);
  c_regs_barrier_rise :
  cover property (barrier_rise);
  c_regs_vf_doorbell_commit :
  cover property (vf_commit);
endmodule

bind nd_regs nd_regs_func_cover u_nd_regs_func_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .move        (|u_func.func_vec_move),
    .refused     (u_func.func_vw_valid_q && u_func.func_vw_bound),
    .barrier_rise(u_func.func_bar_rise),
    .vf_commit   ((regs_db_sq_wr || regs_db_cq_wr) && u_db.db_func_c != 0)
);

// VF enables
module nd_ctl_vf_cover (
    input logic clk,
    input logic rst_n,
    input logic load,
    input logic fail,
    input logic abort,
    input logic rise_ready,
    input logic drain_end,
    input logic pending
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_ctl_vf_load :
  cover property (load);
  c_ctl_vf_fail :
  cover property (fail);
  c_ctl_vf_rise_while_ready :
  cover property (rise_ready);
  c_ctl_vf_pending_at_drain_end :
  cover property (drain_end && pending);
  c_ctl_vf_check_in_drain :
  cover property (abort);
endmodule

bind nd_ctl nd_ctl_vf_cover u_nd_ctl_vf_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (vs_load),
    .fail      (vs_fail),
    .abort     (vs_abort),
    .rise_ready(|(vf_rise & vf_rdy_q)),
    .drain_end (ctl_drain_end),
    .pending   (|vf_pend_q)
);

// function reset of the VFs
module nd_ctl_func_cover (
    input logic clk,
    input logic rst_n,
    input logic level,
    input logic flr,
    input logic firmware,
    input logic merge,
    input logic keep,
    input logic kept_start,
    input logic waiting_several,
    input logic pick_of_several,
    input logic enable_held,
    input logic delete_held,
    input logic cfs_set
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_ctl_fr_level :
  cover property (level);
  c_ctl_fr_flr :
  cover property (flr);
  c_ctl_fr_firmware :
  cover property (firmware);
  c_ctl_fr_merge :
  cover property (merge);
  c_ctl_fr_keep :
  cover property (keep);
  c_ctl_fr_kept_start :
  cover property (kept_start);
  c_ctl_fr_waiting_several :
  cover property (waiting_several);
  c_ctl_fr_pick_of_several :
  cover property (pick_of_several);
  c_ctl_fr_enable_held :
  cover property (enable_held);
  c_ctl_fr_delete_held :
  cover property (delete_held);
  c_ctl_fr_cfs_set :
  cover property (cfs_set);
endmodule

bind nd_ctl_func nd_ctl_func_cover u_nd_ctl_func_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .level          (|seen_level),
    .flr            (|seen_flr),
    .firmware       (|seen_fw),
    .merge          (|(fr_merge & fr_taken)),
    .keep           (|(fr_keep & fr_taken)),
    .kept_start     (|(fr_start & fr_kept)),
    .waiting_several($countones(fr_stop_q & ~fr_ready_q) > 1),
    .pick_of_several(pick_found && $countones(pick_req) > 1),
    .enable_held    (|(fr_en_busy & fr_stop_q)),
    .delete_held    (|(del_func & fr_stop_q)),
    .cfs_set        (|fr_cfs_set)
);

// queue owners and the VF admin pair load
module nd_qctx_owner_cover (
    input logic clk,
    input logic rst_n,
    input logic lookup_other,
    input logic load_meets_create,
    input logic hold_full
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_qctx_doorbell_other_owner :
  cover property (lookup_other);
  c_qctx_vf_load_meets_create :
  cover property (load_meets_create);
  c_qctx_create_hold_two :
  cover property (hold_full);
endmodule

bind nd_qctx nd_qctx_owner_cover u_nd_qctx_owner_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .lookup_other     (db_exists_q && db_owner != db_func_q),
    .load_meets_create(u_create.vf_busy && u_create.stage_valid_q),
    .hold_full        (u_create.hold_valid_q == 2'b11)
);

// function reset: completion engine, interrupts and queue context
module nd_cq_stop_cover (
    input logic clk,
    input logic rst_n,
    input logic drop_c2,
    input logic stop_c2,
    input logic discard,
    input logic drop_c3,
    input logic aw_shown_stopped,
    input logic stop_replay,
    input logic busy_two
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_cq_stop_free_c2 :
  cover property (drop_c2 && stop_c2 && !discard);
  c_cq_stop_free_c3 :
  cover property (drop_c3);
  c_cq_stop_aw_shown :
  cover property (aw_shown_stopped);
  c_cq_stop_replay :
  cover property (stop_replay);
  c_cq_func_busy_two :
  cover property (busy_two);
endmodule

bind nd_cq nd_cq_stop_cover u_nd_cq_stop_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .drop_c2         (cq_drop_c2),
    .stop_c2         (cq_stop_c2),
    .discard         (ctl_discard),
    .drop_c3         (cq_drop_c3),
    .aw_shown_stopped(cq_awvalid && cq_stop_c3 && cq_shown_c3),
    .stop_replay     (cq_rpl_valid && cq_rpl_ready && |(u_hold.hold_rq_excl & cq_owner_stop)),
    .busy_two        ($countones(cq_func_busy) >= 2)
);

module nd_irq_func_cover (
    input logic clk,
    input logic rst_n,
    input logic answer_dropped,
    input logic busy_two
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_irq_func_answer_dropped :
  cover property (answer_dropped);
  c_irq_func_busy_two :
  cover property (busy_two);
endmodule

bind nd_irq nd_irq_func_cover u_nd_irq_func_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .answer_dropped(irq_rd_pend && irq_msg_drop && !irq_msg_valid),
    .busy_two      ($countones(irq_func_busy) >= 2)
);

module nd_qctx_clear_cover (
    input logic clk,
    input logic rst_n,
    input logic lone_cq,
    input logic meets_create,
    input logic unbind
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_qctx_clear_lone_cq :
  cover property (lone_cq);
  c_qctx_clear_meets_create :
  cover property (meets_create);
  c_qctx_clear_unbind :
  cover property (unbind);
endmodule

bind nd_qctx nd_qctx_clear_cover u_nd_qctx_clear_cover (
    .clk         (clk),
    .rst_n       (rst_n),
    .lone_cq     (|(cq_func_hit & cq_valid_q & ~sq_valid_q)),
    .meets_create(ctl_func_clear_valid && create_valid),
    .unbind      (ctl_func_clear_valid && |(bound_clr & qctx_vec_bound))
);

// function reset in the register unit
module nd_regs_reset_cover (
    input logic clk,
    input logic rst_n,
    input logic db_stop_drop,
    input logic db_commit_stop_rise,
    input logic take_meets_clear,
    input logic reset_rejected,
    input logic reset_request,
    input logic flr_write_drop,
    input logic clear_flr,
    input logic clear_regs,
    input logic clear_offline
);
  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n); c_regs_db_stopped :
  cover property (db_stop_drop);
  c_regs_db_commit_at_stop :
  cover property (db_commit_stop_rise);
  c_regs_rst_take_meets_clear :
  cover property (take_meets_clear);
  c_regs_func_reset_rejected :
  cover property (reset_rejected);
  c_regs_func_reset_request :
  cover property (reset_request);
  c_regs_flr_write_dropped :
  cover property (flr_write_drop);
  c_regs_clear_flr :
  cover property (clear_flr);
  c_regs_clear_regs :
  cover property (clear_regs);
  c_regs_clear_offline :
  cover property (clear_offline);
endmodule

bind nd_regs nd_regs_reset_cover u_nd_regs_reset_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .db_stop_drop       (u_db.db_valid_c && u_db.db_stop_c),
    .db_commit_stop_rise((regs_db_sq_wr || regs_db_cq_wr) && func_stop[u_db.db_func_c]),
    .take_meets_clear   (|(u_func.func_rst_take & u_func.func_rst_clr)),
    .reset_rejected     (u_func.func_reset_bad),
    .reset_request      (regs_func_rst_valid),
    .flr_write_drop     (u_bar.bar_wr_fire && u_bar.bar_wr_flr),
    .clear_flr          (ctl_func_clear_valid && ctl_func_clear_flr && |u_func.func_clear_vec),
    .clear_regs         (u_bar.bar_clear_regs),
    .clear_offline      (ctl_func_clear_valid && ctl_func_clear_offline && |u_func.func_clear_vec)
);

`default_nettype wire
