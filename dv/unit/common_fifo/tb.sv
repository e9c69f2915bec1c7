// nd_fifo and nd_fifo_ram against a queue, with random traffic, back-pressure
// and a reset in mid-traffic

module tb;

  parameter int WIDTH = 16;
  parameter int DEPTH = 4;
  parameter bit IN_RAM = 0;
  parameter int CYCLES = 20000;

  localparam int CNT_W = $clog2(DEPTH + 1);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;
  logic [CNT_W-1:0] count;

  logic [WIDTH-1:0] expected[$];
  int errors = 0;
  int pushed = 0;
  int popped = 0;
  int full_cycles = 0;
  int push_pct;
  int pop_pct;

  always #1 clk = ~clk;

  if (IN_RAM) begin : g_ram
    nd_fifo_ram #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end else begin : g_flops
    nd_fifo #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(out_valid),
        .out_ready(out_ready),
        .out_data (out_data),
        .count    (count)
    );
  end

  // source and sink with their own rates, changed in phases
  task automatic run(int cycles, bit random_rates);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      if (random_rates && cycle % 500 == 0) begin
        push_pct = $urandom_range(10, 100);
        pop_pct  = $urandom_range(10, 100);
      end
      @(negedge clk);
      if (rst_n && count != expected.size()) begin
        $error("count %0d, model holds %0d", count, expected.size());
        errors++;
      end
      if (!in_valid || in_ready) begin
        in_valid = ($urandom_range(99) < push_pct);
        in_data  = WIDTH'($urandom());
      end
      out_ready = ($urandom_range(99) < pop_pct);
      @(posedge clk);
      if (out_valid && out_ready) begin
        if (expected.size() == 0) begin
          $error("pop from an empty model");
          errors++;
        end else begin
          if (out_data !== expected[0]) begin
            $error("popped %h, expected %h", out_data, expected[0]);
            errors++;
          end
          void'(expected.pop_front());
        end
        popped++;
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
        pushed++;
      end
      if (!in_ready) full_cycles++;
    end
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    repeat (3) @(negedge clk);
    expected.delete();
    rst_n = 1'b1;
  endtask

  initial begin
    in_valid  = 1'b0;
    out_ready = 1'b0;
    in_data   = '0;
    reset_dut();
    run(CYCLES / 2, 1);

    // fill to the top, then stream at full rate
    push_pct = 100;
    pop_pct  = 0;
    run(DEPTH + 8, 0);
    pop_pct = 100;
    run(8, 0);
    popped = 0;
    run(200, 0);
    // in_ready comes from a flop, so a full FIFO takes no entry in the cycle
    // it gives one; the RAM path needs four entries to cover its latency
    if (popped < 200 && DEPTH >= (IN_RAM ? 4 : 2)) begin
      $error("%0d entries in 200 cycles at full rate", popped);
      errors++;
    end

    // reset with entries inside, then an access in the first cycle after it
    reset_dut();
    if (out_valid || count != 0 || !in_ready) begin
      $error("not empty after reset");
      errors++;
    end
    run(CYCLES / 2, 1);

    // drain
    push_pct = 0;
    pop_pct  = 100;
    run(DEPTH + 4, 0);
    if (expected.size() != 0) begin
      $error("%0d entries left behind", expected.size());
      errors++;
    end

    $display("pushed %0d, popped %0d, full for %0d cycles", pushed, popped, full_cycles);
    if (full_cycles == 0) begin
      $error("never filled");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
