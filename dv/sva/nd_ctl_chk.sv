// Bound checks of nd_ctl: the order of enable, drain and shutdown steps, the
// conditions each deletion must have seen before it reports done, the VF
// enables with their RDY and CFS rules, and the function reset of the VFs

module nd_ctl_chk #(
    parameter int NUM_IOQ  = 128,
    parameter int NUM_TAGS = 1024,
    parameter int NUM_RD   = 48,
    parameter int NUM_VF   = 32
) (
    input logic clk,
    input logic rst_n,
    input logic sqfetch_idle,
    input logic ptrwalk_idle,
    input logic rdma_idle,
    input logic wdma_idle,
    input logic cq_idle,
    input logic irq_idle,
    input logic tags_idle,
    input logic tags_hw_idle,
    input logic [NUM_IOQ:0] tags_qidle,
    input logic [NUM_IOQ:0] cq_busy,
    input logic [NUM_IOQ:0] qctx_sq_work,
    input logic [NUM_IOQ:0] sqarb_sq_busy,
    input logic [1:0] sqarb_gnt_busy,
    input logic regs_qdel_valid,
    input logic regs_qdel_ready,
    input logic ctl_csts_rdy,
    input logic ctl_csts_cfs,
    input logic [1:0] ctl_csts_shst,
    input logic ctl_fw_shn_req,
    input logic ctl_fw_rst_req,
    input logic ctl_stop_all,
    input logic ctl_stop_io,
    input logic ctl_abort_all,
    input logic ctl_discard,
    input logic ctl_clear,
    input logic ctl_load_admin,
    input logic ctl_qdis_valid,
    input logic ctl_sq_abort_valid,
    input logic ctl_sq_abort_clear,
    input logic ctl_qdel_done_valid,
    input logic ctl_qdel_done_cq,
    input logic [7:0] ctl_qdel_done_qid,
    input logic [NUM_VF:0] regs_func_cc_en,
    input logic [NUM_VF:0] ctl_func_rdy,
    input logic [NUM_VF:0] ctl_func_cfs,
    input logic [2*NUM_VF+1:0] ctl_func_shst,
    input logic ctl_drain_busy,
    input logic ctl_vf_cfg_rd_valid,
    input logic [5:0] ctl_vf_cfg_rd_func,
    input logic ctl_vf_load_valid,
    input logic [5:0] ctl_vf_load_func,
    input logic [(NUM_VF > 0 ? NUM_VF : 1)-1:0] pcie_vf_flr_req,
    input logic [(NUM_VF > 0 ? NUM_VF : 1)-1:0] pcie_vf_flr_done,
    input logic [(NUM_VF+1)*($clog2(NUM_TAGS)+1)-1:0] tags_func_count,
    input logic [NUM_VF:0] sqarb_func_busy,
    input logic [NUM_VF:0] ptrwalk_func_busy,
    input logic [NUM_VF:0] cq_func_busy,
    input logic [NUM_VF:0] irq_func_busy,
    input logic [NUM_VF:0] ctl_func_stop,
    input logic [NUM_VF:0] ctl_func_rst_take,
    input logic [NUM_VF:0] ctl_func_rip,
    input logic [NUM_VF:0] ctl_func_flr,
    input logic ctl_func_clear_valid,
    input logic [5:0] ctl_func_clear_func,
    input logic ctl_func_clear_flr,
    input logic ctl_func_clear_regs,
    input logic ctl_func_clear_offline
);

  localparam int TAGCNT_W = $clog2(NUM_TAGS) + 1;

  // state of the queue named by the done pulse
  wire [NUM_IOQ:0] qidle_shifted = tags_qidle >> ctl_qdel_done_qid;
  wire [NUM_IOQ:0] cq_busy_shifted = cq_busy >> ctl_qdel_done_qid;
  wire [NUM_IOQ:0] work_shifted = qctx_sq_work >> ctl_qdel_done_qid;
  wire [NUM_IOQ:0] arb_busy_shifted = sqarb_sq_busy >> ctl_qdel_done_qid;
  wire done_sq_idle = qidle_shifted[0];
  wire done_sq_quiet = !work_shifted[0] && !arb_busy_shifted[0];
  wire done_cq_busy = cq_busy_shifted[0];

  wire all_idle = sqfetch_idle && ptrwalk_idle && rdma_idle && wdma_idle && cq_idle && irq_idle &&
      tags_idle;

  rdy_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      ctl_csts_rdy
  ) |-> $past(
      ctl_load_admin
  ))
  else $error("%m: RDY set without an admin load");

  cfs_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_csts_cfs |=> ctl_csts_cfs)
  else $error("%m: CFS cleared outside rst_n");

  clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_clear |-> all_idle)
  else $error("%m: contexts cleared with a unit busy");

  rdy_falls_at_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(ctl_csts_rdy) |-> ctl_clear)
  else $error("%m: RDY cleared without the end of a drain");

  stopped_unless_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !ctl_csts_rdy |-> ctl_stop_all)
  else $error("%m: fetches allowed while not ready");

  drain_signals :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_abort_all |-> ctl_discard && ctl_stop_all)
  else $error("%m: abort without discard and stop");

  shst_legal :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_csts_shst != 2'b11)
  else $error("%m: SHST 11b");

  shutdown_stops_io :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_csts_shst != 2'b00 |->
      ctl_stop_io || ctl_stop_all)
  else $error("%m: I/O fetched during shutdown");

  shutdown_done_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_csts_shst == 2'b10 && $past(
      ctl_csts_shst
  ) == 2'b01 |-> $past(
      sqfetch_idle && ptrwalk_idle && rdma_idle && wdma_idle && cq_idle && irq_idle && tags_hw_idle
  ))
  else $error("%m: shutdown complete with a mover busy");

  // every command pulse lasts one cycle
  one_cycle_pulses :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ctl_clear |=> !ctl_clear) and (ctl_load_admin |=> !ctl_load_admin) and
      (ctl_fw_rst_req |=> !ctl_fw_rst_req) and (ctl_fw_shn_req |=> !ctl_fw_shn_req) and
      (ctl_qdel_done_valid |=> !ctl_qdel_done_valid) and (ctl_qdis_valid |=> !ctl_qdis_valid))
  else $error("%m: a command pulse lasted more than a cycle");

  sq_done_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_qdel_done_valid && !ctl_qdel_done_cq |->
      $past(
      done_sq_idle
  ))
  else $error("%m: SQ deletion done with commands left");

  // The drains end on the in-flight state, never on a count of cycles.
  sq_done_when_nothing_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_qdel_done_valid && !ctl_qdel_done_cq |->
      $past(
      done_sq_quiet
  ))
  else $error("%m: SQ deletion done with a grant or fetch in flight");

  clear_when_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_clear |-> $past(sqarb_gnt_busy == 2'b00))
  else $error("%m: contexts cleared with a grant in flight");

  shutdown_done_when_no_io_grant :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_csts_shst == 2'b10 && $past(
      ctl_csts_shst
  ) == 2'b01 |-> $past(
      !sqarb_gnt_busy[1]
  ))
  else $error("%m: shutdown complete with an I/O grant in flight");

  cq_done_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_qdel_done_valid && ctl_qdel_done_cq |->
      !$past(
      done_cq_busy
  ))
  else $error("%m: CQ deletion done while the CQ is busy");

  sq_abort_then_clear :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_sq_abort_valid |=>
      !ctl_sq_abort_clear until ctl_qdel_done_valid)
  else $error("%m: abort mark cleared before the deletion ended");

  // function outputs: bit 0 is the PF's CSTS
  pf_bits :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_func_rdy[0] == ctl_csts_rdy &&
      ctl_func_cfs[0] == ctl_csts_cfs && ctl_func_shst[1:0] == ctl_csts_shst)
  else $error("%m: PF bits of the function outputs differ from CSTS");

  vf_shst_normal :
  assert property (@(posedge clk) disable iff (!rst_n) (ctl_func_shst >> 2) == '0)
  else $error("%m: SHST of a VF set");

  drain_busy_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_abort_all || ctl_clear |-> ctl_drain_busy)
  else $error("%m: drain running without the busy level");

  vf_read_outside_drain :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_vf_cfg_rd_valid |-> !ctl_drain_busy)
  else $error("%m: VF registers read during the PF drain");

  vf_read_of_vf :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_vf_cfg_rd_valid |->
      ctl_vf_cfg_rd_func != 0 && ctl_vf_cfg_rd_func <= NUM_VF)
  else $error("%m: register read of a function that is no VF");

  // a load follows a read of the same VF by two cycles, and the next load
  // waits until RDY of this one has risen
  vf_load_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_vf_load_valid |-> $past(
      ctl_vf_cfg_rd_valid, 2
  ) && $past(
      ctl_vf_cfg_rd_func, 2
  ) == ctl_vf_load_func)
  else $error("%m: VF admin pair load without a read of its registers");

  vf_loads_apart :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_vf_load_valid |=> !ctl_vf_load_valid [*3])
  else $error("%m: two VF admin pair loads within four cycles");

  genvar f;
  generate
    for (f = 1; f <= NUM_VF; f++) begin : g_vf
      vf_rdy_after_load :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          ctl_func_rdy[f]
      ) |-> $past(
          ctl_vf_load_valid && ctl_vf_load_func == f, 3
      ))
      else $error("%m: RDY of VF %0d set without its load three cycles before", f);

      vf_no_load_when_ready :
      assert property (@(posedge clk) disable iff (!rst_n) ctl_vf_load_valid &&
          ctl_vf_load_func == f |-> !ctl_func_rdy[f])
      else $error("%m: VF %0d loaded again while ready", f);

      vf_rdy_falls_at_clear :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(
          ctl_func_rdy[f]
      ) |-> ctl_clear || $past(
          ctl_func_clear_valid && ctl_func_clear_func == f, 5
      ))
      else $error("%m: RDY of VF %0d cleared outside the end of the PF drain or its own reset", f);

      // function reset of VF f
      wire clear_of_f = ctl_func_clear_valid && ctl_func_clear_func == f;
      wire idle_of_f = tags_func_count[f*TAGCNT_W+:TAGCNT_W] == '0 && !sqarb_func_busy[f] &&
          !ptrwalk_func_busy[f] && !cq_func_busy[f] && !irq_func_busy[f];

      fr_stop_after_take :
      assert property (@(posedge clk) disable iff (!rst_n) ctl_func_rst_take[f] |=> ctl_func_stop[f])
      else $error("%m: VF %0d reset taken without its stop in the next cycle", f);

      fr_stop_rises_after_take :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          ctl_func_stop[f]
      ) |-> $past(
          ctl_func_rst_take[f]
      ))
      else $error("%m: stop of VF %0d rose without a take", f);

      fr_rip_is_stop :
      assert property (@(posedge clk) disable iff (!rst_n) ctl_func_rip[f] == ctl_func_stop[f])
      else $error("%m: RIP of VF %0d differs from its stop", f);

      // The stop holds until every busy input of f has read idle in two
      // cycles running, the clear follows and the stop falls at c6.
      fr_clear_when_idle :
      assert property (@(posedge clk) disable iff (!rst_n) clear_of_f |-> $past(
          idle_of_f && ctl_func_stop[f], 2
      ) && $past(
          idle_of_f && ctl_func_stop[f], 3
      ) && ctl_func_stop[f])
      else $error("%m: clear of VF %0d without two idle cycles while stopped", f);

      // clears of f in the last five cycles, kept in flops, since a deep
      // $past of a generate wire reads differently in the two simulators
      logic [4:0] clear_hist;
      logic [4:0] clear_flr_hist;
      logic stop_last;
      logic done_last;
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          clear_hist <= '0;
          clear_flr_hist <= '0;
          stop_last <= 1'b0;
          done_last <= 1'b0;
        end else begin
          clear_hist <= {clear_hist[3:0], clear_of_f};
          clear_flr_hist <= {clear_flr_hist[3:0], clear_of_f && ctl_func_clear_regs};
          stop_last <= ctl_func_stop[f];
          done_last <= pcie_vf_flr_done[f-1];
        end
      end

      fr_stop_falls_after_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
          stop_last && !ctl_func_stop[f] |-> clear_hist[4])
      else $error("%m: stop of VF %0d fell without its clear five cycles before", f);

      fr_one_clear_per_reset :
      assert property (@(posedge clk) disable iff (!rst_n) clear_of_f |=> !clear_of_f throughout
          (ctl_func_stop[f] [*4]))
      else $error("%m: VF %0d cleared twice in one reset", f);

      fr_no_clear_between_resets :
      assert property (@(posedge clk) disable iff (!rst_n) !ctl_func_stop[f] |-> !clear_of_f)
      else $error("%m: VF %0d cleared while not stopped", f);

      fr_done_after_clear :
      assert property (@(posedge clk) disable iff (!rst_n)
          !done_last && pcie_vf_flr_done[f-1] |-> clear_flr_hist[4])
      else $error("%m: FLR done of VF %0d without a clear with an FLR", f);

      fr_done_held :
      assert property (@(posedge clk) disable iff (!rst_n) pcie_vf_flr_done[f-1] && $past(
          pcie_vf_flr_req[f-1]
      ) |=> pcie_vf_flr_done[f-1])
      else $error("%m: FLR done of VF %0d fell with the request high", f);

      fr_done_only_with_request :
      assert property (@(posedge clk) disable iff (!rst_n) pcie_vf_flr_done[f-1] |-> $past(
          pcie_vf_flr_req[f-1], 2
      ))
      else $error("%m: FLR done of VF %0d high two cycles after the request fell", f);

      fr_flr_level_with_done :
      assert property (@(posedge clk) disable iff (!rst_n) pcie_vf_flr_done[f-1] |-> ctl_func_flr[f])
      else $error("%m: FLR level of VF %0d low while its done is high", f);

      fr_no_load_after_clear :
      assert property (@(posedge clk) disable iff (!rst_n) clear_of_f |->
          !(ctl_vf_load_valid && ctl_vf_load_func == f) [*6])
      else $error("%m: admin pair of VF %0d loaded during its clear steps", f);

      vf_cfs_clears :
      assert property (@(posedge clk) disable iff (!rst_n) !regs_func_cc_en[f] && !ctl_func_rdy[f]
          |=> !ctl_func_cfs[f])
      else $error("%m: CFS of VF %0d kept with CC.EN and RDY 0", f);
    end
  endgenerate

  // function reset, every VF
  fr_pf_never :
  assert property (@(posedge clk) disable iff (!rst_n) !ctl_func_stop[0] && !ctl_func_rst_take[0] &&
      !ctl_func_flr[0])
  else $error("%m: function reset bits of the PF set");

  fr_clears_apart :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_func_clear_valid |=>
      !ctl_func_clear_valid [*5])
  else $error("%m: two clear steps within six cycles");

  fr_clear_of_vf :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_func_clear_valid |->
      ctl_func_clear_func != 0 && ctl_func_clear_func <= NUM_VF)
  else $error("%m: clear step of a function that is no VF");

  fr_clear_payload :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_func_clear_valid |->
      ctl_func_clear_flr == (ctl_func_clear_regs || ctl_func_clear_offline))
  else $error("%m: clear payload flr is not FLR or FW_FUNC_RESET");

  fr_none_without_vf :
  assert property (@(posedge clk) disable iff (!rst_n) NUM_VF == 0 |-> !ctl_func_clear_valid &&
      ctl_func_stop == '0 && pcie_vf_flr_done == '0)
  else $error("%m: function reset output set in a build without VFs");

  nd_hs_chk #(
      .WIDTH(1)
  ) u_qdel (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_qdel_valid),
      .ready(regs_qdel_ready),
      .data (1'b0)
  );

endmodule

bind nd_ctl nd_ctl_chk #(
    .NUM_IOQ (NUM_IOQ),
    .NUM_TAGS(NUM_TAGS),
    .NUM_RD  (NUM_RD),
    .NUM_VF  (NUM_VF)
) u_ctl_chk (.*);
