// Walk pipeline of the pointer walker. Every operation (a load, a segment
// request of one mover, a list line that has arrived, or a look by the list
// prefetch at where the walk stands) reads its tag's walk
// state in w0, reads one line-store word in w1, decides in w2, sizes the
// segment in w3 and writes the state back in w4, where it may also start the
// next list fetch. Operations of one tag never overlap, the caller holds a new
// one back while its tag is anywhere in w1 to w4.

module nd_ptrwalk_pipe (
    clk,
    rst_n,
    clear,
    op_valid_w0,
    op_type_w0,
    op_tag_w0,
    op_port_w0,
    op_max_w0,
    op_slot_w0,
    op_err_w0,
    op_dptr_w0,
    op_sgl_w0,
    op_len_w0,
    busy_valid,
    busy_tags,
    abort_vec,
    line_rd_en,
    line_rd_even_addr,
    line_rd_odd_addr,
    line_rd_data,
    res_valid,
    res_port,
    res_action,
    res_addr,
    res_len,
    res_last,
    res_bucket,
    res_err,
    res_sc,
    wake,
    alloc_valid,
    alloc_ready,
    alloc_tag,
    alloc_slot,
    alloc_line,
    ahead_res_valid,
    ahead_res_list_addr,
    ahead_res_list_len,
    ahead_res_list_last,
    ahead_res_list_phase,
    ahead_res_fetch_state,
    ahead_res_sgl,
    ahead_res_fail,
    ahead_res_rem_zero,
    ahead_res_abort
);

  parameter NUM_TAGS = 1024;

  `include "nd_defs.vh"
  `include "nd_ptrwalk_defs.vh"

  localparam TAG_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;
  localparam BANK_AW = TAG_W + 1;
  localparam STAGES = 4;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire op_valid_w0;
  input wire [OP_W-1:0] op_type_w0;
  input wire [TAG_W-1:0] op_tag_w0;
  input wire op_port_w0;
  input wire [SEG_W-1:0] op_max_w0;
  input wire op_slot_w0;
  input wire op_err_w0;
  input wire [DPTR_W-1:0] op_dptr_w0;
  input wire op_sgl_w0;
  input wire [LEN_W-1:0] op_len_w0;
  output wire [STAGES-1:0] busy_valid;
  output wire [STAGES*TAG_W-1:0] busy_tags;
  input wire [NUM_TAGS-1:0] abort_vec;
  output wire line_rd_en;
  output wire [BANK_AW-1:0] line_rd_even_addr;
  output wire [BANK_AW-1:0] line_rd_odd_addr;
  input wire [2*DATA_W-1:0] line_rd_data;
  output wire res_valid;
  output wire res_port;
  output wire [ACT_W-1:0] res_action;
  output wire [ADDR_W-1:0] res_addr;
  output wire [SEG_W-1:0] res_len;
  output wire res_last;
  output wire res_bucket;
  output wire res_err;
  output wire [SC_W-1:0] res_sc;
  output wire wake;
  output wire alloc_valid;
  input wire alloc_ready;
  output wire [TAG_W-1:0] alloc_tag;
  output wire alloc_slot;
  output wire [LINE_ADDR_W-1:0] alloc_line;
  output wire ahead_res_valid;
  output wire [ADDR_W-1:0] ahead_res_list_addr;
  output wire [SGL_LEN_W-1:0] ahead_res_list_len;
  output wire ahead_res_list_last;
  output wire ahead_res_list_phase;
  output wire [FST_W-1:0] ahead_res_fetch_state;
  output wire ahead_res_sgl;
  output wire ahead_res_fail;
  output wire ahead_res_rem_zero;
  output wire ahead_res_abort;

  // ---------------------------------------------------------------------
  // stage registers

  reg valid_w1;
  reg [OP_W-1:0] type_w1;
  reg [TAG_W-1:0] tag_w1;
  reg port_w1;
  reg [SEG_W-1:0] max_w1;
  reg slot_w1;
  reg err_w1;
  reg [DPTR_W-1:0] dptr_w1;
  reg sgl_w1;
  reg [LEN_W-1:0] len_w1;

  reg valid_w2;
  reg [OP_W-1:0] type_w2;
  reg [TAG_W-1:0] tag_w2;
  reg port_w2;
  reg [SEG_W-1:0] max_w2;
  reg slot_w2;
  reg err_w2;
  reg [DPTR_W-1:0] dptr_w2;
  reg sgl_w2;
  reg [LEN_W-1:0] len_w2;
  reg [WS_W-1:0] st_w2;
  reg [IDX_W-1:0] ridx_w2;
  reg [2:0] qsel_w2;
  reg held_w2;
  reg abort_w2;
  reg [LEN_W-1:0] span_w2;

  reg valid_w3;
  reg [OP_W-1:0] type_w3;
  reg [TAG_W-1:0] tag_w3;
  reg port_w3;
  reg [SEG_W-1:0] lim_w3;
  reg slot_w3;
  reg [WS_W-1:0] st_w3;
  reg [KIND_W-1:0] kind_w3;
  reg [ADDR_W-1:0] src_addr_w3;
  reg [SGL_LEN_W-1:0] src_left_w3;
  reg left_big_w3;
  reg src_bucket_w3;
  reg abort_w3;

  reg valid_w4;
  reg [OP_W-1:0] type_w4;
  reg [TAG_W-1:0] tag_w4;
  reg port_w4;
  reg slot_w4;
  reg [WS_W-1:0] st_w4;
  reg [KIND_W-1:0] kind_w4;
  reg [ADDR_W-1:0] src_addr_w4;
  reg [SEG_W-1:0] seg_len_w4;
  reg seg_last_w4;
  reg [HALF_W-1:0] cur_lo_w4;
  reg cur_carry_w4;
  reg cur_next_w4;
  reg abort_w4;
  reg [1:0] busy_w4;
  reg cand_chain_w4;
  reg [IDX_W-1:0] cand_start_w4;
  reg [IDX_W-1:0] cand_end_w4;
  reg cand_ptr_w4;
  reg [SGL_LEN_W-1:0] cand_fl_w4;
  reg [FST_W-1:0] cand_fstate_w4;
  reg cand_nodata_w4;
  reg [HALF_W-1:0] cand_fa_lo_w4;
  reg cand_fa_carry_w4;
  reg [HALF_W-1:0] cur_hi_up_w4;
  reg [HALF_W-1:0] cand_fa_hi_up_w4;

  // per tag and slot: a list fetch is on the bus
  reg [2*NUM_TAGS-1:0] busy_q;

  wire [WS_W-1:0] st_rd_data;
  reg [WS_W-1:0] st_wr_data;
  wire st_wr_en;

  nd_ram_1r1w #(
      .WIDTH(WS_W),
      .DEPTH(NUM_TAGS)
  ) u_state (
      .clk    (clk),
      .wr_en  (st_wr_en),
      .wr_addr(tag_w4),
      .wr_data(st_wr_data),
      .wr_mask({WS_W{1'b1}}),
      .rd_en  (op_valid_w0),
      .rd_addr(op_tag_w0),
      .rd_data(st_rd_data)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_w1 <= 1'b0;
      valid_w2 <= 1'b0;
      valid_w3 <= 1'b0;
      valid_w4 <= 1'b0;
    end else if (clear) begin
      valid_w1 <= 1'b0;
      valid_w2 <= 1'b0;
      valid_w3 <= 1'b0;
      valid_w4 <= 1'b0;
    end else begin
      valid_w1 <= op_valid_w0;
      valid_w2 <= valid_w1;
      valid_w3 <= valid_w2;
      valid_w4 <= valid_w3;
    end
  end

  assign busy_valid = {valid_w4, valid_w3, valid_w2, valid_w1};
  assign busy_tags  = {tag_w4, tag_w3, tag_w2, tag_w1};

  // ---------------------------------------------------------------------
  // w0 to w1: operation registered, state read under way

  always @(posedge clk) begin
    type_w1 <= op_type_w0;
    tag_w1  <= op_tag_w0;
    port_w1 <= op_port_w0;
    max_w1  <= op_max_w0;
    slot_w1 <= op_slot_w0;
    err_w1  <= op_err_w0;
    dptr_w1 <= op_dptr_w0;
    sgl_w1  <= op_sgl_w0;
    len_w1  <= op_len_w0;
  end

  // ---------------------------------------------------------------------
  // w1: line-store word of the entry this operation looks at

  // A fill reads the pointer of its own line, or of the other line when
  // that one arrived first and holds a pointer that starts in this one.
  wire cs_w1 = st_rd_data[WS_CS];
  wire other_w1 = ~slot_w1;
  wire [SL_W-1:0] cur_sl_w1 = st_rd_data[WS_SLOTS_LSB+SL_W*cs_w1+:SL_W];
  wire [SL_W-1:0] other_sl_w1 = st_rd_data[WS_SLOTS_LSB+SL_W*other_w1+:SL_W];
  wire [SL_W-1:0] fill_sl_w1 = st_rd_data[WS_SLOTS_LSB+SL_W*slot_w1+:SL_W];
  wire is_fill_w1 = (type_w1 == OP_FILL);
  wire held_w1 = is_fill_w1 && (other_sl_w1[SL_STATE_LSB+:SLS_W] == SLS_HELD);
  wire rslot_w1 = is_fill_w1 ? (held_w1 ? other_w1 : slot_w1) : cs_w1;
  wire [SL_W-1:0] rsl_w1 = !is_fill_w1 ? cur_sl_w1 : held_w1 ? other_sl_w1 : fill_sl_w1;
  wire [IDX_W-1:0] ridx_w1 = is_fill_w1 ? rsl_w1[SL_END_LSB+:IDX_W] :
      st_rd_data[WS_AT_START] ? rsl_w1[SL_START_LSB+:IDX_W] : st_rd_data[WS_IDX_LSB+:IDX_W];

  // Both words of a line are read, one from each bank, and a descriptor is
  // picked as two qwords of the 64 bytes. In a segment at an odd qword, the
  // descriptor that ends in a line starts in the line before it, whose odd
  // word sits in the other slot.
  wire walk_sgl_w1 = st_rd_data[WS_SGL];
  wire phase_w1 = walk_sgl_w1 && rsl_w1[SL_PHASE];
  wire back_w1 = phase_w1 && (ridx_w1[1:0] == 2'd0);
  wire [2:0] qsel_w1 = walk_sgl_w1 ? {ridx_w1[1:0], 1'b0} - {2'd0, phase_w1} : ridx_w1;

  assign line_rd_en        = valid_w1 && (type_w1 != OP_LOAD) && (type_w1 != OP_AHEAD);
  assign line_rd_even_addr = {tag_w1, rslot_w1};
  assign line_rd_odd_addr  = {tag_w1, rslot_w1 ^ back_w1};

  always @(posedge clk) begin
    type_w2  <= type_w1;
    tag_w2   <= tag_w1;
    port_w2  <= port_w1;
    max_w2   <= max_w1;
    slot_w2  <= slot_w1;
    err_w2   <= err_w1;
    dptr_w2  <= dptr_w1;
    sgl_w2   <= sgl_w1;
    len_w2   <= len_w1;
    st_w2    <= st_rd_data;
    ridx_w2  <= ridx_w1;
    qsel_w2  <= qsel_w1;
    held_w2  <= held_w1;
    abort_w2 <= abort_vec[tag_w1];
    span_w2  <= len_w1 + {{(LEN_W - PAGE_SHIFT) {1'b0}}, dptr_w1[PAGE_SHIFT-1:0]};
  end

  // ---------------------------------------------------------------------
  // w2: decide

  // entry picked out of the line-store word
  wire [2:0] qsel_hi_w2 = qsel_w2 + 1'b1;
  wire [PRP_W-1:0] prp_entry_w2 = line_rd_data[qsel_w2*PRP_W+:PRP_W];
  wire [DESC_W-1:0] desc_w2 = {line_rd_data[qsel_hi_w2*PRP_W+:PRP_W], prp_entry_w2};
  wire [3:0] desc_type_w2 = desc_w2[SGL_TYPE_LSB+:4];
  wire [3:0] desc_subtype_w2 = desc_w2[SGL_SUBTYPE_LSB+:4];
  wire [SGL_LEN_W-1:0] desc_len_w2 = desc_w2[SGL_LEN_LSB+:SGL_LEN_W];
  wire [ADDR_W-1:0] desc_addr_w2 = desc_w2[SGL_ADDR_LSB+:ADDR_W];
  wire desc_is_ptr_w2 = (desc_type_w2 == SGL_TYPE_SEG) || (desc_type_w2 == SGL_TYPE_LAST);
  wire desc_seg_bad_len_w2 = (desc_len_w2 == {SGL_LEN_W{1'b0}}) || (desc_len_w2[3:0] != 4'd0);
  wire desc_ptr_bad_len_w2 = desc_seg_bad_len_w2 || (desc_addr_w2[2:0] != 3'd0);

  // load decode
  wire [ADDR_W-1:0] prp1_w2 = dptr_w2[0+:ADDR_W];
  wire [ADDR_W-1:0] prp2_w2 = dptr_w2[ADDR_W+:ADDR_W];
  wire [SEG_W-1:0] first_w2 = PAGE_BYTES - {1'b0, prp1_w2[PAGE_SHIFT-1:0]};
  wire fits_one_w2 = (span_w2 <= {{(LEN_W - SEG_W) {1'b0}}, PAGE_BYTES});
  wire fits_two_w2 = (span_w2 <= {{(LEN_W - SEG_W - 1) {1'b0}}, PAGE_BYTES, 1'b0});
  wire [LEN_W-PAGE_SHIFT-1:0] entries_w2 = (span_w2[PAGE_SHIFT-1:0] != {PAGE_SHIFT{1'b0}}) ?
      span_w2[LEN_W-1:PAGE_SHIFT] : span_w2[LEN_W-1:PAGE_SHIFT] - 1'b1;
  wire [3:0] sgl1_type_w2 = dptr_w2[SGL_TYPE_LSB+:4];
  wire [3:0] sgl1_subtype_w2 = dptr_w2[SGL_SUBTYPE_LSB+:4];
  wire [SGL_LEN_W-1:0] sgl1_len_w2 = dptr_w2[SGL_LEN_LSB+:SGL_LEN_W];
  wire [ADDR_W-1:0] sgl1_addr_w2 = dptr_w2[SGL_ADDR_LSB+:ADDR_W];
  wire sgl1_bad_len_w2 = (sgl1_len_w2 == {SGL_LEN_W{1'b0}}) || (sgl1_len_w2[3:0] != 4'd0) ||
      (sgl1_addr_w2[2:0] != 3'd0);

  wire cs_w2 = st_w2[WS_CS];
  wire [SL_W-1:0] cur_sl_w2 = st_w2[WS_SLOTS_LSB+SL_W*cs_w2+:SL_W];
  wire [SL_W-1:0] fill_sl_w2 = st_w2[WS_SLOTS_LSB+SL_W*slot_w2+:SL_W];
  wire other_w2 = ~slot_w2;
  wire left_w2 = ~cs_w2;
  wire [SL_W-1:0] other_sl_w2 = st_w2[WS_SLOTS_LSB+SL_W*other_w2+:SL_W];
  wire [SL_W-1:0] left_sl_w2 = st_w2[WS_SLOTS_LSB+SL_W*left_w2+:SL_W];
  wire [FST_W-1:0] fstate_w2 = st_w2[WS_FSTATE_LSB+:FST_W];

  reg [WS_W-1:0] nst_w2;
  reg [KIND_W-1:0] kind_w2;
  reg [ADDR_W-1:0] src_addr_w2;
  reg [SGL_LEN_W-1:0] src_left_w2;
  reg src_bucket_w2;
  reg have_src_w2;
  reg [SL_W-1:0] sl_w2;
  reg [SL_W-1:0] psl_w2;
  reg ptr_w2;

  always @(*) begin
    nst_w2 = st_w2;
    kind_w2 = KIND_NONE;
    src_addr_w2 = st_w2[WS_CUR_ADDR_LSB+:ADDR_W];
    src_left_w2 = st_w2[WS_CUR_LEFT_LSB+:SGL_LEN_W];
    src_bucket_w2 = st_w2[WS_CUR_BUCKET];
    have_src_w2 = 1'b0;
    sl_w2 = cur_sl_w2;
    psl_w2 = other_sl_w2;
    ptr_w2 = 1'b0;

    case (type_w2)
      // fresh walk
      OP_LOAD: begin
        nst_w2 = {WS_W{1'b0}};
        nst_w2[WS_SGL] = sgl_w2;
        nst_w2[WS_REM_LSB+:LEN_W] = len_w2;
        nst_w2[WS_AT_START] = 1'b1;
        nst_w2[WS_FSTATE_LSB+:FST_W] = FST_DONE;
        if (!sgl_w2) begin
          nst_w2[WS_CUR_VALID] = 1'b1;
          nst_w2[WS_CUR_ADDR_LSB+:ADDR_W] = prp1_w2;
          nst_w2[WS_CUR_LEFT_LSB+:SGL_LEN_W] = {{(SGL_LEN_W - SEG_W) {1'b0}}, first_w2};
          if (!fits_one_w2) begin
            nst_w2[WS_FA_LSB+:ADDR_W] = prp2_w2;
            nst_w2[WS_FL_LSB+:SGL_LEN_W] = {{(SGL_LEN_W - LEN_W + PAGE_SHIFT) {1'b0}}, entries_w2};
            nst_w2[WS_FSTATE_LSB+:FST_W] = fits_two_w2 ? FST_DIRECT : FST_ACTIVE;
          end
          if ((prp1_w2[1:0] != 2'd0) || (!fits_one_w2 && fits_two_w2 &&
                                         (prp2_w2[PAGE_SHIFT-1:0] != {PAGE_SHIFT{1'b0}})) ||
              (!fits_two_w2 && (prp2_w2[2:0] != 3'd0))) begin
            nst_w2[WS_FAIL] = 1'b1;
            nst_w2[WS_SC_LSB+:SC_W] = SC_PRP_OFFSET;
          end
        end else begin
          nst_w2[WS_CUR_ADDR_LSB+:ADDR_W] = sgl1_addr_w2;
          nst_w2[WS_CUR_LEFT_LSB+:SGL_LEN_W] = sgl1_len_w2;
          if (sgl1_subtype_w2 != 4'd0) begin
            nst_w2[WS_FAIL] = 1'b1;
            nst_w2[WS_SC_LSB+:SC_W] = SC_SGL_TYPE;
          end else if (sgl1_type_w2 == SGL_TYPE_DATA || sgl1_type_w2 == SGL_TYPE_BUCKET) begin
            nst_w2[WS_CUR_VALID]  = (sgl1_len_w2 != {SGL_LEN_W{1'b0}});
            nst_w2[WS_CUR_BUCKET] = (sgl1_type_w2 == SGL_TYPE_BUCKET);
          end else if (sgl1_type_w2 == SGL_TYPE_SEG || sgl1_type_w2 == SGL_TYPE_LAST) begin
            nst_w2[WS_FA_LSB+:ADDR_W] = sgl1_addr_w2;
            nst_w2[WS_FL_LSB+:SGL_LEN_W] = sgl1_len_w2;
            nst_w2[WS_FLAST] = (sgl1_type_w2 == SGL_TYPE_LAST);
            nst_w2[WS_FPHASE] = sgl1_addr_w2[3];
            nst_w2[WS_FSTATE_LSB+:FST_W] = FST_ACTIVE;
            if (sgl1_bad_len_w2) begin
              nst_w2[WS_FAIL] = 1'b1;
              nst_w2[WS_SC_LSB+:SC_W] = SC_SGL_NUM_DESC;
            end
          end else begin
            nst_w2[WS_FAIL] = 1'b1;
            nst_w2[WS_SC_LSB+:SC_W] = SC_SGL_TYPE;
          end
        end
      end

      // list line arrived
      OP_FILL: begin
        sl_w2 = fill_sl_w2;
        // A fill for a slot that is not pending belongs to a walk that a
        // load has since replaced, so only its busy bit is cleared.
        if (fill_sl_w2[SL_STATE_LSB+:SLS_W] == SLS_PEND) begin
          sl_w2[SL_STATE_LSB+:SLS_W] = SLS_FULL;
          sl_w2[SL_ERR] = err_w2;
          if (err_w2) begin
            sl_w2[SL_PTR] = 1'b0;
            if (fstate_w2 != FST_ERR) nst_w2[WS_FSTATE_LSB+:FST_W] = FST_DONE;
          end else if (held_w2) begin
            // this line completes the pointer of the other one
            ptr_w2 = 1'b1;
          end else if (fill_sl_w2[SL_PTR]) begin
            // A pointer that starts in the line before waits for that line,
            // and fails with it.
            if (st_w2[WS_SGL] && fill_sl_w2[SL_PHASE] &&
                fill_sl_w2[SL_END_LSB+:IDX_W] == {IDX_W{1'b0}} &&
                other_sl_w2[SL_STATE_LSB+:SLS_W] != SLS_FULL) begin
              sl_w2[SL_STATE_LSB+:SLS_W] = SLS_HELD;
            end else if (st_w2[WS_SGL] && fill_sl_w2[SL_PHASE] &&
                         fill_sl_w2[SL_END_LSB+:IDX_W] == {IDX_W{1'b0}} && other_sl_w2[SL_ERR]) begin
              sl_w2[SL_PTR] = 1'b0;
              sl_w2[SL_ERR] = 1'b1;
              if (fstate_w2 != FST_ERR) nst_w2[WS_FSTATE_LSB+:FST_W] = FST_DONE;
            end else begin
              ptr_w2 = 1'b1;
              psl_w2 = sl_w2;
            end
          end
        end

        // pointer at the end of a line: next page or segment
        if (ptr_w2) begin
          psl_w2[SL_STATE_LSB+:SLS_W] = SLS_FULL;
          psl_w2[SL_PTR] = 1'b0;
          if (!st_w2[WS_SGL] || desc_is_ptr_w2) begin
            psl_w2[SL_NODATA] = (psl_w2[SL_END_LSB+:IDX_W] == psl_w2[SL_START_LSB+:IDX_W]);
            psl_w2[SL_END_LSB+:IDX_W] = psl_w2[SL_END_LSB+:IDX_W] - 1'b1;
          end
          if (!st_w2[WS_SGL]) begin
            if (prp_entry_w2[PAGE_SHIFT-1:0] != {PAGE_SHIFT{1'b0}}) begin
              nst_w2[WS_FSTATE_LSB+:FST_W] = FST_ERR;
              nst_w2[WS_FSC_LSB+:SC_W] = SC_PRP_OFFSET;
            end else begin
              nst_w2[WS_FA_LSB+:ADDR_W] = prp_entry_w2;
              nst_w2[WS_FSTATE_LSB+:FST_W] = FST_ACTIVE;
            end
          end else if (!desc_is_ptr_w2) begin
            nst_w2[WS_FSTATE_LSB+:FST_W] = FST_DONE;
          end else if (desc_subtype_w2 != 4'd0) begin
            nst_w2[WS_FSTATE_LSB+:FST_W] = FST_ERR;
            nst_w2[WS_FSC_LSB+:SC_W] = SC_SGL_TYPE;
          end else if (desc_ptr_bad_len_w2) begin
            nst_w2[WS_FSTATE_LSB+:FST_W] = FST_ERR;
            nst_w2[WS_FSC_LSB+:SC_W] = SC_SGL_NUM_DESC;
          end else begin
            nst_w2[WS_FA_LSB+:ADDR_W] = desc_addr_w2;
            nst_w2[WS_FL_LSB+:SGL_LEN_W] = desc_len_w2;
            nst_w2[WS_FLAST] = (desc_type_w2 == SGL_TYPE_LAST);
            nst_w2[WS_FPHASE] = desc_addr_w2[3];
            nst_w2[WS_FSTATE_LSB+:FST_W] = FST_ACTIVE;
          end
        end

        if (held_w2) begin
          nst_w2[WS_SLOTS_LSB+SL_W*slot_w2+:SL_W]  = sl_w2;
          nst_w2[WS_SLOTS_LSB+SL_W*other_w2+:SL_W] = psl_w2;
        end else begin
          nst_w2[WS_SLOTS_LSB+SL_W*slot_w2+:SL_W] = ptr_w2 ? psl_w2 : sl_w2;
        end
      end

      // the prefetch only reads the state
      OP_AHEAD: begin
        kind_w2 = KIND_NONE;
      end

      // segment request
      default: begin
        if (st_w2[WS_FAIL]) begin
          kind_w2 = KIND_ERR;
        end else if (abort_w2 || (st_w2[WS_REM_LSB+:LEN_W] == {LEN_W{1'b0}})) begin
          kind_w2 = KIND_ABORT;
        end else if (st_w2[WS_CUR_VALID]) begin
          have_src_w2 = 1'b1;
          nst_w2[WS_CUR_VALID] = 1'b0;
        end else if (!st_w2[WS_SGL] && fstate_w2 == FST_DIRECT) begin
          have_src_w2 = 1'b1;
          src_addr_w2 = st_w2[WS_FA_LSB+:ADDR_W];
          src_left_w2 = {{(SGL_LEN_W - SEG_W) {1'b0}}, PAGE_BYTES};
          src_bucket_w2 = 1'b0;
          nst_w2[WS_FSTATE_LSB+:FST_W] = FST_DONE;
        end else if (cur_sl_w2[SL_STATE_LSB+:SLS_W] == SLS_FULL) begin
          // The line left last is kept until this one is read, because its
          // last qword may start a descriptor of this one.
          if (st_w2[WS_HOLD]) begin
            psl_w2 = left_sl_w2;
            psl_w2[SL_STATE_LSB+:SLS_W] = SLS_EMPTY;
            nst_w2[WS_SLOTS_LSB+SL_W*left_w2+:SL_W] = psl_w2;
            nst_w2[WS_HOLD] = 1'b0;
          end

          // leave the slot after its last entry
          if (cur_sl_w2[SL_ERR] || cur_sl_w2[SL_NODATA] ||
              ridx_w2 == cur_sl_w2[SL_END_LSB+:IDX_W]) begin
            if (st_w2[WS_SGL] && cur_sl_w2[SL_PHASE] && !cur_sl_w2[SL_ERR]) begin
              nst_w2[WS_HOLD] = 1'b1;
            end else begin
              sl_w2[SL_STATE_LSB+:SLS_W] = SLS_EMPTY;
            end
            nst_w2[WS_CS] = ~cs_w2;
            nst_w2[WS_AT_START] = 1'b1;
          end else begin
            nst_w2[WS_IDX_LSB+:IDX_W] = ridx_w2 + 1'b1;
            nst_w2[WS_AT_START] = 1'b0;
          end
          nst_w2[WS_SLOTS_LSB+SL_W*cs_w2+:SL_W] = sl_w2;

          if (cur_sl_w2[SL_ERR]) begin
            kind_w2 = KIND_ERR;
            nst_w2[WS_FAIL] = 1'b1;
            nst_w2[WS_SC_LSB+:SC_W] = SC_DATA_XFER_ERR;
          end else if (cur_sl_w2[SL_NODATA]) begin
            kind_w2 = KIND_SKIP;
          end else if (!st_w2[WS_SGL]) begin
            if (prp_entry_w2[PAGE_SHIFT-1:0] != {PAGE_SHIFT{1'b0}}) begin
              kind_w2 = KIND_ERR;
              nst_w2[WS_FAIL] = 1'b1;
              nst_w2[WS_SC_LSB+:SC_W] = SC_PRP_OFFSET;
            end else begin
              have_src_w2   = 1'b1;
              src_addr_w2   = prp_entry_w2;
              src_left_w2   = {{(SGL_LEN_W - SEG_W) {1'b0}}, PAGE_BYTES};
              src_bucket_w2 = 1'b0;
            end
          end else if (desc_subtype_w2 == 4'd0 && desc_is_ptr_w2) begin
            // A Segment or Last Segment where data belongs, so also one inside
            // the last segment, is 0Dh once its length passes.
            kind_w2 = KIND_ERR;
            nst_w2[WS_FAIL] = 1'b1;
            nst_w2[WS_SC_LSB+:SC_W] = desc_seg_bad_len_w2 ? SC_SGL_NUM_DESC : SC_SGL_LAST_DESC;
          end else if ((desc_subtype_w2 != 4'd0) ||
                       (desc_type_w2 != SGL_TYPE_DATA && desc_type_w2 != SGL_TYPE_BUCKET)) begin
            kind_w2 = KIND_ERR;
            nst_w2[WS_FAIL] = 1'b1;
            nst_w2[WS_SC_LSB+:SC_W] = SC_SGL_TYPE;
          end else begin
            have_src_w2   = 1'b1;
            src_addr_w2   = desc_addr_w2;
            src_left_w2   = desc_len_w2;
            src_bucket_w2 = (desc_type_w2 == SGL_TYPE_BUCKET);
          end
        end else if (cur_sl_w2[SL_STATE_LSB+:SLS_W] == SLS_EMPTY && fstate_w2 == FST_ERR) begin
          kind_w2 = KIND_ERR;
          nst_w2[WS_FAIL] = 1'b1;
          nst_w2[WS_SC_LSB+:SC_W] = st_w2[WS_FSC_LSB+:SC_W];
        end else if (cur_sl_w2[SL_STATE_LSB+:SLS_W] == SLS_EMPTY && fstate_w2 == FST_DONE) begin
          kind_w2 = KIND_ERR;
          nst_w2[WS_FAIL] = 1'b1;
          nst_w2[WS_SC_LSB+:SC_W] = SC_SGL_DATA_LEN;
        end else begin
          kind_w2 = KIND_WAIT;
        end

        // Bit buckets in a host-to-device source count as length zero.
        if (have_src_w2) begin
          if (src_left_w2 == {SGL_LEN_W{1'b0}} || (src_bucket_w2 && port_w2 == PORT_RDMA)) begin
            kind_w2 = KIND_SKIP;
          end else begin
            kind_w2 = src_bucket_w2 ? KIND_BUCKET : KIND_DATA;
          end
        end
      end
    endcase
  end

  // The limits that need no source are compared here, a stage early.
  wire [LEN_W-1:0] rem_w2 = st_w2[WS_REM_LSB+:LEN_W];
  wire [SEG_W-1:0] rem_sat_w2 = (rem_w2 >= {{(LEN_W - SEG_W) {1'b0}}, PAGE_BYTES}) ? PAGE_BYTES :
      rem_w2[SEG_W-1:0];

  always @(posedge clk) begin
    lim_w3        <= (max_w2 < rem_sat_w2) ? max_w2 : rem_sat_w2;
    type_w3       <= type_w2;
    tag_w3        <= tag_w2;
    port_w3       <= port_w2;
    slot_w3       <= slot_w2;
    st_w3         <= nst_w2;
    kind_w3       <= kind_w2;
    src_addr_w3   <= src_addr_w2;
    src_left_w3   <= src_left_w2;
    left_big_w3   <= (src_left_w2[SGL_LEN_W-1:PAGE_SHIFT] != {(SGL_LEN_W - PAGE_SHIFT) {1'b0}});
    src_bucket_w3 <= src_bucket_w2;
    abort_w3      <= abort_w2;
  end

  // ---------------------------------------------------------------------
  // w3: segment length, low halves of the address adds, fetch candidate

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

  wire [1:0] busy_bits_w3 = busy_q[2*tag_w3+:2];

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

  // ---------------------------------------------------------------------
  // w4: high halves, list fetch, write back, answer

  wire has_src_w4 = (kind_w4 == KIND_DATA) || (kind_w4 == KIND_BUCKET);
  wire fs_w4 = st_w4[WS_FS];
  wire [SLS_W-1:0] fs_state_w4 = st_w4[WS_SLOTS_LSB+SL_W*fs_w4+SL_STATE_LSB+:SLS_W];
  wire is_fill_w4 = (type_w4 == OP_FILL);
  wire fs_busy_w4 = busy_w4[fs_w4] && !(is_fill_w4 && slot_w4 == fs_w4);
  wire [LINE_ADDR_W-1:0] fa_line_w4 = st_w4[WS_FA_LSB+LINE_SHIFT+:LINE_ADDR_W];
  wire [HALF_W-1:0] cur_hi_w4 = cur_carry_w4 ? cur_hi_up_w4 : src_addr_w4[ADDR_W-1:HALF_W];
  wire [HALF_W-1:0] cand_fa_hi_w4 = cand_fa_carry_w4 ? cand_fa_hi_up_w4 :
      fa_line_w4[LINE_ADDR_W-1:HALF_W-LINE_SHIFT];
  wire fetch_w4 = valid_w4 && (st_w4[WS_FSTATE_LSB+:FST_W] == FST_ACTIVE) &&
      (fs_state_w4 == SLS_EMPTY) && !fs_busy_w4 && !abort_w4 &&
      !st_w4[WS_FAIL] && (st_w4[WS_REM_LSB+:LEN_W] != {LEN_W{1'b0}}) && alloc_ready;

  reg [SL_W-1:0] new_sl_w4;

  always @(*) begin
    st_wr_data = st_w4;
    if (has_src_w4) begin
      st_wr_data[WS_CUR_VALID] = cur_next_w4;
      st_wr_data[WS_CUR_ADDR_LSB+:ADDR_W] = {cur_hi_w4, cur_lo_w4};
    end
    new_sl_w4 = {SL_W{1'b0}};
    new_sl_w4[SL_STATE_LSB+:SLS_W] = SLS_PEND;
    new_sl_w4[SL_START_LSB+:IDX_W] = cand_start_w4;
    new_sl_w4[SL_END_LSB+:IDX_W] = cand_end_w4;
    new_sl_w4[SL_PTR] = cand_ptr_w4;
    new_sl_w4[SL_NODATA] = cand_nodata_w4;
    new_sl_w4[SL_PHASE] = st_w4[WS_SGL] && st_w4[WS_FPHASE];
    if (fetch_w4) begin
      st_wr_data[WS_SLOTS_LSB+SL_W*fs_w4+:SL_W] = new_sl_w4;
      st_wr_data[WS_FS] = ~fs_w4;
      st_wr_data[WS_FL_LSB+:SGL_LEN_W] = cand_fl_w4;
      st_wr_data[WS_FSTATE_LSB+:FST_W] = cand_fstate_w4;
      if (!cand_chain_w4) begin
        st_wr_data[WS_FA_LSB+:ADDR_W] = {cand_fa_hi_w4, cand_fa_lo_w4};
      end
    end
  end

  assign st_wr_en    = valid_w4;

  assign alloc_valid = fetch_w4;
  assign alloc_tag   = tag_w4;
  assign alloc_slot  = fs_w4;
  assign alloc_line  = fa_line_w4;

  // busy bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {(2 * NUM_TAGS) {1'b0}};
    end else if (clear) begin
      busy_q <= {(2 * NUM_TAGS) {1'b0}};
    end else if (valid_w4) begin
      if (is_fill_w4) begin
        busy_q[2*tag_w4+slot_w4] <= 1'b0;
      end
      if (fetch_w4) begin
        busy_q[2*tag_w4+fs_w4] <= 1'b1;
      end
    end
  end

  // answer to the port
  wire is_seg_w4 = (type_w4 == OP_SEG);
  wire answers_w4 = has_src_w4 || (kind_w4 == KIND_ERR) || (kind_w4 == KIND_ABORT);

  assign res_valid = valid_w4 && is_seg_w4;
  assign res_port = port_w4;
  assign res_action = answers_w4 ? ACT_DONE : (kind_w4 == KIND_WAIT) ? ACT_PARK : ACT_RETRY;
  assign res_addr = (kind_w4 == KIND_DATA) ? src_addr_w4 : {ADDR_W{1'b0}};
  assign res_len = seg_len_w4;
  assign res_last = seg_last_w4;
  assign res_bucket = (kind_w4 != KIND_DATA);
  assign res_err = (kind_w4 == KIND_ERR);
  assign res_sc = (kind_w4 == KIND_ERR) ? st_w4[WS_SC_LSB+:SC_W] : SC_SUCCESS;
  assign wake = valid_w4 && is_fill_w4;

  // where the walk stands, with this operation's own fetch in it
  assign ahead_res_valid = valid_w4 && (type_w4 == OP_AHEAD);
  assign ahead_res_list_addr = st_wr_data[WS_FA_LSB+:ADDR_W];
  assign ahead_res_list_len = st_wr_data[WS_FL_LSB+:SGL_LEN_W];
  assign ahead_res_list_last = st_wr_data[WS_FLAST];
  assign ahead_res_list_phase = st_wr_data[WS_FPHASE];
  assign ahead_res_fetch_state = st_wr_data[WS_FSTATE_LSB+:FST_W];
  assign ahead_res_sgl = st_wr_data[WS_SGL];
  assign ahead_res_fail = st_wr_data[WS_FAIL];
  assign ahead_res_rem_zero = (st_wr_data[WS_REM_LSB+:LEN_W] == {LEN_W{1'b0}});
  assign ahead_res_abort = abort_w4;

endmodule
