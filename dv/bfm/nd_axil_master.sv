// AXI4-Lite register master

module nd_axil_master #(
    parameter int ADDR_W = 14
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic              awvalid,
    input  logic              awready,
    output logic [ADDR_W-1:0] awaddr,
    output logic [       5:0] awuser,
    output logic              wvalid,
    input  logic              wready,
    output logic [      31:0] wdata,
    output logic [       3:0] wstrb,
    input  logic              bvalid,
    output logic              bready,
    input  logic [       1:0] bresp,
    output logic              arvalid,
    input  logic              arready,
    output logic [ADDR_W-1:0] araddr,
    output logic [       5:0] aruser,
    input  logic              rvalid,
    output logic              rready,
    input  logic [      31:0] rdata,
    input  logic [       1:0] rresp
);

  bit busy;
  int unsigned bad_responses;

  initial begin
    awvalid = 0;
    wvalid  = 0;
    arvalid = 0;
    awaddr  = '0;
    araddr  = '0;
    awuser  = '0;
    aruser  = '0;
    wdata   = '0;
    wstrb   = '0;
    bready  = 1;
    rready  = 1;
  end

  // a reset in mid-access abandons it
  always @(negedge rst_n) begin
    awvalid <= 0;
    wvalid  <= 0;
    arvalid <= 0;
  end

  task automatic acquire();
    while (busy) @(posedge clk);
    busy = 1;
  endtask

  task automatic release_bus();
    busy = 0;
  endtask

  task automatic check_resp(string what, logic [ADDR_W-1:0] addr, logic [1:0] resp);
    if (resp !== 2'b00) begin
      bad_responses++;
      $error("%m: %s at 0x%0h answered %b, expected OKAY", what, addr, resp);
    end
  endtask

  // write with AW and W together; B is checked
  task automatic write(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hF, input logic [5:0] func = 0);
    acquire();
    @(posedge clk);
    write_raw(addr, data, strb, func);
    release_bus();
  endtask

  // caller is just after a clock edge and owns the bus
  task automatic write_raw(input logic [ADDR_W-1:0] addr, input logic [31:0] data,
                           input logic [3:0] strb, input logic [5:0] func = 0);
    logic [1:0] resp;
    awvalid <= 1;
    awaddr  <= addr;
    awuser  <= func;
    wvalid  <= 1;
    wdata   <= data;
    wstrb   <= strb;
    fork
      begin
        do @(posedge clk); while (!(awready === 1'b1));
        awvalid <= 0;
      end
      begin
        do @(posedge clk); while (!(wready === 1'b1));
        wvalid <= 0;
      end
    join
    while (!(bvalid === 1'b1)) @(posedge clk);
    resp = bresp;
    // bvalid was sampled high at this edge with bready high
    check_resp("write", addr, resp);
  endtask

  task automatic read(input logic [ADDR_W-1:0] addr, output logic [31:0] data,
                      input logic [5:0] func = 0);
    acquire();
    @(posedge clk);
    read_raw(addr, data, func);
    release_bus();
  endtask

  task automatic read_raw(input logic [ADDR_W-1:0] addr, output logic [31:0] data,
                          input logic [5:0] func = 0);
    arvalid <= 1;
    araddr  <= addr;
    aruser  <= func;
    do @(posedge clk); while (!(arready === 1'b1));
    arvalid <= 0;
    while (!(rvalid === 1'b1)) @(posedge clk);
    data = rdata;
    check_resp("read", addr, rresp);
  endtask

  // writes issued back to back, one address and data per cycle
  task automatic write_burst(input logic [ADDR_W-1:0] addrs[$], input logic [31:0] datas[$],
                             input logic [5:0] func = 0);
    int count = addrs.size();
    int responses = 0;
    acquire();
    @(posedge clk);
    fork
      begin
        for (int i = 0; i < count; i++) begin
          awvalid <= 1;
          awaddr  <= addrs[i];
          awuser  <= func;
          do @(posedge clk); while (!(awready === 1'b1));
        end
        awvalid <= 0;
      end
      begin
        for (int i = 0; i < count; i++) begin
          wvalid <= 1;
          wdata  <= datas[i];
          wstrb  <= 4'hF;
          do @(posedge clk); while (!(wready === 1'b1));
        end
        wvalid <= 0;
      end
      begin
        while (responses < count) begin
          @(posedge clk);
          if (bvalid === 1'b1) begin
            check_resp("burst write", addrs[responses], bresp);
            responses++;
          end
        end
      end
    join
    release_bus();
  endtask

  // a write presented in the cycle in which rst_n is released
  task automatic write_at_release(input logic [ADDR_W-1:0] addr, input logic [31:0] data);
    acquire();
    if (rst_n !== 1'b0) @(negedge rst_n);
    @(posedge rst_n);
    write_raw(addr, data, 4'hF);
    release_bus();
  endtask

  task automatic read_at_release(input logic [ADDR_W-1:0] addr, output logic [31:0] data);
    acquire();
    if (rst_n !== 1'b0) @(negedge rst_n);
    @(posedge rst_n);
    read_raw(addr, data);
    release_bus();
  endtask

endmodule
