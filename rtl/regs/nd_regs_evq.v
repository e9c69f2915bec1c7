// Firmware event queue in flops. Up to SRC events can arrive in one cycle;
// they are registered, then packed in source order behind the write pointer,
// as many as there is room for, and the rest are dropped with the sticky
// overflow bit. The slot freed by a pop in the same cycle counts as room.

module nd_regs_evq (
    clk,
    rst_n,
    evq_in_valid,
    evq_in_data,
    evq_pop,
    evq_ovf_clr,
    evq_count,
    evq_head,
    evq_ovf
);

  parameter SRC = 5;
  parameter WIDTH = 64;
  parameter DEPTH = 32;

  localparam PTR_W = $clog2(DEPTH);
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam RANK_W = $clog2(SRC + 1);

  input wire clk;
  input wire rst_n;
  input wire [SRC-1:0] evq_in_valid;
  input wire [SRC*WIDTH-1:0] evq_in_data;
  input wire evq_pop;
  input wire evq_ovf_clr;
  output wire [CNT_W-1:0] evq_count;
  output wire [WIDTH-1:0] evq_head;
  output wire evq_ovf;

  reg [WIDTH-1:0] evq_mem[0:DEPTH-1];
  reg [PTR_W-1:0] evq_wr_ptr_q;
  reg [PTR_W-1:0] evq_rd_ptr_q;
  reg [CNT_W-1:0] evq_count_q;
  reg evq_ovf_q;

  // Events are registered on arrival, because they come from the ports of
  // other units and the packing below fans out to every slot.
  reg [SRC-1:0] evq_in_valid_q;
  reg [SRC*WIDTH-1:0] evq_in_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evq_in_valid_q <= {SRC{1'b0}};
    end else begin
      evq_in_valid_q <= evq_in_valid;
    end
  end

  always @(posedge clk) begin
    evq_in_data_q <= evq_in_data;
  end

  wire evq_do_pop = evq_pop && (evq_count_q != {CNT_W{1'b0}});
  wire [CNT_W:0] evq_room = DEPTH[CNT_W:0] - {1'b0, evq_count_q} + {{CNT_W{1'b0}}, evq_do_pop};

  // rank of each source among this cycle's events
  reg [RANK_W-1:0] evq_rank[0:SRC-1];
  reg [SRC-1:0] evq_take;
  reg [RANK_W-1:0] evq_taken;
  integer src;
  always @(*) begin
    evq_taken = {RANK_W{1'b0}};
    for (src = 0; src < SRC; src = src + 1) begin
      evq_rank[src] = evq_taken;
      evq_take[src] = evq_in_valid_q[src] && ({{(CNT_W + 1 - RANK_W) {1'b0}}, evq_taken} < evq_room);
      evq_taken = evq_taken + {{(RANK_W - 1) {1'b0}}, evq_take[src]};
    end
  end

  wire evq_lost = |(evq_in_valid_q & ~evq_take);

  // slot written by each taken source
  integer slot;
  always @(posedge clk) begin
    for (src = 0; src < SRC; src = src + 1) begin
      if (evq_take[src]) begin
        for (slot = 0; slot < DEPTH; slot = slot + 1) begin
          if (evq_wr_ptr_q + {{(PTR_W - RANK_W) {1'b0}}, evq_rank[src]} == slot[PTR_W-1:0]) begin
            evq_mem[slot] <= evq_in_data_q[src*WIDTH+:WIDTH];
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evq_wr_ptr_q <= {PTR_W{1'b0}};
      evq_rd_ptr_q <= {PTR_W{1'b0}};
      evq_count_q <= {CNT_W{1'b0}};
      evq_ovf_q <= 1'b0;
    end else begin
      evq_wr_ptr_q <= evq_wr_ptr_q + {{(PTR_W - RANK_W) {1'b0}}, evq_taken};
      evq_rd_ptr_q <= evq_rd_ptr_q + {{(PTR_W - 1) {1'b0}}, evq_do_pop};
      evq_count_q <= evq_count_q + {{(CNT_W - RANK_W) {1'b0}}, evq_taken} -
          {{(CNT_W - 1) {1'b0}}, evq_do_pop};
      evq_ovf_q <= evq_lost || (evq_ovf_q && !evq_ovf_clr);
    end
  end

  assign evq_count = evq_count_q;
  assign evq_head  = (evq_count_q != {CNT_W{1'b0}}) ? evq_mem[evq_rd_ptr_q] : {WIDTH{1'b0}};
  assign evq_ovf   = evq_ovf_q;

endmodule
