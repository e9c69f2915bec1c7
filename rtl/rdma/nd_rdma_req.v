// Job queue and segment requests of nd_rdma. Writes of nd_tags and firmware
// transfers wait in one queue in the order they were accepted, and the oldest
// job asks the walker for up to 4 KiB at a time. Every answer, and the empty
// final entry of a job, goes into the segment FIFO for nd_rdma_issue.

module nd_rdma_req (
    clk,
    rst_n,
    tags_rjob_valid,
    tags_rjob_ready,
    tags_rjob_tag,
    tags_rjob_len,
    tags_rjob_func,
    regs_rjob_valid,
    regs_rjob_ready,
    regs_rjob_tag,
    regs_rjob_len,
    regs_rjob_off,
    regs_rjob_func,
    tags_abort_vec,
    ctl_func_stop,
    rdma_seg_req_valid,
    rdma_seg_req_ready,
    rdma_seg_req_tag,
    rdma_seg_req_max,
    rdma_seg_rsp_valid,
    rdma_seg_rsp_ready,
    rdma_seg_rsp_addr,
    rdma_seg_rsp_len,
    rdma_seg_rsp_last,
    rdma_seg_rsp_bucket,
    rdma_seg_rsp_err,
    rdma_seg_rsp_sc,
    ar_stop,
    ar_stop_seq,
    seg_valid,
    seg_pop,
    seg_addr,
    seg_len,
    seg_bucket,
    seg_err,
    seg_sc,
    seg_final,
    seg_tag,
    seg_fw,
    seg_off,
    seg_seq,
    seg_func,
    rq_valid,
    rq_seq,
    req_idle
);

  parameter NUM_TAGS = 1024;
  parameter FW_JOBS = 4;
  parameter SEG_DEPTH = 4;
  parameter SEQ_W = 7;
  parameter NUM_VF = 32;

  localparam NUM_IOQ = 128;
  localparam NUM_RD = 48;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  localparam BEAT_SHIFT = 5;
  localparam FW_CNT_W = $clog2(FW_JOBS + 1);
  localparam FUNC_SEL_W = 1 << FUNC_W;
  localparam JOB_W = FUNC_W + TAG_W + LEN_W + 1 + FWB_ADDR_W;
  localparam SEG_FIFO_W = ADDR_W + SEG_W + 1 + 1 + SC_W + 1 + TAG_W + 1 + FWB_ADDR_W + SEQ_W + FUNC_W;
  localparam [LEN_W-1:0] SEG_MAX = 19'd4096;
  localparam [FW_CNT_W-1:0] FW_JOBS_ALL = FW_JOBS[FW_CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire tags_rjob_valid;
  output wire tags_rjob_ready;
  input wire [TAG_W-1:0] tags_rjob_tag;
  input wire [LEN_W-1:0] tags_rjob_len;
  input wire [FUNC_W-1:0] tags_rjob_func;
  input wire regs_rjob_valid;
  output wire regs_rjob_ready;
  input wire [TAG_W-1:0] regs_rjob_tag;
  input wire [LEN_W-1:0] regs_rjob_len;
  input wire [FWB_OFF_W-1:0] regs_rjob_off;
  input wire [FUNC_W-1:0] regs_rjob_func;
  input wire [NUM_TAGS-1:0] tags_abort_vec;
  input wire [NUM_FUNC-1:0] ctl_func_stop;
  output wire rdma_seg_req_valid;
  input wire rdma_seg_req_ready;
  output wire [TAG_W-1:0] rdma_seg_req_tag;
  output wire [SEG_W-1:0] rdma_seg_req_max;
  input wire rdma_seg_rsp_valid;
  output wire rdma_seg_rsp_ready;
  input wire [ADDR_W-1:0] rdma_seg_rsp_addr;
  input wire [SEG_W-1:0] rdma_seg_rsp_len;
  input wire rdma_seg_rsp_last;
  input wire rdma_seg_rsp_bucket;
  input wire rdma_seg_rsp_err;
  input wire [SC_W-1:0] rdma_seg_rsp_sc;
  input wire ar_stop;
  input wire [SEQ_W-1:0] ar_stop_seq;
  output wire seg_valid;
  input wire seg_pop;
  output wire [ADDR_W-1:0] seg_addr;
  output wire [SEG_W-1:0] seg_len;
  output wire seg_bucket;
  output wire seg_err;
  output wire [SC_W-1:0] seg_sc;
  output wire seg_final;
  output wire [TAG_W-1:0] seg_tag;
  output wire seg_fw;
  output wire [FWB_ADDR_W-1:0] seg_off;
  output wire [SEQ_W-1:0] seg_seq;
  output wire [FUNC_W-1:0] seg_func;
  output wire rq_valid;
  output wire [SEQ_W-1:0] rq_seq;
  output wire req_idle;

  // Jobs are refused during reset and for the cycle after it.
  reg run_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // job queue, both sources in acceptance order
  // Writes never wait for room: a tag has at most one Write job, and firmware
  // jobs are held to FW_JOBS of their own, so the NUM_TAGS + FW_JOBS entries
  // never fill against nd_tags and dispatch keeps going until the tags run
  // out. The entries are split into a flop FIFO of FW_JOBS in front of a RAM
  // FIFO of NUM_TAGS, so that both are a power of two deep.
  reg job_prefer_fw_q;
  reg [FW_CNT_W-1:0] job_fw_count_q;
  wire job_in_ready;
  wire job_front_valid;
  wire job_front_ready;
  wire [JOB_W-1:0] job_front_data;
  wire [FW_CNT_W-1:0] job_count_front;
  wire job_valid;
  wire job_pop;
  wire [JOB_W-1:0] job_data;
  wire [TAG_W:0] job_count;
  wire job_fw_room = (job_fw_count_q != FW_JOBS_ALL);
  wire job_pick_fw = regs_rjob_valid && job_fw_room && (!tags_rjob_valid || job_prefer_fw_q);
  wire job_take = (tags_rjob_valid || job_pick_fw) && job_in_ready && run_q;
  wire job_fw_in = job_take && job_pick_fw;
  wire job_fw_out = job_pop && job_data[FWB_ADDR_W];

  assign tags_rjob_ready = job_in_ready && run_q && !job_pick_fw;
  assign regs_rjob_ready = job_in_ready && run_q && job_pick_fw;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_prefer_fw_q <= 1'b0;
      job_fw_count_q  <= {FW_CNT_W{1'b0}};
    end else begin
      if (job_take) begin
        job_prefer_fw_q <= !job_pick_fw;
      end
      if (job_fw_in && !job_fw_out) begin
        job_fw_count_q <= job_fw_count_q + 1'b1;
      end else if (!job_fw_in && job_fw_out) begin
        job_fw_count_q <= job_fw_count_q - 1'b1;
      end
    end
  end

  nd_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(FW_JOBS)
  ) u_job_front (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(job_take),
      .in_ready(job_in_ready),
      .in_data  (job_pick_fw ? {regs_rjob_func, regs_rjob_tag, regs_rjob_len, 1'b1,
                                regs_rjob_off[FWB_OFF_W-1:BEAT_SHIFT]} :
                               {tags_rjob_func, tags_rjob_tag, tags_rjob_len, 1'b0,
                                {FWB_ADDR_W{1'b0}}}),
      .out_valid(job_front_valid),
      .out_ready(job_front_ready),
      .out_data(job_front_data),
      .count(job_count_front)
  );

  nd_fifo_ram #(
      .WIDTH(JOB_W),
      .DEPTH(NUM_TAGS)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_front_valid),
      .in_ready (job_front_ready),
      .in_data  (job_front_data),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job_data),
      .count    (job_count)
  );

  // segment requests for the oldest job
  reg rq_valid_q;
  reg [FUNC_W-1:0] rq_func_q;
  reg [TAG_W-1:0] rq_tag_q;
  reg [LEN_W-1:0] rq_len_q;
  reg rq_fw_q;
  reg [FWB_ADDR_W-1:0] rq_off_q;
  reg [SEQ_W-1:0] rq_seq_q;
  reg [LEN_W-1:0] rq_left_q;
  reg rq_end_q;
  reg rq_wait_q;
  reg req_valid_q;
  reg [SEG_W-1:0] req_max_q;
  wire seg_in_ready;

  // The abort mark of the job's tag is selected from the next tag and
  // registered, so the 1,024-way select from the port ends in a flop. The
  // mark is thus seen one cycle after it rises. The stop bit of the job's
  // function is taken the same way and acts as the mark does.
  reg rq_abort_q;
  reg [FUNC_SEL_W-1:0] stop_all;
  integer func;
  wire [TAG_W-1:0] job_tag = job_data[FWB_ADDR_W+1+LEN_W+:TAG_W];
  wire [FUNC_W-1:0] job_func = job_data[JOB_W-1-:FUNC_W];
  wire [TAG_W-1:0] rq_tag_next = job_pop ? job_tag : rq_tag_q;
  wire [FUNC_W-1:0] rq_func_next = job_pop ? job_func : rq_func_q;

  always @(*) begin
    stop_all = {FUNC_SEL_W{1'b0}};
    for (func = 0; func < NUM_FUNC; func = func + 1) begin
      stop_all[func] = ctl_func_stop[func];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_abort_q <= 1'b0;
    end else begin
      rq_abort_q <= tags_abort_vec[rq_tag_next] || stop_all[rq_func_next];
    end
  end

  // A stopped job asks for nothing more. It still ends with one empty final
  // entry, which the issue stage drops or turns into the early end.
  wire rq_busy = req_valid_q || rq_wait_q;
  wire rq_stop = rq_abort_q || (ar_stop && (ar_stop_seq == rq_seq_q));
  wire rq_issue = rq_valid_q && !rq_busy && !rq_end_q && !rq_stop && (rq_left_q != {LEN_W{1'b0}});
  wire rq_done = rq_valid_q && !rq_busy && rq_end_q;
  wire [SEG_W-1:0] rq_max = (rq_left_q > SEG_MAX) ? SEG_MAX[SEG_W-1:0] : rq_left_q[SEG_W-1:0];
  wire rsp_take = rdma_seg_rsp_valid && seg_in_ready && rq_wait_q;

  // The bytes left are kept rather than the bytes asked for, so that the
  // returned length only meets one subtract and one compare on its way in.
  wire [LEN_W-1:0] rsp_len = {{(LEN_W - SEG_W) {1'b0}}, rdma_seg_rsp_len};
  wire rsp_final = rdma_seg_rsp_last || (rsp_len == rq_left_q);
  wire rq_marker = rq_valid_q && !rq_busy && !rq_end_q && (rq_stop || (rq_len_q == {LEN_W{1'b0}}));

  assign job_pop = job_valid && !rq_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_valid_q  <= 1'b0;
      rq_seq_q    <= {SEQ_W{1'b0}};
      rq_left_q   <= {LEN_W{1'b0}};
      rq_end_q    <= 1'b0;
      rq_wait_q   <= 1'b0;
      req_valid_q <= 1'b0;
      req_max_q   <= {SEG_W{1'b0}};
    end else begin
      if (job_pop) begin
        rq_valid_q <= 1'b1;
        rq_seq_q   <= rq_seq_q + 1'b1;
        rq_left_q  <= job_data[FWB_ADDR_W+1+:LEN_W];
        rq_end_q   <= 1'b0;
      end else if (rq_marker && seg_in_ready) begin
        rq_end_q <= 1'b1;
      end else if (rq_issue) begin
        req_valid_q <= 1'b1;
        req_max_q   <= rq_max;
      end else if (req_valid_q && rdma_seg_req_ready) begin
        req_valid_q <= 1'b0;
        rq_wait_q   <= 1'b1;
      end else if (rsp_take) begin
        rq_wait_q <= 1'b0;
        rq_left_q <= rq_left_q - rsp_len;
        rq_end_q  <= rsp_final;
      end else if (rq_done) begin
        rq_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (job_pop) begin
      {rq_func_q, rq_tag_q, rq_len_q, rq_fw_q, rq_off_q} <= job_data;
    end
  end

  assign rdma_seg_req_valid = req_valid_q;
  assign rdma_seg_req_tag   = rq_tag_q;
  assign rdma_seg_req_max   = req_max_q;
  assign rdma_seg_rsp_ready = seg_in_ready && rq_wait_q;
  assign rq_valid           = rq_valid_q;
  assign rq_seq             = rq_seq_q;

  // segment FIFO into the issue stage
  wire seg_push = rsp_take || (rq_marker && seg_in_ready);
  wire [SEG_FIFO_W-1:0] seg_data;
  wire [$clog2(SEG_DEPTH+1)-1:0] seg_count;

  nd_fifo #(
      .WIDTH(SEG_FIFO_W),
      .DEPTH(SEG_DEPTH)
  ) u_seg_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(seg_push),
      .in_ready(seg_in_ready),
      .in_data({
        rq_func_q,
        rq_seq_q,
        rq_off_q,
        rq_fw_q,
        rq_tag_q,
        rsp_take ? rsp_final : 1'b1,
        rdma_seg_rsp_sc,
        rsp_take && rdma_seg_rsp_err,
        rsp_take ? rdma_seg_rsp_bucket : rq_stop,
        rsp_take ? rdma_seg_rsp_len : {SEG_W{1'b0}},
        rdma_seg_rsp_addr
      }),
      .out_valid(seg_valid),
      .out_ready(seg_pop),
      .out_data(seg_data),
      .count(seg_count)
  );

  localparam SEG_HI = ADDR_W + SEG_W + 2 + SC_W;

  assign seg_addr   = seg_data[0+:ADDR_W];
  assign seg_len    = seg_data[ADDR_W+:SEG_W];
  assign seg_bucket = seg_data[ADDR_W+SEG_W];
  assign seg_err    = seg_data[ADDR_W+SEG_W+1];
  assign seg_sc     = seg_data[ADDR_W+SEG_W+2+:SC_W];
  assign seg_final  = seg_data[SEG_HI];
  assign seg_tag    = seg_data[SEG_HI+1+:TAG_W];
  assign seg_fw     = seg_data[SEG_HI+1+TAG_W];
  assign seg_off    = seg_data[SEG_HI+2+TAG_W+:FWB_ADDR_W];
  assign seg_seq    = seg_data[SEG_HI+2+TAG_W+FWB_ADDR_W+:SEQ_W];
  assign seg_func   = seg_data[SEG_HI+2+TAG_W+FWB_ADDR_W+SEQ_W+:FUNC_W];

  assign req_idle   = !job_front_valid && !job_valid && !rq_valid_q && !seg_valid;

endmodule
