// Bound checks of nd_sqfetch

module nd_sqfetch_chk #(
    parameter int NUM_IOQ  = 128,
    parameter int NUM_TAGS = 1024,
    parameter int NUM_RD   = 48,
    parameter int NUM_VF   = 32
) (
    input logic clk,
    input logic rst_n,
    input logic sqarb_gnt_valid,
    input logic sqarb_gnt_ready,
    input logic sqfetch_arvalid,
    input logic sqfetch_arready,
    input logic [7:0] sqfetch_arid,
    input logic [63:0] sqfetch_araddr,
    input logic [7:0] sqfetch_arlen,
    input logic sqfetch_rvalid,
    input logic [7:0] rd_rid,
    input logic sqfetch_sqe_valid,
    input logic sqfetch_sqe_ready,
    input logic sqfetch_chead_wr_valid,
    input logic [7:0] sqfetch_sqe_qid,
    input logic [7:0] sqfetch_sqe_cqid,
    input logic [1:0] sqfetch_sqe_cls,
    input logic [511:0] sqfetch_sqe_data,
    input logic sqfetch_idle,
    input logic [15:0] slot_used_q,
    input logic [15:0] slot_complete_q,
    input logic sqfetch_rfd_valid,
    input logic [3:0] sqfetch_rfd_cnt,
    input logic sqfetch_cnt_dec_valid,
    input logic sqfetch_cfs_set,
    input logic sqfetch_ev_valid,
    input logic sqfetch_cnt_inc_valid,
    input logic [7:0] sqfetch_cnt_inc_qid,
    input logic sqfetch_done_valid,
    input logic [7:0] sqfetch_done_qid,
    input logic [3:0] sqfetch_done_unused,
    input logic [3:0] sqfetch_cnt_inc_cnt,
    input logic [5:0] sqfetch_aruser,
    input logic [5:0] sqfetch_sqe_func,
    input logic [7:0] sqfetch_sqe_local_qid,
    input logic sqfetch_sqe_epoch,
    input logic [5:0] sqfetch_cnt_dec_func,
    input logic [5:0] sqfetch_cfs_func,
    input logic [63:0] sqfetch_ev_data,
    input logic sz_valid_q,
    input logic [3:0] sz_fetch,
    input logic [3:0] sz_room_sat,
    input logic [NUM_VF:0] ctl_func_stop,
    input logic [5:0] sqfetch_cnt_inc_func
);

  nd_hs_chk #(
      .WIDTH(86)
  ) u_ar (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(sqfetch_arvalid),
      .ready(sqfetch_arready),
      .data ({sqfetch_aruser, sqfetch_arid, sqfetch_araddr, sqfetch_arlen})
  );

  nd_hs_chk #(
      .WIDTH(545)
  ) u_sqe (
      .clk(clk),
      .rst_n(rst_n),
      .valid(sqfetch_sqe_valid),
      .ready(sqfetch_sqe_ready),
      .data({
        sqfetch_sqe_qid,
        sqfetch_sqe_cqid,
        sqfetch_sqe_cls,
        sqfetch_sqe_func,
        sqfetch_sqe_local_qid,
        sqfetch_sqe_epoch,
        sqfetch_sqe_data
      })
  );

  // a burst never reads past the quota room of its function
  burst_in_room :
  assert property (@(posedge clk) disable iff (!rst_n) sz_valid_q |-> sz_fetch <= sz_room_sat)
  else $error("%m: burst of %0d SQEs with room for %0d", sz_fetch, sz_room_sat);

  // the CFS, count fall and event of a dropped read name one function
  drop_owner :
  assert property (@(posedge clk) disable iff (!rst_n) sqfetch_cfs_set |->
      sqfetch_cnt_dec_func == sqfetch_cfs_func && sqfetch_ev_data[15:10] == sqfetch_cfs_func)
  else
    $error("%m: dropped read with functions %0d and %0d", sqfetch_cnt_dec_func, sqfetch_cfs_func);

  ar_in_block :
  assert property (@(posedge clk) disable iff (!rst_n) sqfetch_arvalid |->
      sqfetch_arlen[0] && sqfetch_arlen <= 15 && sqfetch_araddr[5:0] == 0 &&
      {1'b0, sqfetch_araddr[8:0]} + ({2'b0, sqfetch_arlen} + 10'd1) * 10'd32 <= 10'd512)
  else $error("%m: AR %h with length %0d leaves its 512-byte block", sqfetch_araddr, sqfetch_arlen);

  ar_source :
  assert property (@(posedge clk) disable iff (!rst_n) sqfetch_arvalid |->
      sqfetch_arid[7:6] == 2'd0 && sqfetch_arid[5:4] == 2'd0)
  else $error("%m: AR ID %h", sqfetch_arid);

  r_for_outstanding_slot :
  assert property (@(posedge clk) disable iff (!rst_n) sqfetch_rvalid |->
      slot_used_q[rd_rid[3:0]] && !slot_complete_q[rd_rid[3:0]])
  else $error("%m: read data for slot %0d, which is not waiting", rd_rid[3:0]);

  refund_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) sqfetch_rfd_valid |-> sqfetch_rfd_cnt != 0)
  else $error("%m: refund of no tags");

  // the consumed head is written the cycle after each SQE is taken
  chead_per_sqe :
  assert property (@(posedge clk) disable iff (!rst_n) sqfetch_chead_wr_valid == $past(
      sqfetch_sqe_valid && sqfetch_sqe_ready
  ))
  else $error("%m: consumed head write not paired with an SQE taken");

  // a read dropped for a stopped function lowers the count without CFS
  drop_together :
  assert property (@(posedge clk) disable iff (!rst_n) sqfetch_cfs_set == sqfetch_ev_valid &&
      (!sqfetch_cfs_set || sqfetch_cnt_dec_valid))
  else $error("%m: count, CFS and event of a dropped read are apart");

  // Function stop. An AR decided in the cycle the stop rises may still be
  // shown in the next, and one shown before the stop is held until taken.
  // The stop may fall again at the end of a reset, when the function can
  // be fetched at once.
  logic [63:0] stop_d1;
  logic [63:0] stop_d2;
  logic ar_held;

  always_ff @(posedge clk) begin
    stop_d1 <= 64'(ctl_func_stop);
    stop_d2 <= stop_d1;
    ar_held <= sqfetch_arvalid && !sqfetch_arready;
  end

  no_ar_of_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) sqfetch_arvalid && !ar_held |->
      !(stop_d2[sqfetch_aruser] && stop_d1[sqfetch_aruser]))
  else $error("%m: AR %h of stopped function %0d", sqfetch_araddr, sqfetch_aruser);

  // F2 takes the stop registered in FS
  no_count_of_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) sqfetch_cnt_inc_valid |->
      !stop_d1[sqfetch_cnt_inc_func])
  else $error("%m: SQEs of stopped function %0d counted", sqfetch_cnt_inc_func);

  no_cfs_of_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) sqfetch_cfs_set |->
      !stop_d2[sqfetch_cfs_func])
  else $error("%m: CFS of stopped function %0d", sqfetch_cfs_func);

  idle_means_empty :
  assert property (@(posedge clk) disable iff (!rst_n) sqfetch_idle |->
      slot_used_q == '0 && !sqfetch_sqe_valid && !sqfetch_arvalid)
  else $error("%m: idle with slots or requests in flight");

  idle_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sqfetch_idle))
  else $error("%m: idle unknown");

  // nd_ctl relies on the done of a grant never coming before its count raise
  done_after_count :
  assert property (@(posedge clk) disable iff (!rst_n) sqfetch_cnt_inc_valid |-> ##2
      sqfetch_done_valid && sqfetch_done_qid == $past(
      sqfetch_cnt_inc_qid, 2
  ))
  else $error("%m: done of SQ %0d not two cycles after its count raise", sqfetch_done_qid);

  // the SQEs read and those returned with the done make up one burst
  done_unused_in_burst :
  assert property (@(posedge clk) disable iff (!rst_n) sqfetch_done_valid |->
      sqfetch_done_unused + ($past(
      sqfetch_cnt_inc_valid, 2
  ) ? $past(
      sqfetch_cnt_inc_cnt, 2
  ) : 0) <= 8)
  else
    $error(
        "%m: done of SQ %0d returns %0d SQEs",
        $sampled(
            sqfetch_done_qid
        ),
        $sampled(
            sqfetch_done_unused
        )
    );

endmodule

bind nd_sqfetch nd_sqfetch_chk #(
    .NUM_IOQ (NUM_IOQ),
    .NUM_TAGS(NUM_TAGS),
    .NUM_RD  (NUM_RD),
    .NUM_VF  (NUM_VF)
) u_sqfetch_chk (.*);
