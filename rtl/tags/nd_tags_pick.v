// Round-robin pick of one pending completion record. Tags are taken in groups
// of 32: a round robin over the groups that hold a request, then the lowest
// request in the chosen group. A flat find-first over 1,024 bits would not
// fit one cycle.

module nd_tags_pick (
    clk,
    rst_n,
    clr,
    req,
    take,
    found,
    index
);

  parameter NUM_TAGS = 1024;

  localparam TAG_W = $clog2(NUM_TAGS);
  localparam GROUP = (NUM_TAGS > 32) ? 32 : NUM_TAGS;
  localparam GROUPS = NUM_TAGS / GROUP;
  localparam BIT_W = $clog2(GROUP);

  input wire clk;
  input wire rst_n;
  input wire clr;
  input wire [NUM_TAGS-1:0] req;
  input wire take;
  output wire found;
  output wire [TAG_W-1:0] index;

  generate
    if (GROUPS > 1) begin : g_groups
      localparam GROUP_W = TAG_W - BIT_W;

      reg [GROUP_W-1:0] tags_pick_group_ptr_q;
      reg [GROUPS-1:0] tags_pick_group_any;
      wire tags_pick_group_found;
      wire [GROUP_W-1:0] tags_pick_group;
      wire [GROUP-1:0] tags_pick_slice = req[tags_pick_group*GROUP+:GROUP];
      wire tags_pick_slice_found;
      wire [BIT_W-1:0] tags_pick_bit;
      integer group_index;

      // groups with a request
      always @(*) begin
        for (group_index = 0; group_index < GROUPS; group_index = group_index + 1) begin
          tags_pick_group_any[group_index] = |req[group_index*GROUP+:GROUP];
        end
      end

      nd_rr_pick #(
          .WIDTH(GROUPS)
      ) u_group (
          .req  (tags_pick_group_any),
          .ptr  (tags_pick_group_ptr_q),
          .found(tags_pick_group_found),
          .index(tags_pick_group)
      );

      nd_ffs #(
          .WIDTH(GROUP)
      ) u_bit (
          .in_vec(tags_pick_slice),
          .found (tags_pick_slice_found),
          .index (tags_pick_bit)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tags_pick_group_ptr_q <= {GROUP_W{1'b0}};
        end else if (clr) begin
          tags_pick_group_ptr_q <= {GROUP_W{1'b0}};
        end else if (take && tags_pick_group_found) begin
          tags_pick_group_ptr_q <= tags_pick_group + 1'b1;
        end
      end

      assign found = tags_pick_group_found && tags_pick_slice_found;
      assign index = {tags_pick_group, tags_pick_bit};
    end else begin : g_flat
      reg [TAG_W-1:0] tags_pick_ptr_q;

      nd_rr_pick #(
          .WIDTH(NUM_TAGS)
      ) u_flat (
          .req  (req),
          .ptr  (tags_pick_ptr_q),
          .found(found),
          .index(index)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tags_pick_ptr_q <= {TAG_W{1'b0}};
        end else if (clr) begin
          tags_pick_ptr_q <= {TAG_W{1'b0}};
        end else if (take && found) begin
          tags_pick_ptr_q <= index + 1'b1;
        end
      end
    end
  endgenerate

endmodule
