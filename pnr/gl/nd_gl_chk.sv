// Gate-level check of nd_top: control outputs known once reset is released

module nd_gl_chk #(
    parameter int VF_W = 1
) (
    input wire clk,
    input wire rst_n,
    input wire bar_awready,
    input wire bar_wready,
    input wire bar_bvalid,
    input wire bar_arready,
    input wire bar_rvalid,
    input wire host_awvalid,
    input wire host_wvalid,
    input wire host_bready,
    input wire host_arvalid,
    input wire host_rready,
    input wire be_cmd_valid,
    input wire h2d_tvalid,
    input wire d2h_tready,
    input wire be_done_ready,
    input wire fw_awready,
    input wire fw_wready,
    input wire fw_bvalid,
    input wire fw_arready,
    input wire fw_rvalid,
    input wire fw_irq,
    input wire [VF_W-1:0] pcie_vf_flr_done
);

  // The testbench adds this count to its error total, as it does for the
  // invariant checker of the RTL runs, so the name must stay faults.
  int faults = 0;
  int cycles_out_of_reset = 0;

  wire [VF_W+19:0] controls = {
    bar_awready,
    bar_wready,
    bar_bvalid,
    bar_arready,
    bar_rvalid,
    host_awvalid,
    host_wvalid,
    host_bready,
    host_arvalid,
    host_rready,
    be_cmd_valid,
    h2d_tvalid,
    d2h_tready,
    be_done_ready,
    fw_awready,
    fw_wready,
    fw_bvalid,
    fw_arready,
    fw_rvalid,
    fw_irq,
    pcie_vf_flr_done
  };

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      cycles_out_of_reset <= cycles_out_of_reset + 1;
      if ($isunknown(controls)) begin
        faults <= faults + 1;
        if (faults < 10)
          $display(
              "%t gate level: unknown control output %b, %0d cycles after reset",
              $time,
              controls,
              cycles_out_of_reset
          );
      end
    end
  end

  final
    $display(
        "gate level: %0d cycles out of reset, %0d with an unknown control output",
        cycles_out_of_reset,
        faults
    );

endmodule

bind nd_top nd_gl_chk #(.VF_W((NUM_VF > 0) ? NUM_VF : 1)) u_inv_chk (.*);
