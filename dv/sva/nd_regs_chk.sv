// Bound checks of nd_regs: register port handshakes and reset, the doorbell
// lookup and commit order, the function table rules, the function reset
// rules, and every valid/ready channel to the units

module nd_regs_chk #(
    parameter int NUM_IOQ  = 128,
    parameter int NUM_TAGS = 1024,
    parameter int NUM_RD   = 48,
    parameter int NUM_VF   = 32
) (
    input logic clk,
    input logic rst_n,
    input logic bar_awready,
    input logic bar_wready,
    input logic bar_arready,
    input logic bar_bvalid,
    input logic bar_bready,
    input logic [1:0] bar_bresp,
    input logic bar_rvalid,
    input logic bar_rready,
    input logic [31:0] bar_rdata,
    input logic fw_awready,
    input logic fw_wready,
    input logic fw_arready,
    input logic fw_bvalid,
    input logic fw_bready,
    input logic [1:0] fw_bresp,
    input logic fw_rvalid,
    input logic fw_rready,
    input logic [31:0] fw_rdata,
    input logic fw_irq,
    input logic tags_mb_ready,
    input logic ctl_csts_rdy,
    input logic [NUM_VF:0] ctl_func_rdy,
    input logic ctl_drain_busy,
    input logic [NUM_VF:0] ctl_func_stop,
    input logic ctl_func_clear_valid,
    input logic [5:0] ctl_func_clear_func,
    input logic ctl_func_clear_flr,
    input logic ctl_func_clear_offline,
    input logic regs_func_rst_valid,
    input logic [5:0] regs_func_rst_func,
    input logic [(NUM_IOQ+1)*6-1:0] func_vec_owner,
    input logic [NUM_IOQ:0] msix_table_mask,
    input logic [5:0] regs_db_lk_func,
    input logic [(NUM_VF+1)*8-1:0] regs_func_qbase,
    input logic [(NUM_VF+1)*8-1:0] regs_func_qcount,
    input logic [(NUM_VF+1)*8-1:0] regs_func_vbase,
    input logic [(NUM_VF+1)*8-1:0] regs_func_vcount,
    input logic [NUM_VF:0] regs_func_online,
    input logic [NUM_VF:0] regs_func_cc_en,
    input logic regs_func_barrier_valid,
    input logic [5:0] regs_func_barrier_func,
    input logic [NUM_IOQ:0] regs_vec_clear,
    input logic [NUM_IOQ:0] regs_msix_mask,
    input logic regs_db_lk_valid,
    input logic regs_db_lk_cq,
    input logic [7:0] regs_db_lk_qid,
    input logic regs_db_sq_wr,
    input logic regs_db_cq_wr,
    input logic [7:0] regs_db_wr_qid,
    input logic regs_qdel_valid,
    input logic regs_qdel_ready,
    input logic regs_qdel_cq,
    input logic [7:0] regs_qdel_qid,
    input logic regs_abort_valid,
    input logic regs_abort_ready,
    input logic regs_abort_by_cid,
    input logic [7:0] regs_abort_sqid,
    input logic [15:0] regs_abort_cid,
    input logic regs_post_valid,
    input logic regs_post_ready,
    input logic [$clog2(NUM_TAGS)-1:0] regs_post_tag,
    input logic [31:0] regs_post_dw0,
    input logic [31:0] regs_post_dw1,
    input logic [14:0] regs_post_status,
    input logic regs_pwl_valid,
    input logic regs_pwl_ready,
    input logic [$clog2(NUM_TAGS)-1:0] regs_pwl_tag,
    input logic [127:0] regs_pwl_dptr,
    input logic regs_pwl_sgl,
    input logic [18:0] regs_pwl_len,
    input logic regs_rjob_valid,
    input logic regs_rjob_ready,
    input logic [$clog2(NUM_TAGS)-1:0] regs_rjob_tag,
    input logic [18:0] regs_rjob_len,
    input logic [11:0] regs_rjob_off,
    input logic regs_fws_tvalid,
    input logic regs_fws_tready,
    input logic [255:0] regs_fws_tdata,
    input logic regs_fws_tlast,
    input logic [$clog2(NUM_TAGS)-1:0] regs_fws_tid
);

  // nothing is taken in reset
  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !(bar_awready || bar_wready || bar_arready ||
                                              fw_awready || fw_wready || fw_arready || tags_mb_ready))
  else $error("%m: ready while in reset");

  fw_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(fw_irq))
  else $error("%m: fw_irq unknown");

  // doorbells: a commit answers the lookup of the cycle before
  db_commit_after_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) regs_db_sq_wr || regs_db_cq_wr |-> $past(
      regs_db_lk_valid
  ) && ($past(
      regs_db_lk_qid
  ) == regs_db_wr_qid) && ($past(
      regs_db_lk_cq
  ) == regs_db_cq_wr))
  else $error("%m: doorbell commit without its lookup");

  db_one_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !(regs_db_sq_wr && regs_db_cq_wr))
  else $error("%m: SQ and CQ commit in one cycle");

  // RDY of a VF is taken at the handshake, two cycles before the commit
  logic [NUM_VF:0] func_rdy;
  logic [NUM_VF:0] func_rdy_q1;
  logic [NUM_VF:0] func_rdy_q2;
  always_comb begin
    func_rdy = ctl_func_rdy;
    func_rdy[0] = ctl_csts_rdy;
  end
  always_ff @(posedge clk) begin
    func_rdy_q1 <= func_rdy;
    func_rdy_q2 <= func_rdy_q1;
  end

  db_commit_ready :
  assert property (@(posedge clk) disable iff (!rst_n) regs_db_sq_wr || regs_db_cq_wr |-> (($past(
      regs_db_lk_func
  ) == 0) ? ctl_csts_rdy : func_rdy_q2[$past(
      regs_db_lk_func
  )]))
  else $error("%m: doorbell committed while its function is not ready");

  db_lookup_function :
  assert property (@(posedge clk) disable iff (!rst_n) regs_db_lk_valid |->
      regs_db_lk_func <= NUM_VF &&
      regs_db_lk_qid >= regs_func_qbase[8*regs_db_lk_func+:8] &&
      regs_db_lk_qid - regs_func_qbase[8*regs_db_lk_func+:8] < regs_func_qcount[8*regs_db_lk_func+:8])
  else $error("%m: lookup outside the pair range of its function");

  // function table
  pf_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_func_online[0] && regs_func_qbase[7:0] == 0)
  else $error("%m: PF offline or its QBASE moved");

  barrier_function :
  assert property (@(posedge clk) disable iff (!rst_n) regs_func_barrier_valid |->
      regs_func_barrier_func <= NUM_VF)
  else $error("%m: barrier pulse of a function past NUM_VF");

  // the clear step of a reset of VF f, one cycle back
  logic [NUM_VF:0] clear_vf;
  always_comb begin
    clear_vf = '0;
    for (int f = 1; f <= NUM_VF; f++)
    clear_vf[f] = ctl_func_clear_valid && ctl_func_clear_func == f;
  end

  for (genvar f = 1; f <= NUM_VF; f++) begin : g_func
    // the clear step of a FW_FUNC_RESET may take ONLINE away at any time
    range_disabled :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        {regs_func_qbase[8*f+:8], regs_func_qcount[8*f+:8], regs_func_online[f]}
    ) |-> ($past(
        !regs_func_cc_en[f] && !func_rdy[f] && !ctl_drain_busy
    ) || $past(
        clear_vf[f] && ctl_func_clear_offline
    ) && $stable(
        {regs_func_qbase[8*f+:8], regs_func_qcount[8*f+:8]}
    ) && !regs_func_online[f]) && ($stable(
        regs_func_qbase[8*f+:8]
    ) || regs_func_qbase[8*f+:8] != 0))
    else $error("%m: pair range or ONLINE of function %0d changed while enabled", f);

    offline_cleared :
    assert property (@(posedge clk) disable iff (!rst_n)
        clear_vf[f] && ctl_func_clear_offline |=> !regs_func_online[f])
    else $error("%m: ONLINE of function %0d kept by an offline clear", f);

    vectors_disabled :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        {regs_func_vbase[8*f+:8], regs_func_vcount[8*f+:8]}
    ) |-> $past(
        !regs_func_cc_en[f] && !func_rdy[f] && !ctl_drain_busy, 2
    ) && ($stable(
        regs_func_vbase[8*f+:8]
    ) || regs_func_vbase[8*f+:8] != 0))
    else $error("%m: vector range of function %0d changed while enabled", f);
  end

  // a moved vector is masked from the first cycle of its clear, held two
  // stop bit of the owner of every vector and of the doorbell looked up
  logic [NUM_VF:0] stop_vf;
  logic [NUM_IOQ:0] vec_stopped;
  logic lookup_stopped;
  always_comb begin
    stop_vf = ctl_func_stop;
    stop_vf[0] = 1'b0;
    vec_stopped = '0;
    lookup_stopped = 1'b0;
    for (int f = 1; f <= NUM_VF; f++) begin
      for (int v = 0; v <= NUM_IOQ; v++) begin
        if (func_vec_owner[6*v+:6] == f && stop_vf[f]) vec_stopped[v] = 1'b1;
      end
      if (regs_db_lk_func == f && stop_vf[f]) lookup_stopped = 1'b1;
    end
  end

  for (genvar v = 0; v <= NUM_IOQ; v++) begin : g_vec
    clear_masked :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        regs_vec_clear[v]
    ) |-> regs_msix_mask[v] ##1 regs_vec_clear[v])
    else $error("%m: vector %0d cleared unmasked or for one cycle", v);

    // the stop of the owner masks the vector from the next cycle
    stop_masks :
    assert property (@(posedge clk) disable iff (!rst_n) $past(
        vec_stopped[v]
    ) && $stable(
        func_vec_owner[6*v+:6]
    ) |-> regs_msix_mask[v])
    else $error("%m: vector %0d of a stopped function unmasked", v);

    // the clear step clears every vector of the VF, and masks it with flr
    clear_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctl_func_clear_valid && ctl_func_clear_func != 0 && ctl_func_clear_func <= NUM_VF &&
        func_vec_owner[6*v+:6] == ctl_func_clear_func |=>
        regs_vec_clear[v] && (!$past(
        ctl_func_clear_flr
    ) || msix_table_mask[v]) ##1 regs_vec_clear[v])
    else $error("%m: vector %0d missed by the clear step of its owner", v);
  end

  // no doorbell of a function stopped in its lookup cycle commits
  db_commit_not_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) regs_db_sq_wr || regs_db_cq_wr |-> !$past(
      lookup_stopped
  ))
  else $error("%m: doorbell of a stopped function committed");

  rst_request_vf :
  assert property (@(posedge clk) disable iff (!rst_n) regs_func_rst_valid |->
      regs_func_rst_func != 0 && regs_func_rst_func <= NUM_VF)
  else $error("%m: reset request of the PF or of a function past NUM_VF");

  db_lookup_range :
  assert property (@(posedge clk) disable iff (!rst_n) regs_db_lk_valid |->
      regs_db_lk_qid <= NUM_IOQ)
  else $error("%m: lookup of a queue past NUM_IOQ");

  // channels
  nd_hs_chk #(
      .WIDTH(2)
  ) u_bar_b (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(bar_bvalid),
      .ready(bar_bready),
      .data (bar_bresp)
  );
  nd_hs_chk #(
      .WIDTH(32)
  ) u_bar_r (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(bar_rvalid),
      .ready(bar_rready),
      .data (bar_rdata)
  );
  nd_hs_chk #(
      .WIDTH(2)
  ) u_fw_b (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fw_bvalid),
      .ready(fw_bready),
      .data (fw_bresp)
  );
  nd_hs_chk #(
      .WIDTH(32)
  ) u_fw_r (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(fw_rvalid),
      .ready(fw_rready),
      .data (fw_rdata)
  );
  nd_hs_chk #(
      .WIDTH(1 + 8)
  ) u_qdel (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_qdel_valid),
      .ready(regs_qdel_ready),
      .data ({regs_qdel_cq, regs_qdel_qid})
  );
  nd_hs_chk #(
      .WIDTH(1 + 8 + 16)
  ) u_abort (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_abort_valid),
      .ready(regs_abort_ready),
      .data ({regs_abort_by_cid, regs_abort_sqid, regs_abort_cid})
  );
  nd_hs_chk #(
      .WIDTH($clog2(NUM_TAGS) + 64 + 15)
  ) u_post (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_post_valid),
      .ready(regs_post_ready),
      .data ({regs_post_tag, regs_post_dw0, regs_post_dw1, regs_post_status})
  );
  nd_hs_chk #(
      .WIDTH($clog2(NUM_TAGS) + 128 + 1 + 19)
  ) u_pwl (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_pwl_valid),
      .ready(regs_pwl_ready),
      .data ({regs_pwl_tag, regs_pwl_dptr, regs_pwl_sgl, regs_pwl_len})
  );
  nd_hs_chk #(
      .WIDTH($clog2(NUM_TAGS) + 19 + 12)
  ) u_rjob (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_rjob_valid),
      .ready(regs_rjob_ready),
      .data ({regs_rjob_tag, regs_rjob_len, regs_rjob_off})
  );
  // buffer bytes that were never written may be unknown
  nd_hs_chk #(
      .WIDTH($clog2(NUM_TAGS) + 256 + 1),
      .CHECK_KNOWN(0)
  ) u_fws (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(regs_fws_tvalid),
      .ready(regs_fws_tready),
      .data ({regs_fws_tid, regs_fws_tlast, regs_fws_tdata})
  );

endmodule

bind nd_regs nd_regs_chk #(
    .NUM_IOQ (NUM_IOQ),
    .NUM_TAGS(NUM_TAGS),
    .NUM_RD  (NUM_RD),
    .NUM_VF  (NUM_VF)
) u_regs_chk (
    .*,
    .msix_table_mask(u_msix.msix_mask_q)
);
