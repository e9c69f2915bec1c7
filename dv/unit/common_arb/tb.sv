// nd_find_first, nd_ffs, nd_rr_pick and nd_rr_arb against reference loops

module tb;

  parameter int WIDTH = 8;
  parameter int CYCLES = 20000;

  localparam int IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [WIDTH-1:0] req;
  logic [IDX_W-1:0] ptr;
  logic advance;
  logic ff_found;
  logic [WIDTH-1:0] ff_onehot;
  logic [IDX_W-1:0] ff_index;
  logic ffs_found;
  logic [IDX_W-1:0] ffs_index;
  logic pick_found;
  logic [IDX_W-1:0] pick_index;
  logic gnt_valid;
  logic [WIDTH-1:0] gnt_onehot;
  logic [IDX_W-1:0] gnt_index;

  int errors = 0;
  int last_grant;
  int density;

  always #1 clk = ~clk;

  nd_find_first #(
      .WIDTH(WIDTH)
  ) u_find_first (
      .in_vec(req),
      .found (ff_found),
      .onehot(ff_onehot),
      .index (ff_index)
  );

  nd_ffs #(
      .WIDTH(WIDTH)
  ) u_ffs (
      .in_vec(req),
      .found (ffs_found),
      .index (ffs_index)
  );

  nd_rr_pick #(
      .WIDTH(WIDTH)
  ) u_pick (
      .req  (req),
      .ptr  (ptr),
      .found(pick_found),
      .index(pick_index)
  );

  nd_rr_arb #(
      .WIDTH(WIDTH)
  ) u_arb (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req),
      .advance   (advance),
      .gnt_valid (gnt_valid),
      .gnt_onehot(gnt_onehot),
      .gnt_index (gnt_index)
  );

  // first request at or after start, wrapping; -1 if none
  function automatic int first_from(logic [WIDTH-1:0] vec, int start);
    for (int step = 0; step < WIDTH; step++) begin
      int pos = (start + step) % WIDTH;
      if (vec[pos]) return pos;
    end
    return -1;
  endfunction

  task automatic check(string what, bit ok);
    if (!ok) begin
      $error("%s: req %b ptr %0d", what, req, ptr);
      errors++;
    end
  endtask

  initial begin
    req = '0;
    ptr = '0;
    advance = 1'b0;
    last_grant = WIDTH - 1;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int lowest;
      int pick;
      int grant;
      if (cycle % 1000 == 0) density = $urandom_range(1, 100);
      @(negedge clk);
      for (int bit_pos = 0; bit_pos < WIDTH; bit_pos++)
      req[bit_pos] = ($urandom_range(99) < density);
      ptr = IDX_W'($urandom_range(WIDTH - 1));
      advance = $urandom_range(3) != 0;
      #0.5;

      lowest = first_from(req, 0);
      check("find_first found", ff_found == (lowest >= 0));
      check("ffs found", ffs_found == (lowest >= 0));
      if (lowest >= 0) begin
        check("find_first index", ff_index == lowest);
        check("find_first one-hot", ff_onehot == (WIDTH'(1) << lowest));
        check("ffs index", ffs_index == lowest);
      end else begin
        check("find_first one-hot", ff_onehot == '0);
      end

      pick = first_from(req, int'(ptr));
      check("rr_pick found", pick_found == (pick >= 0));
      if (pick >= 0) check("rr_pick index", pick_index == pick);

      grant = first_from(req, (last_grant + 1) % WIDTH);
      check("rr_arb valid", gnt_valid == (grant >= 0));
      if (grant >= 0) begin
        check("rr_arb index", gnt_index == grant);
        check("rr_arb one-hot", gnt_onehot == (WIDTH'(1) << grant));
      end
      @(posedge clk);
      if (advance && grant >= 0) last_grant = grant;
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
