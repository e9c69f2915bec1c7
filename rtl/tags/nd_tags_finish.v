// J1 of the completion join. Flop vectors hold what each tag still waits for,
// so a tag finishes in the cycle its last awaited event leaves J0 and can take
// the table read at once, unless a transfer error of the tag is written into
// the table in that cycle. Tags that do not take it wait in the pending vector
// for the round-robin pick. A tag that finishes while its list read waits on
// the host port goes to the list wait register instead, and takes the read
// once the host has accepted that list read, marked due, and late once it has
// lost two cycles at the read port. The error and abort flags of every read
// candidate are looked up here for nd_tags_record.

module nd_tags_finish (
    clk,
    rst_n,
    ctl_clear,
    new_valid,
    new_tag,
    new_mb,
    new_be,
    new_mover,
    new_mark,
    new_mark_del,
    ev_abort_all,
    ev_be_valid,
    ev_be_tag,
    ev_be_hot,
    ev_post_valid,
    ev_post_tag,
    ev_post_hot,
    ev_xfer_valid,
    ev_xfer_tag,
    ev_xfer_d2h,
    ev_rdma_valid,
    ev_rdma_tag,
    ev_rdma_fw,
    ev_rdma_err,
    ev_rdma_hot,
    ev_wdma_valid,
    ev_wdma_tag,
    ev_wdma_fw,
    ev_wdma_err,
    ev_wdma_hot,
    ev_list_valid,
    ev_list_tag,
    mark_valid,
    mark_tag,
    mark_del,
    free_valid,
    free_tag,
    pick_take,
    fast_take,
    requeue_valid,
    requeue_tag,
    new_write,
    rdma_err_write,
    wdma_err_write,
    fast_found,
    fast_tag,
    fast_data,
    fast_late,
    pick_found,
    pick_tag,
    pick_late,
    code_pick,
    code_fast,
    tags_abort_vec,
    active_vec,
    live_any,
    hw_busy
);

  parameter NUM_IOQ = 128;
  parameter NUM_TAGS = 1024;
  parameter NUM_RD = 48;
  parameter NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"

  // Record flags: an error with its source, else an abort with its kind.
  // CODE_SEL is the nd_wdma source for an error and the abort mark otherwise.
  localparam CODE_W = 3;
  localparam CODE_ERR = 2;
  localparam CODE_SEL = 1;
  localparam CODE_DEL = 0;

  localparam [NUM_TAGS-1:0] TAG_NONE = {NUM_TAGS{1'b0}};

  // groups of the pending pick, as in nd_group_pick
  localparam PICK_GROUP = (NUM_TAGS > 32) ? 32 : NUM_TAGS;
  localparam PICK_BIT_W = $clog2(PICK_GROUP);

  input wire clk;
  input wire rst_n;
  input wire ctl_clear;
  input wire new_valid;
  input wire [TAG_W-1:0] new_tag;
  input wire new_mb;
  input wire new_be;
  input wire new_mover;
  input wire new_mark;
  input wire new_mark_del;
  input wire ev_abort_all;
  input wire ev_be_valid;
  input wire [TAG_W-1:0] ev_be_tag;
  input wire [NUM_TAGS-1:0] ev_be_hot;
  input wire ev_post_valid;
  input wire [TAG_W-1:0] ev_post_tag;
  input wire [NUM_TAGS-1:0] ev_post_hot;
  input wire ev_xfer_valid;
  input wire [TAG_W-1:0] ev_xfer_tag;
  input wire ev_xfer_d2h;
  input wire ev_rdma_valid;
  input wire [TAG_W-1:0] ev_rdma_tag;
  input wire ev_rdma_fw;
  input wire ev_rdma_err;
  input wire [NUM_TAGS-1:0] ev_rdma_hot;
  input wire ev_wdma_valid;
  input wire [TAG_W-1:0] ev_wdma_tag;
  input wire ev_wdma_fw;
  input wire ev_wdma_err;
  input wire [NUM_TAGS-1:0] ev_wdma_hot;
  input wire ev_list_valid;
  input wire [TAG_W-1:0] ev_list_tag;
  input wire mark_valid;
  input wire [TAG_W-1:0] mark_tag;
  input wire mark_del;
  input wire free_valid;
  input wire [TAG_W-1:0] free_tag;
  input wire pick_take;
  input wire fast_take;
  input wire requeue_valid;
  input wire [TAG_W-1:0] requeue_tag;
  output wire new_write;
  output wire rdma_err_write;
  output wire wdma_err_write;
  output wire fast_found;
  output wire [TAG_W-1:0] fast_tag;
  output wire fast_data;
  output wire fast_late;
  output wire pick_found;
  output wire [TAG_W-1:0] pick_tag;
  output wire pick_late;
  output wire [CODE_W-1:0] code_pick;
  output wire [CODE_W-1:0] code_fast;
  output wire [NUM_TAGS-1:0] tags_abort_vec;
  output wire [NUM_TAGS-1:0] active_vec;
  output wire live_any;
  output wire hw_busy;

  // one-hot decode of a tag, as a plain decoder rather than a shifter
  function [NUM_TAGS-1:0] tag_dec;
    input en;
    input [TAG_W-1:0] tag;
    integer index;
    begin
      for (index = 0; index < NUM_TAGS; index = index + 1) begin
        tag_dec[index] = en && (tag == index[TAG_W-1:0]);
      end
    end
  endfunction

  function hot_bit;
    input [NUM_TAGS-1:0] vec;
    input [NUM_TAGS-1:0] hot;
    begin
      hot_bit = |(vec & hot);
    end
  endfunction

  // The group part of the tag is a flop in nd_group_pick and the bit comes
  // late from its search, so the group is selected first and the bit as a
  // one-hot.
  function pick_bit;
    input [NUM_TAGS-1:0] vec;
    input [TAG_W-1:0] tag;
    input [PICK_GROUP-1:0] onehot;
    reg [31:0] wide_tag;
    reg [PICK_GROUP-1:0] slice;
    begin
      wide_tag = {{(32 - TAG_W) {1'b0}}, tag};
      slice = vec[(wide_tag>>PICK_BIT_W)*PICK_GROUP+:PICK_GROUP];
      pick_bit = |(slice & onehot);
    end
  endfunction

  // flags after the events of this cycle, for a tag that finishes now
  function [CODE_W-1:0] code_after;
    input [CODE_W-1:0] code;
    input err_rdma;
    input err_wdma;
    input abort;
    input abort_del;
    begin
      if (code[CODE_ERR]) begin
        code_after = code;
      end else if (err_rdma || err_wdma) begin
        code_after = {1'b1, err_wdma && !err_rdma, 1'b0};
      end else if (code[CODE_SEL]) begin
        code_after = code;
      end else if (abort) begin
        code_after = {1'b0, 1'b1, abort_del};
      end else begin
        code_after = code;
      end
    end
  endfunction

  // per-tag state
  reg [NUM_TAGS-1:0] tags_join_live_q;
  reg [NUM_TAGS-1:0] tags_join_wait_be_q;
  reg [NUM_TAGS-1:0] tags_join_wait_mover_q;
  reg [NUM_TAGS-1:0] tags_join_wait_post_q;
  reg [NUM_TAGS-1:0] tags_join_xfer_h2d_q;
  reg [NUM_TAGS-1:0] tags_join_xfer_d2h_q;
  reg [NUM_TAGS-1:0] tags_join_abort_q;
  reg [NUM_TAGS-1:0] tags_join_abort_del_q;
  reg [NUM_TAGS-1:0] tags_join_err_q;
  reg [NUM_TAGS-1:0] tags_join_err_wdma_q;
  reg [NUM_TAGS-1:0] tags_join_pend_q;

  // Any live tag, and any live tag not held by firmware, reduced from the
  // next state. The reduction spans the whole vector, so it ends in a flop
  // rather than at the idle ports.
  reg tags_live_any_q;
  reg tags_hw_live_q;

  // event strobes
  wire tags_new_grant = !(ev_rdma_valid && ev_rdma_err);
  wire tags_post_fire = ev_post_valid;
  wire tags_new_write = new_valid && tags_new_grant;
  wire tags_rdma_err_write = ev_rdma_valid && ev_rdma_err && !tags_join_err_q[ev_rdma_tag];
  wire tags_wdma_err_write = ev_wdma_valid && ev_wdma_err && !tags_join_err_q[ev_wdma_tag];

  wire tags_rdma_hw = ev_rdma_valid && !ev_rdma_fw;
  wire tags_rdma_fw = ev_rdma_valid && ev_rdma_fw;
  wire tags_wdma_hw = ev_wdma_valid && !ev_wdma_fw;
  wire tags_wdma_fw = ev_wdma_valid && ev_wdma_fw;

  wire [NUM_TAGS-1:0] tags_new_dec = tag_dec(tags_new_write, new_tag);
  wire [NUM_TAGS-1:0] tags_be_dec = ev_be_hot & {NUM_TAGS{ev_be_valid}};
  wire [NUM_TAGS-1:0] tags_post_dec = ev_post_hot & {NUM_TAGS{tags_post_fire}};
  wire [NUM_TAGS-1:0] tags_rdma_dec = ev_rdma_hot & {NUM_TAGS{tags_rdma_hw}};
  wire [NUM_TAGS-1:0] tags_rdma_fw_dec = ev_rdma_hot & {NUM_TAGS{tags_rdma_fw}};
  wire [NUM_TAGS-1:0] tags_wdma_dec = ev_wdma_hot & {NUM_TAGS{tags_wdma_hw}};
  wire [NUM_TAGS-1:0] tags_wdma_fw_dec = ev_wdma_hot & {NUM_TAGS{tags_wdma_fw}};
  wire [NUM_TAGS-1:0] tags_xfer_h2d_dec = tag_dec(ev_xfer_valid && !ev_xfer_d2h, ev_xfer_tag);
  wire [NUM_TAGS-1:0] tags_xfer_d2h_dec = tag_dec(ev_xfer_valid && ev_xfer_d2h, ev_xfer_tag);
  wire [NUM_TAGS-1:0] tags_rdma_err_dec = ev_rdma_hot & {NUM_TAGS{ev_rdma_valid && ev_rdma_err}};
  wire [NUM_TAGS-1:0] tags_wdma_err_dec = ev_wdma_hot & {NUM_TAGS{ev_wdma_valid && ev_wdma_err}};
  wire [NUM_TAGS-1:0] tags_mark_dec = tag_dec(mark_valid, mark_tag);
  wire [NUM_TAGS-1:0] tags_keep = ~tag_dec(free_valid, free_tag);

  // join, with the free mask applied last, to keep it off the finish path
  wire [NUM_TAGS-1:0] tags_wait_be_left = tags_join_wait_be_q & ~tags_be_dec;
  wire [NUM_TAGS-1:0] tags_wait_mover_left = tags_join_wait_mover_q & ~tags_rdma_dec &
      ~tags_wdma_dec;
  wire [NUM_TAGS-1:0] tags_wait_post_left = tags_join_wait_post_q & ~tags_post_dec;
  wire [NUM_TAGS-1:0] tags_wait_be_set = tags_wait_be_left | (tags_new_dec & {NUM_TAGS{new_be}});
  wire [NUM_TAGS-1:0] tags_wait_mover_set = tags_wait_mover_left |
      (tags_new_dec & {NUM_TAGS{new_mover}});
  wire [NUM_TAGS-1:0] tags_wait_post_set = tags_wait_post_left |
      (tags_new_dec & {NUM_TAGS{new_mb}});
  wire [NUM_TAGS-1:0] tags_xfer_h2d_set = (tags_join_xfer_h2d_q & ~tags_rdma_fw_dec) |
      tags_xfer_h2d_dec;
  wire [NUM_TAGS-1:0] tags_xfer_d2h_set = (tags_join_xfer_d2h_q & ~tags_wdma_fw_dec) |
      tags_xfer_d2h_dec;
  wire [NUM_TAGS-1:0] tags_wait_be_next = tags_wait_be_set & tags_keep;
  wire [NUM_TAGS-1:0] tags_wait_mover_next = tags_wait_mover_set & tags_keep;
  wire [NUM_TAGS-1:0] tags_wait_post_next = tags_wait_post_set & tags_keep;
  wire [NUM_TAGS-1:0] tags_xfer_h2d_next = tags_xfer_h2d_set & tags_keep;
  wire [NUM_TAGS-1:0] tags_xfer_d2h_next = tags_xfer_d2h_set & tags_keep;
  wire [NUM_TAGS-1:0] tags_live_next = (tags_join_live_q | tags_new_dec) & tags_keep;
  wire [NUM_TAGS-1:0] tags_waiting = tags_join_wait_be_q | tags_join_wait_mover_q |
      tags_join_wait_post_q | tags_join_xfer_h2d_q | tags_join_xfer_d2h_q;
  wire [NUM_TAGS-1:0] tags_active = tags_join_live_q & tags_waiting;
  // A new entry always takes a tag that is not live, so its wait bits never
  // meet an active tag and stay out of the finish.
  wire [NUM_TAGS-1:0] tags_waiting_left = tags_wait_be_left | tags_wait_mover_left |
      tags_wait_post_left | tags_xfer_h2d_set | tags_xfer_d2h_set;
  wire [NUM_TAGS-1:0] tags_finish_set = tags_active & ~tags_waiting_left;
  wire [NUM_TAGS-1:0] tags_finish = tags_finish_set & tags_keep;

  // error and abort marks
  wire [NUM_TAGS-1:0] tags_err_set = (tags_rdma_err_dec | tags_wdma_err_dec) & tags_active & ~tags_join_err_q;
  wire [NUM_TAGS-1:0] tags_err_next = (tags_join_err_q | tags_err_set) & tags_keep;
  wire [NUM_TAGS-1:0] tags_err_wdma_next = ((tags_join_err_q & tags_join_err_wdma_q) |
      (tags_err_set & tags_wdma_err_dec & ~tags_rdma_err_dec)) & tags_keep;
  wire [NUM_TAGS-1:0] tags_abort_all_set = {NUM_TAGS{ev_abort_all}} & tags_active;
  wire [NUM_TAGS-1:0] tags_abort_scan_set = tags_mark_dec & tags_active;
  wire [NUM_TAGS-1:0] tags_abort_new_set = tags_new_dec & {NUM_TAGS{new_mark}};
  wire [NUM_TAGS-1:0] tags_abort_del_set = tags_abort_all_set |
      (tags_abort_scan_set & {NUM_TAGS{mark_del}}) |
      (tags_abort_new_set & {NUM_TAGS{new_mark_del}});
  wire [NUM_TAGS-1:0] tags_abort_next = (tags_join_abort_q | tags_abort_all_set |
      tags_abort_scan_set | tags_abort_new_set) & tags_keep;
  wire [NUM_TAGS-1:0] tags_abort_del_next = ((tags_join_abort_q & tags_join_abort_del_q) |
      (~tags_join_abort_q & tags_abort_del_set)) & tags_keep;

  // Finishing event that can take the read port at once. The table has no
  // write bypass. A done or post lands in the table in the cycle it reaches
  // the port, a cycle ahead of this one, but a transfer error is written here,
  // so a tag with an error event in this cycle waits for the pending pick. A
  // tag freed in this cycle is compared by number rather than by its decode.
  wire tags_rdma_err_now = ev_rdma_valid && ev_rdma_err;
  wire tags_wdma_err_now = ev_wdma_valid && ev_wdma_err;
  wire tags_free_be = free_valid && (free_tag == ev_be_tag);
  wire tags_free_rdma = free_valid && (free_tag == ev_rdma_tag);
  wire tags_free_wdma = free_valid && (free_tag == ev_wdma_tag);
  wire tags_free_post = free_valid && (free_tag == ev_post_tag);
  wire tags_be_quiet = !(tags_rdma_err_now && ev_rdma_tag == ev_be_tag) &&
      !(tags_wdma_err_now && ev_wdma_tag == ev_be_tag);
  wire tags_rdma_quiet = !ev_rdma_err && !(tags_wdma_err_now && ev_wdma_tag == ev_rdma_tag);
  wire tags_wdma_quiet = !ev_wdma_err && !(tags_rdma_err_now && ev_rdma_tag == ev_wdma_tag);
  wire tags_post_quiet = !(tags_rdma_err_now && ev_rdma_tag == ev_post_tag) &&
      !(tags_wdma_err_now && ev_wdma_tag == ev_post_tag);

  // List read on the host port. The compares start from flops of J0, so they
  // settle long before the finish reductions they gate.
  wire tags_list_be = ev_list_valid && (ev_list_tag == ev_be_tag);
  wire tags_list_rdma = ev_list_valid && (ev_list_tag == ev_rdma_tag);
  wire tags_list_wdma = ev_list_valid && (ev_list_tag == ev_wdma_tag);
  wire tags_list_post = ev_list_valid && (ev_list_tag == ev_post_tag);
  wire [NUM_TAGS-1:0] tags_list_dec = tag_dec(ev_list_valid, ev_list_tag);

  wire tags_ends_be = |(tags_finish_set & tags_be_dec) && !tags_free_be;
  wire tags_ends_rdma = |(tags_finish_set & ev_rdma_hot & {NUM_TAGS{ev_rdma_valid}}) &&
      !tags_free_rdma;
  wire tags_ends_wdma = |(tags_finish_set & ev_wdma_hot & {NUM_TAGS{ev_wdma_valid}}) &&
      !tags_free_wdma;
  wire tags_ends_post = |(tags_finish_set & tags_post_dec) && !tags_free_post;
  wire tags_finish_be = tags_ends_be && tags_be_quiet && !tags_list_be;
  wire tags_finish_rdma = tags_ends_rdma && tags_rdma_quiet && !tags_list_rdma;
  wire tags_finish_wdma = tags_ends_wdma && tags_wdma_quiet && !tags_list_wdma;
  wire tags_finish_post = tags_ends_post && tags_post_quiet && !tags_list_post;

  // List wait register, two entries served oldest first. Only one list read
  // waits on the host port at a time, so the first entry has been released
  // whenever the second is in use, and only the first asks for the read port.
  // Each entry counts the cycles it has lost there since its release.
  reg tags_list_wait_valid_q;
  reg [TAG_W-1:0] tags_list_wait_tag_q;
  reg [CODE_W-1:0] tags_list_wait_code_q;
  reg [1:0] tags_list_wait_lost_q;
  reg tags_list_second_valid_q;
  reg [TAG_W-1:0] tags_list_second_tag_q;
  reg [CODE_W-1:0] tags_list_second_code_q;
  reg [1:0] tags_list_second_lost_q;
  reg tags_list_push_q;
  reg [TAG_W-1:0] tags_list_push_tag_q;
  reg tags_list_mark_valid_q;
  reg [TAG_W-1:0] tags_list_mark_tag_q;

  wire tags_list_wait_in = (tags_ends_be && tags_list_be) || (tags_ends_rdma && tags_list_rdma) ||
      (tags_ends_wdma && tags_list_wdma) || (tags_ends_post && tags_list_post);
  wire tags_list_wait_free = tags_list_wait_valid_q &&
      !(ev_list_valid && ev_list_tag == tags_list_wait_tag_q);
  wire tags_list_second_free = tags_list_second_valid_q &&
      !(ev_list_valid && ev_list_tag == tags_list_second_tag_q);

  // A data write response comes first among the finishes, and ahead of the
  // pending pick too, because the CQE of a Read has one spare cycle after that
  // response and an MSI-X address can take it in the write multiplexer. A tag
  // that loses here leaves from the pending vector. A released list wait comes
  // next, since its CQE has waited for the host already.
  wire tags_fast_first = tags_finish_wdma || tags_list_wait_free;
  wire tags_fast_found = tags_fast_first || tags_finish_be || tags_finish_rdma || tags_finish_post;
  wire [TAG_W-1:0] tags_fast_tag = tags_finish_wdma ? ev_wdma_tag :
      tags_list_wait_free ? tags_list_wait_tag_q : tags_finish_be ? ev_be_tag :
      tags_finish_rdma ? ev_rdma_tag : ev_post_tag;
  wire tags_list_wait_take = fast_take && !tags_finish_wdma && tags_list_wait_free;

  // The CQE bound of a released tag counts from its first free cycle, so its
  // record leaves due, and late once it has lost two cycles here, because its
  // CQE address then has no cycle left to give in the write multiplexer.
  wire tags_list_late = tags_list_wait_free && tags_list_wait_lost_q[1];

  // A third tag can come in only after the first entry has lost two cycles.
  // The second entry then goes to the pending vector a cycle later and is
  // marked late when the pick takes it.
  wire tags_list_push = tags_list_wait_in && tags_list_second_valid_q && !tags_list_wait_take;

  // The fast tag is cleared from the pending vector through the event decoders,
  // to keep a decoder off the end of the finish path.
  wire [NUM_TAGS-1:0] tags_fast_dec = tags_finish_wdma ? (tags_wdma_dec | tags_wdma_fw_dec) :
      tags_list_wait_free ? TAG_NONE : tags_finish_be ? tags_be_dec :
      tags_finish_rdma ? (tags_rdma_dec | tags_rdma_fw_dec) : tags_post_dec;

  // record flags of every read candidate
  wire [NUM_TAGS-1:0] tags_code_err = tags_join_err_q;
  wire [NUM_TAGS-1:0] tags_code_sel = (tags_join_err_q & tags_join_err_wdma_q) |
      (~tags_join_err_q & tags_join_abort_q);
  wire [NUM_TAGS-1:0] tags_code_del = ~tags_join_err_q & tags_join_abort_q & tags_join_abort_del_q;
  wire [CODE_W-1:0] tags_code_be = code_after(
      {
        hot_bit(tags_code_err, ev_be_hot),
        hot_bit(tags_code_sel, ev_be_hot),
        hot_bit(tags_code_del, ev_be_hot)
      },
      tags_rdma_err_now && (ev_rdma_tag == ev_be_tag),
      tags_wdma_err_now && (ev_wdma_tag == ev_be_tag),
      ev_abort_all || (mark_valid && mark_tag == ev_be_tag),
      ev_abort_all || (mark_valid && mark_del && mark_tag == ev_be_tag)
  );
  wire [CODE_W-1:0] tags_code_rdma = code_after(
      {
        hot_bit(tags_code_err, ev_rdma_hot),
        hot_bit(tags_code_sel, ev_rdma_hot),
        hot_bit(tags_code_del, ev_rdma_hot)
      },
      tags_rdma_err_now,
      tags_wdma_err_now && (ev_wdma_tag == ev_rdma_tag),
      ev_abort_all || (mark_valid && mark_tag == ev_rdma_tag),
      ev_abort_all || (mark_valid && mark_del && mark_tag == ev_rdma_tag)
  );
  wire [CODE_W-1:0] tags_code_wdma = code_after(
      {
        hot_bit(tags_code_err, ev_wdma_hot),
        hot_bit(tags_code_sel, ev_wdma_hot),
        hot_bit(tags_code_del, ev_wdma_hot)
      },
      tags_rdma_err_now && (ev_rdma_tag == ev_wdma_tag),
      tags_wdma_err_now,
      ev_abort_all || (mark_valid && mark_tag == ev_wdma_tag),
      ev_abort_all || (mark_valid && mark_del && mark_tag == ev_wdma_tag)
  );
  wire [CODE_W-1:0] tags_code_post = code_after(
      {
        hot_bit(tags_code_err, ev_post_hot),
        hot_bit(tags_code_sel, ev_post_hot),
        hot_bit(tags_code_del, ev_post_hot)
      },
      tags_rdma_err_now && (ev_rdma_tag == ev_post_tag),
      tags_wdma_err_now && (ev_wdma_tag == ev_post_tag),
      ev_abort_all || (mark_valid && mark_tag == ev_post_tag),
      ev_abort_all || (mark_valid && mark_del && mark_tag == ev_post_tag)
  );
  wire [CODE_W-1:0] tags_code_fast = tags_finish_wdma ? tags_code_wdma :
      tags_list_wait_free ? tags_list_wait_code_q : tags_finish_be ? tags_code_be :
      tags_finish_rdma ? tags_code_rdma : tags_code_post;

  // The flags of a tag are final once it finishes. Every event register that
  // holds the tag gives the same code, whether its event is valid or not.
  wire [CODE_W-1:0] tags_code_list = tags_list_wdma ? tags_code_wdma :
      tags_list_be ? tags_code_be : tags_list_rdma ? tags_code_rdma : tags_code_post;

  // lost cycles, held at 2
  function [1:0] lost_inc;
    input [1:0] lost;
    input free;
    begin
      lost_inc = free ? {lost[1] || lost[0], !lost[1] && !lost[0]} : lost;
    end
  endfunction

  // The first entry loads from the second, or from the tag coming in when the
  // second is empty, so its data select is a flop and the late take is only
  // an enable.
  wire tags_list_wait_load = tags_list_wait_take || !tags_list_wait_valid_q;
  wire [1:0] tags_list_held_lost = lost_inc(tags_list_wait_lost_q, tags_list_wait_free);
  wire [1:0] tags_list_second_lost = lost_inc(tags_list_second_lost_q, tags_list_second_free);
  wire [1:0] tags_list_wait_lost_next = tags_list_wait_take ?
      (tags_list_second_valid_q ? tags_list_second_lost : 2'd0) :
      (tags_list_wait_valid_q ? tags_list_held_lost : 2'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_list_wait_valid_q   <= 1'b0;
      tags_list_wait_lost_q    <= 2'd0;
      tags_list_second_valid_q <= 1'b0;
      tags_list_second_lost_q  <= 2'd0;
      tags_list_push_q         <= 1'b0;
    end else if (ctl_clear) begin
      tags_list_wait_valid_q   <= 1'b0;
      tags_list_wait_lost_q    <= 2'd0;
      tags_list_second_valid_q <= 1'b0;
      tags_list_second_lost_q  <= 2'd0;
      tags_list_push_q         <= 1'b0;
    end else begin
      tags_list_push_q <= tags_list_push;
      tags_list_wait_lost_q <= tags_list_wait_lost_next;

      if (tags_list_wait_take) begin
        tags_list_wait_valid_q   <= tags_list_second_valid_q || tags_list_wait_in;
        tags_list_second_valid_q <= tags_list_second_valid_q && tags_list_wait_in;
      end else begin
        tags_list_wait_valid_q <= tags_list_wait_valid_q || tags_list_wait_in;
        tags_list_second_valid_q <= tags_list_second_valid_q ||
            (tags_list_wait_valid_q && tags_list_wait_in);
      end

      if (tags_list_wait_in) begin
        tags_list_second_lost_q <= 2'd0;
      end else begin
        tags_list_second_lost_q <= tags_list_second_lost;
      end
    end
  end

  always @(posedge clk) begin
    tags_list_push_tag_q <= tags_list_second_tag_q;
    if (tags_list_wait_load) begin
      tags_list_wait_tag_q  <= tags_list_second_valid_q ? tags_list_second_tag_q : ev_list_tag;
      tags_list_wait_code_q <= tags_list_second_valid_q ? tags_list_second_code_q : tags_code_list;
    end
    if (tags_list_wait_in) begin
      tags_list_second_tag_q  <= ev_list_tag;
      tags_list_second_code_q <= tags_code_list;
    end
  end

  // Pending records. A fresh record that needs its status fixed while the fix
  // stage is busy comes back a cycle after its read, and so does a released
  // list wait pushed out of its register.
  wire [NUM_TAGS-1:0] tags_refix_dec = tag_dec(requeue_valid, requeue_tag);
  wire [NUM_TAGS-1:0] tags_push_dec = tag_dec(tags_list_push_q, tags_list_push_tag_q);
  wire [NUM_TAGS-1:0] tags_requeue_dec = tags_refix_dec | tags_push_dec;

  wire tags_pick_found;
  wire [TAG_W-1:0] tags_pick_tag;
  wire [PICK_GROUP-1:0] tags_pick_onehot;

  nd_group_pick #(
      .NUM_TAGS(NUM_TAGS)
  ) u_pick (
      .clk    (clk),
      .rst_n  (rst_n),
      .clr    (ctl_clear),
      .req    (tags_join_pend_q),
      .req_new(tags_finish_set | tags_requeue_dec),
      .take   (pick_take),
      .found  (tags_pick_found),
      .index  (tags_pick_tag),
      .onehot (tags_pick_onehot)
  );

  // The pick is cleared through its group and its one-hot bit, because the
  // encoded bit comes last out of the search.
  reg [NUM_TAGS-1:0] tags_pick_dec;
  wire [31:0] tags_pick_wide = {{(32 - TAG_W) {1'b0}}, tags_pick_tag};
  integer pick_index;

  always @(*) begin
    for (pick_index = 0; pick_index < NUM_TAGS; pick_index = pick_index + 1) begin
      tags_pick_dec[pick_index] = pick_take &&
          ((tags_pick_wide >> PICK_BIT_W) == (pick_index[31:0] >> PICK_BIT_W)) &&
          tags_pick_onehot[pick_index%PICK_GROUP];
    end
  end

  wire [NUM_TAGS-1:0] tags_take_dec = tags_pick_dec | (fast_take ? tags_fast_dec : TAG_NONE);
  wire [NUM_TAGS-1:0] tags_pend_kept = (tags_join_pend_q | (tags_finish & ~tags_list_dec)) &
      ~tags_take_dec & tags_keep;
  wire [NUM_TAGS-1:0] tags_pend_next = tags_pend_kept | tags_requeue_dec;

  // The list tag pushed out of the wait register is found by its group and
  // one-hot bit, as the pick clears it. A later push takes the mark over.
  wire [31:0] tags_mark_wide = {{(32 - TAG_W) {1'b0}}, tags_list_mark_tag_q};
  wire tags_pick_late = tags_list_mark_valid_q &&
      ((tags_pick_wide >> PICK_BIT_W) == (tags_mark_wide >> PICK_BIT_W)) &&
      tags_pick_onehot[tags_list_mark_tag_q[PICK_BIT_W-1:0]];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_list_mark_valid_q <= 1'b0;
    end else if (ctl_clear) begin
      tags_list_mark_valid_q <= 1'b0;
    end else if (tags_list_push_q) begin
      tags_list_mark_valid_q <= 1'b1;
    end else if (pick_take && tags_pick_late) begin
      tags_list_mark_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (tags_list_push_q) begin
      tags_list_mark_tag_q <= tags_list_push_tag_q;
    end
  end

  // A pending tag has finished in an earlier cycle, so its flags are final in
  // the flops.
  wire [CODE_W-1:0] tags_code_pick = {
    pick_bit(tags_code_err, tags_pick_tag, tags_pick_onehot),
    pick_bit(tags_code_sel, tags_pick_tag, tags_pick_onehot),
    pick_bit(tags_code_del, tags_pick_tag, tags_pick_onehot)
  };

  // per-tag state update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tags_join_live_q       <= TAG_NONE;
      tags_join_wait_be_q    <= TAG_NONE;
      tags_join_wait_mover_q <= TAG_NONE;
      tags_join_wait_post_q  <= TAG_NONE;
      tags_join_xfer_h2d_q   <= TAG_NONE;
      tags_join_xfer_d2h_q   <= TAG_NONE;
      tags_join_abort_q      <= TAG_NONE;
      tags_join_abort_del_q  <= TAG_NONE;
      tags_join_err_q        <= TAG_NONE;
      tags_join_err_wdma_q   <= TAG_NONE;
      tags_join_pend_q       <= TAG_NONE;
      tags_live_any_q        <= 1'b0;
      tags_hw_live_q         <= 1'b0;
    end else if (ctl_clear) begin
      tags_join_live_q       <= TAG_NONE;
      tags_join_wait_be_q    <= TAG_NONE;
      tags_join_wait_mover_q <= TAG_NONE;
      tags_join_wait_post_q  <= TAG_NONE;
      tags_join_xfer_h2d_q   <= TAG_NONE;
      tags_join_xfer_d2h_q   <= TAG_NONE;
      tags_join_abort_q      <= TAG_NONE;
      tags_join_abort_del_q  <= TAG_NONE;
      tags_join_err_q        <= TAG_NONE;
      tags_join_err_wdma_q   <= TAG_NONE;
      tags_join_pend_q       <= TAG_NONE;
      tags_live_any_q        <= 1'b0;
      tags_hw_live_q         <= 1'b0;
    end else begin
      tags_join_live_q       <= tags_live_next;
      tags_join_wait_be_q    <= tags_wait_be_next;
      tags_join_wait_mover_q <= tags_wait_mover_next;
      tags_join_wait_post_q  <= tags_wait_post_next;
      tags_join_xfer_h2d_q   <= tags_xfer_h2d_next;
      tags_join_xfer_d2h_q   <= tags_xfer_d2h_next;
      tags_join_abort_q      <= tags_abort_next;
      tags_join_abort_del_q  <= tags_abort_del_next;
      tags_join_err_q        <= tags_err_next;
      tags_join_err_wdma_q   <= tags_err_wdma_next;
      tags_join_pend_q       <= tags_pend_next;
      tags_live_any_q        <= |tags_live_next;
      tags_hw_live_q         <= |(tags_live_next & ~tags_wait_post_next);
    end
  end

  assign new_write = tags_new_write;
  assign rdma_err_write = tags_rdma_err_write;
  assign wdma_err_write = tags_wdma_err_write;
  assign fast_found = tags_fast_found;
  assign fast_tag = tags_fast_tag;
  assign fast_data = tags_finish_wdma || tags_list_wait_free;
  assign fast_late = !tags_finish_wdma && tags_list_late;
  assign pick_found = tags_pick_found && !tags_fast_first;
  assign pick_tag = tags_pick_tag;
  assign pick_late = tags_pick_late;
  assign code_pick = tags_code_pick;
  assign code_fast = tags_code_fast;

  assign tags_abort_vec = tags_join_abort_q;
  assign active_vec = tags_active;
  assign live_any = tags_live_any_q;
  assign hw_busy = tags_hw_live_q || tags_post_fire;

endmodule
