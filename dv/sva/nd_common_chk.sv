// Checkers of the common library, bound into every instance

// FIFO in flops or in RAM: flags follow the count, nothing is lost,
// duplicated or reordered
module nd_fifo_chk #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter bit FLOPS = 1
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  logic [WIDTH-1:0] model[$];
  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  nd_hs_chk #(
      .WIDTH(WIDTH),
      .CHECK_KNOWN(0)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

  count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH)
  else $error("%m: count %0d over depth %0d", count, DEPTH);

  ready_flag :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (count < DEPTH))
  else $error("%m: in_ready disagrees with count %0d", count);

  count_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1 |=> count == $past(
      count
  ) + $past(
      push
  ) - $past(
      pop
  ))
  else $error("%m: count stepped wrong");

  valid_flag :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> count != 0)
  else $error("%m: out_valid on an empty FIFO");

  if (FLOPS) begin : g_flops
    valid_at_once :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != 0))
    else $error("%m: out_valid disagrees with count %0d", count);
  end else begin : g_ram
    valid_soon :
    assert property (@(posedge clk) disable iff (!rst_n) count != 0 |-> ##[0:2] out_valid)
    else $error("%m: entries held back from the output");
  end

  // scoreboard of the contents
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (pop) begin
        data_order :
        assert (model.size() != 0 && out_data === model[0])
        else $error("%m: popped %h, expected %h", out_data, model.size() != 0 ? model[0] : 'x);
        if (model.size() != 0) void'(model.pop_front());
      end
      if (push) model.push_back(in_data);
    end
  end

endmodule

// register slice: the output follows the valid/ready rules and carries the
// input beats in order
module nd_skid_chk #(
    parameter int WIDTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic [WIDTH-1:0] model[$];

  nd_hs_chk #(
      .WIDTH(WIDTH),
      .CHECK_KNOWN(0)
  ) u_out (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(out_valid),
      .ready(out_ready),
      .data (out_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model.delete();
    end else begin
      if (out_valid && out_ready) begin
        data_order :
        assert (model.size() != 0 && out_data === model[0])
        else $error("%m: slice gave %h out of order", out_data);
        if (model.size() != 0) void'(model.pop_front());
      end
      if (in_valid && in_ready) model.push_back(in_data);
      occupancy :
      assert (model.size() <= 2)
      else $error("%m: slice holds %0d beats", model.size());
    end
  end

endmodule

// round-robin arbiter: one grant among the requests, none without one
module nd_rr_arb_chk #(
    parameter int WIDTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [WIDTH-1:0] req,
    input logic advance,
    input logic gnt_valid,
    input logic [WIDTH-1:0] gnt_onehot,
    input logic [(WIDTH > 1 ? $clog2(WIDTH) : 1)-1:0] gnt_index
);

  grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      gnt_onehot
  ) && ((gnt_onehot & ~req) == 0))
  else $error("%m: grant %b for requests %b", gnt_onehot, req);

  grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid == (req != 0))
  else $error("%m: gnt_valid disagrees with requests");

  grant_index :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid |-> gnt_onehot[gnt_index])
  else $error("%m: gnt_index %0d disagrees with one-hot %b", gnt_index, gnt_onehot);

  advance_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(advance))
  else $error("%m: advance is unknown");

endmodule

// 1R1W RAM: enables stay known once known, addresses in range. The RAM has
// no reset, so unknown enables before the first known cycle are let pass.
// The first clock edge is not checked either, because a two-state start may
// leave the reset synchronizer low with no falling edge, and the registers
// that drive the RAM then hold their random start values up to that edge.
module nd_ram_1r1w_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64
) (
    input logic clk,
    input logic wr_en,
    input logic [(DEPTH > 1 ? $clog2(DEPTH) : 1)-1:0] wr_addr,
    input logic rd_en,
    input logic [(DEPTH > 1 ? $clog2(DEPTH) : 1)-1:0] rd_addr
);

  logic clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  enables_known :
  assert property (@(posedge clk) !$isunknown({wr_en, rd_en}) |=> !$isunknown({wr_en, rd_en}))
  else $error("%m: enable unknown");

  write_in_range :
  assert property (@(posedge clk) disable iff (!clocked) wr_en === 1'b1 |-> !$isunknown(
      wr_addr
  ) && wr_addr < DEPTH)
  else $error("%m: write address %0h out of range", wr_addr);

  read_in_range :
  assert property (@(posedge clk) disable iff (!clocked) rd_en === 1'b1 |-> !$isunknown(
      rd_addr
  ) && rd_addr < DEPTH)
  else $error("%m: read address %0h out of range", rd_addr);

