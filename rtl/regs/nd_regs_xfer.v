// Firmware transfers and the 4 KiB data buffer. A started transfer tells
// nd_tags, asks it for the function of the tag, loads the walker and then either queues an H2D job for nd_rdma or
// streams the buffer out to nd_wdma. nd_rdma owns the buffer write port
// whenever it writes and the stream owns the read port, so firmware dword
// accesses take the cycles left over.

module nd_regs_xfer (
    clk,
    rst_n,
    xfer_start,
    xfer_tag,
    xfer_d2h,
    xfer_sgl,
    xfer_len,
    xfer_word,
    xfer_dptr,
    xfer_busy,
    regs_xfer_start_valid,
    regs_xfer_start_tag,
    regs_xfer_start_d2h,
    regs_xfer_func_rd_valid,
    regs_xfer_func_rd_ready,
    regs_xfer_func_rd_tag,
    tags_xfer_func_valid,
    tags_xfer_func,
    regs_pwl_valid,
    regs_pwl_ready,
    regs_pwl_tag,
    regs_pwl_dptr,
    regs_pwl_sgl,
    regs_pwl_len,
    regs_pwl_func,
    regs_rjob_valid,
    regs_rjob_ready,
    regs_rjob_tag,
    regs_rjob_len,
    regs_rjob_off,
    regs_rjob_func,
    regs_fws_tvalid,
    regs_fws_tready,
    regs_fws_tdata,
    regs_fws_tlast,
    regs_fws_tid,
    rdma_fwb_wr_valid,
    rdma_fwb_wr_addr,
    rdma_fwb_wr_data,
    rdma_fwb_wr_strb,
    fwb_wr_valid,
    fwb_wr_ready,
    fwb_wr_word,
    fwb_wr_dw,
    fwb_wr_data,
    fwb_wr_strb,
    fwb_rd_valid,
    fwb_rd_ready,
    fwb_rd_word,
    fwb_rd_data
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_regmap.vh"

  localparam FWB_WORDS = FW_BUF_BYTES / STRB_W;
  localparam WORD_SHIFT = $clog2(STRB_W);
  localparam DW_SEL_W = $clog2(STRB_W / 4);
  localparam BEAT_W = FWB_ADDR_W + 1;
  localparam OUT_DEPTH = 4;
  localparam OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  localparam [2:0] XS_IDLE = 3'd0;
  localparam [2:0] XS_PWL = 3'd1;
  localparam [2:0] XS_RJOB = 3'd2;
  localparam [2:0] XS_STREAM = 3'd3;
  localparam [2:0] XS_FUNC = 3'd4;
  localparam [2:0] XS_FUNC_WAIT = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire xfer_start;
  input wire [TAG_W-1:0] xfer_tag;
  input wire xfer_d2h;
  input wire xfer_sgl;
  input wire [FW_XFER_LEN_W-1:0] xfer_len;
  input wire [FWB_ADDR_W-1:0] xfer_word;
  input wire [DPTR_W-1:0] xfer_dptr;
  output wire xfer_busy;
  output wire regs_xfer_start_valid;
  output wire [TAG_W-1:0] regs_xfer_start_tag;
  output wire regs_xfer_start_d2h;
  output wire regs_xfer_func_rd_valid;
  input wire regs_xfer_func_rd_ready;
  output wire [TAG_W-1:0] regs_xfer_func_rd_tag;
  input wire tags_xfer_func_valid;
  input wire [FUNC_W-1:0] tags_xfer_func;
  output wire regs_pwl_valid;
  input wire regs_pwl_ready;
  output wire [TAG_W-1:0] regs_pwl_tag;
  output wire [DPTR_W-1:0] regs_pwl_dptr;
  output wire regs_pwl_sgl;
  output wire [LEN_W-1:0] regs_pwl_len;
  output wire [FUNC_W-1:0] regs_pwl_func;
  output wire regs_rjob_valid;
  input wire regs_rjob_ready;
  output wire [TAG_W-1:0] regs_rjob_tag;
  output wire [LEN_W-1:0] regs_rjob_len;
  output wire [FWB_OFF_W-1:0] regs_rjob_off;
  output wire [FUNC_W-1:0] regs_rjob_func;
  output wire regs_fws_tvalid;
  input wire regs_fws_tready;
  output wire [DATA_W-1:0] regs_fws_tdata;
  output wire regs_fws_tlast;
  output wire [TAG_W-1:0] regs_fws_tid;
  input wire rdma_fwb_wr_valid;
  input wire [FWB_ADDR_W-1:0] rdma_fwb_wr_addr;
  input wire [DATA_W-1:0] rdma_fwb_wr_data;
  input wire [STRB_W-1:0] rdma_fwb_wr_strb;
  input wire fwb_wr_valid;
  output wire fwb_wr_ready;
  input wire [FWB_ADDR_W-1:0] fwb_wr_word;
  input wire [DW_SEL_W-1:0] fwb_wr_dw;
  input wire [REG_DATA_W-1:0] fwb_wr_data;
  input wire [3:0] fwb_wr_strb;
  input wire fwb_rd_valid;
  output wire fwb_rd_ready;
  input wire [FWB_ADDR_W-1:0] fwb_rd_word;
  output wire [DATA_W-1:0] fwb_rd_data;

  reg [2:0] xfer_state_q;
  reg [FUNC_W-1:0] xfer_func_q;
  reg xfer_start_pulse_q;
  reg [TAG_W-1:0] xfer_tag_q;
  reg xfer_d2h_q;
  reg xfer_sgl_q;
  reg [FW_XFER_LEN_W-1:0] xfer_len_q;
  reg [FWB_ADDR_W-1:0] xfer_word_q;
  reg [DPTR_W-1:0] xfer_dptr_q;

  // stream read side
  reg [BEAT_W-1:0] xfer_beats_left_q;
  reg [FWB_ADDR_W-1:0] xfer_rd_word_q;
  reg xfer_rd_inflight_q;
  reg xfer_rd_last_q;
  wire [DATA_W-1:0] fwb_ram_rd_data;
  wire [OUT_CNT_W-1:0] xfer_out_count;
  wire xfer_out_in_ready;
  wire xfer_out_valid;
  wire [DATA_W:0] xfer_out_data;

  wire xfer_go = xfer_start && (xfer_state_q == XS_IDLE);
  wire [BEAT_W-1:0] xfer_beats = xfer_len[FW_XFER_LEN_W-1:WORD_SHIFT] +
      {{(BEAT_W - 1) {1'b0}}, |xfer_len[WORD_SHIFT-1:0]};

  // Reads are issued only while the output FIFO has room for everything
  // already requested, so a beat from the RAM always finds a place.
  wire xfer_rd_issue = (xfer_state_q == XS_STREAM) && (xfer_beats_left_q != {BEAT_W{1'b0}}) &&
      ({1'b0, xfer_out_count} + {{OUT_CNT_W{1'b0}}, xfer_rd_inflight_q} < OUT_DEPTH[OUT_CNT_W:0]);
  wire xfer_stream_end = regs_fws_tvalid && regs_fws_tready && regs_fws_tlast;

  // transfer sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xfer_state_q <= XS_IDLE;
      xfer_start_pulse_q <= 1'b0;
      xfer_beats_left_q <= {BEAT_W{1'b0}};
      xfer_rd_inflight_q <= 1'b0;
    end else begin
      xfer_start_pulse_q <= xfer_go;
      xfer_rd_inflight_q <= xfer_rd_issue;
      case (xfer_state_q)
        XS_IDLE: begin
          if (xfer_go) begin
            xfer_state_q <= XS_FUNC;
            xfer_beats_left_q <= xfer_beats;
          end
        end
        XS_FUNC: begin
          if (regs_xfer_func_rd_ready) begin
            xfer_state_q <= tags_xfer_func_valid ? XS_PWL : XS_FUNC_WAIT;
          end
        end
        XS_FUNC_WAIT: begin
          if (tags_xfer_func_valid) begin
            xfer_state_q <= XS_PWL;
          end
        end
        XS_PWL: begin
          if (regs_pwl_ready) begin
            xfer_state_q <= xfer_d2h_q ? XS_STREAM : XS_RJOB;
          end
        end
        XS_RJOB: begin
          if (regs_rjob_ready) begin
            xfer_state_q <= XS_IDLE;
          end
        end
        default: begin
          if (xfer_rd_issue) begin
            xfer_beats_left_q <= xfer_beats_left_q - 1'b1;
          end
          if (xfer_stream_end) begin
            xfer_state_q <= XS_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (xfer_go) begin
      xfer_tag_q <= xfer_tag;
      xfer_d2h_q <= xfer_d2h;
      xfer_sgl_q <= xfer_sgl;
      xfer_len_q <= xfer_len;
      xfer_word_q <= xfer_word;
      xfer_dptr_q <= xfer_dptr;
      xfer_rd_word_q <= xfer_word;
    end else if (xfer_rd_issue) begin
      xfer_rd_word_q <= xfer_rd_word_q + 1'b1;
    end
    if (tags_xfer_func_valid && ((xfer_state_q == XS_FUNC) || (xfer_state_q == XS_FUNC_WAIT))) begin
      xfer_func_q <= tags_xfer_func;
    end
    if (xfer_rd_issue) begin
      xfer_rd_last_q <= xfer_beats_left_q == {{(BEAT_W - 1) {1'b0}}, 1'b1};
    end
  end

  assign xfer_busy = xfer_state_q != XS_IDLE;
  assign regs_xfer_start_valid = xfer_start_pulse_q;
  assign regs_xfer_start_tag = xfer_tag_q;
  assign regs_xfer_start_d2h = xfer_d2h_q;
  assign regs_xfer_func_rd_valid = xfer_state_q == XS_FUNC;
  assign regs_xfer_func_rd_tag = xfer_tag_q;
  assign regs_pwl_valid = xfer_state_q == XS_PWL;
  assign regs_pwl_func = xfer_func_q;
  assign regs_rjob_func = xfer_func_q;
  assign regs_pwl_tag = xfer_tag_q;
  assign regs_pwl_dptr = xfer_dptr_q;
  assign regs_pwl_sgl = xfer_sgl_q;
  assign regs_pwl_len = {{(LEN_W - FW_XFER_LEN_W) {1'b0}}, xfer_len_q};
  assign regs_rjob_valid = xfer_state_q == XS_RJOB;
  assign regs_rjob_tag = xfer_tag_q;
  assign regs_rjob_len = {{(LEN_W - FW_XFER_LEN_W) {1'b0}}, xfer_len_q};
  assign regs_rjob_off = {xfer_word_q, {WORD_SHIFT{1'b0}}};

  // buffer write, nd_rdma first
  assign fwb_wr_ready = !rdma_fwb_wr_valid;
  wire [DATA_W-1:0] fwb_rdma_bits;
  wire [DATA_W-1:0] fwb_fw_bits;
  genvar byte_idx;
  generate
    for (byte_idx = 0; byte_idx < STRB_W; byte_idx = byte_idx + 1) begin : g_strb
      assign fwb_rdma_bits[byte_idx*8+:8] = {8{rdma_fwb_wr_strb[byte_idx]}};
      localparam integer BYTE_DW = byte_idx / 4;
      assign fwb_fw_bits[byte_idx*8+:8] = {8{fwb_wr_strb[byte_idx%4] &&
          (fwb_wr_dw == BYTE_DW[DW_SEL_W-1:0])}};
    end
  endgenerate

  wire fwb_wr_en = rdma_fwb_wr_valid || fwb_wr_valid;
  wire [FWB_ADDR_W-1:0] fwb_wr_addr = rdma_fwb_wr_valid ? rdma_fwb_wr_addr : fwb_wr_word;
  wire [DATA_W-1:0] fwb_wr_data_word = rdma_fwb_wr_valid ? rdma_fwb_wr_data : {(DATA_W / REG_DATA_W) {fwb_wr_data}};
  wire [DATA_W-1:0] fwb_wr_mask = rdma_fwb_wr_valid ? fwb_rdma_bits : fwb_fw_bits;

  // buffer read, the stream first
  assign fwb_rd_ready = !xfer_rd_issue;
  wire fwb_rd_en = xfer_rd_issue || fwb_rd_valid;
  wire [FWB_ADDR_W-1:0] fwb_rd_addr = xfer_rd_issue ? xfer_rd_word_q : fwb_rd_word;

  nd_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(FWB_WORDS)
  ) u_buffer (
      .clk    (clk),
      .wr_en  (fwb_wr_en),
      .wr_addr(fwb_wr_addr),
      .wr_data(fwb_wr_data_word),
      .wr_mask(fwb_wr_mask),
      .rd_en  (fwb_rd_en),
      .rd_addr(fwb_rd_addr),
      .rd_data(fwb_ram_rd_data)
  );

  assign fwb_rd_data = fwb_ram_rd_data;

  // stream output
  nd_fifo #(
      .WIDTH(DATA_W + 1),
      .DEPTH(OUT_DEPTH)
  ) u_stream (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (xfer_rd_inflight_q),
      .in_ready (xfer_out_in_ready),
      .in_data  ({xfer_rd_last_q, fwb_ram_rd_data}),
      .out_valid(xfer_out_valid),
      .out_ready(regs_fws_tready),
      .out_data (xfer_out_data),
      .count    (xfer_out_count)
  );

  assign regs_fws_tvalid = xfer_out_valid;
  assign regs_fws_tdata = xfer_out_data[DATA_W-1:0];
  assign regs_fws_tlast = xfer_out_data[DATA_W];
  assign regs_fws_tid = xfer_tag_q;

endmodule
