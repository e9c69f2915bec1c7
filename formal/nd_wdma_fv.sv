// Data before finish: nd_wdma with eight tags between free models of the back
// end, the walker and host memory

module nd_wdma_fv (
    input logic clk,
    input logic any_start,
    input logic [2:0] any_tag,
    input logic [1:0] any_beats,
    input logic any_beat,
    input logic any_req_ready,
    input logic any_rsp,
    input logic [5:0] any_len,
    input logic [12:0] any_offset,
    input logic any_awready,
    input logic any_wready,
    input logic any_bvalid
);

  localparam int NUM_IOQ = 1;
  localparam int NUM_TAGS = 8;
  localparam int NUM_RD = 4;
  localparam int TAG_W = 3;
  localparam int OUT_MAX = 8;

  logic boot = 1'b0;
  always_ff @(posedge clk) boot <= 1'b1;
  wire rst_n = boot;

  // DUT wiring
  logic d2h_tvalid;
  logic d2h_tready;
  logic d2h_tlast;
  logic [9:0] d2h_tid;
  logic seg_req_valid;
  logic seg_req_ready;
  logic [TAG_W-1:0] seg_req_tag;
  logic [12:0] seg_req_max;
  logic seg_rsp_valid;
  logic seg_rsp_ready;
  logic [63:0] seg_rsp_addr;
  logic [12:0] seg_rsp_len;
  logic seg_rsp_last;
  logic awvalid;
  logic awready;
  logic [63:0] awaddr;
  logic [7:0] awlen;
  logic wvalid;
  logic wready;
  logic wlast;
  logic bvalid;
  logic fin_valid;
  logic [TAG_W-1:0] fin_tag;

  nd_wdma #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD)
  ) u_wdma (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_clear          (1'b0),
      .d2h_tvalid         (d2h_tvalid),
      .d2h_tready         (d2h_tready),
      .d2h_tdata          ('0),
      .d2h_tlast          (d2h_tlast),
      .d2h_tid            (d2h_tid),
      .regs_fws_tvalid    (1'b0),
      .regs_fws_tready    (),
      .regs_fws_tdata     ('0),
      .regs_fws_tlast     (1'b0),
      .regs_fws_tid       ('0),
      .tags_abort_vec     ('0),
      .wdma_seg_req_valid (seg_req_valid),
      .wdma_seg_req_ready (seg_req_ready),
      .wdma_seg_req_tag   (seg_req_tag),
      .wdma_seg_req_max   (seg_req_max),
      .wdma_seg_rsp_valid (seg_rsp_valid),
      .wdma_seg_rsp_ready (seg_rsp_ready),
      .wdma_seg_rsp_addr  (seg_rsp_addr),
      .wdma_seg_rsp_len   (seg_rsp_len),
      .wdma_seg_rsp_last  (seg_rsp_last),
      .wdma_seg_rsp_bucket(1'b0),
      .wdma_seg_rsp_err   (1'b0),
      .wdma_seg_rsp_sc    ('0),
      .wdma_awvalid       (awvalid),
      .wdma_awready       (awready),
      .wdma_awaddr        (awaddr),
      .wdma_awlen         (awlen),
      .wdma_wvalid        (wvalid),
      .wdma_wready        (wready),
      .wdma_wdata         (),
      .wdma_wstrb         (),
      .wdma_wlast         (wlast),
      .wdma_bvalid        (bvalid),
      .wdma_bresp         (2'b00),
      .wdma_fin_valid     (fin_valid),
      .wdma_fin_tag       (fin_tag),
      .wdma_fin_fw        (),
      .wdma_fin_err       (),
      .wdma_fin_sc        (),
      .wdma_idle          ()
  );

  // Tag states. A command is one packet of one to four beats whose buffer is
  // exactly as long, so the walk ends with the last byte of the packet.
  localparam logic [1:0] T_IDLE = 2'd0;
  localparam logic [1:0] T_SENDING = 2'd1;
  localparam logic [1:0] T_SENT = 2'd2;
  localparam logic [1:0] T_ENDED = 2'd3;
  logic [NUM_TAGS-1:0][1:0] state;
  logic [NUM_TAGS-1:0][7:0] bytes_left;
  logic [NUM_TAGS-1:0][3:0] outstanding;

  // back end: one packet at a time, beats as the stream takes them
  logic pkt_active;
  logic [TAG_W-1:0] pkt_tag;
  logic [1:0] pkt_beats_left;
  wire pkt_start = rst_n && !pkt_active && any_start && state[any_tag] == T_IDLE;
  assign d2h_tvalid = pkt_active && any_beat;
  assign d2h_tid = {7'd0, pkt_tag};
  assign d2h_tlast = pkt_beats_left == 2'd0;
  wire beat_fire = d2h_tvalid && d2h_tready;

  // walker: one request at a time, answered with any length that fits both
  // the request and what is left of the buffer, at an address naming the tag
  logic rsp_pend;
  logic [TAG_W-1:0] rsp_tag;
  logic [12:0] rsp_max;
  assign seg_req_ready = rst_n && !rsp_pend && any_req_ready;
  wire req_fire = seg_req_valid && seg_req_ready;
  wire [7:0] rsp_left = bytes_left[rsp_tag];
  wire [12:0] rsp_fit = rsp_max < {5'd0, rsp_left} ? rsp_max : {5'd0, rsp_left};
  wire [12:0] rsp_len_pick = {7'd0, any_len} + 13'd1;
  assign seg_rsp_valid = rsp_pend && any_rsp;
  assign seg_rsp_len   = rsp_len_pick < rsp_fit ? rsp_len_pick : rsp_fit;
  assign seg_rsp_last  = seg_rsp_len == {5'd0, rsp_left};
  assign seg_rsp_addr  = {16'd0, rsp_tag, 32'd0, any_offset};
  wire rsp_fire = seg_rsp_valid && seg_rsp_ready;

  // host memory: W behind its AW, B in order
  logic [TAG_W-1:0] b_fifo[OUT_MAX];
  logic [3:0] b_count;
  logic [3:0] w_owed;
  assign awready = b_count != 4'(OUT_MAX) && any_awready;
  wire aw_fire = awvalid && awready;
  wire [TAG_W-1:0] aw_tag = awaddr[47-:TAG_W];
  assign wready = any_wready;
  wire w_last_fire = wvalid && wready && wlast;
  assign bvalid = b_count != 4'd0 && w_owed < b_count && any_bvalid;
  wire [TAG_W-1:0] b_tag = b_fifo[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        state[t] <= T_IDLE;
        bytes_left[t] <= '0;
        outstanding[t] <= '0;
      end
      pkt_active <= 1'b0;
      rsp_pend <= 1'b0;
      b_count <= '0;
      w_owed <= '0;
    end else begin
      if (pkt_start) begin
        pkt_active <= 1'b1;
        pkt_tag <= any_tag;
        pkt_beats_left <= any_beats;
        state[any_tag] <= T_SENDING;
        bytes_left[any_tag] <= {1'b0, any_beats, 5'd0} + 8'd32;
      end
      if (beat_fire) begin
        pkt_beats_left <= pkt_beats_left - 2'd1;
        if (d2h_tlast) begin
          pkt_active <= 1'b0;
          state[pkt_tag] <= T_SENT;
        end
      end

      if (req_fire) begin
        rsp_pend <= 1'b1;
        rsp_tag  <= seg_req_tag;
        rsp_max  <= seg_req_max;
      end
      if (rsp_fire) begin
        rsp_pend <= 1'b0;
        bytes_left[rsp_tag] <= bytes_left[rsp_tag] - seg_rsp_len[7:0];
        if (seg_rsp_last) state[rsp_tag] <= T_ENDED;
      end

      if (bvalid) begin
        for (int i = 0; i < OUT_MAX - 1; i++) b_fifo[i] <= b_fifo[i+1];
      end
      if (aw_fire) b_fifo[b_count-(bvalid?4'd1 : 4'd0)] <= aw_tag;
      b_count <= b_count + (aw_fire ? 4'd1 : 4'd0) - (bvalid ? 4'd1 : 4'd0);
      w_owed  <= w_owed + (aw_fire ? 4'd1 : 4'd0) - (w_last_fire ? 4'd1 : 4'd0);
      for (int t = 0; t < NUM_TAGS; t++) begin
        outstanding[t] <= outstanding[t] + (aw_fire && aw_tag == t ? 4'd1 : 4'd0) -
            (bvalid && b_tag == t ? 4'd1 : 4'd0);
      end

      if (fin_valid) state[fin_tag] <= T_IDLE;
    end
  end

  // A finish comes after the walk of its tag has ended, and no earlier than
  // the B response of every write of that tag. nd_wdma retires the last
  // write and presents the finish in the cycle its B arrives, so that B may
  // be in the same cycle. No write of a tag leaves between its finish and
  // the next packet of that tag.
  wire [3:0] fin_b_now = bvalid && b_tag == fin_tag ? 4'd1 : 4'd0;
  wire fin_ok = state[fin_tag] == T_ENDED && outstanding[fin_tag] == fin_b_now;
  wire aw_ok = state[aw_tag] != T_IDLE;

  finish_after_data :
  assert property (@(posedge clk) !(rst_n && fin_valid) || fin_ok);
  write_of_open_command :
  assert property (@(posedge clk) !(rst_n && aw_fire) || aw_ok);

  // a command written and finished
  finish_seen :
  cover property (@(posedge clk) rst_n && fin_valid && fin_ok);

endmodule
