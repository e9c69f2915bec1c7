// Round-robin arbiter. The grant is combinational from req, and the search
// moves past the granted requester on a cycle with advance set, so a
// requester that holds its request waits for every other one at most once.

module nd_rr_arb (
    clk,
    rst_n,
    req,
    advance,
    gnt_valid,
    gnt_onehot,
    gnt_index
);

  parameter WIDTH = 4;

  localparam IDX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  input wire clk;
  input wire rst_n;
  input wire [WIDTH-1:0] req;
  input wire advance;
  output wire gnt_valid;
  output wire [WIDTH-1:0] gnt_onehot;
  output wire [IDX_W-1:0] gnt_index;

  // requesters above the last grant
  reg [WIDTH-1:0] mask_q;

  wire [WIDTH-1:0] upper_req = req & mask_q;
  wire upper_found;
  wire [WIDTH-1:0] upper_onehot;
  wire [IDX_W-1:0] upper_index;
  wire [WIDTH-1:0] any_onehot;
  wire [IDX_W-1:0] any_index;

  nd_find_first #(
      .WIDTH(WIDTH)
  ) u_upper (
      .in_vec(upper_req),
      .found (upper_found),
      .onehot(upper_onehot),
      .index (upper_index)
  );

  nd_find_first #(
      .WIDTH(WIDTH)
  ) u_any (
      .in_vec(req),
      .found (gnt_valid),
      .onehot(any_onehot),
      .index (any_index)
  );

  assign gnt_onehot = upper_found ? upper_onehot : any_onehot;
  assign gnt_index  = upper_found ? upper_index : any_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= {WIDTH{1'b1}};
    end else if (advance && gnt_valid) begin
      mask_q <= ~(gnt_onehot | (gnt_onehot - 1'b1));
    end
  end

endmodule
