// Valid/ready rules of one channel: valid is known outside reset, and once
// raised it holds, with its payload, until ready takes it

module nd_hs_chk #(
    parameter int WIDTH = 1,
    // payloads that may carry unknown bits by design set this to 0
    parameter bit CHECK_KNOWN = 1
) (
    input logic clk,
    input logic rst_n,
    input logic valid,
    input logic ready,
    input logic [WIDTH-1:0] data
);

  valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid))
  else $error("%m: valid is unknown");

  ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid |-> !$isunknown(ready))
  else $error("%m: ready is unknown while valid");

  valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid)
  else $error("%m: valid dropped before ready");

  data_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data))
  else $error("%m: payload changed before ready");

  data_known :
  assert property (@(posedge clk) disable iff (!rst_n) valid && CHECK_KNOWN |-> !$isunknown(data))
  else $error("%m: payload is unknown while valid");

endmodule
