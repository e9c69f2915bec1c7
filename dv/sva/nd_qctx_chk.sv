// Bound checks of nd_qctx

module nd_qctx_chk #(
    parameter int NUM_IOQ  = 128,
    parameter int NUM_TAGS = 1024,
    parameter int NUM_RD   = 48,
    parameter int NUM_VF   = 32
) (
    input logic clk,
    input logic rst_n,
    input logic ctl_clear,
    input logic regs_db_lk_valid,
    input logic qctx_db_exists,
    input logic sqfetch_ctx_rd_valid,
    input logic qctx_sf_valid,
    input logic [15:0] qctx_sf_tail,
    input logic [15:0] qctx_sf_fhead,
    input logic [NUM_IOQ:0] qctx_sq_work,
    input logic [NUM_IOQ:0] sq_valid_q,
    input logic regs_db_sq_wr,
    input logic regs_db_cq_wr,
    input logic sqfetch_fhead_wr_valid,
    input logic sqfetch_chead_wr_valid,
    input logic cq_tail_wr_valid,
    input logic ctl_vf_load_valid,
    input logic [7:0] ctl_vf_load_qid,
    input logic ctl_qdis_valid,
    input logic [NUM_IOQ:0] qctx_sq_admin,
    input logic [6*NUM_IOQ+5:0] qctx_sq_owner,
    input logic [NUM_IOQ:0] qctx_vec_bound,
    input logic [NUM_IOQ:0] qctx_pair_valid,
    input logic ctl_func_clear_valid,
    input logic [5:0] ctl_func_clear_func,
    input logic [6*NUM_IOQ+5:0] qctx_cq_owner_vec,
    input logic [NUM_IOQ:0] sq_init_vec,
    input logic [NUM_IOQ:0] cq_init_vec
);

  // A function clear step leaves no I/O pair of the function, neither by its
  // SQ's owner nor by its CQ's own, unless a creation wrote it in that cycle.
  for (genvar q = 1; q <= NUM_IOQ; q++) begin : g_func_clear
    func_clear_deletes :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctl_func_clear_valid && !sq_init_vec[q] && !cq_init_vec[q] &&
        qctx_sq_owner[6*q+:6] == ctl_func_clear_func &&
        qctx_cq_owner_vec[6*q+:6] == ctl_func_clear_func |=> !qctx_pair_valid[q])
    else $error("%m: pair %0d of the cleared function still exists", q);

    func_clear_lone_cq :
    assert property (@(posedge clk) disable iff (!rst_n)
        ctl_func_clear_valid && !sq_init_vec[q] && !cq_init_vec[q] &&
        qctx_cq_owner_vec[6*q+:6] == ctl_func_clear_func && !sq_valid_q[q] |=>
        !qctx_pair_valid[q])
    else $error("%m: CQ %0d of the cleared function survives without its SQ", q);
  end

  work_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(qctx_sq_work))
  else $error("%m: work vector unknown");

  work_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (qctx_sq_work & ~sq_valid_q) == '0)
  else $error("%m: work bit of an SQ that is not valid");

  db_answer_known :
  assert property (@(posedge clk) disable iff (!rst_n) regs_db_lk_valid |=> !$isunknown(
      qctx_db_exists
  ))
  else $error("%m: doorbell lookup answer unknown");

  sf_answer_known :
  assert property (@(posedge clk) disable iff (!rst_n) sqfetch_ctx_rd_valid |=> !$isunknown(
      qctx_sf_valid
  ) && (!qctx_sf_valid || !$isunknown(
      {qctx_sf_tail, qctx_sf_fhead}
  )))
  else $error("%m: context answer of a valid SQ unknown");

  writes_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        regs_db_sq_wr,
        regs_db_cq_wr,
        sqfetch_fhead_wr_valid,
        sqfetch_chead_wr_valid,
        cq_tail_wr_valid
      }
  ))
  else $error("%m: write strobe unknown");

  admin_pair_of_pf :
  assert property (@(posedge clk) disable iff (!rst_n) qctx_sq_admin[0] && qctx_sq_owner[5:0] == 0)
  else $error("%m: admin pair 0 not the PF's");

  bound_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_clear |=> qctx_vec_bound == '0)
  else $error("%m: vector bound bits left after clear");

  // nd_ctl loads one VF at a time, well apart
  vf_loads_apart :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_vf_load_valid |=> !ctl_vf_load_valid [*2])
  else $error("%m: VF admin pair load during the writes of the last one");

  // the pair of a load exists three cycles after it
  vf_pair_exists :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_vf_load_valid && ctl_vf_load_qid != 0 &&
      ctl_vf_load_qid <= NUM_IOQ ##1 (!ctl_clear && !ctl_qdis_valid) [*2] |=>
      qctx_pair_valid[$past(
      ctl_vf_load_qid, 3
  )] && qctx_sq_admin[$past(
      ctl_vf_load_qid, 3
  )])
  else $error("%m: pair of a VF admin pair load missing three cycles after it");

  work_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_clear |=> qctx_sq_work == '0)
  else $error("%m: work left after clear");

endmodule

bind nd_qctx nd_qctx_chk #(
    .NUM_IOQ (NUM_IOQ),
    .NUM_TAGS(NUM_TAGS),
    .NUM_RD  (NUM_RD),
    .NUM_VF  (NUM_VF)
) u_qctx_chk (.*);

// The hold of waiting firmware creations never overflows. Two entries cover
// creations in every cycle around one load.
module nd_qctx_create_chk (
    input logic clk,
    input logic rst_n,
    input logic stage_valid_q,
    input logic fw_go,
    input logic [1:0] hold_valid_q
);

  hold_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid_q[1] |-> hold_valid_q[0])
  else $error("%m: second hold entry without the first");

  hold_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid_q && !fw_go |->
      hold_valid_q != 2'b11)
  else $error("%m: firmware creation lost, the hold is full");

endmodule

bind nd_qctx_create nd_qctx_create_chk u_qctx_create_chk (.*);
