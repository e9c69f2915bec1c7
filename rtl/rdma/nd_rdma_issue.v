// Read issue of nd_rdma. The segment at the head of the segment FIFO is cut
// into reads that stay inside one 512-byte host block, and each read takes
// the next reorder slot, whose number is its ARID. A bucket or error segment,
// an abort mark or an earlier read error of the job takes a slot without a
// read, so the end of every job still reaches the reorder ring in order.

module nd_rdma_issue (
    clk,
    rst_n,
    tags_abort_vec,
    ctl_func_stop,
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
    slot_free,
    alloc_ptr,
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
    r_err_evt,
    r_err_seq,
    ar_stop,
    ar_stop_seq,
    rdma_arvalid,
    rdma_arready,
    rdma_arid,
    rdma_araddr,
    rdma_arlen,
    rdma_aruser,
    issue_idle
);

  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;
  parameter SEQ_W = 7;

  localparam NUM_IOQ = 128;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  localparam BEAT_SHIFT = 5;
  localparam SLOT_BEATS_W = 4;
  localparam SLOT_W = (RD_W > 0) ? RD_W : 1;
  localparam BLOCK_IDX_W = PAGE_SHIFT + 1 - BLOCK_SHIFT;
  localparam FUNC_SEL_W = 1 << FUNC_W;

  input wire clk;
  input wire rst_n;
  input wire [NUM_TAGS-1:0] tags_abort_vec;
  input wire [NUM_FUNC-1:0] ctl_func_stop;
  input wire seg_valid;
  output wire seg_pop;
  input wire [ADDR_W-1:0] seg_addr;
  input wire [SEG_W-1:0] seg_len;
  input wire seg_bucket;
  input wire seg_err;
  input wire [SC_W-1:0] seg_sc;
  input wire seg_final;
  input wire [TAG_W-1:0] seg_tag;
  input wire seg_fw;
  input wire [FWB_ADDR_W-1:0] seg_off;
  input wire [SEQ_W-1:0] seg_seq;
  input wire [FUNC_W-1:0] seg_func;
  input wire slot_free;
  input wire [SLOT_W-1:0] alloc_ptr;
  output wire slot_alloc;
  output wire fire_read;
  output wire fire_stop;
  output wire [4:0] alloc_lo;
  output wire [4:0] alloc_end_lane;
  output wire [SLOT_BEATS_W-1:0] alloc_beats_m1;
  output wire alloc_last;
  output wire alloc_err;
  output wire [SC_W-1:0] alloc_sc;
  output wire [TAG_W-1:0] alloc_tag;
  output wire alloc_fw;
  output wire [FWB_ADDR_W-1:0] alloc_off;
  output wire [SEQ_W-1:0] alloc_seq;
  input wire r_err_evt;
  input wire [SEQ_W-1:0] r_err_seq;
  output wire ar_stop;
  output wire [SEQ_W-1:0] ar_stop_seq;
  output wire rdma_arvalid;
  input wire rdma_arready;
  output wire [AXI_ID_W-1:0] rdma_arid;
  output wire [ADDR_W-1:0] rdma_araddr;
  output wire [AXI_LEN_W-1:0] rdma_arlen;
  output wire [AXI_USER_W-1:0] rdma_aruser;
  output wire issue_idle;

  // the segment being cut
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
  reg [FUNC_W-1:0] sg_func_q;

  reg ar_stop_q;
  reg [SEQ_W-1:0] ar_stop_seq_q;
  reg [SEQ_W-1:0] ar_seq_q;
  reg ar_err_q;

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
  // in the cycle after a load instead. The stop bit of the segment's
  // function joins each mark before its register.
  reg [FUNC_SEL_W-1:0] stop_all;
  integer func;

  always @(*) begin
    stop_all = {FUNC_SEL_W{1'b0}};
    for (func = 0; func < NUM_FUNC; func = func + 1) begin
      stop_all[func] = ctl_func_stop[func];
    end
  end

  reg sg_abort_cur_q;
  reg sg_abort_head_q;
  reg sg_loaded_q;
  wire sg_abort = sg_loaded_q ? sg_abort_head_q : sg_abort_cur_q;

  wire act_drop = sg_valid_q && ar_stop_q && (sg_seq_q == ar_stop_seq_q);
  wire act_stop = sg_valid_q && !act_drop && (sg_bucket_q || sg_err_q || sg_abort ||
      (ar_err_q && (sg_seq_q == ar_seq_q)));
  wire act_zero = sg_valid_q && !act_drop && !act_stop && sg_zero_q;
  wire act_read = sg_valid_q && !act_drop && !act_stop && !sg_zero_q;

  assign fire_stop = act_stop && slot_free;
  wire fire_end = act_zero && sg_final_q && slot_free;
  assign fire_read  = act_read && slot_free && ar_free;
  assign slot_alloc = fire_stop || fire_end || fire_read;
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
      sg_abort_cur_q  <= tags_abort_vec[sg_tag_q] || stop_all[sg_func_q];
      sg_abort_head_q <= tags_abort_vec[seg_tag] || stop_all[seg_func];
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
      sg_func_q   <= seg_func;
    end
  end

  // slot contents of the read or early end
  assign alloc_lo       = read_lo;
  assign alloc_end_lane = read_end_lane;
  assign alloc_beats_m1 = read_beats_m1;
  assign alloc_last     = sg_final_q && read_is_last;
  assign alloc_err      = sg_err_q;
  assign alloc_sc       = sg_sc_q;
  assign alloc_tag      = sg_tag_q;
  assign alloc_fw       = sg_fw_q;
  assign alloc_off      = sg_off_q;
  assign alloc_seq      = sg_seq_q;

  // stop state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_stop_q     <= 1'b0;
      ar_stop_seq_q <= {SEQ_W{1'b0}};
      ar_seq_q      <= {SEQ_W{1'b0}};
      ar_err_q      <= 1'b0;
    end else begin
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

  assign ar_stop     = ar_stop_q;
  assign ar_stop_seq = ar_stop_seq_q;

  // Read addresses leave through a register slice, so that rdma_arready
  // reaches only its flops and not the issue decision with its wide slot
  // writes behind.
  wire [SLOT_W-1:0] arslot;
  wire [ADDR_W-1:0] araddr;
  wire [SLOT_BEATS_W-1:0] arlen;
  wire [FUNC_W-1:0] aruser;

  nd_skid #(
      .WIDTH(FUNC_W + SLOT_W + ADDR_W + SLOT_BEATS_W)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire_read),
      .in_ready (ar_free),
      .in_data  ({sg_func_q, alloc_ptr, sg_page_q, sg_pos_q[PAGE_SHIFT-1:0], read_beats_m1}),
      .out_valid(rdma_arvalid),
      .out_ready(rdma_arready),
      .out_data ({aruser, arslot, araddr, arlen})
  );

  assign rdma_arid   = {RID_SRC_RDMA, {(RID_SLOT_W - SLOT_W) {1'b0}}, arslot};
  assign rdma_araddr = araddr;
  assign rdma_arlen  = {{(AXI_LEN_W - SLOT_BEATS_W) {1'b0}}, arlen};
  assign rdma_aruser = aruser;

  assign issue_idle  = !sg_valid_q && !rdma_arvalid;

endmodule
