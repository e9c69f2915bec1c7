// Write tracker of nd_wdma. Every data AW takes the next of 64 slots in host
// order, and every B response retires the oldest slot in its own cycle. A
// command whose last segment was dropped has no write of its own to finish
// on, so its data-less end looks up the newest slot of its tag and either
// marks that slot to carry the finish, or finishes from a one-entry register
// once every write of the tag has retired.

module nd_wdma_track (
    clk,
    rst_n,
    ctl_clear,
    push_valid,
    push_ready,
    push_tag,
    push_fw,
    push_last,
    push_err,
    push_sc,
    end_valid,
    end_take,
    end_tag,
    end_fw,
    end_err,
    end_sc,
    wdma_bvalid,
    wdma_bresp,
    wdma_fin_valid,
    wdma_fin_tag,
    wdma_fin_fw,
    wdma_fin_err,
    wdma_fin_sc,
    wr_err_vec,
    track_idle
);

  parameter NUM_TAGS = 1024;

  localparam NUM_IOQ = 128;
  localparam NUM_RD = 48;
  localparam NUM_VF = 0;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  localparam TRK_DEPTH = 64;
  localparam SLOT_W = 6;
  localparam TRK_CNT_W = SLOT_W + 1;
  localparam [TRK_CNT_W-1:0] TRK_FULL = TRK_DEPTH[TRK_CNT_W-1:0];
  localparam [TRK_CNT_W-1:0] TRK_ONE = {{(TRK_CNT_W - 1) {1'b0}}, 1'b1};

  // last-slot RAM, eight tags to a word
  localparam LANE_W = 3;
  localparam LANES = 1 << LANE_W;
  localparam LS_ADDR_W = (TAG_W > LANE_W) ? TAG_W - LANE_W : 1;
  localparam LS_DEPTH = 1 << LS_ADDR_W;
  localparam LS_WIDTH = LANES * SLOT_W;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire push_valid;
  output wire push_ready;
  input wire [TAG_W-1:0] push_tag;
  input wire push_fw;
  input wire push_last;
  input wire push_err;
  input wire [SC_W-1:0] push_sc;
  input wire end_valid;
  output wire end_take;
  input wire [TAG_W-1:0] end_tag;
  input wire end_fw;
  input wire end_err;
  input wire [SC_W-1:0] end_sc;
  input wire wdma_bvalid;
  input wire [1:0] wdma_bresp;
  output wire wdma_fin_valid;
  output wire [TAG_W-1:0] wdma_fin_tag;
  output wire wdma_fin_fw;
  output wire wdma_fin_err;
  output wire [SC_W-1:0] wdma_fin_sc;
  output wire [NUM_TAGS-1:0] wr_err_vec;
  output wire track_idle;

  // slots
  reg [SLOT_W-1:0] trk_wr_ptr_q;
  reg [SLOT_W-1:0] trk_rd_ptr_q;
  reg [TRK_CNT_W-1:0] trk_count_q;
  reg trk_full_q;
  reg [TRK_DEPTH-1:0] slot_valid_q;
  reg [TRK_DEPTH-1:0] slot_fin_q;
  reg [TRK_DEPTH-1:0] slot_last_q;
  reg [TRK_DEPTH-1:0] slot_fw_q;
  reg [TRK_DEPTH-1:0] slot_err_q;
  reg [TAG_W-1:0] slot_tag_q[0:TRK_DEPTH-1];
  reg [SC_W-1:0] slot_sc_q[0:TRK_DEPTH-1];

  // data-less end and finish register
  reg end_read_q;
  reg end_check_q;
  reg [TAG_W-1:0] end_tag_q;
  reg end_fw_q;
  reg end_err_q;
  reg [SC_W-1:0] end_sc_q;
  reg end_known_q;
  reg [SLOT_W-1:0] end_slot_q;
  reg end_same_q;
  reg end_open_q;
  reg fin_reg_valid_q;
  reg [TAG_W-1:0] fin_reg_tag_q;
  reg fin_reg_fw_q;
  reg fin_reg_err_q;
  reg [SC_W-1:0] fin_reg_sc_q;
  reg [NUM_TAGS-1:0] written_q;
  reg [NUM_TAGS-1:0] wr_err_q;

  wire push = push_valid && !trk_full_q;
  wire trk_valid = (trk_count_q != {TRK_CNT_W{1'b0}});
  wire retire = wdma_bvalid && trk_valid;
  wire b_err = wdma_bresp[1];

  wire [TAG_W-1:0] head_tag = slot_tag_q[trk_rd_ptr_q];
  wire [SC_W-1:0] head_sc = slot_sc_q[trk_rd_ptr_q];
  wire head_fw = slot_fw_q[trk_rd_ptr_q];
  wire head_last = slot_last_q[trk_rd_ptr_q];
  wire head_fin = slot_fin_q[trk_rd_ptr_q];
  wire head_err = slot_err_q[trk_rd_ptr_q];

  // The end finds the newest write of its tag at end_slot_q. It rides on
  // that write if it is live and does not finish anything yet, and waits
  // while it is live and already finishes another transfer of the tag.
  // Otherwise the end is free: it finishes at once in a cycle without any
  // other finish, and else through the register.
  wire end_start = end_valid && !end_read_q && !end_check_q;
  wire end_checking = end_check_q;
  wire end_live = slot_valid_q[end_slot_q];
  wire end_mine = end_same_q && end_live;
  wire end_attach = end_checking && end_mine && end_open_q;
  wire end_at_head = end_checking && end_same_q && end_open_q && (trk_rd_ptr_q == end_slot_q);
  wire end_forward = end_at_head && retire;
  wire end_flag = end_attach && !end_forward;
  wire retire_fin = retire && (head_last || head_fin || end_at_head);
  wire end_free = end_checking && !end_mine;
  wire end_leave = end_free && !(fin_reg_valid_q && retire_fin);
  wire end_direct = end_free && !fin_reg_valid_q && !retire_fin;
  wire end_load = end_leave && !end_direct;

  assign push_ready = !trk_full_q;
  assign end_take   = end_attach || end_leave;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_wr_ptr_q <= {SLOT_W{1'b0}};
      trk_rd_ptr_q <= {SLOT_W{1'b0}};
      trk_count_q  <= {TRK_CNT_W{1'b0}};
      trk_full_q   <= 1'b0;
    end else begin
      if (push) begin
        trk_wr_ptr_q <= trk_wr_ptr_q + 1'b1;
      end
      if (retire) begin
        trk_rd_ptr_q <= trk_rd_ptr_q + 1'b1;
      end
      if (push && !retire) begin
        trk_count_q <= trk_count_q + 1'b1;
        trk_full_q  <= (trk_count_q == TRK_FULL - TRK_ONE);
      end else if (!push && retire) begin
        trk_count_q <= trk_count_q - 1'b1;
        trk_full_q  <= 1'b0;
      end
    end
  end

  // A finish flag is set only on a live slot that does not retire in the
  // same cycle, so no flag outlives its write.
  integer slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= {TRK_DEPTH{1'b0}};
      slot_fin_q   <= {TRK_DEPTH{1'b0}};
    end else begin
      for (slot = 0; slot < TRK_DEPTH; slot = slot + 1) begin
        if (push && (trk_wr_ptr_q == slot[SLOT_W-1:0])) begin
          slot_valid_q[slot] <= 1'b1;
        end else if (retire && (trk_rd_ptr_q == slot[SLOT_W-1:0])) begin
          slot_valid_q[slot] <= 1'b0;
        end
        if (ctl_clear || (push && (trk_wr_ptr_q == slot[SLOT_W-1:0])) ||
            (retire && (trk_rd_ptr_q == slot[SLOT_W-1:0]))) begin
          slot_fin_q[slot] <= 1'b0;
        end else if (end_flag && (end_slot_q == slot[SLOT_W-1:0])) begin
          slot_fin_q[slot] <= 1'b1;
        end
      end
    end
  end

  // The error of the write itself goes first, so the status of a data-less
  // end fills only a slot without one.
  always @(posedge clk) begin
    if (push) begin
      slot_tag_q[trk_wr_ptr_q]  <= push_tag;
      slot_fw_q[trk_wr_ptr_q]   <= push_fw;
      slot_last_q[trk_wr_ptr_q] <= push_last;
      slot_err_q[trk_wr_ptr_q]  <= push_err;
      slot_sc_q[trk_wr_ptr_q]   <= push_sc;
    end else if (end_flag && !slot_err_q[end_slot_q]) begin
      slot_err_q[end_slot_q] <= end_err_q;
      slot_sc_q[end_slot_q]  <= end_sc_q;
    end
  end

  // last-slot RAM and the tags written since reset
  reg [LS_WIDTH-1:0] ls_wr_mask;
  wire [LS_WIDTH-1:0] ls_rd_data;
  wire [LS_ADDR_W-1:0] push_word;
  wire [LS_ADDR_W-1:0] end_word;
  wire [LANE_W-1:0] push_lane = push_tag[LANE_W-1:0];
  wire [SLOT_W-1:0] end_word_slot = ls_rd_data[end_tag_q[LANE_W-1:0]*SLOT_W+:SLOT_W];
  wire [SLOT_W-1:0] end_read_slot = end_known_q ? end_word_slot : {SLOT_W{1'b0}};
  integer lane;

  generate
    if (TAG_W > LANE_W) begin : g_words
      assign push_word = push_tag[TAG_W-1:LANE_W];
      assign end_word  = end_tag[TAG_W-1:LANE_W];
    end else begin : g_one_word
      assign push_word = 1'b0;
      assign end_word  = 1'b0;
    end
  endgenerate

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      ls_wr_mask[lane*SLOT_W+:SLOT_W] = {SLOT_W{push_lane == lane[LANE_W-1:0]}};
    end
  end

  nd_ram_1r1w #(
      .WIDTH(LS_WIDTH),
      .DEPTH(LS_DEPTH)
  ) u_last_slot (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(push_word),
      .wr_data({LANES{trk_wr_ptr_q}}),
      .wr_mask(ls_wr_mask),
      .rd_en  (end_start),
      .rd_addr(end_word),
      .rd_data(ls_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= {NUM_TAGS{1'b0}};
    end else if (ctl_clear) begin
      written_q <= {NUM_TAGS{1'b0}};
    end else if (push) begin
      written_q[push_tag] <= 1'b1;
    end
  end

  // Data-less end steps. The entry stays at the AW queue head, so no AW is
  // pushed between its read and its decision and the slot it reads stays the
  // newest of its tag. The slot and its compare are registered behind the
  // RAM, which keeps the compare off the finish outputs.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_read_q  <= 1'b0;
      end_check_q <= 1'b0;
    end else if (ctl_clear) begin
      end_read_q  <= 1'b0;
      end_check_q <= 1'b0;
    end else begin
      end_read_q <= end_start;
      if (end_read_q) begin
        end_check_q <= 1'b1;
      end else if (end_take) begin
        end_check_q <= 1'b0;
      end
    end
  end

  // A tag not written since reset has no valid word, so its slot is forced
  // to 0 and its compare to a miss.
  always @(posedge clk) begin
    if (end_start) begin
      end_tag_q   <= end_tag;
      end_fw_q    <= end_fw;
      end_err_q   <= end_err;
      end_sc_q    <= end_sc;
      end_known_q <= written_q[end_tag];
    end
    if (end_read_q) begin
      end_slot_q <= end_read_slot;
      end_same_q <= end_known_q && (slot_tag_q[end_read_slot] == end_tag_q);
      end_open_q <= !slot_last_q[end_read_slot] && !slot_fin_q[end_read_slot];
    end
  end

  // command write errors
  wire head_wr_err = wr_err_q[head_tag];
  wire end_wr_err = wr_err_q[end_tag_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_err_q <= {NUM_TAGS{1'b0}};
    end else if (ctl_clear) begin
      wr_err_q <= {NUM_TAGS{1'b0}};
    end else begin
      if (retire_fin) begin
        wr_err_q[head_tag] <= 1'b0;
      end else if (retire && b_err) begin
        wr_err_q[head_tag] <= 1'b1;
      end
      if (end_leave) begin
        wr_err_q[end_tag_q] <= 1'b0;
      end
    end
  end

  assign wr_err_vec = wr_err_q;

  // The register leaves in the first cycle in which no retire reports a
  // finish, and a waiting end may load it in that cycle. Every retire comes
  // with a B response, so it never waits on anything but the host.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_reg_valid_q <= 1'b0;
    end else if (ctl_clear) begin
      fin_reg_valid_q <= 1'b0;
    end else if (end_load) begin
      fin_reg_valid_q <= 1'b1;
    end else if (!retire_fin) begin
      fin_reg_valid_q <= 1'b0;
    end
  end

  wire end_fin_err = end_wr_err || end_err_q;
  wire [SC_W-1:0] end_fin_sc = end_wr_err ? SC_DATA_XFER_ERR : (end_err_q ? end_sc_q : SC_SUCCESS);

  always @(posedge clk) begin
    if (end_load) begin
      fin_reg_tag_q <= end_tag_q;
      fin_reg_fw_q  <= end_fw_q;
      fin_reg_err_q <= end_fin_err;
      fin_reg_sc_q  <= end_fin_sc;
    end
  end

  // A retire finish leaves in its own cycle, straight from the slot, because
  // nd_tags registers it on arrival. The flop here only keeps the unit busy
  // until nd_tags holds it.
  reg fin_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_valid_q <= 1'b0;
    end else begin
      fin_valid_q <= wdma_fin_valid;
    end
  end

  // a retire goes first, then the register, then a free end
  wire [TAG_W-1:0] other_tag = fin_reg_valid_q ? fin_reg_tag_q : end_tag_q;
  wire other_fw = fin_reg_valid_q ? fin_reg_fw_q : end_fw_q;
  wire other_err = fin_reg_valid_q ? fin_reg_err_q : end_fin_err;
  wire [SC_W-1:0] other_sc = fin_reg_valid_q ? fin_reg_sc_q : end_fin_sc;

  assign wdma_fin_valid = retire_fin || fin_reg_valid_q || end_free;
  assign wdma_fin_tag = retire_fin ? head_tag : other_tag;
  assign wdma_fin_fw = retire_fin ? head_fw : other_fw;
  // The error response of the retiring write only picks between constant
  // and registered status, so it passes the fewest gates to the port.
  wire forward_err = end_at_head && end_err_q;
  wire head_fin_err = head_wr_err || head_err || forward_err;
  wire [SC_W-1:0] head_fin_sc = head_wr_err ? SC_DATA_XFER_ERR : head_err ? head_sc :
      forward_err ? end_sc_q : SC_SUCCESS;

  assign wdma_fin_err = retire_fin ? (b_err || head_fin_err) : other_err;
  assign wdma_fin_sc = retire_fin ? (b_err ? SC_DATA_XFER_ERR : head_fin_sc) : other_sc;

  assign track_idle = !trk_valid && !end_read_q && !end_check_q && !fin_reg_valid_q && !fin_valid_q;

endmodule
