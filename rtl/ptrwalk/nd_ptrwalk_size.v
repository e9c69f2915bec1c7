// Stage w3 of the walk pipeline. It sizes the segment, adds the low halves of
// the new source address and lengths, and works out the next list line to
// fetch with the entries of the walk in it. The high halves are left to w4.

module nd_ptrwalk_size (
    clk,
    lim_w3,
    type_w3,
    tag_w3,
    port_w3,
    slot_w3,
    st_w3,
    kind_w3,
    src_addr_w3,
    src_left_w3,
    left_big_w3,
    src_bucket_w3,
    abort_w3,
    report_w3,
    busy_bits_w3,
    type_w4,
    tag_w4,
    port_w4,
    slot_w4,
    st_w4,
    kind_w4,
    src_addr_w4,
    seg_len_w4,
    seg_last_w4,
    cur_lo_w4,
    cur_carry_w4,
    cur_next_w4,
    abort_w4,
    busy_w4,
    cand_chain_w4,
    cand_start_w4,
    cand_end_w4,
    cand_ptr_w4,
    cand_fl_w4,
    cand_fstate_w4,
    cand_nodata_w4,
    cand_fa_lo_w4,
    cand_fa_carry_w4,
    cur_hi_up_w4,
    cand_fa_hi_up_w4,
    report_w4,
    second_chain_w4,
    second_end_w4,
    second_ptr_w4,
    second_fl_w4,
    second_fstate_w4,
    second_fa_lo_w4,
    second_fa_carry_w4
);

  parameter NUM_TAGS = 1024;

  `include "nd_defs.vh"
  `include "nd_ptrwalk_defs.vh"

  localparam TAG_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;

  input wire clk;
  input wire [SEG_W-1:0] lim_w3;
  input wire [OP_W-1:0] type_w3;
  input wire [TAG_W-1:0] tag_w3;
  input wire port_w3;
  input wire slot_w3;
  input wire [WS_W-1:0] st_w3;
  input wire [KIND_W-1:0] kind_w3;
  input wire [ADDR_W-1:0] src_addr_w3;
  input wire [SGL_LEN_W-1:0] src_left_w3;
  input wire left_big_w3;
  input wire src_bucket_w3;
  input wire abort_w3;
  input wire report_w3;
  input wire [1:0] busy_bits_w3;
  output reg [OP_W-1:0] type_w4;
  output reg [TAG_W-1:0] tag_w4;
  output reg port_w4;
  output reg slot_w4;
  output reg [WS_W-1:0] st_w4;
  output reg [KIND_W-1:0] kind_w4;
  output reg [ADDR_W-1:0] src_addr_w4;
  output reg [SEG_W-1:0] seg_len_w4;
  output reg seg_last_w4;
  output reg [HALF_W-1:0] cur_lo_w4;
  output reg cur_carry_w4;
  output reg cur_next_w4;
  output reg abort_w4;
  output reg [1:0] busy_w4;
  output reg cand_chain_w4;
  output reg [IDX_W-1:0] cand_start_w4;
  output reg [IDX_W-1:0] cand_end_w4;
  output reg cand_ptr_w4;
  output reg [SGL_LEN_W-1:0] cand_fl_w4;
  output reg [FST_W-1:0] cand_fstate_w4;
  output reg cand_nodata_w4;
  output reg [HALF_W-1:0] cand_fa_lo_w4;
  output reg cand_fa_carry_w4;
  output reg [HALF_W-1:0] cur_hi_up_w4;
  output reg [HALF_W-1:0] cand_fa_hi_up_w4;
  output reg report_w4;
  output reg second_chain_w4;
  output reg [IDX_W-1:0] second_end_w4;
  output reg second_ptr_w4;
  output reg [SGL_LEN_W-1:0] second_fl_w4;
  output reg [FST_W-1:0] second_fstate_w4;
  output reg [HALF_W-1:0] second_fa_lo_w4;
  output reg second_fa_carry_w4;

  // The segment is the least of the first limit, the source length and the
  // room to the page end. Every sum and difference below is formed for each
  // of the three candidates in parallel with the compares, and the pick
  // selects among them, so no add waits for the segment length. The source
  // length over a page is flagged a stage early, and the compare against it
  // is split the same way, so the pick does not wait for the saturated length.
  localparam UP_W = HALF_W - PAGE_SHIFT;
  localparam LEFT_UP_W = SGL_LEN_W - PAGE_SHIFT;
  localparam REM_UP_W = LEN_W - PAGE_SHIFT;

  wire [LEN_W-1:0] rem_w3 = st_w3[WS_REM_LSB+:LEN_W];
  wire has_src_w3 = (kind_w3 == KIND_DATA) || (kind_w3 == KIND_BUCKET);
  wire [PAGE_SHIFT-1:0] off_w3 = src_addr_w3[PAGE_SHIFT-1:0];
  wire [SEG_W-1:0] room_w3 = PAGE_BYTES - {1'b0, off_w3};
  wire [PAGE_SHIFT-1:0] left_lo_w3 = src_left_w3[PAGE_SHIFT-1:0];
  wire [SEG_W-1:0] left_sat_w3 = left_big_w3 ? PAGE_BYTES : {1'b0, left_lo_w3};
  wire [PAGE_SHIFT-1:0] rem_lo_w3 = rem_w3[PAGE_SHIFT-1:0];

  // candidate pick, where a < 4096 - off is a <= ~off
  wire left_below_room_w3 = !left_big_w3 && (left_lo_w3 <= ~off_w3);
  wire lim_below_left_w3 = left_big_w3 ? !lim_w3[PAGE_SHIFT] : (lim_w3 < {1'b0, left_lo_w3});
  wire lim_below_room_w3 = !lim_w3[PAGE_SHIFT] && (lim_w3[PAGE_SHIFT-1:0] <= ~off_w3);
  wire bound_left_w3 = (kind_w3 == KIND_BUCKET) || left_below_room_w3;
  wire pick_lim_w3 = !has_src_w3 || (bound_left_w3 ? lim_below_left_w3 : lim_below_room_w3);
  wire pick_left_w3 = !pick_lim_w3 && bound_left_w3;
  wire [SEG_W-1:0] seg_len_w3 = pick_lim_w3 ? lim_w3 : pick_left_w3 ? left_sat_w3 : room_w3;

  // address low half, one per candidate
  wire [UP_W:0] page_same_w3 = {1'b0, src_addr_w3[HALF_W-1:PAGE_SHIFT]};
  wire [UP_W:0] page_next_w3 = page_same_w3 + 1'b1;
  wire [PAGE_SHIFT:0] addr_lim_w3 = {1'b0, off_w3} + lim_w3;
  wire [PAGE_SHIFT:0] addr_part_w3 = {1'b0, off_w3} + {1'b0, left_lo_w3};
  wire [HALF_W:0] lo_lim_w3 = {
    addr_lim_w3[PAGE_SHIFT] ? page_next_w3 : page_same_w3, addr_lim_w3[PAGE_SHIFT-1:0]
  };
  wire [HALF_W:0] lo_left_w3 = left_big_w3 ? {page_next_w3, off_w3} : {
    addr_part_w3[PAGE_SHIFT] ? page_next_w3 : page_same_w3, addr_part_w3[PAGE_SHIFT-1:0]
  };
  wire [HALF_W:0] cur_lo_sum_w3 = pick_lim_w3 ? lo_lim_w3 : pick_left_w3 ? lo_left_w3 :
      {page_next_w3, {PAGE_SHIFT{1'b0}}};

  // source length left
  wire [LEFT_UP_W-1:0] left_up_w3 = src_left_w3[SGL_LEN_W-1:PAGE_SHIFT];
  wire [LEFT_UP_W-1:0] left_down_w3 = left_up_w3 - 1'b1;
  wire [PAGE_SHIFT:0] left_lim_w3 = {1'b0, left_lo_w3} - {1'b0, lim_w3[PAGE_SHIFT-1:0]};
  wire [PAGE_SHIFT:0] left_room_w3 = {1'b0, left_lo_w3} + {1'b0, off_w3};
  wire [SGL_LEN_W-1:0] left_next_w3 = pick_lim_w3 ?
      {(lim_w3[PAGE_SHIFT] || left_lim_w3[PAGE_SHIFT]) ? left_down_w3 : left_up_w3,
       left_lim_w3[PAGE_SHIFT-1:0]} :
      pick_left_w3 ? (left_big_w3 ? {left_down_w3, left_lo_w3} : {SGL_LEN_W{1'b0}}) :
      {left_room_w3[PAGE_SHIFT] ? left_up_w3 : left_down_w3, left_room_w3[PAGE_SHIFT-1:0]};
  wire left_more_w3 = pick_lim_w3 ? (src_left_w3 != {{(SGL_LEN_W - SEG_W) {1'b0}}, lim_w3}) :
      pick_left_w3 ? (left_big_w3 && (src_left_w3 != {{(SGL_LEN_W - SEG_W) {1'b0}}, PAGE_BYTES})) :
      (src_left_w3 != {{(SGL_LEN_W - SEG_W) {1'b0}}, room_w3});

  // transfer length left
  wire [REM_UP_W-1:0] rem_up_w3 = rem_w3[LEN_W-1:PAGE_SHIFT];
  wire [REM_UP_W-1:0] rem_down_w3 = rem_up_w3 - 1'b1;
  wire [PAGE_SHIFT:0] rem_lim_w3 = {1'b0, rem_lo_w3} - {1'b0, lim_w3[PAGE_SHIFT-1:0]};
  wire [PAGE_SHIFT:0] rem_left_w3 = {1'b0, rem_lo_w3} - {1'b0, left_lo_w3};
  wire [PAGE_SHIFT:0] rem_room_w3 = {1'b0, rem_lo_w3} + {1'b0, off_w3};
  wire [LEN_W-1:0] rem_next_w3 = pick_lim_w3 ?
      {(lim_w3[PAGE_SHIFT] || rem_lim_w3[PAGE_SHIFT]) ? rem_down_w3 : rem_up_w3,
       rem_lim_w3[PAGE_SHIFT-1:0]} :
      pick_left_w3 ? (left_big_w3 ? {rem_down_w3, rem_lo_w3} :
                      {rem_left_w3[PAGE_SHIFT] ? rem_down_w3 : rem_up_w3, rem_left_w3[PAGE_SHIFT-1:0]}) :
      {rem_room_w3[PAGE_SHIFT] ? rem_up_w3 : rem_down_w3, rem_room_w3[PAGE_SHIFT-1:0]};
  wire rem_end_w3 = pick_lim_w3 ? (rem_w3 == {{(LEN_W - SEG_W) {1'b0}}, lim_w3}) :
      pick_left_w3 ? (rem_w3 == {{(LEN_W - SEG_W) {1'b0}}, left_sat_w3}) :
      (rem_w3 == {{(LEN_W - SEG_W) {1'b0}}, room_w3});

  // next list line, with the entries of this walk in it
  wire [HALF_W-1:3] fa_w3 = st_w3[WS_FA_LSB+3+:HALF_W-3];
  wire [SGL_LEN_W-1:0] fl_w3 = st_w3[WS_FL_LSB+:SGL_LEN_W];
  wire sgl_w3 = st_w3[WS_SGL];
  wire [IDX_W-1:0] prp_start_w3 = fa_w3[5:3];
  wire [IDX_W:0] prp_room_w3 = 4'd8 - {1'b0, prp_start_w3};
  wire prp_page_end_w3 = (fa_w3[PAGE_SHIFT-1:LINE_SHIFT] == {(PAGE_SHIFT - LINE_SHIFT) {1'b1}});
  wire prp_chain_w3 = prp_page_end_w3 && (fl_w3 > {{(SGL_LEN_W - IDX_W - 1) {1'b0}}, prp_room_w3});
  wire [IDX_W:0] prp_count_w3 = prp_chain_w3 ? prp_room_w3 - 1'b1 :
      (fl_w3 < {{(SGL_LEN_W - IDX_W - 1) {1'b0}}, prp_room_w3}) ? fl_w3[IDX_W:0] : prp_room_w3;
  wire [SGL_LEN_W-5:0] fl_up_down_w3 = fl_w3[SGL_LEN_W-1:4] - 1'b1;
  wire [4:0] prp_fl_lo_w3 = {1'b0, fl_w3[3:0]} - {1'b0, prp_count_w3};
  wire [SGL_LEN_W-1:0] prp_fl_next_w3 = {
    prp_fl_lo_w3[4] ? fl_up_down_w3 : fl_w3[SGL_LEN_W-1:4], prp_fl_lo_w3[3:0]
  };
  // In a segment at an odd qword a line holds the descriptors that end in
  // it. The first line of such a segment starts one descriptor later, and
  // holds none when the segment starts in its last qword.
  wire sgl_lead_w3 = fa_w3[3] && (fa_w3[5:4] == 2'd3);
  wire [1:0] sgl_start_w3 = fa_w3[5:4] + {1'b0, fa_w3[3]};
  wire [2:0] sgl_room_w3 = sgl_lead_w3 ? 3'd0 : 3'd4 - {1'b0, sgl_start_w3};
  wire [SGL_LEN_W-5:0] sgl_descs_w3 = fl_w3[SGL_LEN_W-1:4];
  wire [2:0] sgl_count_w3 = (sgl_descs_w3 < {{(SGL_LEN_W - 7) {1'b0}}, sgl_room_w3}) ?
      sgl_descs_w3[2:0] : sgl_room_w3;
  wire [SGL_LEN_W-8:0] fl_top_down_w3 = fl_w3[SGL_LEN_W-1:7] - 1'b1;
  wire [3:0] sgl_fl_lo_w3 = {1'b0, fl_w3[6:4]} - {1'b0, sgl_count_w3};
  wire [SGL_LEN_W-1:0] sgl_fl_next_w3 = {
    sgl_fl_lo_w3[3] ? fl_top_down_w3 : fl_w3[SGL_LEN_W-1:7], sgl_fl_lo_w3[2:0], fl_w3[3:0]
  };
  wire sgl_seg_end_w3 = (sgl_descs_w3 <= {{(SGL_LEN_W - 7) {1'b0}}, sgl_room_w3});
  wire [HALF_W-LINE_SHIFT:0] fa_lo_sum_w3 = {1'b0, fa_w3[HALF_W-1:LINE_SHIFT]} + 1'b1;

  // A held load whose segment starts in the last qword of a line fetches the
  // next line at once as well. That line starts at qword 0 with the list
  // length still whole, because the first one holds no descriptor.
  wire second_end_seg_w3 = (sgl_descs_w3 <= {{(SGL_LEN_W - 7) {1'b0}}, 3'd4});
  wire [2:0] second_count_w3 = second_end_seg_w3 ? sgl_descs_w3[2:0] : 3'd4;
  wire [3:0] second_fl_lo_w3 = {1'b0, fl_w3[6:4]} - {1'b0, second_count_w3};
  wire [SGL_LEN_W-1:0] second_fl_next_w3 = {
    second_fl_lo_w3[3] ? fl_top_down_w3 : fl_w3[SGL_LEN_W-1:7], second_fl_lo_w3[2:0], fl_w3[3:0]
  };
  wire [HALF_W-LINE_SHIFT:0] second_fa_sum_w3 = {1'b0, fa_w3[HALF_W-1:LINE_SHIFT]} +
      {{(HALF_W - LINE_SHIFT - 1) {1'b0}}, 2'd2};

  reg cand_chain_w3;
  reg [IDX_W-1:0] cand_start_w3;
  reg [IDX_W-1:0] cand_end_w3;
  reg cand_ptr_w3;
  reg [SGL_LEN_W-1:0] cand_fl_w3;
  reg [FST_W-1:0] cand_fstate_w3;
  reg cand_nodata_w3;

  always @(*) begin
    cand_nodata_w3 = 1'b0;
    if (!sgl_w3) begin
      cand_chain_w3 = prp_chain_w3;
      cand_start_w3 = prp_start_w3;
      cand_end_w3 = prp_chain_w3 ? 3'd7 : prp_start_w3 + prp_count_w3[IDX_W-1:0] - 1'b1;
      cand_ptr_w3 = prp_chain_w3;
      cand_fl_w3 = prp_fl_next_w3;
      cand_fstate_w3 = prp_chain_w3 ? FST_WAIT :
          (fl_w3 <= {{(SGL_LEN_W - IDX_W - 1) {1'b0}}, prp_room_w3}) ? FST_DONE : FST_ACTIVE;
    end else begin
      cand_chain_w3 = sgl_seg_end_w3;
      cand_start_w3 = {1'b0, sgl_start_w3};
      cand_end_w3 = {1'b0, sgl_start_w3} + sgl_count_w3 - 1'b1;
      cand_ptr_w3 = sgl_seg_end_w3 && !st_w3[WS_FLAST];
      cand_nodata_w3 = sgl_lead_w3;
      cand_fl_w3 = sgl_fl_next_w3;
      cand_fstate_w3 = !sgl_seg_end_w3 ? FST_ACTIVE : st_w3[WS_FLAST] ? FST_DONE : FST_WAIT;
    end
  end

  always @(posedge clk) begin
    type_w4          <= type_w3;
    tag_w4           <= tag_w3;
    port_w4          <= port_w3;
    slot_w4          <= slot_w3;
    kind_w4          <= kind_w3;
    src_addr_w4      <= src_addr_w3;
    seg_len_w4       <= seg_len_w3;
    seg_last_w4      <= rem_end_w3;
    cur_lo_w4        <= cur_lo_sum_w3[HALF_W-1:0];
    cur_carry_w4     <= cur_lo_sum_w3[HALF_W];
    cur_next_w4      <= left_more_w3;
    cur_hi_up_w4     <= src_addr_w3[ADDR_W-1:HALF_W] + 1'b1;
    cand_fa_hi_up_w4 <= st_w3[WS_FA_LSB+HALF_W+:HALF_W] + 1'b1;
    abort_w4         <= abort_w3;
    busy_w4          <= busy_bits_w3;
    cand_chain_w4    <= cand_chain_w3;
    cand_start_w4    <= cand_start_w3;
    cand_end_w4      <= cand_end_w3;
    cand_ptr_w4      <= cand_ptr_w3;
    cand_fl_w4       <= cand_fl_w3;
    cand_fstate_w4   <= cand_fstate_w3;
    cand_nodata_w4   <= cand_nodata_w3;
    cand_fa_lo_w4    <= {fa_lo_sum_w3[HALF_W-LINE_SHIFT-1:0], {LINE_SHIFT{1'b0}}};
    cand_fa_carry_w4 <= fa_lo_sum_w3[HALF_W-LINE_SHIFT];
    st_w4            <= st_w3;
    if (kind_w3 == KIND_DATA || kind_w3 == KIND_BUCKET || kind_w3 == KIND_ERR ||
        kind_w3 == KIND_ABORT) begin
      st_w4[WS_REM_LSB+:LEN_W] <= rem_next_w3;
    end
    if (has_src_w3) begin
      st_w4[WS_CUR_LEFT_LSB+:SGL_LEN_W] <= left_next_w3;
      st_w4[WS_CUR_BUCKET] <= src_bucket_w3;
    end
  end

  always @(posedge clk) begin
    report_w4          <= report_w3;
    second_chain_w4    <= second_end_seg_w3;
    second_end_w4      <= second_count_w3 - 1'b1;
    second_ptr_w4      <= second_end_seg_w3 && !st_w3[WS_FLAST];
    second_fl_w4       <= second_fl_next_w3;
    second_fstate_w4   <= !second_end_seg_w3 ? FST_ACTIVE : st_w3[WS_FLAST] ? FST_DONE : FST_WAIT;
    second_fa_lo_w4    <= {second_fa_sum_w3[HALF_W-LINE_SHIFT-1:0], {LINE_SHIFT{1'b0}}};
    second_fa_carry_w4 <= second_fa_sum_w3[HALF_W-LINE_SHIFT];
  end

endmodule
