// PCIe controller sideband: MSI-X capability bits of every function and the VF FLR handshake

module nd_pcie_sb
  import nd_tb_pkg::*;
#(
    parameter int NUM_VF = 32
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    output logic [                       NUM_VF:0] msix_enable,
    output logic [                       NUM_VF:0] msix_func_mask,
    output logic [((NUM_VF > 0) ? NUM_VF : 1)-1:0] vf_flr_req,
    input  logic [((NUM_VF > 0) ? NUM_VF : 1)-1:0] vf_flr_done
);

  localparam int VF_BITS = (NUM_VF > 0) ? NUM_VF : 1;

  // cycles of the last request rise, done rise and done fall of each VF
  u64 req_at[int];
  u64 done_at[int];
  u64 done_fall_at[int];
  int unsigned done_rises;

  // MSI-X on and unmasked everywhere, as the release had it
  initial begin
    msix_enable = '1;
    msix_func_mask = '0;
    vf_flr_req = '0;
  end

  function automatic void set_function(int func, bit enable, bit mask);
    msix_enable[func] = enable;
    msix_func_mask[func] = mask;
  endfunction

  function automatic void set_all(bit enable, bit mask);
    msix_enable = enable ? '1 : '0;
    msix_func_mask = mask ? '1 : '0;
  endfunction

  // The request is set just after an edge, so the block sees it at the next one.
  task automatic flr_request(int vf);
    if (vf_flr_done[vf-1] !== 1'b0)
      fail($sformatf("sideband: FLR of VF %0d asked with done high", vf));
    @(posedge clk);
    #0.1 vf_flr_req[vf-1] = 1'b1;
    @(posedge clk);
  endtask

  // every VF at once, as a clear of VF Enable
  task automatic flr_request_all();
    @(posedge clk);
    #0.1 vf_flr_req = '1;
    @(posedge clk);
  endtask

  task automatic flr_wait_done(int vf, int unsigned timeout, output bit seen);
    int unsigned waited = 0;
    while (vf_flr_done[vf-1] !== 1'b1 && waited < timeout) begin
      @(posedge clk);
      waited++;
    end
    seen = (vf_flr_done[vf-1] === 1'b1);
  endtask

  task automatic flr_release(int vf, output bit fell);
    int unsigned waited = 0;
    @(posedge clk);
    #0.1 vf_flr_req[vf-1] = 1'b0;
    while (vf_flr_done[vf-1] !== 1'b0 && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    fell = (vf_flr_done[vf-1] === 1'b0);
  endtask

  // the PCIe controller is reset with the block
  always @(negedge rst_n) vf_flr_req = '0;

  logic [VF_BITS-1:0] req_q;
  logic [VF_BITS-1:0] done_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_q  <= '0;
      done_q <= '0;
    end else begin
      for (int vf = 1; vf <= VF_BITS; vf++) begin
        if (vf_flr_req[vf-1] && !req_q[vf-1]) req_at[vf] = cycle;
        if (vf_flr_done[vf-1] === 1'b1 && !done_q[vf-1]) begin
          done_at[vf] = cycle;
          done_rises++;
        end
        if (vf_flr_done[vf-1] === 1'b0 && done_q[vf-1]) done_fall_at[vf] = cycle;
      end
      req_q  <= vf_flr_req;
      done_q <= vf_flr_done;
    end
  end

endmodule
