// Packs reorder-buffer beats into the H2D stream or firmware-buffer words.
// Each beat carries the byte lanes it holds, and we rotate them onto the
// next free lane of an accumulator and send the accumulator out when it
// fills. A job that failed or was aborted sends what it has with TLAST and
// TUSER, then swallows its remaining beats and reports its finish at its last.
// The first beat of an H2D packet waits until the back end has taken a Write
// command that no earlier packet has used.

module nd_rdma_pack (
    clk,
    rst_n,
    beat_valid,
    beat_data,
    beat_meta,
    pf_count,
    write_cmd_taken,
    h2d_tvalid,
    h2d_tready,
    h2d_tdata,
    h2d_tkeep,
    h2d_tlast,
    h2d_tid,
    h2d_tuser,
    rdma_fwb_wr_valid,
    rdma_fwb_wr_addr,
    rdma_fwb_wr_data,
    rdma_fwb_wr_strb,
    rdma_fin_valid,
    rdma_fin_tag,
    rdma_fin_fw,
    rdma_fin_err,
    rdma_fin_sc,
    pack_idle
);

  parameter NUM_TAGS = 1024;
  parameter PF_DEPTH = 4;

  localparam NUM_IOQ = 128;
  localparam NUM_RD = 48;
  localparam NUM_VF = 0;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  localparam BEAT_BYTES = 32;
  localparam META_W = 5 + 6 + 1 + 1 + 1 + 1 + 1 + SC_W + TAG_W + 1 + FWB_ADDR_W;
  localparam PF_W = DATA_W + META_W;
  localparam PF_CNT_W = $clog2(PF_DEPTH + 1);
  localparam REC_W = 1 + 1 + 1 + TAG_W + 1 + 1 + SC_W + DATA_W + STRB_W + 1 + FWB_ADDR_W;
  localparam [5:0] BEAT_BYTES_6 = 6'd32;

  input wire clk;
  input wire rst_n;
  input wire beat_valid;
  input wire [DATA_W-1:0] beat_data;
  input wire [META_W-1:0] beat_meta;
  output wire [PF_CNT_W-1:0] pf_count;
  input wire write_cmd_taken;
  output wire h2d_tvalid;
  input wire h2d_tready;
  output wire [DATA_W-1:0] h2d_tdata;
  output wire [STRB_W-1:0] h2d_tkeep;
  output wire h2d_tlast;
  output wire [BE_TAG_W-1:0] h2d_tid;
  output wire h2d_tuser;
  output wire rdma_fwb_wr_valid;
  output wire [FWB_ADDR_W-1:0] rdma_fwb_wr_addr;
  output wire [DATA_W-1:0] rdma_fwb_wr_data;
  output wire [STRB_W-1:0] rdma_fwb_wr_strb;
  output wire rdma_fin_valid;
  output wire [TAG_W-1:0] rdma_fin_tag;
  output wire rdma_fin_fw;
  output wire rdma_fin_err;
  output wire [SC_W-1:0] rdma_fin_sc;
  output wire pack_idle;

  // beats whose reads have been issued to the reorder buffer
  wire pf_valid;
  wire pf_pop;
  wire pf_in_ready;
  wire [PF_W-1:0] pf_data;

  nd_fifo #(
      .WIDTH(PF_W),
      .DEPTH(PF_DEPTH)
  ) u_prefetch (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_valid),
      .in_ready (pf_in_ready),
      .in_data  ({beat_meta, beat_data}),
      .out_valid(pf_valid),
      .out_ready(pf_pop),
      .out_data (pf_data),
      .count    (pf_count)
  );

  wire [DATA_W-1:0] in_data = pf_data[DATA_W-1:0];
  wire [4:0] in_lo = pf_data[DATA_W+:5];
  wire [5:0] in_hi = pf_data[DATA_W+5+:6];
  wire in_final = pf_data[DATA_W+11];
  wire in_rerr = pf_data[DATA_W+12];
  wire in_null = pf_data[DATA_W+13];
  wire in_term = pf_data[DATA_W+14];
  wire in_term_err = pf_data[DATA_W+15];
  wire [SC_W-1:0] in_sc = pf_data[DATA_W+16+:SC_W];
  wire [TAG_W-1:0] in_tag = pf_data[DATA_W+16+SC_W+:TAG_W];
  wire in_fw = pf_data[DATA_W+16+SC_W+TAG_W];
  wire [FWB_ADDR_W-1:0] in_off = pf_data[DATA_W+17+SC_W+TAG_W+:FWB_ADDR_W];

  // job state
  reg [DATA_W-1:0] acc_q;
  reg [4:0] fill_q;
  reg ended_q;
  reg job_err_q;
  reg [SC_W-1:0] job_sc_q;
  reg [FWB_ADDR_W-1:0] word_q;
  reg flush_q;
  reg [TAG_W-1:0] flush_tag_q;
  reg flush_fw_q;
  reg [FWB_ADDR_W-1:0] flush_addr_q;

  // lanes
  wire [5:0] in_bytes = in_null ? 6'd0 : (in_hi - {1'b0, in_lo});
  wire [6:0] fill_sum = {2'b00, fill_q} + {1'b0, in_bytes};
  wire [4:0] rot_bytes = fill_q - in_lo;
  reg [DATA_W-1:0] rotated;
  reg [DATA_W-1:0] merged;
  reg [STRB_W-1:0] keep_fill;
  reg [STRB_W-1:0] keep_sum;
  integer lane;

  always @(*) begin
    rotated = in_data;
    if (rot_bytes[0]) rotated = {rotated[DATA_W-9:0], rotated[DATA_W-1-:8]};
    if (rot_bytes[1]) rotated = {rotated[DATA_W-17:0], rotated[DATA_W-1-:16]};
    if (rot_bytes[2]) rotated = {rotated[DATA_W-33:0], rotated[DATA_W-1-:32]};
    if (rot_bytes[3]) rotated = {rotated[DATA_W-65:0], rotated[DATA_W-1-:64]};
    if (rot_bytes[4]) rotated = {rotated[DATA_W-129:0], rotated[DATA_W-1-:128]};
    for (lane = 0; lane < BEAT_BYTES; lane = lane + 1) begin
      merged[lane*8+:8] = (lane >= fill_q) ? rotated[lane*8+:8] : acc_q[lane*8+:8];
      keep_fill[lane]   = (lane < fill_q);
      keep_sum[lane]    = (lane < fill_sum);
    end
  end

  // what this beat does
  wire rec_ready;
  wire live = pf_valid && !flush_q && !ended_q;
  wire cut = live && (in_term || in_rerr);
  wire good = live && !in_term && !in_rerr;
  wire full = good && (fill_sum >= {1'b0, BEAT_BYTES_6});
  wire spill = full && in_final && (fill_sum != {1'b0, BEAT_BYTES_6});
  wire part_last = good && !full && in_final;
  wire quiet_fin = pf_valid && !flush_q && ended_q && in_final;

  // one record per cycle: a beat for the back end or the firmware buffer, a
  // finish, or both
  reg rec_valid;
  reg rec_beat;
  reg rec_fin;
  reg [DATA_W-1:0] rec_data;
  reg [STRB_W-1:0] rec_keep;
  reg rec_last;
  reg rec_user;
  reg rec_err;
  reg [SC_W-1:0] rec_sc;
  reg [TAG_W-1:0] rec_tag;
  reg rec_fw;
  reg [FWB_ADDR_W-1:0] rec_addr;

  always @(*) begin
    rec_valid = 1'b0;
    rec_beat  = 1'b0;
    rec_fin   = 1'b0;
    rec_data  = merged;
    rec_keep  = {STRB_W{1'b1}};
    rec_last  = 1'b0;
    rec_user  = 1'b0;
    rec_err   = job_err_q;
    rec_sc    = job_sc_q;
    rec_tag   = in_tag;
    rec_fw    = in_fw;
    rec_addr  = in_off + word_q;
    if (flush_q) begin
      rec_valid = 1'b1;
      rec_beat  = 1'b1;
      rec_fin   = 1'b1;
      rec_data  = acc_q;
      rec_keep  = keep_fill;
      rec_last  = 1'b1;
      rec_tag   = flush_tag_q;
      rec_fw    = flush_fw_q;
      rec_addr  = flush_addr_q;
    end else if (cut) begin
      // the back end sees an early end, the firmware buffer just stops
      rec_valid = !in_fw || in_final;
      rec_beat  = !in_fw;
      rec_fin   = in_final;
      rec_data  = acc_q;
      rec_keep  = keep_fill;
      rec_last  = 1'b1;
      rec_user  = 1'b1;
      rec_err   = in_term ? in_term_err : 1'b1;
      rec_sc    = in_term ? in_sc : SC_DATA_XFER_ERR;
    end else if (full) begin
      rec_valid = 1'b1;
      rec_beat  = 1'b1;
      rec_fin   = in_final && !spill;
      rec_last  = in_final && !spill;
    end else if (part_last) begin
      rec_valid = 1'b1;
      rec_beat  = 1'b1;
      rec_fin   = 1'b1;
      rec_keep  = keep_sum;
      rec_last  = 1'b1;
    end else if (quiet_fin) begin
      rec_valid = 1'b1;
    end
    if (quiet_fin) begin
      rec_fin = 1'b1;
    end
  end

  wire step = (flush_q || pf_valid) && (!rec_valid || rec_ready);
  wire job_done = step && rec_fin;

  assign pf_pop = step && !flush_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q    <= 5'd0;
      ended_q   <= 1'b0;
      job_err_q <= 1'b0;
      job_sc_q  <= SC_SUCCESS;
      word_q    <= {FWB_ADDR_W{1'b0}};
      flush_q   <= 1'b0;
    end else if (step) begin
      if (job_done) begin
        fill_q    <= 5'd0;
        ended_q   <= 1'b0;
        job_err_q <= 1'b0;
        job_sc_q  <= SC_SUCCESS;
        word_q    <= {FWB_ADDR_W{1'b0}};
        flush_q   <= 1'b0;
      end else if (cut) begin
        ended_q   <= 1'b1;
        job_err_q <= in_term ? in_term_err : 1'b1;
        job_sc_q  <= in_term ? in_sc : SC_DATA_XFER_ERR;
      end else if (good) begin
        fill_q <= fill_sum[4:0];
        if (full) begin
          word_q <= word_q + 1'b1;
        end
        if (spill) begin
          flush_q <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (step && good) begin
      acc_q <= full ? rotated : merged;
    end
    if (step && spill) begin
      flush_tag_q  <= in_tag;
      flush_fw_q   <= in_fw;
      flush_addr_q <= in_off + word_q + 1'b1;
    end
  end

  // output slice, shared by both destinations
  wire out_valid;
  wire out_ready;
  wire [REC_W-1:0] out_rec;

  nd_skid #(
      .WIDTH(REC_W)
  ) u_out (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(step && rec_valid),
      .in_ready(rec_ready),
      .in_data({
        rec_beat,
        rec_fin,
        rec_fw,
        rec_tag,
        rec_err,
        rec_user,
        rec_sc,
        rec_data,
        rec_keep,
        rec_last,
        rec_addr
      }),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_rec)
  );

  wire [FWB_ADDR_W-1:0] out_addr = out_rec[0+:FWB_ADDR_W];
  wire out_last = out_rec[FWB_ADDR_W];
  wire [STRB_W-1:0] out_keep = out_rec[FWB_ADDR_W+1+:STRB_W];
  wire [DATA_W-1:0] out_data = out_rec[FWB_ADDR_W+1+STRB_W+:DATA_W];
  localparam OUT_HI = FWB_ADDR_W + 1 + STRB_W + DATA_W;
  wire [SC_W-1:0] out_sc = out_rec[OUT_HI+:SC_W];
  wire out_user = out_rec[OUT_HI+SC_W];
  wire out_err = out_rec[OUT_HI+SC_W+1];
  wire [TAG_W-1:0] out_tag = out_rec[OUT_HI+SC_W+2+:TAG_W];
  wire out_fw = out_rec[OUT_HI+SC_W+2+TAG_W];
  wire out_fin = out_rec[OUT_HI+SC_W+3+TAG_W];
  wire out_beat = out_rec[OUT_HI+SC_W+4+TAG_W];

  wire out_h2d = out_beat && !out_fw;

  // Write commands taken by the back end whose packet has not started. The
  // packets leave in the order of the Write jobs, and nd_tags presents the
  // Writes in that order, so a count pairs each packet with its command.
  reg [TAG_W:0] cmd_ahead_q;
  reg in_packet_q;

  wire h2d_open = in_packet_q || (cmd_ahead_q != {(TAG_W + 1) {1'b0}});
  wire h2d_fire = h2d_tvalid && h2d_tready;
  wire packet_start = h2d_fire && !in_packet_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_ahead_q <= {(TAG_W + 1) {1'b0}};
      in_packet_q <= 1'b0;
    end else begin
      if (write_cmd_taken && !packet_start) begin
        cmd_ahead_q <= cmd_ahead_q + 1'b1;
      end else if (packet_start && !write_cmd_taken) begin
        cmd_ahead_q <= cmd_ahead_q - 1'b1;
      end
      if (h2d_fire) begin
        in_packet_q <= !h2d_tlast;
      end
    end
  end

  assign out_ready = !out_h2d || (h2d_tready && h2d_open);
  assign h2d_tvalid = out_valid && out_h2d && h2d_open;
  assign h2d_tdata = out_data;
  assign h2d_tkeep = out_keep;
  assign h2d_tlast = out_last;
  assign h2d_tid = {{(BE_TAG_W - TAG_W) {1'b0}}, out_tag};
  assign h2d_tuser = out_user;
  assign rdma_fwb_wr_valid = out_valid && out_beat && out_fw;
  assign rdma_fwb_wr_addr = out_addr;
  assign rdma_fwb_wr_data = out_data;
  assign rdma_fwb_wr_strb = out_keep;

  // finish, one cycle after its record leaves
  reg fin_valid_q;
  reg [TAG_W-1:0] fin_tag_q;
  reg fin_fw_q;
  reg fin_err_q;
  reg [SC_W-1:0] fin_sc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid_q <= 1'b0;
      fin_tag_q   <= {TAG_W{1'b0}};
      fin_fw_q    <= 1'b0;
      fin_err_q   <= 1'b0;
      fin_sc_q    <= SC_SUCCESS;
    end else begin
      fin_valid_q <= out_valid && out_ready && out_fin;
      if (out_valid && out_ready && out_fin) begin
        fin_tag_q <= out_tag;
        fin_fw_q  <= out_fw;
        fin_err_q <= out_err;
        fin_sc_q  <= out_err ? out_sc : SC_SUCCESS;
      end
    end
  end

  assign rdma_fin_valid = fin_valid_q;
  assign rdma_fin_tag = fin_tag_q;
  assign rdma_fin_fw = fin_fw_q;
  assign rdma_fin_err = fin_err_q;
  assign rdma_fin_sc = fin_sc_q;

  assign pack_idle = !pf_valid && !out_valid && !flush_q && !fin_valid_q;

endmodule
