// Stage w2 of the walk pipeline. A load is decoded into a fresh walk state, a
// list line that has arrived is placed in its slot and any pointer at its end
// is followed, and a segment request picks its kind and source from the walk
// state or the line-store word read in w1. The result goes to w3 with the
// first length limit already taken.

module nd_ptrwalk_decide (
    clk,
    type_w2,
    tag_w2,
    port_w2,
    max_w2,
    slot_w2,
    err_w2,
    dptr_w2,
    sgl_w2,
    len_w2,
    hold_w2,
    func_w2,
    st_w2,
    ridx_w2,
    qsel_w2,
    held_w2,
    abort_w2,
    span_w2,
    line_rd_data,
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
    report_w3
);

  parameter NUM_TAGS = 1024;

  `include "nd_defs.vh"
  `include "nd_ptrwalk_defs.vh"

  localparam TAG_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;

  input wire clk;
  input wire [OP_W-1:0] type_w2;
  input wire [TAG_W-1:0] tag_w2;
  input wire port_w2;
  input wire [SEG_W-1:0] max_w2;
  input wire slot_w2;
  input wire err_w2;
  input wire [DPTR_W-1:0] dptr_w2;
  input wire sgl_w2;
  input wire [LEN_W-1:0] len_w2;
  input wire hold_w2;
  input wire [FUNC_W-1:0] func_w2;
  input wire [WS_W-1:0] st_w2;
  input wire [IDX_W-1:0] ridx_w2;
  input wire [2:0] qsel_w2;
  input wire held_w2;
  input wire abort_w2;
  input wire [LEN_W-1:0] span_w2;
  input wire [2*DATA_W-1:0] line_rd_data;
  output reg [SEG_W-1:0] lim_w3;
  output reg [OP_W-1:0] type_w3;
  output reg [TAG_W-1:0] tag_w3;
  output reg port_w3;
  output reg slot_w3;
  output reg [WS_W-1:0] st_w3;
  output reg [KIND_W-1:0] kind_w3;
  output reg [ADDR_W-1:0] src_addr_w3;
  output reg [SGL_LEN_W-1:0] src_left_w3;
  output reg left_big_w3;
  output reg src_bucket_w3;
  output reg abort_w3;
  output reg report_w3;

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

  // first lines of a held load, reported once both are in or one failed
  wire first_fill_w2 = (type_w2 == OP_FILL) &&
      (fill_sl_w2[SL_STATE_LSB+:SLS_W] == SLS_PEND) && fill_sl_w2[SL_FIRST];
  wire first_done_w2 = first_fill_w2 && (err_w2 || !other_sl_w2[SL_FIRST]);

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
        nst_w2[WS_WANT] = hold_w2;
        nst_w2[WS_FUNC_LSB+:FUNC_W] = func_w2;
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
          sl_w2[SL_FIRST] = 1'b0;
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

        // A first line that failed is reported at once, so the other one
        // no longer counts.
        if (first_fill_w2 && err_w2) begin
          nst_w2[WS_SLOTS_LSB+SL_W*other_w2+SL_FIRST] = 1'b0;
        end
      end

      // the prefetch only reads the state, a retry only fetches in w4
      OP_AHEAD, OP_RETRY: begin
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
    report_w3     <= first_done_w2;
  end

endmodule
