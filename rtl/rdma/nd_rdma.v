// Host-to-device mover. Jobs are walked in order, and every segment is cut
// into reads that stay inside one 512-byte host block, each with a reorder
// slot of its own that also serves as its ARID. Slots are taken and released
// in issue order, so the slot ring keeps the job order, and the reader hands
// each slot's beats to nd_rdma_pack as soon as all of them have returned.

module nd_rdma (
    clk,
    rst_n,
    ctl_clear,
    tags_rjob_valid,
    tags_rjob_ready,
    tags_rjob_tag,
    tags_rjob_len,
    regs_rjob_valid,
    regs_rjob_ready,
    regs_rjob_tag,
    regs_rjob_len,
    regs_rjob_off,
    tags_abort_vec,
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
    rdma_arvalid,
    rdma_arready,
    rdma_arid,
    rdma_araddr,
    rdma_arlen,
    rdma_rvalid,
    rd_rid,
    rd_rdata,
    rd_rresp,
    rd_rlast,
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
    rdma_idle
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  localparam BEAT_SHIFT = 5;
  localparam SLOT_BEATS_W = 4;
  localparam SLOT_W = (RD_W > 0) ? RD_W : 1;
  localparam SLOT_CNT_W = $clog2(NUM_RD + 1);
  localparam FW_JOBS = 4;
  localparam FW_CNT_W = $clog2(FW_JOBS + 1);
  localparam SEG_DEPTH = 4;
  // Job numbers must tell apart every job from the request stage to the
  // oldest slot, one per slot and segment entry at worst, with a bit spare.
  localparam SEQ_W = $clog2(NUM_RD + SEG_DEPTH + 2) + 1;
  localparam PF_DEPTH = 4;
  localparam JOB_W = TAG_W + LEN_W + 1 + FWB_ADDR_W;
  localparam SEG_FIFO_W = ADDR_W + SEG_W + 1 + 1 + SC_W + 1 + TAG_W + 1 + FWB_ADDR_W + SEQ_W;
  localparam BLOCK_IDX_W = PAGE_SHIFT + 1 - BLOCK_SHIFT;
  localparam PF_CNT_W = $clog2(PF_DEPTH + 1);
  localparam META_W = 5 + 6 + 1 + 1 + 1 + 1 + 1 + SC_W + TAG_W + 1 + FWB_ADDR_W;
  localparam RAM_DEPTH = NUM_RD << SLOT_BEATS_W;
  localparam RAM_AW = SLOT_W + SLOT_BEATS_W;
  localparam [SLOT_W-1:0] SLOT_LAST = NUM_RD[SLOT_W-1:0] - 1'b1;
  localparam [SLOT_CNT_W-1:0] SLOTS_ALL = NUM_RD[SLOT_CNT_W-1:0];
  localparam [LEN_W-1:0] SEG_MAX = 19'd4096;
  localparam [PF_CNT_W-1:0] PF_LIMIT = PF_DEPTH[PF_CNT_W-1:0];
  localparam [FW_CNT_W-1:0] FW_JOBS_ALL = FW_JOBS[FW_CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire tags_rjob_valid;
  output wire tags_rjob_ready;
  input wire [TAG_W-1:0] tags_rjob_tag;
  input wire [LEN_W-1:0] tags_rjob_len;
  input wire regs_rjob_valid;
  output wire regs_rjob_ready;
  input wire [TAG_W-1:0] regs_rjob_tag;
  input wire [LEN_W-1:0] regs_rjob_len;
  input wire [FWB_OFF_W-1:0] regs_rjob_off;
  input wire [NUM_TAGS-1:0] tags_abort_vec;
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
  output wire rdma_arvalid;
  input wire rdma_arready;
  output wire [AXI_ID_W-1:0] rdma_arid;
  output wire [ADDR_W-1:0] rdma_araddr;
  output wire [AXI_LEN_W-1:0] rdma_arlen;
  input wire rdma_rvalid;
  input wire [AXI_ID_W-1:0] rd_rid;
  input wire [DATA_W-1:0] rd_rdata;
  input wire [1:0] rd_rresp;
  input wire rd_rlast;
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
  output wire rdma_idle;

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
      .in_data  (job_pick_fw ? {regs_rjob_tag, regs_rjob_len, 1'b1,
                                regs_rjob_off[FWB_OFF_W-1:BEAT_SHIFT]} :
                               {tags_rjob_tag, tags_rjob_len, 1'b0, {FWB_ADDR_W{1'b0}}}),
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
  reg ar_stop_q;
  reg [SEQ_W-1:0] ar_stop_seq_q;
  wire seg_in_ready;

  // The abort mark of the job's tag is selected from the next tag and
  // registered, so the 1,024-way select from the port ends in a flop. The
  // mark is thus seen one cycle after it rises.
  reg rq_abort_q;
  wire [TAG_W-1:0] job_tag = job_data[FWB_ADDR_W+1+LEN_W+:TAG_W];
  wire [TAG_W-1:0] rq_tag_next = job_pop ? job_tag : rq_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_abort_q <= 1'b0;
    end else begin
      rq_abort_q <= tags_abort_vec[rq_tag_next];
    end
  end

  // A stopped job asks for nothing more. It still ends with one empty final
  // entry, which the issue stage drops or turns into the early end.
  wire rq_busy = req_valid_q || rq_wait_q;
  wire rq_stop = rq_abort_q || (ar_stop_q && (ar_stop_seq_q == rq_seq_q));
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
      {rq_tag_q, rq_len_q, rq_fw_q, rq_off_q} <= job_data;
    end
  end

  assign rdma_seg_req_valid = req_valid_q;
  assign rdma_seg_req_tag   = rq_tag_q;
  assign rdma_seg_req_max   = req_max_q;
  assign rdma_seg_rsp_ready = seg_in_ready && rq_wait_q;

  wire seg_push = rsp_take || (rq_marker && seg_in_ready);
  wire seg_valid;
  wire seg_pop;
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

  wire [ADDR_W-1:0] seg_addr = seg_data[0+:ADDR_W];
  wire [SEG_W-1:0] seg_len = seg_data[ADDR_W+:SEG_W];
  wire seg_bucket = seg_data[ADDR_W+SEG_W];
  wire seg_err = seg_data[ADDR_W+SEG_W+1];
  wire [SC_W-1:0] seg_sc = seg_data[ADDR_W+SEG_W+2+:SC_W];
  localparam SEG_HI = ADDR_W + SEG_W + 2 + SC_W;
  wire seg_final = seg_data[SEG_HI];
  wire [TAG_W-1:0] seg_tag = seg_data[SEG_HI+1+:TAG_W];
  wire seg_fw = seg_data[SEG_HI+1+TAG_W];
  wire [FWB_ADDR_W-1:0] seg_off = seg_data[SEG_HI+2+TAG_W+:FWB_ADDR_W];
  wire [SEQ_W-1:0] seg_seq = seg_data[SEG_HI+2+TAG_W+FWB_ADDR_W+:SEQ_W];

  // read issue: the segment being cut
  reg sg_valid_q;
  reg [ADDR_W-PAGE_SHIFT-1:0] sg_page_q;
  reg [PAGE_SHIFT:0] sg_pos_q;
  reg [PAGE_SHIFT:0] sg_end_m1_q;
  reg sg_zero_q;
  reg sg_bucket_q;
  reg sg_err_q;
  reg [SC_W-1:0] sg_sc_q;
  reg sg_final_q;
  reg [TAG_W-1:0] sg_tag_q;
  reg sg_fw_q;
  reg [FWB_ADDR_W-1:0] sg_off_q;
  reg [SEQ_W-1:0] sg_seq_q;

  reg [SEQ_W-1:0] ar_seq_q;
  reg ar_err_q;
  reg [SLOT_W-1:0] alloc_ptr_q;
  reg [SLOT_CNT_W-1:0] slot_count_q;

  wire slot_free = (slot_count_q != SLOTS_ALL);
  wire ar_free;

  wire [BLOCK_IDX_W-1:0] pos_block = sg_pos_q[PAGE_SHIFT:BLOCK_SHIFT];
  wire [BLOCK_IDX_W-1:0] end_block = sg_end_m1_q[PAGE_SHIFT:BLOCK_SHIFT];
  wire read_is_last = (pos_block == end_block);
  wire [SLOT_BEATS_W-1:0] pos_beat = sg_pos_q[BLOCK_SHIFT-1:BEAT_SHIFT];
  wire [SLOT_BEATS_W-1:0] end_beat = read_is_last ? sg_end_m1_q[BLOCK_SHIFT-1:BEAT_SHIFT] :
      {SLOT_BEATS_W{1'b1}};
  wire [SLOT_BEATS_W-1:0] read_beats_m1 = end_beat - pos_beat;
  wire [4:0] read_lo = sg_pos_q[BEAT_SHIFT-1:0];
  wire [4:0] read_end_lane = read_is_last ? (sg_end_m1_q[BEAT_SHIFT-1:0] + 1'b1) : 5'd0;

  // Abort marks of the segment being cut and of the one behind it, both
  // registered. The load decision depends on rdma_arready, so it cannot
  // steer the select; the mark of the loaded tag is taken from the head copy
  // in the cycle after a load instead.
  reg sg_abort_cur_q;
  reg sg_abort_head_q;
  reg sg_loaded_q;
  wire sg_abort = sg_loaded_q ? sg_abort_head_q : sg_abort_cur_q;

  wire act_drop = sg_valid_q && ar_stop_q && (sg_seq_q == ar_stop_seq_q);
  wire act_stop = sg_valid_q && !act_drop && (sg_bucket_q || sg_err_q || sg_abort ||
      (ar_err_q && (sg_seq_q == ar_seq_q)));
  wire act_zero = sg_valid_q && !act_drop && !act_stop && sg_zero_q;
  wire act_read = sg_valid_q && !act_drop && !act_stop && !sg_zero_q;

  wire fire_stop = act_stop && slot_free;
  wire fire_end = act_zero && sg_final_q && slot_free;
  wire fire_read = act_read && slot_free && ar_free;
  wire slot_alloc = fire_stop || fire_end || fire_read;
  wire sg_finish = act_drop || fire_stop || (act_zero && (!sg_final_q || slot_free)) ||
      (fire_read && read_is_last);
  wire sg_load = seg_valid && (!sg_valid_q || sg_finish);
  wire [PAGE_SHIFT:0] seg_pos = {1'b0, seg_addr[PAGE_SHIFT-1:0]};

  assign seg_pop = sg_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sg_abort_cur_q  <= 1'b0;
      sg_abort_head_q <= 1'b0;
      sg_loaded_q     <= 1'b0;
    end else begin
      sg_abort_cur_q  <= tags_abort_vec[sg_tag_q];
      sg_abort_head_q <= tags_abort_vec[seg_tag];
      sg_loaded_q     <= sg_load;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sg_valid_q <= 1'b0;
      sg_pos_q   <= {(PAGE_SHIFT + 1) {1'b0}};
    end else begin
      if (sg_load) begin
        sg_valid_q <= 1'b1;
        sg_pos_q   <= seg_pos;
      end else if (sg_finish) begin
        sg_valid_q <= 1'b0;
      end else if (fire_read) begin
        sg_pos_q <= {pos_block + 1'b1, {BLOCK_SHIFT{1'b0}}};
      end
    end
  end

  always @(posedge clk) begin
    if (sg_load) begin
      sg_page_q   <= seg_addr[ADDR_W-1:PAGE_SHIFT];
      sg_end_m1_q <= seg_pos + seg_len - 1'b1;
      sg_zero_q   <= (seg_len == {SEG_W{1'b0}});
      sg_bucket_q <= seg_bucket;
      sg_err_q    <= seg_err;
      sg_sc_q     <= seg_sc;
      sg_final_q  <= seg_final;
      sg_tag_q    <= seg_tag;
      sg_fw_q     <= seg_fw;
      sg_off_q    <= seg_off;
      sg_seq_q    <= seg_seq;
    end
  end

  // slot table
  reg [4:0] slot_lo_q[0:NUM_RD-1];
  reg [4:0] slot_end_lane_q[0:NUM_RD-1];
  reg [SLOT_BEATS_W-1:0] slot_beats_m1_q[0:NUM_RD-1];
  reg [SC_W-1:0] slot_sc_q[0:NUM_RD-1];
  reg [TAG_W-1:0] slot_tag_q[0:NUM_RD-1];
  reg [FWB_ADDR_W-1:0] slot_off_q[0:NUM_RD-1];
  reg [SEQ_W-1:0] slot_seq_q[0:NUM_RD-1];
  reg [NUM_RD-1:0] slot_job_end_q;
  reg [NUM_RD-1:0] slot_null_q;
  reg [NUM_RD-1:0] slot_term_q;
  reg [NUM_RD-1:0] slot_term_err_q;
  reg [NUM_RD-1:0] slot_fw_q;
  reg [NUM_RD-1:0] slot_done_q;
  reg [NUM_RD-1:0] slot_rerr_q;
  reg [SLOT_BEATS_W-1:0] slot_rbeat_q[0:NUM_RD-1];

  // returning beats, registered first
  reg r_valid_q;
  reg [SLOT_W-1:0] r_slot_q;
  reg r_err_q;
  reg r_last_q;
  reg [DATA_W-1:0] r_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= rdma_rvalid;
    end
  end

  always @(posedge clk) begin
    if (rdma_rvalid) begin
      r_slot_q <= rd_rid[SLOT_W-1:0];
      r_err_q  <= rd_rresp[1];
      r_last_q <= rd_rlast;
      r_data_q <= rd_rdata;
    end
  end

  // Slot fields are read through explicit muxes, because NUM_RD need not be a
  // power of two and an index past the table must read as zero.
  reg [SLOT_BEATS_W-1:0] r_beat;
  reg [SEQ_W-1:0] r_err_seq;
  reg [SLOT_W-1:0] drain_ptr_q;
  reg [4:0] dr_lo;
  reg [4:0] dr_end_lane;
  reg [SLOT_BEATS_W-1:0] dr_beats_m1;
  reg [SC_W-1:0] dr_sc;
  reg [TAG_W-1:0] dr_tag;
  reg [FWB_ADDR_W-1:0] dr_off;
  reg [SEQ_W-1:0] dr_seq;
  reg dr_job_end;
  reg dr_null;
  reg dr_term;
  reg dr_term_err;
  reg dr_fw;
  reg dr_done;
  reg dr_rerr;
  integer slot_rd;

  always @(*) begin
    r_beat      = {SLOT_BEATS_W{1'b0}};
    r_err_seq   = {SEQ_W{1'b0}};
    dr_lo       = 5'd0;
    dr_end_lane = 5'd0;
    dr_beats_m1 = {SLOT_BEATS_W{1'b0}};
    dr_sc       = {SC_W{1'b0}};
    dr_tag      = {TAG_W{1'b0}};
    dr_off      = {FWB_ADDR_W{1'b0}};
    dr_seq      = {SEQ_W{1'b0}};
    dr_job_end  = 1'b0;
    dr_null     = 1'b0;
    dr_term     = 1'b0;
    dr_term_err = 1'b0;
    dr_fw       = 1'b0;
    dr_done     = 1'b0;
    dr_rerr     = 1'b0;
    for (slot_rd = 0; slot_rd < NUM_RD; slot_rd = slot_rd + 1) begin
      if (r_slot_q == slot_rd[SLOT_W-1:0]) begin
        r_beat    = slot_rbeat_q[slot_rd];
        r_err_seq = slot_seq_q[slot_rd];
      end
      if (drain_ptr_q == slot_rd[SLOT_W-1:0]) begin
        dr_lo       = slot_lo_q[slot_rd];
        dr_end_lane = slot_end_lane_q[slot_rd];
        dr_beats_m1 = slot_beats_m1_q[slot_rd];
        dr_sc       = slot_sc_q[slot_rd];
        dr_tag      = slot_tag_q[slot_rd];
        dr_off      = slot_off_q[slot_rd];
        dr_seq      = slot_seq_q[slot_rd];
        dr_job_end  = slot_job_end_q[slot_rd];
        dr_null     = slot_null_q[slot_rd];
        dr_term     = slot_term_q[slot_rd];
        dr_term_err = slot_term_err_q[slot_rd];
        dr_fw       = slot_fw_q[slot_rd];
        dr_done     = slot_done_q[slot_rd];
        dr_rerr     = slot_rerr_q[slot_rd];
      end
    end
  end

  wire r_err_evt = r_valid_q && r_err_q;

  // reader side release
  wire slot_release;

  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_done_q <= {NUM_RD{1'b0}};
      slot_rerr_q <= {NUM_RD{1'b0}};
      for (slot = 0; slot < NUM_RD; slot = slot + 1) begin
        slot_rbeat_q[slot] <= {SLOT_BEATS_W{1'b0}};
      end
    end else begin
      if (r_valid_q) begin
        slot_rbeat_q[r_slot_q] <= r_beat + 1'b1;
        if (r_last_q) begin
          slot_done_q[r_slot_q] <= 1'b1;
        end
        if (r_err_q) begin
          slot_rerr_q[r_slot_q] <= 1'b1;
        end
      end
      if (slot_alloc) begin
        slot_rbeat_q[alloc_ptr_q] <= {SLOT_BEATS_W{1'b0}};
        slot_done_q[alloc_ptr_q]  <= !fire_read;
        slot_rerr_q[alloc_ptr_q]  <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (slot_alloc) begin
      slot_lo_q[alloc_ptr_q]       <= read_lo;
      slot_end_lane_q[alloc_ptr_q] <= read_end_lane;
      slot_beats_m1_q[alloc_ptr_q] <= read_beats_m1;
      slot_sc_q[alloc_ptr_q]       <= sg_sc_q;
      slot_tag_q[alloc_ptr_q]      <= sg_tag_q;
      slot_off_q[alloc_ptr_q]      <= sg_off_q;
      slot_seq_q[alloc_ptr_q]      <= sg_seq_q;
      slot_job_end_q[alloc_ptr_q]  <= !fire_read || (sg_final_q && read_is_last);
      slot_null_q[alloc_ptr_q]     <= !fire_read;
      slot_term_q[alloc_ptr_q]     <= fire_stop;
      slot_term_err_q[alloc_ptr_q] <= sg_err_q;
      slot_fw_q[alloc_ptr_q]       <= sg_fw_q;
    end
  end

  // slot ring and stop state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q   <= {SLOT_W{1'b0}};
      slot_count_q  <= {SLOT_CNT_W{1'b0}};
      ar_stop_q     <= 1'b0;
      ar_stop_seq_q <= {SEQ_W{1'b0}};
      ar_seq_q      <= {SEQ_W{1'b0}};
      ar_err_q      <= 1'b0;
    end else begin
      if (slot_alloc) begin
        alloc_ptr_q <= (alloc_ptr_q == SLOT_LAST) ? {SLOT_W{1'b0}} : alloc_ptr_q + 1'b1;
      end
      if (slot_alloc && !slot_release) begin
        slot_count_q <= slot_count_q + 1'b1;
      end else if (!slot_alloc && slot_release) begin
        slot_count_q <= slot_count_q - 1'b1;
      end

      if (fire_stop) begin
        ar_stop_q     <= 1'b1;
        ar_stop_seq_q <= sg_seq_q;
      end else if (sg_valid_q && (sg_seq_q != ar_stop_seq_q)) begin
        ar_stop_q <= 1'b0;
      end

      // a read error stops the issue of the job still being cut
      if (sg_valid_q && (sg_seq_q != ar_seq_q)) begin
        ar_seq_q <= sg_seq_q;
        ar_err_q <= 1'b0;
      end else if (r_err_evt && (r_err_seq == ar_seq_q)) begin
        ar_err_q <= 1'b1;
      end
    end
  end

  // Read addresses leave through a register slice, so that rdma_arready
  // reaches only its flops and not the issue decision with its wide slot
  // writes behind.
  wire [SLOT_W-1:0] arslot;
  wire [ADDR_W-1:0] araddr;
  wire [SLOT_BEATS_W-1:0] arlen;

  nd_skid #(
      .WIDTH(SLOT_W + ADDR_W + SLOT_BEATS_W)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire_read),
      .in_ready (ar_free),
      .in_data  ({alloc_ptr_q, sg_page_q, sg_pos_q[PAGE_SHIFT-1:0], read_beats_m1}),
      .out_valid(rdma_arvalid),
      .out_ready(rdma_arready),
      .out_data ({arslot, araddr, arlen})
  );

  assign rdma_arid   = {RID_SRC_RDMA, {(RID_SLOT_W - SLOT_W) {1'b0}}, arslot};
  assign rdma_araddr = araddr;
  assign rdma_arlen  = {{(AXI_LEN_W - SLOT_BEATS_W) {1'b0}}, arlen};

  // reorder buffer
  wire rob_rd_en;
  wire [RAM_AW-1:0] rob_rd_addr;
  wire [DATA_W-1:0] rob_rd_data;

  nd_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(RAM_DEPTH)
  ) u_rob (
      .clk    (clk),
      .wr_en  (r_valid_q),
      .wr_addr({r_slot_q, r_beat}),
      .wr_data(r_data_q),
      .wr_mask({DATA_W{1'b1}}),
      .rd_en  (rob_rd_en),
      .rd_addr(rob_rd_addr),
      .rd_data(rob_rd_data)
  );

  // Slots leave in issue order once every beat is back. One beat is read
  // per cycle while the pack stage has room for it.
  reg [SLOT_BEATS_W-1:0] drain_beat_q;
  reg rd_pend_q;
  reg [META_W-1:0] rd_meta_q;
  wire [PF_CNT_W-1:0] pf_count;

  // The last slot of a job waits while its walk is still being asked for,
  // so the finish never lets the tag go ahead of a segment request.
  wire drain_hold = dr_job_end && rq_valid_q && (rq_seq_q == dr_seq);
  wire drain_ready = (slot_count_q != {SLOT_CNT_W{1'b0}}) && dr_done && !drain_hold;
  wire drain_go = drain_ready && ((pf_count + {{(PF_CNT_W - 1) {1'b0}}, rd_pend_q}) < PF_LIMIT);
  wire drain_null = dr_null;
  wire drain_first = (drain_beat_q == {SLOT_BEATS_W{1'b0}});
  wire drain_last = drain_null || (drain_beat_q == dr_beats_m1);
  wire [4:0] drain_lo = drain_first ? dr_lo : 5'd0;
  wire [4:0] drain_end_lane = dr_end_lane;
  wire [5:0] drain_hi = drain_null ? 6'd0 :
      (drain_last && (drain_end_lane != 5'd0)) ? {1'b0, drain_end_lane} : 6'd32;
  wire [META_W-1:0] drain_meta = {
    dr_off,
    dr_fw,
    dr_tag,
    dr_sc,
    dr_term_err,
    dr_term,
    drain_null,
    dr_rerr,
    dr_job_end && drain_last,
    drain_hi,
    drain_lo
  };

  assign slot_release = drain_go && drain_last;
  assign rob_rd_en = drain_go && !drain_null;
  assign rob_rd_addr = {drain_ptr_q, drain_beat_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_ptr_q  <= {SLOT_W{1'b0}};
      drain_beat_q <= {SLOT_BEATS_W{1'b0}};
      rd_pend_q    <= 1'b0;
    end else begin
      rd_pend_q <= drain_go;
      if (drain_go) begin
        if (drain_last) begin
          drain_beat_q <= {SLOT_BEATS_W{1'b0}};
          drain_ptr_q  <= (drain_ptr_q == SLOT_LAST) ? {SLOT_W{1'b0}} : drain_ptr_q + 1'b1;
        end else begin
          drain_beat_q <= drain_beat_q + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (drain_go) begin
      rd_meta_q <= drain_meta;
    end
  end

  wire pack_idle;

  nd_rdma_pack #(
      .NUM_TAGS(NUM_TAGS),
      .PF_DEPTH(PF_DEPTH)
  ) u_pack (
      .clk              (clk),
      .rst_n            (rst_n),
      .beat_valid       (rd_pend_q),
      .beat_data        (rob_rd_data),
      .beat_meta        (rd_meta_q),
      .pf_count         (pf_count),
      .h2d_tvalid       (h2d_tvalid),
      .h2d_tready       (h2d_tready),
      .h2d_tdata        (h2d_tdata),
      .h2d_tkeep        (h2d_tkeep),
      .h2d_tlast        (h2d_tlast),
      .h2d_tid          (h2d_tid),
      .h2d_tuser        (h2d_tuser),
      .rdma_fwb_wr_valid(rdma_fwb_wr_valid),
      .rdma_fwb_wr_addr (rdma_fwb_wr_addr),
      .rdma_fwb_wr_data (rdma_fwb_wr_data),
      .rdma_fwb_wr_strb (rdma_fwb_wr_strb),
      .rdma_fin_valid   (rdma_fin_valid),
      .rdma_fin_tag     (rdma_fin_tag),
      .rdma_fin_fw      (rdma_fin_fw),
      .rdma_fin_err     (rdma_fin_err),
      .rdma_fin_sc      (rdma_fin_sc),
      .pack_idle        (pack_idle)
  );

  assign rdma_idle = (slot_count_q == {SLOT_CNT_W{1'b0}}) && !job_front_valid && !job_valid &&
      !rq_valid_q && !seg_valid && !sg_valid_q && !rdma_arvalid && !rd_pend_q && pack_idle;

endmodule