endmodule

// single-port RAM: enable stays known once known, address in range, from
// the second clock edge as above
module nd_ram_sp_chk #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [(DEPTH > 1 ? $clog2(DEPTH) : 1)-1:0] addr
);

  enable_known :
  assert property (@(posedge clk) !$isunknown(
      en
  ) |=> !$isunknown(
      en
  ) && (en !== 1'b1 || !$isunknown(
      we
  )))
  else $error("%m: enable unknown");

  logic clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  access_in_range :
  assert property (@(posedge clk) disable iff (!clocked) en === 1'b1 |-> !$isunknown(
      addr
  ) && addr < DEPTH)
  else $error("%m: address %0h out of range", addr);

endmodule

// host read mux: AR priority, R beats steered by RID without loss
module nd_axi_rd_mux_chk (
    input logic clk,
    input logic rst_n,
    input logic s0_arvalid,
    input logic s0_arready,
    input logic s1_arvalid,
    input logic s1_arready,
    input logic s2_arvalid,
    input logic s2_arready,
    input logic [63:0] s0_araddr,
    input logic [63:0] s1_araddr,
    input logic [63:0] s2_araddr,
    input logic [5:0] s0_aruser,
    input logic [5:0] s1_aruser,
    input logic [5:0] s2_aruser,
    input logic s0_rvalid,
    input logic s1_rvalid,
    input logic s2_rvalid,
    input logic [7:0] s_rid,
    input logic [255:0] s_rdata,
    input logic m_arvalid,
    input logic m_arready,
    input logic [7:0] m_arid,
    input logic [63:0] m_araddr,
    input logic [7:0] m_arlen,
    input logic [5:0] m_aruser,
    input logic m_rvalid,
    input logic m_rready,
    input logic [7:0] m_rid,
    input logic [255:0] m_rdata,
    input logic list_valid_q
);

  wire r_take = m_rvalid && m_rready;

  nd_hs_chk #(
      .WIDTH(86)
  ) u_ar (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_arvalid),
      .ready(m_arready),
      .data ({m_aruser, m_arid, m_araddr, m_arlen})
  );

  // each aruser leaves with the address it came with
  logic [69:0] ar_sent[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_sent.delete();
    end else begin
      if (m_arvalid && m_arready) begin
        aruser_with_address :
        assert (ar_sent.size() > 0 && ar_sent[0] == {m_aruser, m_araddr})
        else $error("%m: AR at %h carries user %0d, not the one it came with", m_araddr, m_aruser);
        if (ar_sent.size() > 0) void'(ar_sent.pop_front());
      end
      if (s0_arvalid && s0_arready) ar_sent.push_back({s0_aruser, s0_araddr});
      if (s1_arvalid && s1_arready) ar_sent.push_back({s1_aruser, s1_araddr});
      if (s2_arvalid && s2_arready) ar_sent.push_back({s2_aruser, s2_araddr});
    end
  end

  ar_priority :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!s1_arready || !s0_arvalid) && (!s2_arready || (!s0_arvalid && !s1_arvalid)))
  else $error("%m: AR granted out of priority");

  ar_ready_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {s0_arready && s0_arvalid, s1_arready && s1_arvalid, s2_arready && s2_arvalid}
  ))
  else $error("%m: two AR taken at once");

  // Addresses held in the slice. An s1 address is taken exactly when it can
  // go straight to the output register and s0 is not waiting.
  logic [1:0] ar_held;
  wire ar_in_take = (s0_arvalid && s0_arready) || (s1_arvalid && s1_arready) ||
      (s2_arvalid && s2_arready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ar_held <= 2'd0;
    else ar_held <= ar_held + 2'(ar_in_take) - 2'(m_arvalid && m_arready);
  end

  ar_s1_straight :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_arvalid && s1_arready |=> m_arvalid && {m_aruser, m_araddr} == $past(
      {s1_aruser, s1_araddr}
  ))
  else $error("%m: walker AR not on the host port in the cycle after it was taken");

  ar_s1_taken_when_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      s1_arvalid && !s0_arvalid |-> s1_arready == (ar_held == 2'd0 || (ar_held == 2'd1 && m_arready)))
  else $error("%m: walker AR taken into the spare register or held with the slice free");

  list_register_on_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      list_valid_q == (m_arvalid && m_arid[7:6] == 2'd1))
  else $error("%m: list read register %b with AR %h on the host port", list_valid_q, m_arid);

  rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_rready)
  else $error("%m: RREADY low outside reset");

  r_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({s0_rvalid, s1_rvalid, s2_rvalid}))
  else $error("%m: one R beat given to two sources");

  r_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_take && (m_rid[7:6] <= 2) |=> s_rid == $past(
      m_rid
  ) && s_rdata == $past(
      m_rdata
  ) && (s0_rvalid == ($past(
      m_rid[7:6]
  ) == 0)) && (s1_rvalid == ($past(
      m_rid[7:6]
  ) == 1)) && (s2_rvalid == ($past(
      m_rid[7:6]
  ) == 2)))
  else $error("%m: R beat of RID %h misrouted", $past(m_rid));

  r_from_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s0_rvalid || s1_rvalid || s2_rvalid) |-> $past(
      r_take
  ))
  else $error("%m: R beat without a host beat");

  r_known_source :
  assert property (@(posedge clk) disable iff (!rst_n) r_take |-> m_rid[7:6] != 2'd3)
  else $error("%m: RID %h names no source", m_rid);

endmodule

// host write mux: AW priority, W beats of each burst whole and in AW order,
// B steered by BID
module nd_axi_wr_mux_chk #(
    parameter logic [7:0] S0_ID = 8'h01,
    parameter logic [7:0] S1_ID = 8'h02,
    parameter logic [7:0] S2_ID = 8'h03
) (
    input logic clk,
    input logic rst_n,
    input logic s0_awvalid,
    input logic s0_awready,
    input logic [7:0] s0_awlen,
    input logic [63:0] s0_awaddr,
    input logic [5:0] s0_awuser,
    input logic [2:0] s0_awslack,
    input logic s0_wvalid,
    input logic s0_wready,
    input logic s0_wlast,
    input logic s0_bvalid,
    input logic s1_awvalid,
    input logic s1_awready,
    input logic s1_room,
    input logic s1_awdue,
    input logic s1_awlate,
    input logic [7:0] s1_awlen,
    input logic [63:0] s1_awaddr,
    input logic [5:0] s1_awuser,
    input logic s1_wvalid,
    input logic s1_wready,
    input logic s1_wlast,
    input logic s1_bvalid,
    input logic s2_awvalid,
    input logic s2_awready,
    input logic [7:0] s2_awlen,
    input logic [63:0] s2_awaddr,
    input logic [5:0] s2_awuser,
    input logic s2_wvalid,
    input logic s2_wready,
    input logic s2_wlast,
    input logic s2_bvalid,
    input logic m_awvalid,
    input logic m_awready,
    input logic [7:0] m_awid,
    input logic [63:0] m_awaddr,
    input logic [7:0] m_awlen,
    input logic [5:0] m_awuser,
    input logic m_wvalid,
    input logic m_wready,
    input logic [255:0] m_wdata,
    input logic [31:0] m_wstrb,
    input logic m_wlast,
    input logic m_bvalid,
    input logic m_bready,
    input logic [7:0] m_bid
);

  typedef struct {
    int src;
    int beats;
  } burst_t;

  burst_t order[$];
  int beat_count;
  wire [2:0] aw_take = {
    s2_awvalid && s2_awready, s1_awvalid && s1_awready, s0_awvalid && s0_awready
  };
  wire [2:0] w_take = {s2_wvalid && s2_wready, s1_wvalid && s1_wready, s0_wvalid && s0_wready};
  wire [2:0] w_last = {s2_wlast, s1_wlast, s0_wlast};
  wire [23:0] aw_len = {s2_awlen, s1_awlen, s0_awlen};

  nd_hs_chk #(
      .WIDTH(86)
  ) u_aw (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_awvalid),
      .ready(m_awready),
      .data ({m_awuser, m_awid, m_awaddr, m_awlen})
  );

  // each awuser leaves with the address it came with
  logic [69:0] aw_sent[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_sent.delete();
    end else begin
      if (m_awvalid && m_awready) begin
        awuser_with_address :
        assert (aw_sent.size() > 0 && aw_sent[0] == {m_awuser, m_awaddr})
        else $error("%m: AW at %h carries user %0d, not the one it came with", m_awaddr, m_awuser);
        if (aw_sent.size() > 0) void'(aw_sent.pop_front());
      end
      if (aw_take[0]) aw_sent.push_back({s0_awuser, s0_awaddr});
      if (aw_take[1]) aw_sent.push_back({s1_awuser, s1_awaddr});
      if (aw_take[2]) aw_sent.push_back({s2_awuser, s2_awaddr});
    end
  end

  nd_hs_chk #(
      .WIDTH(289)
  ) u_w (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_wvalid),
      .ready(m_wready),
      .data ({m_wdata, m_wstrb, m_wlast})
  );

  // Between a CQE and an MSI-X address the one with fewer cycles to spare
  // goes, the MSI-X address on a tie. A CQE address with a late Read behind
  // it has none, one with a due Read has one, any other has more than an
  // MSI-X address can offer.
  wire cqe_first = s1_room &&
      ((s1_awlate && s0_awslack >= 3'd1) || (s1_awdue && s0_awslack >= 3'd2));

  aw_priority :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!s1_awready || !s0_awvalid || cqe_first) && (!s2_awready || (!s0_awvalid && !s1_awvalid)))
  else $error("%m: AW granted out of priority");

  aw_cqe_first :
  assert property (@(posedge clk) disable iff (!rst_n) (s1_awvalid && cqe_first) |-> !s0_awready)
  else $error("%m: MSI-X address with %0d cycles to spare passed a CQE address", s0_awslack);

  aw_late_due :
  assert property (@(posedge clk) disable iff (!rst_n) s1_awvalid && s1_awlate |-> s1_awdue)
  else $error("%m: CQE address late but not due");

  aw_msix_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
      s0_awvalid && s0_awready |-> !m_awvalid || m_awready)
  else $error("%m: MSI-X address taken behind a stalled host address");

  aw_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(aw_take))
  else $error("%m: two AW taken at once");

  w_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(w_take))
  else $error("%m: two W beats taken at once");

  bready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_bready)
  else $error("%m: BREADY low outside reset");

  b_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s0_bvalid == (m_bvalid && m_bready && m_bid == S0_ID)) &&
      (s1_bvalid == (m_bvalid && m_bready && m_bid == S1_ID)) &&
      (s2_bvalid == (m_bvalid && m_bready && m_bid == S2_ID)))
  else $error("%m: B of BID %h misrouted", m_bid);

  // W beats taken from the sources against the AWs taken from them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order.delete();
      beat_count <= 0;
    end else begin
      for (int src = 0; src < 3; src++) begin
        if (aw_take[src]) order.push_back('{src: src, beats: aw_len[src*8+:8] + 1});
      end
      for (int src = 0; src < 3; src++) begin
        if (w_take[src]) begin
          w_in_order :
          assert (order.size() != 0 && order[0].src == src)
          else $error("%m: W beat of source %0d out of AW order", src);
          if (order.size() != 0) begin
            w_last_place :
            assert (w_last[src] == (beat_count + 1 == order[0].beats))
            else
              $error(
                  "%m: WLAST of source %0d on beat %0d of %0d", src, beat_count + 1, order[0].beats
              );
            if (beat_count + 1 == order[0].beats) begin
              void'(order.pop_front());
              beat_count <= 0;
            end else begin
              beat_count <= beat_count + 1;
            end
          end
        end
      end
    end
  end

endmodule

bind nd_fifo nd_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .FLOPS(1)
) u_nd_fifo_chk (.*);

bind nd_fifo_ram nd_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .FLOPS(0)
) u_nd_fifo_chk (.*);

bind nd_skid nd_skid_chk #(.WIDTH(WIDTH)) u_nd_skid_chk (.*);

bind nd_rr_arb nd_rr_arb_chk #(.WIDTH(WIDTH)) u_nd_rr_arb_chk (.*);

bind nd_ram_1r1w nd_ram_1r1w_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_nd_ram_1r1w_chk (.*);

bind nd_ram_sp nd_ram_sp_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_nd_ram_sp_chk (.*);

bind nd_axi_rd_mux nd_axi_rd_mux_chk u_nd_axi_rd_mux_chk (.*);

bind nd_axi_wr_mux nd_axi_wr_mux_chk #(
    .S0_ID(S0_ID),
    .S1_ID(S1_ID),
    .S2_ID(S2_ID)
) u_nd_axi_wr_mux_chk (.*);
