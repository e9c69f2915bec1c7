// One segment port of the pointer walker. It holds a single request, sends
// it into the walk pipeline, and resends it after a skipped descriptor or,
// once a list line has arrived, after a wait. Only one request is in the
// pipeline at a time, so answers leave in request order.

module nd_ptrwalk_port (
    clk,
    rst_n,
    clear,
    req_valid,
    req_ready,
    req_tag,
    req_max,
    send_valid,
    send_take,
    send_tag,
    send_max,
    res_valid,
    res_action,
    res_data,
    wake,
    rsp_valid,
    rsp_ready,
    rsp_data
);

  parameter NUM_TAGS = 1024;

  `include "nd_defs.vh"
  `include "nd_ptrwalk_defs.vh"

  localparam TAG_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;
  localparam RSP_W = FUNC_W + ADDR_W + SEG_W + 3 + SC_W;

  localparam PS_W = 2;
  localparam [PS_W-1:0] PS_IDLE = 2'd0;
  localparam [PS_W-1:0] PS_READY = 2'd1;
  localparam [PS_W-1:0] PS_FLIGHT = 2'd2;
  localparam [PS_W-1:0] PS_PARK = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire req_valid;
  output wire req_ready;
  input wire [TAG_W-1:0] req_tag;
  input wire [SEG_W-1:0] req_max;
  output wire send_valid;
  input wire send_take;
  output wire [TAG_W-1:0] send_tag;
  output wire [SEG_W-1:0] send_max;
  input wire res_valid;
  input wire [ACT_W-1:0] res_action;
  input wire [RSP_W-1:0] res_data;
  input wire wake;
  output wire rsp_valid;
  input wire rsp_ready;
  output wire [RSP_W-1:0] rsp_data;

  reg [PS_W-1:0] state_q;
  reg [TAG_W-1:0] tag_q;
  reg [SEG_W-1:0] max_q;
  reg rsp_valid_q;
  reg [RSP_W-1:0] rsp_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= PS_IDLE;
      rsp_valid_q <= 1'b0;
    end else if (clear) begin
      state_q <= PS_IDLE;
      rsp_valid_q <= 1'b0;
    end else begin
      if (rsp_valid_q && rsp_ready) begin
        rsp_valid_q <= 1'b0;
      end
      case (state_q)
        PS_IDLE: begin
          if (req_valid) begin
            state_q <= PS_READY;
          end
        end
        PS_READY: begin
          if (send_take) begin
            state_q <= PS_FLIGHT;
          end
        end
        PS_FLIGHT: begin
          if (res_valid) begin
            case (res_action)
              ACT_DONE: begin
                state_q <= PS_IDLE;
                rsp_valid_q <= 1'b1;
              end
              ACT_PARK: state_q <= PS_PARK;
              default:  state_q <= PS_READY;
            endcase
          end
        end
        default: begin
          if (wake) begin
            state_q <= PS_READY;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state_q == PS_IDLE && req_valid) begin
      tag_q <= req_tag;
      max_q <= req_max;
    end
    if (state_q == PS_FLIGHT && res_valid && res_action == ACT_DONE) begin
      rsp_data_q <= res_data;
    end
  end

  assign req_ready  = (state_q == PS_IDLE);

  // The answer register must be free before the request goes in, because
  // the pipeline cannot hold an answer back.
  assign send_valid = (state_q == PS_READY) && !rsp_valid_q;
  assign send_tag   = tag_q;
  assign send_max   = max_q;

  assign rsp_valid  = rsp_valid_q;
  assign rsp_data   = rsp_data_q;

endmodule
