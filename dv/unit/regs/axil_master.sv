// AXI4-Lite master for the register ports. Writes are posted into a list
// that the AW and W drivers work through on their own, so both channels can
// run back to back or with random gaps. Reads run one at a time.

module axil_master #(
    parameter int AW = 14
) (
    input  logic          clk,
    input  logic          rst_n,
    output logic          awvalid,
    input  logic          awready,
    output logic [AW-1:0] awaddr,
    output logic          wvalid,
    input  logic          wready,
    output logic [  31:0] wdata,
    output logic [   3:0] wstrb,
    input  logic          bvalid,
    output logic          bready,
    input  logic [   1:0] bresp,
    output logic          arvalid,
    input  logic          arready,
    output logic [AW-1:0] araddr,
    input  logic          rvalid,
    output logic          rready,
    input  logic [  31:0] rdata,
    input  logic [   1:0] rresp
);

  typedef struct {
    logic [AW-1:0] addr;
    logic [31:0]   data;
    logic [3:0]    strb;
  } wr_t;

  // traffic knobs, percent
  int gap_pct = 0;
  int bready_pct = 100;
  int rready_pct = 100;

  wr_t wr_list[$];
  int aw_count = 0;
  int w_count = 0;
  int b_count = 0;
  int errors = 0;
  bit aw_fire;
  bit w_fire;

  initial begin
    awvalid = 1'b0;
    awaddr  = '0;
    wvalid  = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = '0;
    rready  = 1'b0;
  end

  // AW driver
  always begin
    @(posedge clk);
    aw_fire = awvalid && awready;
    if (aw_fire) aw_count++;
    @(negedge clk);
    if (aw_fire || !awvalid) begin
      if (aw_count < wr_list.size() && $urandom_range(99) >= gap_pct) begin
        awvalid = 1'b1;
        awaddr  = wr_list[aw_count].addr;
      end else begin
        awvalid = 1'b0;
      end
    end
  end

  // W driver
  always begin
    @(posedge clk);
    w_fire = wvalid && wready;
    if (w_fire) w_count++;
    @(negedge clk);
    if (w_fire || !wvalid) begin
      if (w_count < wr_list.size() && $urandom_range(99) >= gap_pct) begin
        wvalid = 1'b1;
        wdata  = wr_list[w_count].data;
        wstrb  = wr_list[w_count].strb;
      end else begin
        wvalid = 1'b0;
      end
    end
  end

  // B sink
  always begin
    @(posedge clk);
    if (bvalid && bready) begin
      b_count++;
      if (bresp != 2'b00) begin
        $error("%m: BRESP %0d", bresp);
        errors++;
      end
    end
    @(negedge clk);
    bready = $urandom_range(99) < bready_pct;
  end

  task automatic write(input logic [AW-1:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF);
    wr_t entry;
    entry.addr = addr;
    entry.data = data;
    entry.strb = strb;
    wr_list.push_back(entry);
  endtask

  task automatic flush();
    while (b_count < wr_list.size()) @(posedge clk);
  endtask

  task automatic write_wait(input logic [AW-1:0] addr, input logic [31:0] data,
                            input logic [3:0] strb = 4'hF);
    write(addr, data, strb);
    flush();
  endtask

  task automatic read(input logic [AW-1:0] addr, output logic [31:0] data);
    @(negedge clk);
    arvalid = 1'b1;
    araddr  = addr;
    do @(posedge clk); while (!(arvalid && arready));
    @(negedge clk);
    arvalid = 1'b0;
    forever begin
      rready = $urandom_range(99) < rready_pct;
      @(posedge clk);
      if (rvalid && rready) begin
        data = rdata;
        if (rresp != 2'b00) begin
          $error("%m: RRESP %0d", rresp);
          errors++;
        end
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    rready = 1'b0;
  endtask

  // forget everything after a reset of the slave
  task automatic clear();
    wr_list.delete();
    aw_count = 0;
    w_count  = 0;
    b_count  = 0;
    awvalid  = 1'b0;
    wvalid   = 1'b0;
    arvalid  = 1'b0;
    rready   = 1'b0;
  endtask

endmodule
