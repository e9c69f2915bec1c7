// PCIe controller sideband: MSI-X capability bits of every function and the VF FLR handshake

module nd_pcie_sb #(
    parameter int NUM_VF = 32
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    output logic [                       NUM_VF:0] msix_enable,
    output logic [                       NUM_VF:0] msix_func_mask,
    output logic [((NUM_VF > 0) ? NUM_VF : 1)-1:0] vf_flr_req,
    input  logic [((NUM_VF > 0) ? NUM_VF : 1)-1:0] vf_flr_done
);

  int unsigned flr_done_seen;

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

  // the function reset is not built, so done never rises
  always @(posedge clk) if (rst_n && vf_flr_done !== '0) flr_done_seen++;

endmodule
