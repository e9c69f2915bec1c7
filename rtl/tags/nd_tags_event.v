// J0 of the completion join. Every event from another unit is registered with
// its tag, both as a number and decoded to one bit per tag, before it meets the
// per-tag vectors. The decode registers load on every cycle and count only with
// their valid bit. The controller abort is delayed with them, so that it still
// marks exactly the commands whose last event came later. A copy of the list
// read register of the read multiplexer sits here as well.

module nd_tags_event (
    clk,
    rst_n,
    ctl_clear,
    ctl_abort_all,
    new_grant,
    be_done_valid,
    be_done_ready,
    be_done_tag,
    regs_post_valid,
    regs_post_ready,
    regs_post_tag,
    regs_xfer_start_valid,
    regs_xfer_start_tag,
    regs_xfer_start_d2h,
    rdma_fin_valid,
    rdma_fin_tag,
    rdma_fin_fw,
    rdma_fin_err,
    rdma_fin_sc,
    wdma_fin_valid,
    wdma_fin_tag,
    wdma_fin_fw,
    wdma_fin_err,
    wdma_fin_sc,
    rd_list_next_valid,
    rd_list_next_tag,
    ev_abort_all,
    ev_be_valid,
    ev_be_tag,
    ev_be_hot,
    ev_post_valid,
    ev_post_tag,
    ev_post_hot,
    ev_xfer_valid,
    ev_xfer_tag,
    ev_xfer_d2h,
    ev_rdma_valid,
    ev_rdma_tag,
    ev_rdma_fw,
    ev_rdma_err,
    ev_rdma_sc,
    ev_rdma_hot,
    ev_wdma_valid,
    ev_wdma_tag,
    ev_wdma_fw,
    ev_wdma_err,
    ev_wdma_sc,
    ev_wdma_hot,
    ev_list_valid,
    ev_list_tag
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire ctl_abort_all;
  output wire new_grant;
  input wire be_done_valid;
  output wire be_done_ready;
  input wire [TAG_W-1:0] be_done_tag;
  input wire regs_post_valid;
  output wire regs_post_ready;
  input wire [TAG_W-1:0] regs_post_tag;
  input wire regs_xfer_start_valid;
  input wire [TAG_W-1:0] regs_xfer_start_tag;
  input wire regs_xfer_start_d2h;
  input wire rdma_fin_valid;
  input wire [TAG_W-1:0] rdma_fin_tag;
  input wire rdma_fin_fw;
  input wire rdma_fin_err;
  input wire [SC_W-1:0] rdma_fin_sc;
  input wire wdma_fin_valid;
  input wire [TAG_W-1:0] wdma_fin_tag;
  input wire wdma_fin_fw;
  input wire wdma_fin_err;
  input wire [SC_W-1:0] wdma_fin_sc;
  input wire rd_list_next_valid;
  input wire [TAG_W-1:0] rd_list_next_tag;
  output wire ev_abort_all;
  output wire ev_be_valid;
  output wire [TAG_W-1:0] ev_be_tag;
  output wire [NUM_TAGS-1:0] ev_be_hot;
  output wire ev_post_valid;
  output wire [TAG_W-1:0] ev_post_tag;
  output wire [NUM_TAGS-1:0] ev_post_hot;
  output wire ev_xfer_valid;
  output wire [TAG_W-1:0] ev_xfer_tag;
  output wire ev_xfer_d2h;
  output wire ev_rdma_valid;
  output wire [TAG_W-1:0] ev_rdma_tag;
  output wire ev_rdma_fw;
  output wire ev_rdma_err;
  output wire [SC_W-1:0] ev_rdma_sc;
  output wire [NUM_TAGS-1:0] ev_rdma_hot;
  output wire ev_wdma_valid;
  output wire [TAG_W-1:0] ev_wdma_tag;
  output wire ev_wdma_fw;
  output wire ev_wdma_err;
  output wire [SC_W-1:0] ev_wdma_sc;
  output wire [NUM_TAGS-1:0] ev_wdma_hot;
  output wire ev_list_valid;
  output wire [TAG_W-1:0] ev_list_tag;

  // one-hot decode of a tag, as a plain decoder rather than a shifter
  function [NUM_TAGS-1:0] tag_dec;
    input en;
    input [TAG_W-1:0] tag;
    integer index;
    begin
      for (index = 0; index < NUM_TAGS; index = index + 1) begin
        tag_dec[index] = en && (tag == index[TAG_W-1:0]);
      end
    end
  endfunction

  reg tags_run_q;

  reg tags_ev_abort_all_q;
  reg tags_grant_q;
  reg tags_ev_be_valid_q;
  reg [TAG_W-1:0] tags_ev_be_tag_q;
  reg [NUM_TAGS-1:0] tags_ev_be_hot_q;
  reg tags_ev_post_valid_q;
  reg [TAG_W-1:0] tags_ev_post_tag_q;
  reg [NUM_TAGS-1:0] tags_ev_post_hot_q;
  reg tags_ev_xfer_valid_q;
  reg [TAG_W-1:0] tags_ev_xfer_tag_q;
  reg tags_ev_xfer_d2h_q;
  reg tags_ev_rdma_valid_q;
  reg [TAG_W-1:0] tags_ev_rdma_tag_q;
  reg tags_ev_rdma_fw_q;
  reg tags_ev_rdma_err_q;
  reg [SC_W-1:0] tags_ev_rdma_sc_q;
  reg [NUM_TAGS-1:0] tags_ev_rdma_hot_q;
  reg tags_ev_wdma_valid_q;
  reg [TAG_W-1:0] tags_ev_wdma_tag_q;
  reg tags_ev_wdma_fw_q;
  reg tags_ev_wdma_err_q;
  reg [SC_W-1:0] tags_ev_wdma_sc_q;
  reg [NUM_TAGS-1:0] tags_ev_wdma_hot_q;
  reg tags_ev_list_valid_q;
  reg [TAG_W-1:0] tags_ev_list_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_run_q <= 1'b0;
    end else begin
      tags_run_q <= 1'b1;
    end
  end

  // event valids
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_ev_abort_all_q  <= 1'b0;
      tags_ev_be_valid_q   <= 1'b0;
      tags_ev_post_valid_q <= 1'b0;
      tags_ev_xfer_valid_q <= 1'b0;
      tags_ev_rdma_valid_q <= 1'b0;
      tags_ev_wdma_valid_q <= 1'b0;
      tags_grant_q         <= 1'b1;
    end else if (ctl_clear) begin
      tags_ev_abort_all_q  <= 1'b0;
      tags_ev_be_valid_q   <= 1'b0;
      tags_ev_post_valid_q <= 1'b0;
      tags_ev_xfer_valid_q <= 1'b0;
      tags_ev_rdma_valid_q <= 1'b0;
      tags_ev_wdma_valid_q <= 1'b0;
      tags_grant_q         <= 1'b1;
    end else begin
      tags_ev_abort_all_q  <= ctl_abort_all;
      tags_ev_be_valid_q   <= be_done_valid;
      tags_ev_post_valid_q <= regs_post_valid && regs_post_ready;
      tags_ev_xfer_valid_q <= regs_xfer_start_valid;
      tags_ev_rdma_valid_q <= rdma_fin_valid;
      tags_ev_wdma_valid_q <= wdma_fin_valid;
      tags_grant_q         <= !(rdma_fin_valid && rdma_fin_err);
    end
  end

  // event payloads and tag decodes
  always @(posedge clk) begin
    tags_ev_be_tag_q   <= be_done_tag;
    tags_ev_be_hot_q   <= tag_dec(1'b1, be_done_tag);
    tags_ev_post_tag_q <= regs_post_tag;
    tags_ev_post_hot_q <= tag_dec(1'b1, regs_post_tag);
    tags_ev_xfer_tag_q <= regs_xfer_start_tag;
    tags_ev_xfer_d2h_q <= regs_xfer_start_d2h;
    tags_ev_rdma_tag_q <= rdma_fin_tag;
    tags_ev_rdma_fw_q  <= rdma_fin_fw;
    tags_ev_rdma_err_q <= rdma_fin_err;
    tags_ev_rdma_sc_q  <= rdma_fin_sc;
    tags_ev_rdma_hot_q <= tag_dec(1'b1, rdma_fin_tag);
    tags_ev_wdma_tag_q <= wdma_fin_tag;
    tags_ev_wdma_fw_q  <= wdma_fin_fw;
    tags_ev_wdma_err_q <= wdma_fin_err;
    tags_ev_wdma_sc_q  <= wdma_fin_sc;
    tags_ev_wdma_hot_q <= tag_dec(1'b1, wdma_fin_tag);
  end

  // The copy loads from the next state of the multiplexer register, so it
  // holds a list read in exactly the cycles that the register does. Like that
  // register it ignores ctl_clear.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_ev_list_valid_q <= 1'b0;
    end else begin
      tags_ev_list_valid_q <= rd_list_next_valid;
    end
  end

  always @(posedge clk) begin
    tags_ev_list_tag_q <= rd_list_next_tag;
  end

  // An nd_rdma error takes the port of the record table. The grant leaves
  // from a copy of that condition in a flop of its own, because the one the
  // join uses drives every tag's new-entry decode.
  assign new_grant = tags_grant_q;
  assign be_done_ready = rst_n;
  assign regs_post_ready = tags_run_q && !be_done_valid;

  assign ev_abort_all = tags_ev_abort_all_q;
  assign ev_be_valid = tags_ev_be_valid_q;
  assign ev_be_tag = tags_ev_be_tag_q;
  assign ev_be_hot = tags_ev_be_hot_q;
  assign ev_post_valid = tags_ev_post_valid_q;
  assign ev_post_tag = tags_ev_post_tag_q;
  assign ev_post_hot = tags_ev_post_hot_q;
  assign ev_xfer_valid = tags_ev_xfer_valid_q;
  assign ev_xfer_tag = tags_ev_xfer_tag_q;
  assign ev_xfer_d2h = tags_ev_xfer_d2h_q;
  assign ev_rdma_valid = tags_ev_rdma_valid_q;
  assign ev_rdma_tag = tags_ev_rdma_tag_q;
  assign ev_rdma_fw = tags_ev_rdma_fw_q;
  assign ev_rdma_err = tags_ev_rdma_err_q;
  assign ev_rdma_sc = tags_ev_rdma_sc_q;
  assign ev_rdma_hot = tags_ev_rdma_hot_q;
  assign ev_wdma_valid = tags_ev_wdma_valid_q;
  assign ev_wdma_tag = tags_ev_wdma_tag_q;
  assign ev_wdma_fw = tags_ev_wdma_fw_q;
  assign ev_wdma_err = tags_ev_wdma_err_q;
  assign ev_wdma_sc = tags_ev_wdma_sc_q;
  assign ev_wdma_hot = tags_ev_wdma_hot_q;
  assign ev_list_valid = tags_ev_list_valid_q;
  assign ev_list_tag = tags_ev_list_tag_q;

endmodule
