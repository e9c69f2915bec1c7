// nd_ram_1r1w and nd_ram_sp against an array model: masked writes, reads
// one cycle later, data held between reads, old data on a same-cycle
// read and write of one address

module tb;

  parameter int WIDTH = 32;
  parameter int DEPTH = 64;
  parameter bit SINGLE_PORT = 0;
  parameter bit ROW_ONE_HOT = 0;
  parameter int CYCLES = 20000;

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic clk = 1'b0;
  logic wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;
  logic [WIDTH-1:0] wr_mask;
  logic rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] expected;
  bit expected_known = 0;
  int errors = 0;
  int reads = 0;
  int collisions = 0;

  always #1 clk = ~clk;

  if (SINGLE_PORT) begin : g_sp
    nd_ram_sp #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) dut (
        .clk    (clk),
        .en     (wr_en || rd_en),
        .we     (wr_en),
        .addr   (wr_en ? wr_addr : rd_addr),
        .wr_data(wr_data),
        .rd_data(rd_data)
    );
  end else begin : g_1r1w
    nd_ram_1r1w #(
        .WIDTH      (WIDTH),
        .DEPTH      (DEPTH),
        .ROW_ONE_HOT(ROW_ONE_HOT)
    ) dut (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .wr_mask(wr_mask),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_pos = 0; bit_pos < WIDTH; bit_pos += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // read data of the last read, checked half a cycle after the clock
  task automatic check_read();
    if (expected_known && rd_data !== expected) begin
      $error("read %h, expected %h", rd_data, expected);
      errors++;
    end
  endtask

  task automatic access (bit do_write, bit do_read, bit same_addr, bit full_mask);
    @(negedge clk);
    check_read();
    wr_en   = do_write;
    rd_en   = do_read;
    wr_addr = ADDR_W'($urandom_range(DEPTH - 1));
    rd_addr = same_addr ? wr_addr : ADDR_W'($urandom_range(DEPTH - 1));
    wr_data = random_word();
    wr_mask = (full_mask || SINGLE_PORT) ? '1 : random_word();
    @(posedge clk);
    if (do_read) begin
      expected = model[rd_addr];
      expected_known = 1;
      reads++;
      if (do_write && wr_addr == rd_addr) collisions++;
    end
    if (do_write) model[wr_addr] = (model[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
  endtask

  initial begin
    wr_en = 1'b0;
    rd_en = 1'b0;

    // fill every word, then read every word back
    for (int addr = 0; addr < DEPTH; addr++) begin
      @(negedge clk);
      wr_en   = 1'b1;
      rd_en   = 1'b0;
      wr_addr = ADDR_W'(addr);
      wr_data = random_word();
      wr_mask = '1;
      @(posedge clk);
      model[addr] = wr_data;
    end
    for (int addr = 0; addr < DEPTH; addr++) begin
      @(negedge clk);
      check_read();
      wr_en   = 1'b0;
      rd_en   = 1'b1;
      rd_addr = ADDR_W'(addr);
      @(posedge clk);
      expected = model[addr];
      expected_known = 1;
    end

    // random traffic; the single port does one access a cycle
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      bit do_write;
      bit do_read;
      do_write = $urandom_range(1);
      do_read  = $urandom_range(1);
      if (SINGLE_PORT && do_write) do_read = 0;
      access (do_write, do_read, !SINGLE_PORT && $urandom_range(7) == 0, $urandom_range(3) == 0);
    end

    @(negedge clk);
    check_read();
    $display("%0d reads, %0d with a write to the same word", reads, collisions);
    if (!SINGLE_PORT && collisions == 0) begin
      $error("no same-cycle read and write");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
