// nd_skid under random valid and ready, and nd_rst_sync release timing

module tb;

  parameter int WIDTH = 12;
  parameter int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic async_rst_n;
  logic sync_rst_n;

  logic [WIDTH-1:0] expected[$];
  int errors = 0;
  int taken = 0;
  int push_pct;
  int pop_pct;

  always #1 clk = ~clk;

  nd_skid #(
      .WIDTH(WIDTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  nd_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (async_rst_n),
      .rst_sync_n(sync_rst_n)
  );

  task automatic run(int cycles, bit random_rates);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      if (random_rates && cycle % 300 == 0) begin
        push_pct = $urandom_range(20, 100);
        pop_pct  = $urandom_range(20, 100);
      end
      @(negedge clk);
      if (!in_valid || in_ready) begin
        in_valid = ($urandom_range(99) < push_pct);
        in_data  = WIDTH'($urandom());
      end
      out_ready = ($urandom_range(99) < pop_pct);
      @(posedge clk);
      if (out_valid && out_ready) begin
        if (expected.size() == 0 || out_data !== expected[0]) begin
          $error("slice gave %h, expected %h", out_data, expected.size() ? expected[0] : 'x);
          errors++;
        end
        if (expected.size() != 0) void'(expected.pop_front());
        taken++;
      end
      if (in_valid && in_ready) expected.push_back(in_data);
    end
  endtask

  task automatic check_rst_sync();
    // assertion reaches the output without a clock edge
    @(negedge clk);
    #0.25 async_rst_n = 1'b0;
    #0.25;
    if (sync_rst_n !== 1'b0) begin
      $error("synchronized reset did not assert at once");
      errors++;
    end
    @(negedge clk);
    async_rst_n = 1'b1;

    // release after two rising edges
    @(posedge clk);
    #0.5;
    if (sync_rst_n !== 1'b0) begin
      $error("synchronized reset released after one edge");
      errors++;
    end
    @(posedge clk);
    #0.5;
    if (sync_rst_n !== 1'b1) begin
      $error("synchronized reset not released after two edges");
      errors++;
    end
  endtask

  initial begin
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    async_rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    async_rst_n = 1'b1;
    check_rst_sync();

    run(CYCLES / 2, 1);

    // full rate in both directions
    push_pct = 100;
    pop_pct  = 100;
    run(10, 0);
    taken = 0;
    run(200, 0);
    if (taken != 200) begin
      $error("%0d beats in 200 cycles at full rate", taken);
      errors++;
    end

    // reset in mid-traffic, then an access in the first cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    @(negedge clk);
    expected.delete();
    if (out_valid !== 1'b0 || in_ready !== 1'b1) begin
      $error("slice not empty in reset");
      errors++;
    end
    rst_n = 1'b1;
    run(CYCLES / 2, 1);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
