// Walk pipeline of the pointer walker. Every operation (a load, a segment
// request of one mover, a list line that has arrived, a look by the list
// prefetch at where the walk stands, or a retry of a refused refill) reads its
// tag's walk state in w0, reads one line-store word in w1, decides in w2, sizes the
// segment in w3 and writes the state back in w4, where it may also start the
// next list fetch. Operations of one tag never overlap, the caller holds a new
// one back while its tag is anywhere in w1 to w4. Stages w2 and w3 sit in
// nd_ptrwalk_decide and nd_ptrwalk_size.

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
    op_hold_w0,
    op_func_w0,
    busy_valid,
    busy_tags,
    abort_vec,
    ctl_func_stop,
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
    res_func,
    wake,
    alloc_valid,
    alloc_ready,
    alloc_tag,
    alloc_slot,
    alloc_line,
    alloc_func,
    first_push_valid,
    first_push_tag,
    first_push_slot,
    first_push_two,
    first_push_line,
    first_push_func,
    first_report_valid,
    first_report_tag,
    refill_note,
    refill_refused,
    retry_done,
    ahead_res_valid,
    ahead_res_list_addr,
    ahead_res_list_len,
    ahead_res_list_last,
    ahead_res_list_phase,
    ahead_res_fetch_state,
    ahead_res_sgl,
    ahead_res_fail,
    ahead_res_rem_zero,
    ahead_res_abort,
    ahead_res_func,
    fin_valid,
    fin_tag,
    walk_over,
    end_valid,
    end_tag
);

  parameter NUM_TAGS = 1024;
  parameter NUM_FUNC = 33;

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
  input wire op_hold_w0;
  input wire [FUNC_W-1:0] op_func_w0;
  output wire [STAGES-1:0] busy_valid;
  output wire [STAGES*TAG_W-1:0] busy_tags;
  input wire [NUM_TAGS-1:0] abort_vec;
  input wire [NUM_FUNC-1:0] ctl_func_stop;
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
  output wire [FUNC_W-1:0] res_func;
  output wire wake;
  output wire alloc_valid;
  input wire alloc_ready;
  output wire [TAG_W-1:0] alloc_tag;
  output wire alloc_slot;
  output wire [LINE_ADDR_W-1:0] alloc_line;
  output wire [FUNC_W-1:0] alloc_func;
  output wire first_push_valid;
  output wire [TAG_W-1:0] first_push_tag;
  output wire first_push_slot;
  output wire first_push_two;
  output wire [LINE_ADDR_W-1:0] first_push_line;
  output wire [FUNC_W-1:0] first_push_func;
  output wire first_report_valid;
  output wire [TAG_W-1:0] first_report_tag;
  output wire refill_note;
  output wire refill_refused;
  output wire retry_done;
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
  output wire [FUNC_W-1:0] ahead_res_func;
  input wire fin_valid;
  input wire [TAG_W-1:0] fin_tag;
  output wire [NUM_TAGS-1:0] walk_over;
  output wire end_valid;
  output wire [TAG_W-1:0] end_tag;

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
  reg hold_w1;
  reg [FUNC_W-1:0] func_w1;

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
  reg hold_w2;
  reg [FUNC_W-1:0] func_w2;
  reg [WS_W-1:0] st_w2;
  reg [IDX_W-1:0] ridx_w2;
  reg [2:0] qsel_w2;
  reg held_w2;
  reg abort_w2;
  reg [LEN_W-1:0] span_w2;

  reg valid_w3;
  wire [OP_W-1:0] type_w3;
  wire [TAG_W-1:0] tag_w3;
  wire port_w3;
  wire [SEG_W-1:0] lim_w3;
  wire slot_w3;
  wire [WS_W-1:0] st_w3;
  wire [KIND_W-1:0] kind_w3;
  wire [ADDR_W-1:0] src_addr_w3;
  wire [SGL_LEN_W-1:0] src_left_w3;
  wire left_big_w3;
  wire src_bucket_w3;
  wire abort_w3;
  wire report_w3;

  reg valid_w4;
  wire [OP_W-1:0] type_w4;
  wire [TAG_W-1:0] tag_w4;
  wire port_w4;
  wire slot_w4;
  wire [WS_W-1:0] st_w4;
  wire [KIND_W-1:0] kind_w4;
  wire [ADDR_W-1:0] src_addr_w4;
  wire [SEG_W-1:0] seg_len_w4;
  wire seg_last_w4;
  wire [HALF_W-1:0] cur_lo_w4;
  wire cur_carry_w4;
  wire cur_next_w4;
  wire abort_w4;
  wire [1:0] busy_w4;
  wire cand_chain_w4;
  wire [IDX_W-1:0] cand_start_w4;
  wire [IDX_W-1:0] cand_end_w4;
  wire cand_ptr_w4;
  wire [SGL_LEN_W-1:0] cand_fl_w4;
  wire [FST_W-1:0] cand_fstate_w4;
  wire cand_nodata_w4;
  wire [HALF_W-1:0] cand_fa_lo_w4;
  wire cand_fa_carry_w4;
  wire [HALF_W-1:0] cur_hi_up_w4;
  wire [HALF_W-1:0] cand_fa_hi_up_w4;
  wire report_w4;
  wire second_chain_w4;
  wire [IDX_W-1:0] second_end_w4;
  wire second_ptr_w4;
  wire [SGL_LEN_W-1:0] second_fl_w4;
  wire [FST_W-1:0] second_fstate_w4;
  wire [HALF_W-1:0] second_fa_lo_w4;
  wire second_fa_carry_w4;

  // per tag and slot: a list fetch is on the bus
  reg [2*NUM_TAGS-1:0] busy_q;

  // per tag: the walk is over, so no list line of it is read again
  reg [NUM_TAGS-1:0] over_q;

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
    hold_w1 <= op_hold_w0;
    func_w1 <= op_func_w0;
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

  assign line_rd_en = valid_w1 && (type_w1 != OP_LOAD) && (type_w1 != OP_AHEAD) &&
      (type_w1 != OP_RETRY);
  assign line_rd_even_addr = {tag_w1, rslot_w1};
  assign line_rd_odd_addr = {tag_w1, rslot_w1 ^ back_w1};

  // A walk of a stopped function is treated as one with its abort mark. The
  // function is the load's own or the one in the walk state.
  wire [FUNC_W-1:0] walk_func_w1 = (type_w1 == OP_LOAD) ? func_w1 : st_rd_data[WS_FUNC_LSB+:FUNC_W];
  reg stop_w1;
  integer func_index;

  always @(*) begin
    stop_w1 = 1'b0;
    for (func_index = 0; func_index < NUM_FUNC; func_index = func_index + 1) begin
      if (walk_func_w1 == func_index[FUNC_W-1:0]) stop_w1 = ctl_func_stop[func_index];
    end
  end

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
    hold_w2  <= hold_w1;
    func_w2  <= func_w1;
    st_w2    <= st_rd_data;
    ridx_w2  <= ridx_w1;
    qsel_w2  <= qsel_w1;
    held_w2  <= held_w1;
    abort_w2 <= abort_vec[tag_w1] || stop_w1;
    span_w2  <= len_w1 + {{(LEN_W - PAGE_SHIFT) {1'b0}}, dptr_w1[PAGE_SHIFT-1:0]};
  end

  // A walk that is over wants no refill and gets no stream. A finish of the
  // mover that arrives while the operation is in w1 to w3 counts as well,
  // because the operation read the over bit before it was set. A load
  // starts a new walk, whatever the bit of the last one.
  reg over_w2;
  reg over_w3;
  reg over_w4;

  always @(posedge clk) begin
    over_w2 <= (type_w1 != OP_LOAD) && (over_q[tag_w1] || (fin_valid && fin_tag == tag_w1));
    over_w3 <= over_w2 || (fin_valid && fin_tag == tag_w2);
    over_w4 <= over_w3 || (fin_valid && fin_tag == tag_w3);
  end

  // ---------------------------------------------------------------------
  // w2: decide

  nd_ptrwalk_decide #(
      .NUM_TAGS(NUM_TAGS)
  ) u_decide (
      .clk          (clk),
      .type_w2      (type_w2),
      .tag_w2       (tag_w2),
      .port_w2      (port_w2),
      .max_w2       (max_w2),
      .slot_w2      (slot_w2),
      .err_w2       (err_w2),
      .dptr_w2      (dptr_w2),
      .sgl_w2       (sgl_w2),
      .len_w2       (len_w2),
      .hold_w2      (hold_w2),
      .func_w2      (func_w2),
      .st_w2        (st_w2),
      .ridx_w2      (ridx_w2),
      .qsel_w2      (qsel_w2),
      .held_w2      (held_w2),
      .abort_w2     (abort_w2),
      .span_w2      (span_w2),
      .line_rd_data (line_rd_data),
      .lim_w3       (lim_w3),
      .type_w3      (type_w3),
      .tag_w3       (tag_w3),
      .port_w3      (port_w3),
      .slot_w3      (slot_w3),
      .st_w3        (st_w3),
      .kind_w3      (kind_w3),
      .src_addr_w3  (src_addr_w3),
      .src_left_w3  (src_left_w3),
      .left_big_w3  (left_big_w3),
      .src_bucket_w3(src_bucket_w3),
      .abort_w3     (abort_w3),
      .report_w3    (report_w3)
  );

  // ---------------------------------------------------------------------
  // w3: segment length, low halves of the address adds, fetch candidate

  wire [1:0] busy_bits_w3 = busy_q[2*tag_w3+:2];

  nd_ptrwalk_size #(
      .NUM_TAGS(NUM_TAGS)
  ) u_size (
      .clk               (clk),
      .lim_w3            (lim_w3),
      .type_w3           (type_w3),
      .tag_w3            (tag_w3),
      .port_w3           (port_w3),
      .slot_w3           (slot_w3),
      .st_w3             (st_w3),
      .kind_w3           (kind_w3),
      .src_addr_w3       (src_addr_w3),
      .src_left_w3       (src_left_w3),
      .left_big_w3       (left_big_w3),
      .src_bucket_w3     (src_bucket_w3),
      .abort_w3          (abort_w3),
      .report_w3         (report_w3),
      .busy_bits_w3      (busy_bits_w3),
      .type_w4           (type_w4),
      .tag_w4            (tag_w4),
      .port_w4           (port_w4),
      .slot_w4           (slot_w4),
      .st_w4             (st_w4),
      .kind_w4           (kind_w4),
      .src_addr_w4       (src_addr_w4),
      .seg_len_w4        (seg_len_w4),
      .seg_last_w4       (seg_last_w4),
      .cur_lo_w4         (cur_lo_w4),
      .cur_carry_w4      (cur_carry_w4),
      .cur_next_w4       (cur_next_w4),
      .abort_w4          (abort_w4),
      .busy_w4           (busy_w4),
      .cand_chain_w4     (cand_chain_w4),
      .cand_start_w4     (cand_start_w4),
      .cand_end_w4       (cand_end_w4),
      .cand_ptr_w4       (cand_ptr_w4),
      .cand_fl_w4        (cand_fl_w4),
      .cand_fstate_w4    (cand_fstate_w4),
      .cand_nodata_w4    (cand_nodata_w4),
      .cand_fa_lo_w4     (cand_fa_lo_w4),
      .cand_fa_carry_w4  (cand_fa_carry_w4),
      .cur_hi_up_w4      (cur_hi_up_w4),
      .cand_fa_hi_up_w4  (cand_fa_hi_up_w4),
      .report_w4         (report_w4),
      .second_chain_w4   (second_chain_w4),
      .second_end_w4     (second_end_w4),
      .second_ptr_w4     (second_ptr_w4),
      .second_fl_w4      (second_fl_w4),
      .second_fstate_w4  (second_fstate_w4),
      .second_fa_lo_w4   (second_fa_lo_w4),
      .second_fa_carry_w4(second_fa_carry_w4)
  );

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
  wire want_w4 = st_w4[WS_WANT];
  // The state here already counts this operation's segment, so a walk that
  // it finished, failed or found aborted wants no refill. Nor does a walk
  // whose first lines are still pending or on the bus, because its next line
  // must not take an ID ahead of them.
  wire first_wait_w4 = st_w4[WS_SLOTS_LSB+SL_FIRST] || st_w4[WS_SLOTS_LSB+SL_W+SL_FIRST];
  wire refill_w4 = valid_w4 && (st_w4[WS_FSTATE_LSB+:FST_W] == FST_ACTIVE) &&
      (fs_state_w4 == SLS_EMPTY) && !fs_busy_w4 && !abort_w4 && !over_w4 &&
      !st_w4[WS_FAIL] && (st_w4[WS_REM_LSB+:LEN_W] != {LEN_W{1'b0}}) && !want_w4 &&
      !first_wait_w4;
  wire fetch_w4 = refill_w4 && alloc_ready;

  // The first lines of a held load go to the first-line pick, which finds
  // them a read ID later, so they start whatever the IDs and the abort mark.
  // A slot that still waits for a line of the tag's last walk holds them
  // back until that fill has passed. A load that cannot read any list line
  // is reported at once.
  wire other_w4 = ~fs_w4;
  wire [SLS_W-1:0] other_state_w4 = st_w4[WS_SLOTS_LSB+SL_W*other_w4+SL_STATE_LSB+:SLS_W];
  wire other_busy_w4 = busy_w4[other_w4] && !(is_fill_w4 && slot_w4 == other_w4);
  wire first_two_w4 = cand_nodata_w4 && !cand_chain_w4;
  wire first_can_w4 = (st_w4[WS_FSTATE_LSB+:FST_W] == FST_ACTIVE) && !st_w4[WS_FAIL] &&
      (st_w4[WS_REM_LSB+:LEN_W] != {LEN_W{1'b0}});
  wire first_start_w4 = valid_w4 && want_w4 && first_can_w4 && (fs_state_w4 == SLS_EMPTY) &&
      !fs_busy_w4 && (!first_two_w4 || ((other_state_w4 == SLS_EMPTY) && !other_busy_w4));
  wire first_none_w4 = valid_w4 && want_w4 && !first_can_w4;
  wire first_second_w4 = first_start_w4 && first_two_w4;
  wire [HALF_W-1:0] second_fa_hi_w4 = second_fa_carry_w4 ? cand_fa_hi_up_w4 :
      fa_line_w4[LINE_ADDR_W-1:HALF_W-LINE_SHIFT];

  reg [SL_W-1:0] new_sl_w4;
  reg [SL_W-1:0] second_sl_w4;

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
    new_sl_w4[SL_FIRST] = first_start_w4;
    if (fetch_w4 || first_start_w4) begin
      st_wr_data[WS_SLOTS_LSB+SL_W*fs_w4+:SL_W] = new_sl_w4;
      st_wr_data[WS_FS] = ~fs_w4;
      st_wr_data[WS_FL_LSB+:SGL_LEN_W] = cand_fl_w4;
      st_wr_data[WS_FSTATE_LSB+:FST_W] = cand_fstate_w4;
      if (!cand_chain_w4) begin
        st_wr_data[WS_FA_LSB+:ADDR_W] = {cand_fa_hi_w4, cand_fa_lo_w4};
      end
    end

    // the line after one that holds no descriptor
    second_sl_w4 = {SL_W{1'b0}};
    second_sl_w4[SL_STATE_LSB+:SLS_W] = SLS_PEND;
    second_sl_w4[SL_END_LSB+:IDX_W] = second_end_w4;
    second_sl_w4[SL_PTR] = second_ptr_w4;
    second_sl_w4[SL_PHASE] = new_sl_w4[SL_PHASE];
    second_sl_w4[SL_FIRST] = 1'b1;
    if (first_second_w4) begin
      st_wr_data[WS_SLOTS_LSB+SL_W*other_w4+:SL_W] = second_sl_w4;
      st_wr_data[WS_FS] = fs_w4;
      st_wr_data[WS_FL_LSB+:SGL_LEN_W] = second_fl_w4;
      st_wr_data[WS_FSTATE_LSB+:FST_W] = second_fstate_w4;
      if (!second_chain_w4) begin
        st_wr_data[WS_FA_LSB+:ADDR_W] = {second_fa_hi_w4, second_fa_lo_w4};
      end
    end
    if (first_start_w4 || first_none_w4) begin
      st_wr_data[WS_WANT] = 1'b0;
    end
  end

  assign st_wr_en    = valid_w4;

  assign alloc_valid = fetch_w4;
  assign alloc_tag   = tag_w4;
  assign alloc_slot  = fs_w4;
  assign alloc_line  = fa_line_w4;
  assign alloc_func  = st_w4[WS_FUNC_LSB+:FUNC_W];

  assign first_push_valid = first_start_w4;
  assign first_push_tag = tag_w4;
  assign first_push_slot = fs_w4;
  assign first_push_two = first_two_w4;
  assign first_push_line = fa_line_w4;
  assign first_push_func = st_w4[WS_FUNC_LSB+:FUNC_W];
  assign first_report_valid = first_none_w4 || (valid_w4 && report_w4);
  assign first_report_tag = tag_w4;

  assign refill_note = valid_w4;
  assign refill_refused = refill_w4 && !alloc_ready;
  assign retry_done = valid_w4 && (type_w4 == OP_RETRY);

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
      if (fetch_w4 || first_start_w4) begin
        busy_q[2*tag_w4+fs_w4] <= 1'b1;
      end
      if (first_second_w4) begin
        busy_q[2*tag_w4+other_w4] <= 1'b1;
      end
    end
  end

  // The walk is over once no transfer length is left or it has failed, and
  // when nd_rdma has finished the tag, which covers a Write that stopped
  // asking early. A load starts the tag afresh.
  wire load_w4 = (type_w4 == OP_LOAD);
  wire ended_w4 = (st_w4[WS_REM_LSB+:LEN_W] == {LEN_W{1'b0}}) || st_w4[WS_FAIL];

  // The end of a walk is written from a register after w4, which keeps the
  // decode of the tag off w4. The next operation of the tag reaches w1 two
  // cycles after w4 at the earliest, when the write has landed. A load clears
  // the bit from w1 instead, so that the bit of the last walk does not mask
  // a refill that the load sets pending at w4.
  reg over_write_q;
  reg over_set_q;
  reg [TAG_W-1:0] over_tag_q;
  integer over_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      over_write_q <= 1'b0;
    end else if (clear) begin
      over_write_q <= 1'b0;
    end else begin
      over_write_q <= valid_w4 && (ended_w4 || load_w4);
    end
  end

  always @(posedge clk) begin
    over_set_q <= ended_w4;
    over_tag_q <= tag_w4;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      over_q <= {NUM_TAGS{1'b0}};
    end else if (clear) begin
      over_q <= {NUM_TAGS{1'b0}};
    end else begin
      for (over_tag = 0; over_tag < NUM_TAGS; over_tag = over_tag + 1) begin
        if (fin_valid && fin_tag == over_tag[TAG_W-1:0]) begin
          over_q[over_tag] <= 1'b1;
        end else if (over_write_q && over_tag_q == over_tag[TAG_W-1:0]) begin
          over_q[over_tag] <= over_set_q;
        end else if (valid_w1 && type_w1 == OP_LOAD && tag_w1 == over_tag[TAG_W-1:0]) begin
          over_q[over_tag] <= 1'b0;
        end
      end
    end
  end

  assign walk_over = over_q;
  assign end_valid = valid_w4 && (ended_w4 || load_w4);
  assign end_tag   = tag_w4;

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
  assign res_func = st_w4[WS_FUNC_LSB+:FUNC_W];
  assign wake = valid_w4 && is_fill_w4;

  // where the walk stands, with this operation's own fetch in it
  assign ahead_res_valid = valid_w4 && (type_w4 == OP_AHEAD);
  assign ahead_res_list_addr = st_wr_data[WS_FA_LSB+:ADDR_W];
  assign ahead_res_list_len = st_wr_data[WS_FL_LSB+:SGL_LEN_W];
  assign ahead_res_list_last = st_wr_data[WS_FLAST];
  assign ahead_res_list_phase = st_wr_data[WS_FPHASE];
  // A walk that waits for its first lines is looked at again later, so its
  // stream starts only after the report, behind the lines the walk reads.
  wire ahead_first_wait = st_wr_data[WS_WANT] || st_wr_data[WS_SLOTS_LSB+SL_FIRST] ||
      st_wr_data[WS_SLOTS_LSB+SL_W+SL_FIRST];
  assign ahead_res_fetch_state = ahead_first_wait ? FST_WAIT : st_wr_data[WS_FSTATE_LSB+:FST_W];
  assign ahead_res_sgl = st_wr_data[WS_SGL];
  assign ahead_res_fail = st_wr_data[WS_FAIL];
  assign ahead_res_rem_zero = (st_wr_data[WS_REM_LSB+:LEN_W] == {LEN_W{1'b0}});
  assign ahead_res_abort = abort_w4 || over_w4;
  assign ahead_res_func = st_w4[WS_FUNC_LSB+:FUNC_W];

endmodule
