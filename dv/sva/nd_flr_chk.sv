// Port rules of the function reset: the stop at the host port and the FLR handshake

module nd_flr_chk
  import nd_tb_pkg::*;
#(
    parameter int NUM_VF = 32
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [((NUM_VF > 0) ? NUM_VF : 1)-1:0] pcie_vf_flr_req,
    input logic [((NUM_VF > 0) ? NUM_VF : 1)-1:0] pcie_vf_flr_done,
    input logic                                   host_arvalid,
    input logic                                   host_arready,
    input logic [                            7:0] host_arid,
    input logic [                            5:0] host_aruser,
    input logic                                   host_rvalid,
    input logic                                   host_rready,
    input logic [                            7:0] host_rid,
    input logic                                   host_rlast,
    input logic                                   host_awvalid,
    input logic                                   host_awready,
    input logic [                            7:0] host_awid,
    input logic [                            5:0] host_awuser,
    input logic                                   host_bvalid,
    input logic                                   host_bready,
    input logic [                            7:0] host_bid
);

  localparam int VF_BITS = (NUM_VF > 0) ? NUM_VF : 1;

  // the block must lower done this soon after the request falls
  localparam int DONE_FALL_MAX = 16;

  localparam bit [7:0] WID_WDMA = 8'h03;

  int unsigned faults;
  int unsigned late_transactions;
  int unsigned late_data_bursts;
  int unsigned done_checked;

  function automatic void fault(string name);
    faults++;
    $error("[%0d] %s", cycle, name);
  endfunction

  // first cycle of each VF's FLR request, while its handshake runs, and the
  // cycles before it in which the host held each address channel back
  u64 flr_at[int];
  u64 flr_ar_stalls[int];
  u64 flr_aw_stalls[int];
  u64 ar_stalls;
  u64 aw_stalls;

  // host transactions open, by function, and the last response of each function
  int ar_func_of[int][$];
  int aw_func_of[int][$];
  int ar_open[int];
  int aw_open[int];
  u64 last_response[int];

  // Data write bursts of each stopped VF first presented after its bound,
  // counted per reset (the cause cycle they were counted against)
  int unsigned data_late_count[int];
  u64 data_late_stop[int];

  logic ar_held;
  logic aw_held;
  logic [VF_BITS-1:0] req_q;
  logic [VF_BITS-1:0] done_q;
  int unsigned done_low_wait[int];

  // Earliest cause of a stop of the function, from the FLR port or the
  // reference model, and the stall cycles of the channel before it. An address
  // held back by the host keeps the ones queued behind it, so every stall
  // cycle since the cause moves the bound by one.
  function automatic bit stop_known(int func, bit write, output u64 at, output u64 stalls);
    bit known = 0;
    at = '1;
    stalls = 0;
    if (flr_at.exists(func)) begin
      at = flr_at[func];
      stalls = write ? flr_aw_stalls[func] : flr_ar_stalls[func];
      known = 1;
    end
    if (func_stop_at.exists(func) && func_stop_at[func] < at) begin
      at = func_stop_at[func];
      stalls = write ? stop_aw_stalls[func] : stop_ar_stalls[func];
      known = 1;
    end
    return known;
  endfunction

  function automatic u64 deadline(int func, bit write);
    u64 at;
    u64 stalls;
    void'(stop_known(func, write, at, stalls));
    return at + STOP_PORT_LAG + ((write ? aw_stalls : ar_stalls) - stalls);
  endfunction

  function automatic bit late(logic [5:0] user, bit write);
    u64 at;
    u64 stalls;
    int func = int'(user);
    if (func < 1 || func > NUM_VF) return 0;
    if (!stop_known(func, write, at, stalls)) return 0;
    return cycle > deadline(func, write);
  endfunction

  function automatic string stop_text(logic [5:0] user, bit write);
    u64 at;
    u64 stalls;
    void'(stop_known(int'(user), write, at, stalls));
    return $sformatf(
        "function %0d at %0d, stop cause at %0d, bound %0d with the stalls since",
        user,
        cycle,
        at,
        deadline(
            int'(user), write
        )
    );
  endfunction

  function automatic bit quiet(int func);
    return !(ar_open.exists(func) && ar_open[func] > 0) &&
        !(aw_open.exists(func) && aw_open[func] > 0);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_held <= 0;
      aw_held <= 0;
      req_q   <= '0;
      done_q  <= '0;
      flr_at.delete();
      ar_func_of.delete();
      aw_func_of.delete();
      ar_open.delete();
      aw_open.delete();
      done_low_wait.delete();
      data_late_count.delete();
      data_late_stop.delete();
      ar_stalls <= 0;
      aw_stalls <= 0;
    end else begin
      // No AR or AW of a stopped function first presented after its bound.
      // Checked here, where the stall counts hold the cycles before this one.
      if (host_arvalid && !ar_held) begin
        a_flr_ar_stop :
        assert (!late(host_aruser, 0))
        else begin
          late_transactions++;
          fault({"a_flr_ar_stop: AR of ", stop_text(host_aruser, 0)});
        end
      end
      // The data writes decided before the stop may still come out behind
      // their bound, up to STOP_DATA_BURSTS of them per reset.
      if (host_awvalid && !aw_held && host_awid == WID_WDMA && late(host_awuser, 1)) begin
        automatic int func = int'(host_awuser);
        automatic u64 at;
        automatic u64 stalls;
        void'(stop_known(func, 1, at, stalls));
        if (!data_late_stop.exists(func) || data_late_stop[func] != at) begin
          data_late_stop[func]  = at;
          data_late_count[func] = 0;
        end
        data_late_count[func]++;
        late_data_bursts++;
        a_flr_data_stop :
        assert (data_late_count[func] <= STOP_DATA_BURSTS)
        else begin
          late_transactions++;
          fault($sformatf(
                "a_flr_data_stop: data write burst %0d of %s",
                data_late_count[func],
                stop_text(
                    host_awuser, 1
                )
                ));
        end
      end else if (host_awvalid && !aw_held) begin
        a_flr_aw_stop :
        assert (!late(host_awuser, 1))
        else begin
          late_transactions++;
          fault({"a_flr_aw_stop: AW of ", stop_text(host_awuser, 1)});
        end
      end
      if (host_arvalid && !host_arready) ar_stalls <= ar_stalls + 1;
      if (host_awvalid && !host_awready) aw_stalls <= aw_stalls + 1;
      ar_held <= host_arvalid && !host_arready;
      aw_held <= host_awvalid && !host_awready;

      // open transactions by function, same IDs in order
      if (host_arvalid && host_arready) begin
        ar_func_of[host_arid].push_back(host_aruser);
        ar_open[host_aruser]++;
      end
      if (host_rvalid && host_rready && host_rlast) begin
        if (ar_func_of.exists(host_rid) && ar_func_of[host_rid].size() > 0) begin
          automatic int func = ar_func_of[host_rid].pop_front();
          ar_open[func]--;
          last_response[func] = cycle;
        end
      end
      if (host_awvalid && host_awready) begin
        aw_func_of[host_awid].push_back(host_awuser);
        aw_open[host_awuser]++;
      end
      if (host_bvalid && host_bready) begin
        if (aw_func_of.exists(host_bid) && aw_func_of[host_bid].size() > 0) begin
          automatic int func = aw_func_of[host_bid].pop_front();
          aw_open[func]--;
          last_response[func] = cycle;
        end
      end

      // the handshake of each VF
      for (int vf = 1; vf <= VF_BITS; vf++) begin
        automatic bit req = pcie_vf_flr_req[vf-1];
        automatic bit done = (pcie_vf_flr_done[vf-1] === 1'b1);
        if (pcie_vf_flr_done[vf-1] !== 1'b0 && pcie_vf_flr_done[vf-1] !== 1'b1)
          fault($sformatf("a_flr_done_known: done of VF %0d is %b", vf, pcie_vf_flr_done[vf-1]));
        if (NUM_VF == 0 && done) fault("a_flr_done_unbuilt: FLR done high with NUM_VF = 0");
        if (req && !req_q[vf-1]) begin
          if (done) fault($sformatf("a_flr_req_rise: request of VF %0d rose with done high", vf));
          flr_at[vf] = cycle;
          flr_ar_stalls[vf] = ar_stalls;
          flr_aw_stalls[vf] = aw_stalls;
        end
        if (done && !done_q[vf-1]) begin
          done_checked++;
          if (!req) fault($sformatf("a_flr_done_rise: done of VF %0d rose with no request", vf));
          if (!quiet(vf))
            fault($sformatf(
                  "a_flr_done_quiet: done of VF %0d at %0d with %0d reads and %0d writes of it open",
                  vf,
                  cycle,
                  ar_open.exists(
                      vf
                  ) ? ar_open[vf] : 0,
                  aw_open.exists(
                      vf
                  ) ? aw_open[vf] : 0
                  ));
        end
        if (!done && done_q[vf-1] && req)
          fault($sformatf("a_flr_done_hold: done of VF %0d fell with the request high", vf));
        if (done && !req) begin
          done_low_wait[vf]++;
          if (done_low_wait[vf] == DONE_FALL_MAX)
            fault($sformatf(
                  "a_flr_done_fall: done of VF %0d still high %0d cycles after the request fell",
                  vf,
                  DONE_FALL_MAX
                  ));
        end else done_low_wait[vf] = 0;
        // the stop ends with the handshake
        if (!done && done_q[vf-1]) flr_at.delete(vf);
      end
      req_q  <= pcie_vf_flr_req;
      done_q <= pcie_vf_flr_done;
    end
  end

endmodule

bind nd_top nd_flr_chk #(
    .NUM_VF(NUM_VF)
) u_flr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pcie_vf_flr_req (pcie_vf_flr_req),
    .pcie_vf_flr_done(pcie_vf_flr_done),
    .host_arvalid    (host_arvalid),
    .host_arready    (host_arready),
    .host_arid       (host_arid),
    .host_aruser     (host_aruser),
    .host_rvalid     (host_rvalid),
    .host_rready     (host_rready),
    .host_rid        (host_rid),
    .host_rlast      (host_rlast),
    .host_awvalid    (host_awvalid),
    .host_awready    (host_awready),
    .host_awid       (host_awid),
    .host_awuser     (host_awuser),
    .host_bvalid     (host_bvalid),
    .host_bready     (host_bready),
    .host_bid        (host_bid)
);
