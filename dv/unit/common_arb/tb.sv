// nd_find_first, nd_ffs, nd_rr_pick, nd_rr_arb and nd_group_pick against
// reference loops

module tb;

  parameter int WIDTH = 8;
  parameter int CYCLES = 20000;
  parameter int PICK_TAGS = 64;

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

  localparam int PICK_W = $clog2(PICK_TAGS);
  localparam int PICK_GROUP = (PICK_TAGS > 32) ? 32 : PICK_TAGS;
  localparam int PICK_GROUPS = PICK_TAGS / PICK_GROUP;

  logic [PICK_TAGS-1:0] pick_req;
  logic [PICK_TAGS-1:0] pick_req_new;
  logic pick_take;
  logic group_found;
  logic [PICK_W-1:0] group_index;
  logic [PICK_GROUP-1:0] group_onehot;

  int errors = 0;
  int pick_errors = 0;
  int pick_takes = 0;
  int model_group_ptr;
  int model_inner_ptr[PICK_GROUPS];
  int takes_waited[PICK_TAGS];
  int longest_wait;
  int below_sets;
  bit pick_done;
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

  nd_group_pick #(
      .NUM_TAGS(PICK_TAGS),
      .INNER_ROUND_ROBIN(1)
  ) u_group_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .clr    (1'b0),
      .req    (pick_req),
      .req_new(pick_req_new),
      .take   (pick_take),
      .found  (group_found),
      .index  (group_index),
      .onehot (group_onehot)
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

    wait (pick_done);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  // Group pick with a pointer per group. The model chooses the group from
  // the requests of the cycle before (without the bit whose clear lands then,
  // with the ones set then) from the group after the last take, and the bit
  // from the group's own pointer. The caller clears a taken bit one cycle
  // after the take and never takes in that cycle.

  function automatic int group_first(logic [PICK_TAGS-1:0] vec, int start);
    for (int step = 0; step < PICK_GROUPS; step++) begin
      int group = (start + step) % PICK_GROUPS;
      if (vec[group*PICK_GROUP+:PICK_GROUP] != '0) return group;
    end
    return -1;
  endfunction

  task automatic pick_check(string what, bit ok);
    if (!ok) begin
      $error("group pick %s: req %h found %0d index %0d", what, pick_req, group_found, group_index);
      pick_errors++;
    end
  endtask

  initial begin
    logic [PICK_TAGS-1:0] seen;
    logic took_before;
    int taken_tag;
    int clear_tag;
    int take_rate;
    int set_rate;

    pick_done = 1'b0;
    pick_req = '0;
    pick_req_new = '0;
    pick_take = 1'b0;
    model_group_ptr = 0;
    foreach (model_inner_ptr[group]) model_inner_ptr[group] = 0;
    foreach (takes_waited[tag]) takes_waited[tag] = 0;
    longest_wait = 0;
    below_sets = 0;
    seen = '0;
    took_before = 1'b0;
    taken_tag = -1;
    clear_tag = -1;
    take_rate = 50;
    set_rate = 5;
    repeat (3) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int group;
      int expected;
      @(negedge clk);
      if (cycle % 500 == 0) begin
        take_rate = $urandom_range(20, 100);
        set_rate  = $urandom_range(1, 30);
      end

      // new requests, never on the bit whose clear lands this cycle
      pick_req_new = '0;
      for (int tag = 0; tag < PICK_TAGS; tag++) begin
        if (!pick_req[tag] && tag != clear_tag && $urandom_range(
                PICK_TAGS * 20 - 1
            ) < set_rate) begin
          pick_req_new[tag] = 1'b1;
          if (tag % PICK_GROUP < model_inner_ptr[tag/PICK_GROUP]) below_sets++;
        end
      end
      pick_take = ($urandom_range(99) < take_rate);
      #0.5;

      // expected pick from the vector of the cycle before
      group = group_first(seen, model_group_ptr);
      expected = -1;
      if (!took_before && group >= 0) begin
        for (int step = 0; step < PICK_GROUP; step++) begin
          int bit_pos;
          bit_pos = (model_inner_ptr[group] + step) % PICK_GROUP;
          if (pick_req[group*PICK_GROUP+bit_pos]) begin
            expected = group * PICK_GROUP + bit_pos;
            break;
          end
        end
      end
      pick_check("found", group_found == (expected >= 0));
      if (expected >= 0 && group_found) begin
        pick_check("index", group_index == expected);
        pick_check("one-hot", group_onehot == (PICK_GROUP'(1) << (expected % PICK_GROUP)));
      end

      // the next cycle's view, then the edge
      seen = (pick_req & ~((clear_tag >= 0) ? (PICK_TAGS'(1) << clear_tag) : '0)) | pick_req_new;
      taken_tag = (pick_take && group_found) ? int'(group_index) : -1;
      @(posedge clk);
      #0.25;
      if (clear_tag >= 0) pick_req[clear_tag] = 1'b0;
      pick_req = pick_req | pick_req_new;
      clear_tag = -1;
      took_before = (taken_tag >= 0);
      if (taken_tag >= 0) begin
        pick_takes++;
        for (int tag = 0; tag < PICK_TAGS; tag++) begin
          if (pick_req[tag] && tag != taken_tag) begin
            takes_waited[tag]++;
            if (takes_waited[tag] > longest_wait) longest_wait = takes_waited[tag];
          end
        end
        takes_waited[taken_tag] = 0;
        model_group_ptr = (taken_tag / PICK_GROUP + 1) % PICK_GROUPS;
        model_inner_ptr[taken_tag/PICK_GROUP] = (taken_tag % PICK_GROUP + 1) % PICK_GROUP;
        clear_tag = taken_tag;
      end
    end

    // every waiting request is taken within NUM_TAGS - 1 takes of others
    pick_check("takes ahead of a request", longest_wait <= PICK_TAGS - 1);
    pick_check("takes happened", pick_takes > CYCLES / 10);
    pick_check("requests set below a pointer", below_sets > 0);
    $display("group pick: %0d tags, %0d takes, longest wait %0d takes, %0d sets below a pointer",
             PICK_TAGS, pick_takes, longest_wait, below_sets);
    errors += pick_errors;
    pick_done = 1'b1;
  end

endmodule
