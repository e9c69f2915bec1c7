// PRP and SGL walker. Each tag keeps its data pointer and walk position in a
// state RAM and two 64-byte list lines in a line store, and one walk pipeline
// serves loads, the segment requests of both movers and arriving list lines.
// A line is fetched as soon as the tag's older line slot is free, so every
// walk has the next eight PRP entries or four SGL descriptors on chip, however
// many commands interleave. For the oldest SGL walks the list prefetch reads
// further ahead, across segments, into a small shared pool.

module nd_ptrwalk (
    clk,
    rst_n,
    ctl_clear,
    ctl_func_stop,
    tags_pwl_valid,
    tags_pwl_ready,
    tags_pwl_tag,
    tags_pwl_dptr,
    tags_pwl_sgl,
    tags_pwl_len,
    tags_pwl_hold,
    tags_pwl_func,
    ptrwalk_first_valid,
    ptrwalk_first_tag,
    regs_pwl_valid,
    regs_pwl_ready,
    regs_pwl_tag,
    regs_pwl_dptr,
    regs_pwl_sgl,
    regs_pwl_len,
    regs_pwl_func,
    tags_abort_vec,
    rdma_fin_valid,
    rdma_fin_tag,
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
    wdma_seg_req_valid,
    wdma_seg_req_ready,
    wdma_seg_req_tag,
    wdma_seg_req_max,
    wdma_seg_rsp_valid,
    wdma_seg_rsp_ready,
    wdma_seg_rsp_addr,
    wdma_seg_rsp_len,
    wdma_seg_rsp_last,
    wdma_seg_rsp_bucket,
    wdma_seg_rsp_err,
    wdma_seg_rsp_sc,
    wdma_seg_rsp_func,
    ptrwalk_arvalid,
    ptrwalk_arready,
    ptrwalk_arid,
    ptrwalk_araddr,
    ptrwalk_arlen,
    ptrwalk_aruser,
    ptrwalk_artag,
    ptrwalk_rvalid,
    rd_rid,
    rd_rdata,
    rd_rresp,
    rd_rlast,
    ptrwalk_idle,
    ptrwalk_func_busy
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_ptrwalk_defs.vh"

  localparam NUM_IDS = 32;
  localparam FIRST_IDS = 16;
  localparam FIRST_LATE = 10;
  localparam AHEAD_STREAMS = 4;
  localparam AHEAD_DEPTH = 8;
  localparam AHEAD_W = $clog2(AHEAD_STREAMS * AHEAD_DEPTH);
  localparam STAGES = 4;
  localparam LINE_AW = TAG_W + 2;
  localparam BANK_AW = TAG_W + 1;
  localparam RSP_W = FUNC_W + ADDR_W + SEG_W + 3 + SC_W;
  localparam LOAD_W = TAG_W + DPTR_W + 1 + LEN_W + FUNC_W;

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire [NUM_FUNC-1:0] ctl_func_stop;
  input wire tags_pwl_valid;
  output wire tags_pwl_ready;
  input wire [TAG_W-1:0] tags_pwl_tag;
  input wire [DPTR_W-1:0] tags_pwl_dptr;
  input wire tags_pwl_sgl;
  input wire [LEN_W-1:0] tags_pwl_len;
  input wire tags_pwl_hold;
  input wire [FUNC_W-1:0] tags_pwl_func;
  output wire ptrwalk_first_valid;
  output wire [TAG_W-1:0] ptrwalk_first_tag;
  input wire regs_pwl_valid;
  output wire regs_pwl_ready;
  input wire [TAG_W-1:0] regs_pwl_tag;
  input wire [DPTR_W-1:0] regs_pwl_dptr;
  input wire regs_pwl_sgl;
  input wire [LEN_W-1:0] regs_pwl_len;
  input wire [FUNC_W-1:0] regs_pwl_func;
  input wire [NUM_TAGS-1:0] tags_abort_vec;
  input wire rdma_fin_valid;
  input wire [TAG_W-1:0] rdma_fin_tag;
  input wire rdma_seg_req_valid;
  output wire rdma_seg_req_ready;
  input wire [TAG_W-1:0] rdma_seg_req_tag;
  input wire [SEG_W-1:0] rdma_seg_req_max;
  output wire rdma_seg_rsp_valid;
  input wire rdma_seg_rsp_ready;
  output wire [ADDR_W-1:0] rdma_seg_rsp_addr;
  output wire [SEG_W-1:0] rdma_seg_rsp_len;
  output wire rdma_seg_rsp_last;
  output wire rdma_seg_rsp_bucket;
  output wire rdma_seg_rsp_err;
  output wire [SC_W-1:0] rdma_seg_rsp_sc;
  input wire wdma_seg_req_valid;
  output wire wdma_seg_req_ready;
  input wire [TAG_W-1:0] wdma_seg_req_tag;
  input wire [SEG_W-1:0] wdma_seg_req_max;
  output wire wdma_seg_rsp_valid;
  input wire wdma_seg_rsp_ready;
  output wire [ADDR_W-1:0] wdma_seg_rsp_addr;
  output wire [SEG_W-1:0] wdma_seg_rsp_len;
  output wire wdma_seg_rsp_last;
  output wire wdma_seg_rsp_bucket;
  output wire wdma_seg_rsp_err;
  output wire [SC_W-1:0] wdma_seg_rsp_sc;
  output wire [FUNC_W-1:0] wdma_seg_rsp_func;
  output wire ptrwalk_arvalid;
  input wire ptrwalk_arready;
  output wire [AXI_ID_W-1:0] ptrwalk_arid;
  output wire [ADDR_W-1:0] ptrwalk_araddr;
  output wire [AXI_LEN_W-1:0] ptrwalk_arlen;
  output wire [AXI_USER_W-1:0] ptrwalk_aruser;
  output wire [TAG_W-1:0] ptrwalk_artag;
  input wire ptrwalk_rvalid;
  input wire [AXI_ID_W-1:0] rd_rid;
  input wire [DATA_W-1:0] rd_rdata;
  input wire [1:0] rd_rresp;
  input wire rd_rlast;
  output wire ptrwalk_idle;
  output wire [NUM_FUNC-1:0] ptrwalk_func_busy;

  // ports
  wire rdma_send_valid;
  wire rdma_send_take;
  wire [TAG_W-1:0] rdma_send_tag;
  wire [SEG_W-1:0] rdma_send_max;
  wire wdma_send_valid;
  wire wdma_send_take;
  wire [TAG_W-1:0] wdma_send_tag;
  wire [SEG_W-1:0] wdma_send_max;
  wire [RSP_W-1:0] rdma_rsp_data;
  wire [RSP_W-1:0] wdma_rsp_data;

  // pipeline
  wire [STAGES-1:0] busy_valid;
  wire [STAGES*TAG_W-1:0] busy_tags;
  wire res_valid;
  wire res_port;
  wire [ACT_W-1:0] res_action;
  wire [ADDR_W-1:0] res_addr;
  wire [SEG_W-1:0] res_len;
  wire res_last;
  wire res_bucket;
  wire res_err;
  wire [SC_W-1:0] res_sc;
  wire [FUNC_W-1:0] res_func;
  wire wake;
  wire line_rd_en;
  wire [BANK_AW-1:0] line_rd_even_addr;
  wire [BANK_AW-1:0] line_rd_odd_addr;
  wire [2*DATA_W-1:0] line_rd_data;

  // fetch
  wire alloc_valid;
  wire alloc_ready;
  wire [TAG_W-1:0] alloc_tag;
  wire alloc_slot;
  wire [LINE_ADDR_W-1:0] alloc_line;
  wire [FUNC_W-1:0] alloc_func;
  wire fill_valid;
  wire fill_take;
  wire [TAG_W-1:0] fill_tag;
  wire fill_slot;
  wire fill_err;
  wire line_wr_en;
  wire [LINE_AW-1:0] line_wr_addr;
  wire [DATA_W-1:0] line_wr_data;
  wire fetch_idle;
  wire alloc_hit;
  wire [$clog2(NUM_IDS)-1:0] alloc_id;
  wire [$clog2(NUM_IDS+1)-1:0] free_count;

  // refused refills
  wire refill_note;
  wire refill_refused;
  wire retry_done;
  wire retry_valid;
  wire retry_take;
  wire [TAG_W-1:0] retry_tag;
  wire refill_wait;
  wire first_ahead;

  // first lines of held loads
  wire first_push_valid;
  wire [TAG_W-1:0] first_push_tag;
  wire first_push_slot;
  wire first_push_two;
  wire [LINE_ADDR_W-1:0] first_push_line;
  wire [FUNC_W-1:0] first_push_func;
  wire first_report_valid;
  wire [TAG_W-1:0] first_report_tag;
  wire first_issue_valid;
  wire first_issue_take;
  wire [TAG_W-1:0] first_issue_tag;
  wire first_issue_slot;
  wire [LINE_ADDR_W-1:0] first_issue_line;
  wire [FUNC_W-1:0] first_issue_func;
  wire first_issue_pending;
  wire first_idle;

  // list prefetch
  wire ahead_req_valid;
  wire ahead_req_take;
  wire [TAG_W-1:0] ahead_req_tag;
  wire ahead_res_valid;
  wire [ADDR_W-1:0] ahead_res_list_addr;
  wire [SGL_LEN_W-1:0] ahead_res_list_len;
  wire ahead_res_list_last;
  wire ahead_res_list_phase;
  wire [FST_W-1:0] ahead_res_fetch_state;
  wire ahead_res_sgl;
  wire ahead_res_fail;
  wire ahead_res_rem_zero;
  wire ahead_res_abort;
  wire [FUNC_W-1:0] ahead_res_func;
  wire ahead_ar_valid;
  wire ahead_ar_take;
  wire [AHEAD_W-1:0] ahead_ar_index;
  wire [LINE_ADDR_W-1:0] ahead_ar_line;
  wire [FUNC_W-1:0] ahead_ar_func;
  wire [TAG_W-1:0] ahead_ar_tag;
  wire ahead_r_valid;
  wire [AHEAD_W-1:0] ahead_r_index;
  wire [DATA_W-1:0] ahead_r_data;
  wire ahead_r_err;
  wire ahead_r_last;
  wire ahead_port_free;
  wire copy_wr_en;
  wire [LINE_AW-1:0] copy_wr_addr;
  wire [DATA_W-1:0] copy_wr_data;
  wire copy_done;
  wire [$clog2(NUM_IDS)-1:0] copy_id;
  wire copy_err;
  wire ahead_idle;
  wire [AHEAD_STREAMS*AHEAD_DEPTH-1:0] ahead_gone;

  // walks that are over, and tags whose lines are no longer wanted
  wire [NUM_TAGS-1:0] walk_over;
  wire [NUM_TAGS-1:0] walk_gone = tags_abort_vec | walk_over;
  wire walk_end_valid;
  wire [TAG_W-1:0] walk_end_tag;

  wire [RSP_W-1:0] res_data = {res_func, res_addr, res_len, res_last, res_bucket, res_err, res_sc};

  // Loads pass a register slice first, so their ready does not depend on
  // the tag comparisons of the pick.
  wire tags_load_valid;
  wire tags_load_take;
  wire [TAG_W-1:0] tags_load_tag;
  wire [DPTR_W-1:0] tags_load_dptr;
  wire tags_load_sgl;
  wire [LEN_W-1:0] tags_load_len;
  wire tags_load_hold;
  wire [FUNC_W-1:0] tags_load_func;
  wire regs_load_valid;
  wire regs_load_take;
  wire [TAG_W-1:0] regs_load_tag;
  wire [DPTR_W-1:0] regs_load_dptr;
  wire regs_load_sgl;
  wire [LEN_W-1:0] regs_load_len;
  wire [FUNC_W-1:0] regs_load_func;

  nd_skid #(
      .WIDTH(LOAD_W + 1)
  ) u_tags_load (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(tags_pwl_valid),
      .in_ready(tags_pwl_ready),
      .in_data({
        tags_pwl_func, tags_pwl_tag, tags_pwl_dptr, tags_pwl_sgl, tags_pwl_len, tags_pwl_hold
      }),
      .out_valid(tags_load_valid),
      .out_ready(tags_load_take),
      .out_data({
        tags_load_func, tags_load_tag, tags_load_dptr, tags_load_sgl, tags_load_len, tags_load_hold
      })
  );

  nd_skid #(
      .WIDTH(LOAD_W)
  ) u_regs_load (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (regs_pwl_valid),
      .in_ready (regs_pwl_ready),
      .in_data  ({regs_pwl_func, regs_pwl_tag, regs_pwl_dptr, regs_pwl_sgl, regs_pwl_len}),
      .out_valid(regs_load_valid),
      .out_ready(regs_load_take),
      .out_data ({regs_load_func, regs_load_tag, regs_load_dptr, regs_load_sgl, regs_load_len})
  );

  nd_ptrwalk_port #(
      .NUM_TAGS(NUM_TAGS)
  ) u_rdma_port (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctl_clear),
      .req_valid (rdma_seg_req_valid),
      .req_ready (rdma_seg_req_ready),
      .req_tag   (rdma_seg_req_tag),
      .req_max   (rdma_seg_req_max),
      .send_valid(rdma_send_valid),
      .send_take (rdma_send_take),
      .send_tag  (rdma_send_tag),
      .send_max  (rdma_send_max),
      .res_valid (res_valid && res_port == PORT_RDMA),
      .res_action(res_action),
      .res_data  (res_data),
      .wake      (wake),
      .rsp_valid (rdma_seg_rsp_valid),
      .rsp_ready (rdma_seg_rsp_ready),
      .rsp_data  (rdma_rsp_data)
  );

  nd_ptrwalk_port #(
      .NUM_TAGS(NUM_TAGS)
  ) u_wdma_port (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (ctl_clear),
      .req_valid (wdma_seg_req_valid),
      .req_ready (wdma_seg_req_ready),
      .req_tag   (wdma_seg_req_tag),
      .req_max   (wdma_seg_req_max),
      .send_valid(wdma_send_valid),
      .send_take (wdma_send_take),
      .send_tag  (wdma_send_tag),
      .send_max  (wdma_send_max),
      .res_valid (res_valid && res_port == PORT_WDMA),
      .res_action(res_action),
      .res_data  (res_data),
      .wake      (wake),
      .rsp_valid (wdma_seg_rsp_valid),
      .rsp_ready (wdma_seg_rsp_ready),
      .rsp_data  (wdma_rsp_data)
  );

  // nd_rdma takes the function of its job, so its answers leave it out.
  wire [FUNC_W-1:0] rdma_rsp_func_unused;

  assign {rdma_rsp_func_unused, rdma_seg_rsp_addr, rdma_seg_rsp_len, rdma_seg_rsp_last, rdma_seg_rsp_bucket,
          rdma_seg_rsp_err, rdma_seg_rsp_sc} = rdma_rsp_data;
  assign {wdma_seg_rsp_func, wdma_seg_rsp_addr, wdma_seg_rsp_len, wdma_seg_rsp_last, wdma_seg_rsp_bucket,
          wdma_seg_rsp_err, wdma_seg_rsp_sc} = wdma_rsp_data;

  // ---------------------------------------------------------------------
  // w0: pick one operation whose tag is not in the pipeline

  function tag_in_pipe;
    input [TAG_W-1:0] tag;
    input [STAGES-1:0] valid;
    input [STAGES*TAG_W-1:0] tags;
    integer stage;
    begin
      tag_in_pipe = 1'b0;
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        if (valid[stage] && tags[stage*TAG_W+:TAG_W] == tag) begin
          tag_in_pipe = 1'b1;
        end
      end
    end
  endfunction

  wire open_w0 = !ctl_clear;
  wire fill_ok_w0 = open_w0 && fill_valid && !tag_in_pipe(fill_tag, busy_valid, busy_tags);
  wire tags_ok_w0 = open_w0 && tags_load_valid && !tag_in_pipe(
      tags_load_tag, busy_valid, busy_tags
  );
  wire regs_ok_w0 = open_w0 && regs_load_valid && !tag_in_pipe(
      regs_load_tag, busy_valid, busy_tags
  );

  // A request must never overtake the load of its tag. Loads win over
  // requests, and a load whose tag is in the pipeline holds back requests of
  // that tag as well. Only a load in the second entry of a full slice could
  // be passed, so requests wait while a slice is full.
  wire load_hold = (tags_load_valid && !tags_pwl_ready) || (regs_load_valid && !regs_pwl_ready);
  wire rdma_ok_w0 = open_w0 && rdma_send_valid && !load_hold && !tag_in_pipe(
      rdma_send_tag, busy_valid, busy_tags
  );
  wire wdma_ok_w0 = open_w0 && wdma_send_valid && !load_hold && !tag_in_pipe(
      wdma_send_tag, busy_valid, busy_tags
  );
  wire ahead_ok_w0 = open_w0 && ahead_req_valid && !load_hold && !tag_in_pipe(
      ahead_req_tag, busy_valid, busy_tags
  );
  wire retry_ok_w0 = open_w0 && retry_valid && !load_hold && !tag_in_pipe(
      retry_tag, busy_valid, busy_tags
  );

  // Fills go first because they free read IDs, then loads, which dispatch
  // sends at most every other cycle, then the two ports, the prefetch's look
  // and a refill retry.
  wire load_w0 = tags_ok_w0 || regs_ok_w0;

  assign fill_take = fill_ok_w0;
  assign tags_load_take = tags_ok_w0 && !fill_ok_w0;
  assign regs_load_take = regs_ok_w0 && !fill_ok_w0 && !tags_ok_w0;
  assign rdma_send_take = rdma_ok_w0 && !fill_ok_w0 && !load_w0;
  assign wdma_send_take = wdma_ok_w0 && !fill_ok_w0 && !load_w0 && !rdma_ok_w0;
  assign ahead_req_take = ahead_ok_w0 && !fill_ok_w0 && !load_w0 && !rdma_ok_w0 && !wdma_ok_w0;
  assign retry_take = retry_ok_w0 && !fill_ok_w0 && !load_w0 && !rdma_ok_w0 && !wdma_ok_w0 &&
      !ahead_ok_w0;

  wire seg_w0 = rdma_ok_w0 || wdma_ok_w0;
  wire op_valid_w0 = fill_ok_w0 || load_w0 || seg_w0 || ahead_ok_w0 || retry_ok_w0;
  wire [OP_W-1:0] op_type_w0 = fill_ok_w0 ? OP_FILL : load_w0 ? OP_LOAD : seg_w0 ? OP_SEG :
      ahead_ok_w0 ? OP_AHEAD : OP_RETRY;
  wire [TAG_W-1:0] op_tag_w0 = fill_ok_w0 ? fill_tag : tags_ok_w0 ? tags_load_tag :
      regs_ok_w0 ? regs_load_tag : rdma_ok_w0 ? rdma_send_tag : wdma_ok_w0 ? wdma_send_tag :
      ahead_ok_w0 ? ahead_req_tag : retry_tag;
  wire op_port_w0 = rdma_ok_w0 ? PORT_RDMA : PORT_WDMA;
  wire [SEG_W-1:0] op_max_w0 = rdma_ok_w0 ? rdma_send_max : wdma_send_max;
  wire [DPTR_W-1:0] op_dptr_w0 = tags_ok_w0 ? tags_load_dptr : regs_load_dptr;
  wire op_sgl_w0 = tags_ok_w0 ? tags_load_sgl : regs_load_sgl;
  wire [LEN_W-1:0] op_len_w0 = tags_ok_w0 ? tags_load_len : regs_load_len;
  wire op_hold_w0 = tags_ok_w0 && tags_load_hold;
  wire [FUNC_W-1:0] op_func_w0 = tags_ok_w0 ? tags_load_func : regs_load_func;

  nd_ptrwalk_pipe #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_FUNC(NUM_FUNC)
  ) u_pipe (
      .clk                  (clk),
      .rst_n                (rst_n),
      .clear                (ctl_clear),
      .op_valid_w0          (op_valid_w0),
      .op_type_w0           (op_type_w0),
      .op_tag_w0            (op_tag_w0),
      .op_port_w0           (op_port_w0),
      .op_max_w0            (op_max_w0),
      .op_slot_w0           (fill_slot),
      .op_err_w0            (fill_err),
      .op_dptr_w0           (op_dptr_w0),
      .op_sgl_w0            (op_sgl_w0),
      .op_len_w0            (op_len_w0),
      .op_hold_w0           (op_hold_w0),
      .op_func_w0           (op_func_w0),
      .busy_valid           (busy_valid),
      .busy_tags            (busy_tags),
      .abort_vec            (tags_abort_vec),
      .ctl_func_stop        (ctl_func_stop),
      .line_rd_en           (line_rd_en),
      .line_rd_even_addr    (line_rd_even_addr),
      .line_rd_odd_addr     (line_rd_odd_addr),
      .line_rd_data         (line_rd_data),
      .res_valid            (res_valid),
      .res_port             (res_port),
      .res_action           (res_action),
      .res_addr             (res_addr),
      .res_len              (res_len),
      .res_last             (res_last),
      .res_bucket           (res_bucket),
      .res_err              (res_err),
      .res_sc               (res_sc),
      .res_func             (res_func),
      .wake                 (wake),
      .alloc_valid          (alloc_valid),
      .alloc_ready          (alloc_ready),
      .alloc_tag            (alloc_tag),
      .alloc_slot           (alloc_slot),
      .alloc_line           (alloc_line),
      .alloc_func           (alloc_func),
      .first_push_valid     (first_push_valid),
      .first_push_tag       (first_push_tag),
      .first_push_slot      (first_push_slot),
      .first_push_two       (first_push_two),
      .first_push_line      (first_push_line),
      .first_push_func      (first_push_func),
      .first_report_valid   (first_report_valid),
      .first_report_tag     (first_report_tag),
      .refill_note          (refill_note),
      .refill_refused       (refill_refused),
      .retry_done           (retry_done),
      .ahead_res_valid      (ahead_res_valid),
      .ahead_res_list_addr  (ahead_res_list_addr),
      .ahead_res_list_len   (ahead_res_list_len),
      .ahead_res_list_last  (ahead_res_list_last),
      .ahead_res_list_phase (ahead_res_list_phase),
      .ahead_res_fetch_state(ahead_res_fetch_state),
      .ahead_res_sgl        (ahead_res_sgl),
      .ahead_res_fail       (ahead_res_fail),
      .ahead_res_rem_zero   (ahead_res_rem_zero),
      .ahead_res_abort      (ahead_res_abort),
      .ahead_res_func       (ahead_res_func),
      .fin_valid            (rdma_fin_valid),
      .fin_tag              (rdma_fin_tag),
      .walk_over            (walk_over),
      .end_valid            (walk_end_valid),
      .end_tag              (walk_end_tag)
  );

  // Two 64-byte lines per tag, the even and odd 32-byte words of every line
  // in a bank of their own. A read takes a word from each bank, so a
  // descriptor at any qword of a line, or across two lines, is read at once.
  nd_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(2 * NUM_TAGS)
  ) u_lines_even (
      .clk    (clk),
      .wr_en  (line_wr_en && !line_wr_addr[0]),
      .wr_addr(line_wr_addr[LINE_AW-1:1]),
      .wr_data(line_wr_data),
      .wr_mask({DATA_W{1'b1}}),
      .rd_en  (line_rd_en),
      .rd_addr(line_rd_even_addr),
      .rd_data(line_rd_data[0+:DATA_W])
  );

  nd_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(2 * NUM_TAGS)
  ) u_lines_odd (
      .clk    (clk),
      .wr_en  (line_wr_en && line_wr_addr[0]),
      .wr_addr(line_wr_addr[LINE_AW-1:1]),
      .wr_data(line_wr_data),
      .wr_mask({DATA_W{1'b1}}),
      .rd_en  (line_rd_en),
      .rd_addr(line_rd_odd_addr),
      .rd_data(line_rd_data[DATA_W+:DATA_W])
  );

  nd_ptrwalk_fetch #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_IDS(NUM_IDS),
      .AHEAD_W(AHEAD_W),
      .FIRST_IDS(FIRST_IDS),
      .FIRST_LATE(FIRST_LATE),
      .NUM_FUNC(NUM_FUNC)
  ) u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (ctl_clear),
      .ctl_func_stop  (ctl_func_stop),
      .func_busy      (ptrwalk_func_busy),
      .end_valid      (walk_end_valid),
      .end_tag        (walk_end_tag),
      .fin_valid      (rdma_fin_valid),
      .fin_tag        (rdma_fin_tag),
      .alloc_valid    (alloc_valid),
      .alloc_ready    (alloc_ready),
      .alloc_tag      (alloc_tag),
      .alloc_slot     (alloc_slot),
      .alloc_line     (alloc_line),
      .alloc_func     (alloc_func),
      .alloc_hit      (alloc_hit),
      .alloc_id       (alloc_id),
      .first_valid    (first_issue_valid),
      .first_take     (first_issue_take),
      .first_tag      (first_issue_tag),
      .first_slot     (first_issue_slot),
      .first_line     (first_issue_line),
      .first_func     (first_issue_func),
      .first_pending  (first_issue_pending),
      .first_hold     (refill_wait),
      .first_ahead    (first_ahead),
      .free_count     (free_count),
      .ahead_ar_valid (ahead_ar_valid),
      .ahead_ar_take  (ahead_ar_take),
      .ahead_ar_index (ahead_ar_index),
      .ahead_ar_line  (ahead_ar_line),
      .ahead_ar_func  (ahead_ar_func),
      .ahead_ar_tag   (ahead_ar_tag),
      .ahead_r_valid  (ahead_r_valid),
      .ahead_r_index  (ahead_r_index),
      .ahead_r_data   (ahead_r_data),
      .ahead_r_err    (ahead_r_err),
      .ahead_r_last   (ahead_r_last),
      .ahead_port_free(ahead_port_free),
      .ahead_gone     (ahead_gone),
      .copy_wr_en     (copy_wr_en),
      .copy_wr_addr   (copy_wr_addr),
      .copy_wr_data   (copy_wr_data),
      .copy_done      (copy_done),
      .copy_id        (copy_id),
      .copy_err       (copy_err),
      .fill_valid     (fill_valid),
      .fill_take      (fill_take),
      .fill_tag       (fill_tag),
      .fill_slot      (fill_slot),
      .fill_err       (fill_err),
      .ptrwalk_arvalid(ptrwalk_arvalid),
      .ptrwalk_arready(ptrwalk_arready),
      .ptrwalk_arid   (ptrwalk_arid),
      .ptrwalk_araddr (ptrwalk_araddr),
      .ptrwalk_arlen  (ptrwalk_arlen),
      .ptrwalk_aruser (ptrwalk_aruser),
      .ptrwalk_artag  (ptrwalk_artag),
      .ptrwalk_rvalid (ptrwalk_rvalid),
      .rd_rid         (rd_rid),
      .rd_rdata       (rd_rdata),
      .rd_rresp       (rd_rresp),
      .rd_rlast       (rd_rlast),
      .line_wr_en     (line_wr_en),
      .line_wr_addr   (line_wr_addr),
      .line_wr_data   (line_wr_data),
      .fetch_idle     (fetch_idle)
  );

  nd_ptrwalk_ahead #(
      .NUM_TAGS(NUM_TAGS),
      .NUM_IDS (NUM_IDS),
      .STREAMS (AHEAD_STREAMS),
      .DEPTH   (AHEAD_DEPTH),
      .NUM_FUNC(NUM_FUNC)
  ) u_ahead (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (ctl_clear),
      .load_valid     (tags_load_take || regs_load_take),
      .load_tag       (tags_load_take ? tags_load_tag : regs_load_tag),
      .load_sgl       (tags_load_take && tags_load_sgl),
      .gone_vec       (walk_gone),
      .end_valid      (walk_end_valid),
      .end_tag        (walk_end_tag),
      .fin_valid      (rdma_fin_valid),
      .fin_tag        (rdma_fin_tag),
      .ctl_func_stop  (ctl_func_stop),
      .req_valid      (ahead_req_valid),
      .req_take       (ahead_req_take),
      .req_tag        (ahead_req_tag),
      .res_valid      (ahead_res_valid),
      .res_list_addr  (ahead_res_list_addr),
      .res_list_len   (ahead_res_list_len),
      .res_list_last  (ahead_res_list_last),
      .res_list_phase (ahead_res_list_phase),
      .res_fetch_state(ahead_res_fetch_state),
      .res_sgl        (ahead_res_sgl),
      .res_fail       (ahead_res_fail),
      .res_rem_zero   (ahead_res_rem_zero),
      .res_abort      (ahead_res_abort),
      .res_func       (ahead_res_func),
      .alloc_valid    (alloc_valid),
      .alloc_tag      (alloc_tag),
      .alloc_slot     (alloc_slot),
      .alloc_line     (alloc_line),
      .alloc_id       (alloc_id),
      .alloc_hit      (alloc_hit),
      .ar_valid       (ahead_ar_valid),
      .ar_take        (ahead_ar_take),
      .ar_index       (ahead_ar_index),
      .ar_line        (ahead_ar_line),
      .ar_func        (ahead_ar_func),
      .ar_tag         (ahead_ar_tag),
      .r_valid        (ahead_r_valid),
      .r_index        (ahead_r_index),
      .r_data         (ahead_r_data),
      .r_err          (ahead_r_err),
      .r_last         (ahead_r_last),
      .port_free      (ahead_port_free),
      .copy_wr_en     (copy_wr_en),
      .copy_wr_addr   (copy_wr_addr),
      .copy_wr_data   (copy_wr_data),
      .copy_done      (copy_done),
      .copy_id        (copy_id),
      .copy_err       (copy_err),
      .ent_gone       (ahead_gone),
      .ahead_idle     (ahead_idle)
  );

  nd_ptrwalk_first #(
      .NUM_TAGS(NUM_TAGS)
  ) u_first (
      .clk                (clk),
      .rst_n              (rst_n),
      .clear              (ctl_clear),
      .push_valid         (first_push_valid),
      .push_tag           (first_push_tag),
      .push_slot          (first_push_slot),
      .push_two           (first_push_two),
      .push_line          (first_push_line),
      .push_func          (first_push_func),
      .report_valid       (first_report_valid),
      .report_tag         (first_report_tag),
      .issue_valid        (first_issue_valid),
      .issue_take         (first_issue_take),
      .issue_tag          (first_issue_tag),
      .issue_slot         (first_issue_slot),
      .issue_line         (first_issue_line),
      .issue_func         (first_issue_func),
      .issue_pending      (first_issue_pending),
      .ptrwalk_first_valid(ptrwalk_first_valid),
      .ptrwalk_first_tag  (ptrwalk_first_tag),
      .first_idle         (first_idle)
  );

  nd_ptrwalk_refill #(
      .NUM_TAGS(NUM_TAGS),
      .COUNT_W ($clog2(NUM_IDS + 1))
  ) u_refill (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (ctl_clear),
      .gone_vec    (walk_gone),
      .note_valid  (refill_note),
      .note_tag    (alloc_tag),
      .note_refused(refill_refused),
      .note_retry  (retry_done),
      .free_count  (free_count),
      .first_ahead (first_ahead),
      .retry_valid (retry_valid),
      .retry_take  (retry_take),
      .retry_tag   (retry_tag),
      .refill_wait (refill_wait)
  );

  assign ptrwalk_idle = fetch_idle && ahead_idle && first_idle && !refill_wait;

endmodule
