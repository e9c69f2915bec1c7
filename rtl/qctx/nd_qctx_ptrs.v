// One dynamic pointer field of every queue, held in flops. The owning engine
// writes one entry per cycle, and creation or an admin load puts entries back
// to INIT. Each read port registers the entry with this cycle's writes already
// applied, and next_flat exposes the next-state contents for the work vector.

module nd_qctx_ptrs (
    clk,
    rst_n,
    wr_valid,
    wr_idx,
    wr_value,
    init_vec,
    rd_valid,
    rd_idx,
    rd_data,
    next_flat
);

  parameter WIDTH = 16;
  parameter ENTRIES = 129;
  parameter IDX_W = 8;
  parameter RD_PORTS = 1;
  parameter [WIDTH-1:0] INIT = {WIDTH{1'b0}};

  input wire clk;
  input wire rst_n;
  input wire wr_valid;
  input wire [IDX_W-1:0] wr_idx;
  input wire [WIDTH-1:0] wr_value;
  input wire [ENTRIES-1:0] init_vec;
  input wire [RD_PORTS-1:0] rd_valid;
  input wire [RD_PORTS*IDX_W-1:0] rd_idx;
  output wire [RD_PORTS*WIDTH-1:0] rd_data;
  output wire [ENTRIES*WIDTH-1:0] next_flat;

  reg [WIDTH-1:0] entry_q[0:ENTRIES-1];
  reg [RD_PORTS*WIDTH-1:0] rd_data_q;
  integer port;
  genvar g;

  // next state, creation over the engine write
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_entry
      localparam [IDX_W-1:0] ID = g;
      wire [WIDTH-1:0] entry_d = init_vec[g] ? INIT : (wr_valid && (wr_idx == ID)) ? wr_value :
                                                                               entry_q[g];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          entry_q[g] <= INIT;
        end else begin
          entry_q[g] <= entry_d;
        end
      end

      assign next_flat[g*WIDTH+:WIDTH] = entry_d;
    end
  endgenerate

  // read ports as one-hot muxes with same-cycle bypass
  reg [RD_PORTS*WIDTH-1:0] port_value;
  wire [RD_PORTS*ENTRIES-1:0] port_dec;
  integer q;

  genvar p;
  generate
    for (p = 0; p < RD_PORTS; p = p + 1) begin : g_port
      for (g = 0; g < ENTRIES; g = g + 1) begin : g_dec
        localparam [IDX_W-1:0] ID = g;
        assign port_dec[p*ENTRIES+g] = rd_idx[p*IDX_W+:IDX_W] == ID;
      end
    end
  endgenerate

  // The bypass is decided beside the entry mux rather than inside it, so a
  // late write only passes the last 3:1 mux.
  reg [WIDTH-1:0] stored;
  reg init_hit;
  reg write_hit;

  always @(*) begin
    for (port = 0; port < RD_PORTS; port = port + 1) begin
      stored   = {WIDTH{1'b0}};
      init_hit = 1'b0;
      for (q = 0; q < ENTRIES; q = q + 1) begin
        stored   = stored | (entry_q[q] & {WIDTH{port_dec[port*ENTRIES+q]}});
        init_hit = init_hit | (init_vec[q] & port_dec[port*ENTRIES+q]);
      end
      write_hit = wr_valid && (wr_idx == rd_idx[port*IDX_W+:IDX_W]);
      port_value[port*WIDTH+:WIDTH] = init_hit ? INIT : write_hit ? wr_value : stored;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_data_q <= {RD_PORTS * WIDTH{1'b0}};
    end else begin
      for (port = 0; port < RD_PORTS; port = port + 1) begin
        if (rd_valid[port]) begin
          rd_data_q[port*WIDTH+:WIDTH] <= port_value[port*WIDTH+:WIDTH];
        end
      end
    end
  end

  assign rd_data = rd_data_q;

endmodule
