// Reorder ring of nd_rdma. The issue stage fills one slot per read or early
// end, returning beats are written at slot x 16 + beat, and slots leave in
// issue order once all their beats are back. The drain reads one beat per
// cycle into nd_rdma_pack, with the lanes and job marks that it needs.

module nd_rdma_reorder (
    clk,
    rst_n,
    slot_alloc,
    fire_read,
    fire_stop,
    alloc_lo,
    alloc_end_lane,
    alloc_beats_m1,
    alloc_last,
    alloc_err,
    alloc_sc,
    alloc_tag,
    alloc_fw,
    alloc_off,
    alloc_seq,
    slot_free,
    alloc_ptr,
    rdma_rvalid,
    rd_rid,
    rd_rdata,
    rd_rresp,
    rd_rlast,
    r_err_evt,
    r_err_seq,
    rq_valid,
    rq_seq,
    pf_count,
    beat_valid,
    beat_data,
    beat_meta,
    reorder_idle
);

  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;
  parameter PF_DEPTH = 4;
  parameter SEQ_W = 7;

  localparam NUM_IOQ = 128;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  localparam SLOT_BEATS_W = 4;
  localparam SLOT_W = (RD_W > 0) ? RD_W : 1;
  localparam SLOT_CNT_W = $clog2(NUM_RD + 1);
  localparam PF_CNT_W = $clog2(PF_DEPTH + 1);
  localparam META_W = 5 + 6 + 1 + 1 + 1 + 1 + 1 + SC_W + TAG_W + 1 + FWB_ADDR_W;
  localparam RAM_DEPTH = NUM_RD << SLOT_BEATS_W;
  localparam RAM_AW = SLOT_W + SLOT_BEATS_W;
  localparam [SLOT_W-1:0] SLOT_LAST = NUM_RD[SLOT_W-1:0] - 1'b1;
  localparam [SLOT_CNT_W-1:0] SLOTS_ALL = NUM_RD[SLOT_CNT_W-1:0];
  localparam [PF_CNT_W-1:0] PF_LIMIT = PF_DEPTH[PF_CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire slot_alloc;
  input wire fire_read;
  input wire fire_stop;
  input wire [4:0] alloc_lo;
  input wire [4:0] alloc_end_lane;
  input wire [SLOT_BEATS_W-1:0] alloc_beats_m1;
  input wire alloc_last;
  input wire alloc_err;
  input wire [SC_W-1:0] alloc_sc;
  input wire [TAG_W-1:0] alloc_tag;
  input wire alloc_fw;
  input wire [FWB_ADDR_W-1:0] alloc_off;
  input wire [SEQ_W-1:0] alloc_seq;
  output wire slot_free;
  output wire [SLOT_W-1:0] alloc_ptr;
  input wire rdma_rvalid;
  input wire [AXI_ID_W-1:0] rd_rid;
  input wire [DATA_W-1:0] rd_rdata;
  input wire [1:0] rd_rresp;
  input wire rd_rlast;
  output wire r_err_evt;
  output reg [SEQ_W-1:0] r_err_seq;
  input wire rq_valid;
  input wire [SEQ_W-1:0] rq_seq;
  input wire [PF_CNT_W-1:0] pf_count;
  output wire beat_valid;
  output wire [DATA_W-1:0] beat_data;
  output wire [META_W-1:0] beat_meta;
  output wire reorder_idle;

  reg [SLOT_W-1:0] alloc_ptr_q;
  reg [SLOT_CNT_W-1:0] slot_count_q;

  assign slot_free = (slot_count_q != SLOTS_ALL);
  assign alloc_ptr = alloc_ptr_q;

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

  assign r_err_evt = r_valid_q && r_err_q;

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
      slot_lo_q[alloc_ptr_q]       <= alloc_lo;
      slot_end_lane_q[alloc_ptr_q] <= alloc_end_lane;
      slot_beats_m1_q[alloc_ptr_q] <= alloc_beats_m1;
      slot_sc_q[alloc_ptr_q]       <= alloc_sc;
      slot_tag_q[alloc_ptr_q]      <= alloc_tag;
      slot_off_q[alloc_ptr_q]      <= alloc_off;
      slot_seq_q[alloc_ptr_q]      <= alloc_seq;
      slot_job_end_q[alloc_ptr_q]  <= !fire_read || alloc_last;
      slot_null_q[alloc_ptr_q]     <= !fire_read;
      slot_term_q[alloc_ptr_q]     <= fire_stop;
      slot_term_err_q[alloc_ptr_q] <= alloc_err;
      slot_fw_q[alloc_ptr_q]       <= alloc_fw;
    end
  end

  // slot ring
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q  <= {SLOT_W{1'b0}};
      slot_count_q <= {SLOT_CNT_W{1'b0}};
    end else begin
      if (slot_alloc) begin
        alloc_ptr_q <= (alloc_ptr_q == SLOT_LAST) ? {SLOT_W{1'b0}} : alloc_ptr_q + 1'b1;
      end
      if (slot_alloc && !slot_release) begin
        slot_count_q <= slot_count_q + 1'b1;
      end else if (!slot_alloc && slot_release) begin
        slot_count_q <= slot_count_q - 1'b1;
      end
    end
  end

  // reorder buffer
  wire rob_rd_en;
  wire [RAM_AW-1:0] rob_rd_addr;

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
      .rd_data(beat_data)
  );

  // Slots leave in issue order once every beat is back. One beat is read
  // per cycle while the pack stage has room for it.
  reg [SLOT_BEATS_W-1:0] drain_beat_q;
  reg rd_pend_q;
  reg [META_W-1:0] rd_meta_q;

  // The last slot of a job waits while its walk is still being asked for,
  // so the finish never lets the tag go ahead of a segment request.
  wire drain_hold = dr_job_end && rq_valid && (rq_seq == dr_seq);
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

  assign beat_valid = rd_pend_q;
  assign beat_meta = rd_meta_q;
  assign reorder_idle = (slot_count_q == {SLOT_CNT_W{1'b0}}) && !rd_pend_q;

endmodule
