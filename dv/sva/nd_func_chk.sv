// Function of every host transaction and back end command against its owner

module nd_func_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       host_arvalid,
    input logic       host_arready,
    input logic [5:0] host_aruser,
    input logic       host_awvalid,
    input logic       host_awready,
    input logic [5:0] host_awuser,
    input logic       be_cmd_valid,
    input logic       be_cmd_ready,
    input logic [5:0] be_cmd_func,
    // owners as the reference model knows them, -1 where it cannot tell
    input int         exp_ar_func,
    input int         exp_aw_func,
    input int         exp_aw_func_alt,
    input int         exp_be_func
);

  int unsigned faults;

  function automatic void fault(string name);
    faults++;
    $error("%s failed", name);
  endfunction

  function automatic bit owner_ok(logic [5:0] user, int owner, int alt);
    return owner < 0 || int'(user) == owner || (alt >= 0 && int'(user) == alt);
  endfunction

  // SQE fetch: SQ owner; list and data reads: the tag's function
  a_ar_func :
  assert property (@(posedge clk) disable iff (!rst_n) host_arvalid && host_arready |-> owner_ok(
      host_aruser, exp_ar_func, -1
  ))
  else fault("a_ar_func");

  // data writes: the tag's function; CQE: CQ owner; MSI-X: vector owner
  a_aw_func :
  assert property (@(posedge clk) disable iff (!rst_n) host_awvalid && host_awready |-> owner_ok(
      host_awuser, exp_aw_func, exp_aw_func_alt
  ))
  else fault("a_aw_func");

  a_be_cmd_func :
  assert property (@(posedge clk) disable iff (!rst_n) be_cmd_valid && be_cmd_ready |-> owner_ok(
      be_cmd_func, exp_be_func, -1
  ))
  else fault("a_be_cmd_func");

  // the function holds with its address
  a_ar_user_hold :
  assert property (@(posedge clk) disable iff (!rst_n) host_arvalid && !host_arready |=> $stable(
      host_aruser
  ))
  else fault("a_ar_user_hold");
  a_aw_user_hold :
  assert property (@(posedge clk) disable iff (!rst_n) host_awvalid && !host_awready |=> $stable(
      host_awuser
  ))
  else fault("a_aw_user_hold");

endmodule

bind nd_top nd_func_chk u_func_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .host_arvalid   (host_arvalid),
    .host_arready   (host_arready),
    .host_aruser    (host_aruser),
    .host_awvalid   (host_awvalid),
    .host_awready   (host_awready),
    .host_awuser    (host_awuser),
    .be_cmd_valid   (be_cmd_valid),
    .be_cmd_ready   (be_cmd_ready),
    .be_cmd_func    (be_cmd_func),
    .exp_ar_func    (tb.model.exp_ar_func),
    .exp_aw_func    (tb.model.exp_aw_func),
    .exp_aw_func_alt(tb.model.exp_aw_func_alt),
    .exp_be_func    (tb.model.exp_be_func)
);
