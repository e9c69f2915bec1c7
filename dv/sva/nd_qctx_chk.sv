// Bound checks of nd_qctx

module nd_qctx_chk #(
    parameter int NUM_IOQ  = 128,
    parameter int NUM_TAGS = 1024,
    parameter int NUM_RD   = 48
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
    input logic cq_tail_wr_valid
);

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

  work_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_clear |=> qctx_sq_work == '0)
  else $error("%m: work left after clear");

endmodule

bind nd_qctx nd_qctx_chk #(
    .NUM_IOQ (NUM_IOQ),
    .NUM_TAGS(NUM_TAGS),
    .NUM_RD  (NUM_RD)
) u_qctx_chk (.*);
