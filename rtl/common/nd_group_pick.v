// Round-robin pick of one request out of a wide vector. Requests are taken
// in groups of 32: a round robin over the groups that hold a request, then the
// lowest request in the chosen group. A flat find-first over 1,024 bits would
// not fit one cycle, so the group is chosen a cycle ahead and registered, and
// the bit is found in the registered group's live requests. The look-ahead
// counts the requests that arrive in this cycle and leaves out a group whose
// last request is taken now. With INNER_ROUND_ROBIN set, each group keeps a
// pointer and the pick inside it starts at that pointer. The take is then
// registered and the pointers and the look-ahead act on it a cycle later, so
// the module gives no pick in the cycle after a take.

module nd_group_pick (
    clk,
    rst_n,
    clr,
    req,
    req_new,
    take,
    found,
    index,
    onehot
);

  parameter NUM_TAGS = 1024;
  parameter INNER_ROUND_ROBIN = 0;

  localparam TAG_W = $clog2(NUM_TAGS);
  localparam GROUP = (NUM_TAGS > 32) ? 32 : NUM_TAGS;
  localparam GROUPS = NUM_TAGS / GROUP;
  localparam BIT_W = $clog2(GROUP);

  input wire clk;
  input wire rst_n;
  input wire clr;
  input wire [NUM_TAGS-1:0] req;
  input wire [NUM_TAGS-1:0] req_new;
  input wire take;
  output wire found;
  output wire [TAG_W-1:0] index;
  output wire [GROUP-1:0] onehot;

  generate
    if (GROUPS > 1 && INNER_ROUND_ROBIN == 0) begin : g_groups
      localparam GROUP_W = TAG_W - BIT_W;

      reg [GROUP_W-1:0] group_pick_group_ptr_q;
      wire group_pick_group_found;
      wire [GROUP_W-1:0] group_pick_group;
      reg group_pick_group_found_q;
      reg [GROUP_W-1:0] group_pick_group_q;
      wire [GROUP-1:0] group_pick_slice = req[group_pick_group_q*GROUP+:GROUP];
      wire group_pick_slice_found;
      wire [BIT_W-1:0] group_pick_bit;
      reg [GROUPS-1:0] group_pick_multi;
      reg [GROUPS-1:0] group_pick_multi_q;
      integer group_index;

      nd_find_first #(
          .WIDTH(GROUP)
      ) u_bit (
          .in_vec(group_pick_slice),
          .found (group_pick_slice_found),
          .onehot(onehot),
          .index (group_pick_bit)
      );

      // Groups that held two or more requests a cycle ago. A group that had
      // one loses it with a take, so it is left out of the next choice. The
      // flag can only be too high, which costs one cycle without a pick. A
      // group has two requests when a request has another below it, found
      // with a log-depth prefix OR rather than a chain along the group.
      reg [GROUP-1:0] group_pick_next_slice;
      reg [GROUP-1:0] group_pick_below;
      integer level;
      always @(*) begin
        for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
          group_pick_next_slice = req[group_index*GROUP+:GROUP] | req_new[group_index*GROUP+:GROUP];
          group_pick_below = group_pick_next_slice << 1;
          for (level = 0; level < BIT_W; level = level + 1) begin
            group_pick_below = group_pick_below | (group_pick_below << (1 << level));
          end
          group_pick_multi[group_index] = |(group_pick_next_slice & group_pick_below);
        end
      end

      // The next group is chosen twice, once as if this cycle's pick is taken
      // (without its group if that was the last request there, and with the
      // pointer past it) and once as if not, and the take only selects.
      wire group_pick_last = found && !group_pick_multi_q[group_pick_group_q];
      wire [GROUP_W-1:0] group_pick_after = group_pick_group_q + 1'b1;
      reg [GROUPS-1:0] group_pick_any_taken;
      reg [GROUPS-1:0] group_pick_any_kept;
      wire group_pick_found_taken;
      wire [GROUP_W-1:0] group_pick_group_taken;
      wire group_pick_found_kept;
      wire [GROUP_W-1:0] group_pick_group_kept;

      always @(*) begin
        for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
          group_pick_any_kept[group_index] = (|req_new[group_index*GROUP+:GROUP]) ||
              (|req[group_index*GROUP+:GROUP]);
          group_pick_any_taken[group_index] = (|req_new[group_index*GROUP+:GROUP]) ||
              ((|req[group_index*GROUP+:GROUP]) &&
               !(group_pick_last && group_pick_group_q == group_index[GROUP_W-1:0]));
        end
      end

      nd_rr_pick #(
          .WIDTH(GROUPS)
      ) u_group_taken (
          .req  (group_pick_any_taken),
          .ptr  (group_pick_after),
          .found(group_pick_found_taken),
          .index(group_pick_group_taken)
      );

      nd_rr_pick #(
          .WIDTH(GROUPS)
      ) u_group_kept (
          .req  (group_pick_any_kept),
          .ptr  (group_pick_group_ptr_q),
          .found(group_pick_found_kept),
          .index(group_pick_group_kept)
      );

      wire group_pick_taken = take && found;
      wire [GROUP_W-1:0] group_pick_ptr = group_pick_taken ? group_pick_after : group_pick_group_ptr_q;
      assign group_pick_group_found = group_pick_taken ? group_pick_found_taken : group_pick_found_kept;
      assign group_pick_group = group_pick_taken ? group_pick_group_taken : group_pick_group_kept;

      // A group that has lost its last request by the next cycle gives no
      // pick for that cycle.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          group_pick_group_ptr_q   <= {GROUP_W{1'b0}};
          group_pick_group_found_q <= 1'b0;
          group_pick_group_q       <= {GROUP_W{1'b0}};
          group_pick_multi_q       <= {GROUPS{1'b0}};
        end else if (clr) begin
          group_pick_group_ptr_q   <= {GROUP_W{1'b0}};
          group_pick_group_found_q <= 1'b0;
          group_pick_group_q       <= {GROUP_W{1'b0}};
          group_pick_multi_q       <= {GROUPS{1'b0}};
        end else begin
          group_pick_multi_q       <= group_pick_multi;
          group_pick_group_found_q <= group_pick_group_found;
          group_pick_group_q       <= group_pick_group;
          group_pick_group_ptr_q   <= group_pick_ptr;
        end
      end

      assign found = group_pick_group_found_q && group_pick_slice_found;
      assign index = {group_pick_group_q, group_pick_bit};
    end else if (GROUPS > 1) begin : g_groups_rr
      localparam GROUP_W = TAG_W - BIT_W;

      reg [GROUP_W-1:0] group_pick_group_ptr_q;
      reg [BIT_W-1:0] group_pick_inner_ptr_q[0:GROUPS-1];
      reg group_pick_group_found_q;
      reg [GROUP_W-1:0] group_pick_group_q;
      reg group_pick_take_q;
      reg [GROUP_W-1:0] group_pick_take_group_q;
      reg [BIT_W-1:0] group_pick_take_bit_q;
      integer group_index;

      // first request at or after the group's pointer
      wire [GROUP-1:0] group_pick_slice = req[group_pick_group_q*GROUP+:GROUP];
      wire [BIT_W-1:0] group_pick_inner_ptr = group_pick_inner_ptr_q[group_pick_group_q];
      reg [GROUP-1:0] group_pick_upper_mask;
      integer bit_pos;

      always @(*) begin
        for (bit_pos = 0; bit_pos < GROUP; bit_pos = bit_pos + 1) begin
          group_pick_upper_mask[bit_pos] = (bit_pos >= group_pick_inner_ptr);
        end
      end

      wire group_pick_upper_found;
      wire [GROUP-1:0] group_pick_upper_onehot;
      wire [BIT_W-1:0] group_pick_upper_bit;
      wire group_pick_slice_found;
      wire [GROUP-1:0] group_pick_any_onehot;
      wire [BIT_W-1:0] group_pick_any_bit;

      nd_find_first #(
          .WIDTH(GROUP)
      ) u_upper (
          .in_vec(group_pick_slice & group_pick_upper_mask),
          .found (group_pick_upper_found),
          .onehot(group_pick_upper_onehot),
          .index (group_pick_upper_bit)
      );

      nd_find_first #(
          .WIDTH(GROUP)
      ) u_any (
          .in_vec(group_pick_slice),
          .found (group_pick_slice_found),
          .onehot(group_pick_any_onehot),
          .index (group_pick_any_bit)
      );

      wire [BIT_W-1:0] group_pick_bit = group_pick_upper_found ? group_pick_upper_bit : group_pick_any_bit;
      assign onehot = group_pick_upper_found ? group_pick_upper_onehot : group_pick_any_onehot;

      // The taken request is still in req in the cycle after the take, so the
      // look-ahead leaves it out by the registered tag.
      reg [GROUPS-1:0] group_pick_any;

      always @(*) begin
        for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
          group_pick_any[group_index] = (|req_new[group_index*GROUP+:GROUP]) ||
              (|(req[group_index*GROUP+:GROUP] &
                 ~((group_pick_take_q && group_pick_take_group_q == group_index[GROUP_W-1:0]) ?
                   ({{(GROUP - 1) {1'b0}}, 1'b1} << group_pick_take_bit_q) : {GROUP{1'b0}})));
        end
      end

      wire [GROUP_W-1:0] group_pick_ptr = group_pick_take_q ? group_pick_take_group_q + 1'b1 :
          group_pick_group_ptr_q;
      wire group_pick_group_found;
      wire [GROUP_W-1:0] group_pick_group;

      nd_rr_pick #(
          .WIDTH(GROUPS)
      ) u_group (
          .req  (group_pick_any),
          .ptr  (group_pick_ptr),
          .found(group_pick_group_found),
          .index(group_pick_group)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          group_pick_group_ptr_q   <= {GROUP_W{1'b0}};
          group_pick_group_found_q <= 1'b0;
          group_pick_group_q       <= {GROUP_W{1'b0}};
          group_pick_take_q        <= 1'b0;
          group_pick_take_group_q  <= {GROUP_W{1'b0}};
          group_pick_take_bit_q    <= {BIT_W{1'b0}};
          for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
            group_pick_inner_ptr_q[group_index] <= {BIT_W{1'b0}};
          end
        end else if (clr) begin
          group_pick_group_ptr_q   <= {GROUP_W{1'b0}};
          group_pick_group_found_q <= 1'b0;
          group_pick_group_q       <= {GROUP_W{1'b0}};
          group_pick_take_q        <= 1'b0;
          group_pick_take_group_q  <= {GROUP_W{1'b0}};
          group_pick_take_bit_q    <= {BIT_W{1'b0}};
          for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
            group_pick_inner_ptr_q[group_index] <= {BIT_W{1'b0}};
          end
        end else begin
          group_pick_group_found_q <= group_pick_group_found;
          group_pick_group_q       <= group_pick_group;
          group_pick_group_ptr_q   <= group_pick_ptr;
          group_pick_take_q        <= take && found;
          if (take && found) begin
            group_pick_take_group_q <= group_pick_group_q;
            group_pick_take_bit_q   <= group_pick_bit;
          end
          if (group_pick_take_q) begin
            group_pick_inner_ptr_q[group_pick_take_group_q] <= group_pick_take_bit_q + 1'b1;
          end
        end
      end

      assign found = group_pick_group_found_q && group_pick_slice_found && !group_pick_take_q;
      assign index = {group_pick_group_q, group_pick_bit};
    end else if (INNER_ROUND_ROBIN == 0) begin : g_flat
      reg [TAG_W-1:0] group_pick_ptr_q;

      nd_rr_pick #(
          .WIDTH(NUM_TAGS)
      ) u_flat (
          .req  (req),
          .ptr  (group_pick_ptr_q),
          .found(found),
          .index(index)
      );

      genvar bit_index;
      for (bit_index = 0; bit_index < NUM_TAGS; bit_index = bit_index + 1) begin : g_onehot
        assign onehot[bit_index] = (index == bit_index);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          group_pick_ptr_q <= {TAG_W{1'b0}};
        end else if (clr) begin
          group_pick_ptr_q <= {TAG_W{1'b0}};
        end else if (take && found) begin
          group_pick_ptr_q <= index + 1'b1;
        end
      end
    end else begin : g_flat_rr
      reg [BIT_W-1:0] group_pick_ptr_q;
      reg group_pick_take_q;
      reg [BIT_W-1:0] group_pick_take_bit_q;
      wire group_pick_found;

      nd_rr_pick #(
          .WIDTH(NUM_TAGS)
      ) u_flat (
          .req  (req),
          .ptr  (group_pick_ptr_q),
          .found(group_pick_found),
          .index(index)
      );

      genvar bit_index;
      for (bit_index = 0; bit_index < NUM_TAGS; bit_index = bit_index + 1) begin : g_onehot
        assign onehot[bit_index] = (index == bit_index);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          group_pick_ptr_q      <= {BIT_W{1'b0}};
          group_pick_take_q     <= 1'b0;
          group_pick_take_bit_q <= {BIT_W{1'b0}};
        end else if (clr) begin
          group_pick_ptr_q      <= {BIT_W{1'b0}};
          group_pick_take_q     <= 1'b0;
          group_pick_take_bit_q <= {BIT_W{1'b0}};
        end else begin
          group_pick_take_q <= take && found;
          if (take && found) begin
            group_pick_take_bit_q <= index;
          end
          if (group_pick_take_q) begin
            group_pick_ptr_q <= group_pick_take_bit_q + 1'b1;
          end
        end
      end

      assign found = group_pick_found && !group_pick_take_q;
    end
  endgenerate

endmodule
