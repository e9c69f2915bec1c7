// List line fetches of the pointer walker. The walk pipeline hands over one
// 64-byte line at a time, already owning the tag's line slot it lands in, so
// the buffer space is reserved before the read goes out. Each fetch holds one
// entry until its line has been written to the line store and the walk
// pipeline has taken the fill. A line that the prefetch already holds is
// copied from its pool instead of being read, and the prefetch's own reads
// share the read address register, behind the walk's, under IDs 32 and up.
// First lines of held loads come from a head register of their own. They take
// an ID that no refill takes, while refills also wait they take turns with
// them, and a line that has waited FIRST_LATE cycles with a free ID takes one.
// A read of a stopped function or of a walk that is over is never put on the
// bus, even once it waits in the address register: a walk read ends as a
// failed read and a prefetch read gets one failed beat instead.

module nd_ptrwalk_fetch (
    clk,
    rst_n,
    clear,
    ctl_func_stop,
    func_busy,
    end_valid,
    end_tag,
    fin_valid,
    fin_tag,
    alloc_valid,
    alloc_ready,
    alloc_tag,
    alloc_slot,
    alloc_line,
    alloc_func,
    alloc_hit,
    alloc_id,
    first_valid,
    first_take,
    first_tag,
    first_slot,
    first_line,
    first_func,
    first_pending,
    first_hold,
    first_ahead,
    free_count,
    ahead_ar_valid,
    ahead_ar_take,
    ahead_ar_index,
    ahead_ar_line,
    ahead_ar_func,
    ahead_ar_tag,
    ahead_r_valid,
    ahead_r_index,
    ahead_r_data,
    ahead_r_err,
    ahead_r_last,
    ahead_port_free,
    ahead_gone,
    copy_wr_en,
    copy_wr_addr,
    copy_wr_data,
    copy_done,
    copy_id,
    copy_err,
    fill_valid,
    fill_take,
    fill_tag,
    fill_slot,
    fill_err,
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
    line_wr_en,
    line_wr_addr,
    line_wr_data,
    fetch_idle
);

  parameter NUM_TAGS = 1024;
  parameter NUM_IDS = 32;
  parameter AHEAD_W = 5;
  parameter FIRST_IDS = 16;
  parameter FIRST_LATE = 10;
  parameter NUM_FUNC = 33;

  `include "nd_defs.vh"
  `include "nd_ptrwalk_defs.vh"

  localparam TAG_W = (NUM_TAGS > 1) ? $clog2(NUM_TAGS) : 1;
  localparam ID_W = (NUM_IDS > 1) ? $clog2(NUM_IDS) : 1;
  localparam LINE_AW = TAG_W + 2;
  localparam [AXI_LEN_W-1:0] LINE_BEATS_M1 = 8'd1;
  localparam FIRST_W = $clog2(FIRST_IDS + 1);
  localparam [FIRST_W-1:0] FIRST_MAX = FIRST_IDS[FIRST_W-1:0];
  localparam LATE_W = $clog2(FIRST_LATE + 1);
  localparam [LATE_W-1:0] LATE_MAX = FIRST_LATE[LATE_W-1:0];
  localparam FREE_W = $clog2(NUM_IDS + 1);
  localparam [FREE_W-1:0] FREE_ALL = NUM_IDS[FREE_W-1:0];
  localparam AHEAD_ENTRIES = 1 << AHEAD_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [NUM_FUNC-1:0] ctl_func_stop;
  output wire [NUM_FUNC-1:0] func_busy;
  input wire end_valid;
  input wire [TAG_W-1:0] end_tag;
  input wire fin_valid;
  input wire [TAG_W-1:0] fin_tag;
  input wire alloc_valid;
  output wire alloc_ready;
  input wire [TAG_W-1:0] alloc_tag;
  input wire alloc_slot;
  input wire [LINE_ADDR_W-1:0] alloc_line;
  input wire [FUNC_W-1:0] alloc_func;
  input wire alloc_hit;
  output wire [ID_W-1:0] alloc_id;
  input wire first_valid;
  output wire first_take;
  input wire [TAG_W-1:0] first_tag;
  input wire first_slot;
  input wire [LINE_ADDR_W-1:0] first_line;
  input wire [FUNC_W-1:0] first_func;
  input wire first_pending;
  input wire first_hold;
  output wire first_ahead;
  output wire [FREE_W-1:0] free_count;
  input wire ahead_ar_valid;
  output wire ahead_ar_take;
  input wire [AHEAD_W-1:0] ahead_ar_index;
  input wire [LINE_ADDR_W-1:0] ahead_ar_line;
  input wire [FUNC_W-1:0] ahead_ar_func;
  input wire [TAG_W-1:0] ahead_ar_tag;
  output wire ahead_r_valid;
  output wire [AHEAD_W-1:0] ahead_r_index;
  output wire [DATA_W-1:0] ahead_r_data;
  output wire ahead_r_err;
  output wire ahead_r_last;
  output wire ahead_port_free;
  input wire [AHEAD_ENTRIES-1:0] ahead_gone;
  input wire copy_wr_en;
  input wire [LINE_AW-1:0] copy_wr_addr;
  input wire [DATA_W-1:0] copy_wr_data;
  input wire copy_done;
  input wire [ID_W-1:0] copy_id;
  input wire copy_err;
  output wire fill_valid;
  input wire fill_take;
  output wire [TAG_W-1:0] fill_tag;
  output wire fill_slot;
  output wire fill_err;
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
  output wire line_wr_en;
  output wire [LINE_AW-1:0] line_wr_addr;
  output wire [DATA_W-1:0] line_wr_data;
  output wire fetch_idle;

  // one entry per read ID
  reg [NUM_IDS-1:0] used_q;
  reg [NUM_IDS-1:0] queued_q;
  reg [NUM_IDS-1:0] done_q;
  reg [NUM_IDS-1:0] beat_q;
  reg [NUM_IDS-1:0] err_q;
  reg [NUM_IDS-1:0] slot_q;
  reg [NUM_IDS-1:0] first_q;
  reg [FIRST_W-1:0] first_count_q;
  reg [FREE_W-1:0] free_count_q;
  reg first_turn_q;
  reg [TAG_W-1:0] tag_q[0:NUM_IDS-1];
  reg [FUNC_W-1:0] func_q[0:NUM_IDS-1];
  reg [FUNC_W-1:0] ar_func_q;
  reg [TAG_W-1:0] ar_tag_q;
  reg [LINE_ADDR_W-1:0] line_q[0:NUM_IDS-1];

  reg ar_valid_q;
  reg [RID_SLOT_W-1:0] ar_id_q;
  reg [LINE_ADDR_W-1:0] ar_line_q;
  reg [ID_W-1:0] ar_ptr_q;

  reg r_valid_q;
  reg [RID_SLOT_W-1:0] r_id_q;
  reg [DATA_W-1:0] r_data_q;
  reg r_err_q;
  reg r_last_q;

  wire free_found;
  wire [ID_W-1:0] free_id;
  wire pick_found;
  wire [ID_W-1:0] pick_id;
  wire done_found;
  wire [ID_W-1:0] done_id;

  nd_ffs #(
      .WIDTH(NUM_IDS)
  ) u_free (
      .in_vec(~used_q),
      .found (free_found),
      .index (free_id)
  );

  // stop bit of a function, selected from the flop vector of nd_ctl
  function stop_of;
    input [NUM_FUNC-1:0] stop;
    input [FUNC_W-1:0] func;
    integer index;
    begin
      stop_of = 1'b0;
      for (index = 0; index < NUM_FUNC; index = index + 1) begin
        if (func == index[FUNC_W-1:0]) stop_of = stop[index];
      end
    end
  endfunction

  // The stop bit of each entry's function is registered, and so is the end
  // of its walk, so a read that the multiplexer takes in the cycle a stop
  // rises or the walk ends still goes out and none after. Such queued entries
  // leave the pick and end one per cycle as failed reads, without a read on
  // the bus.
  reg [NUM_IDS-1:0] stop_q;
  reg [NUM_IDS-1:0] ended_q;
  wire drop_found;
  wire [ID_W-1:0] drop_id;

  nd_ffs #(
      .WIDTH(NUM_IDS)
  ) u_drop (
      .in_vec(queued_q & (stop_q | ended_q)),
      .found (drop_found),
      .index (drop_id)
  );

  nd_rr_pick #(
      .WIDTH(NUM_IDS)
  ) u_pick (
      .req  (queued_q & ~stop_q & ~ended_q),
      .ptr  (ar_ptr_q),
      .found(pick_found),
      .index(pick_id)
  );

  nd_ffs #(
      .WIDTH(NUM_IDS)
  ) u_done (
      .in_vec(done_q),
      .found (done_found),
      .index (done_id)
  );

  // A first line takes a free ID that no refill takes, and never more than
  // FIRST_IDS of them. While a refused refill waits it takes only its own
  // turn, which comes after every refill start, or once it is late. On its
  // turn it goes ahead of the refill at w4, which is then refused and retried
  // later. Lateness counts the cycles in which the line could have taken an
  // ID, so the wait of a line does not depend on how fast refills start.
  // A tag on its way into the head register claims the turn as well, so a
  // refill does not take the ID that the line will want a cycle later.
  reg [LATE_W-1:0] first_wait_q;
  wire first_room = (first_count_q != FIRST_MAX);
  wire first_late = (first_wait_q == LATE_MAX);
  wire first_waits = first_valid || first_pending;

  assign first_ahead = first_waits && (first_turn_q || first_late) && first_room;
  assign alloc_ready = free_found && !first_ahead;
  assign alloc_id = free_id;
  assign free_count = free_count_q;
  assign first_take = first_valid && first_room && free_found &&
      (first_ahead || (!first_hold && !alloc_valid));

  wire new_valid = alloc_valid || first_take;
  wire [TAG_W-1:0] new_tag = alloc_valid ? alloc_tag : first_tag;
  wire new_slot = alloc_valid ? alloc_slot : first_slot;
  wire [LINE_ADDR_W-1:0] new_line = alloc_valid ? alloc_line : first_line;
  wire [FUNC_W-1:0] new_func = alloc_valid ? alloc_func : first_func;
  wire first_free = fill_take && first_q[done_id];

  // The fill take at w0 comes late, so the counts are formed ahead.
  wire [FIRST_W-1:0] first_more = first_count_q + {{(FIRST_W - 1) {1'b0}}, first_take};
  wire [FIRST_W-1:0] first_less = first_take ? first_count_q : first_count_q - 1'b1;
  wire [FREE_W-1:0] free_none = free_count_q - {{(FREE_W - 1) {1'b0}}, new_valid};
  wire [FREE_W-1:0] free_fill = new_valid ? free_count_q : free_count_q + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_turn_q <= 1'b0;
    end else if (clear) begin
      first_turn_q <= 1'b0;
    end else if (first_take) begin
      first_turn_q <= 1'b0;
    end else if (alloc_valid && first_waits) begin
      first_turn_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_wait_q <= {LATE_W{1'b0}};
    end else if (clear) begin
      first_wait_q <= {LATE_W{1'b0}};
    end else if (first_take || !first_valid) begin
      first_wait_q <= {LATE_W{1'b0}};
    end else if (free_found && first_room && !first_late) begin
      first_wait_q <= first_wait_q + 1'b1;
    end
  end

  // The walk's reads go first, and the prefetch's read waits in a holding
  // register of its own until the walk has none queued. The register keeps
  // the prefetch off ARREADY, which arrives late in the cycle.
  reg ahead_held_q;
  reg [AHEAD_W-1:0] ahead_held_index_q;
  reg [LINE_ADDR_W-1:0] ahead_held_line_q;
  reg [FUNC_W-1:0] ahead_held_func_q;
  reg [TAG_W-1:0] ahead_held_tag_q;
  reg ahead_held_stop_q;

  // A held prefetch read of a stopped function is answered with one failed
  // last beat in a cycle without read data, which ends its pool line.
  wire ahead_held_gone = ahead_held_stop_q || ahead_gone[ahead_held_index_q];
  wire ahead_drop = ahead_held_q && ahead_held_gone && !ptrwalk_rvalid;

  // Withdraw a waiting address whose walk has ended or whose function has
  // stopped, since the host may hold ARREADY low for thousands of cycles. It
  // ends like a queued read of its kind. The flags are registers, so ARVALID
  // drops before the multiplexer can take the read.
  wire ar_is_ahead = ar_id_q[RID_SLOT_W-1];
  wire [ID_W-1:0] ar_walk_id = ar_id_q[ID_W-1:0];
  wire [AHEAD_W-1:0] ar_ahead_index = ar_id_q[AHEAD_W-1:0];
  wire ar_gone = ar_is_ahead ? ahead_gone[ar_ahead_index] :
      (ended_q[ar_walk_id] || stop_q[ar_walk_id]);
  wire ar_cut_walk = ar_valid_q && ar_gone && !ar_is_ahead;
  wire ar_cut_ahead = ar_valid_q && ar_gone && ar_is_ahead && !ptrwalk_rvalid && !ahead_drop;
  wire ar_cut = ar_cut_walk || ar_cut_ahead;

  wire ar_open = !ar_valid_q || ptrwalk_arready || ar_cut;
  wire ar_load = pick_found && ar_open;
  wire ar_ahead = !pick_found && ahead_held_q && !ahead_held_gone && ar_open;
  assign ahead_ar_take = ahead_ar_valid && !ahead_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_held_q <= 1'b0;
    end else if (clear) begin
      ahead_held_q <= 1'b0;
    end else if (ahead_ar_take) begin
      ahead_held_q <= 1'b1;
    end else if (ar_ahead || ahead_drop) begin
      ahead_held_q <= 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_held_stop_q <= 1'b0;
    end else if (ahead_ar_take) begin
      ahead_held_stop_q <= stop_of(ctl_func_stop, ahead_ar_func);
    end else begin
      ahead_held_stop_q <= stop_of(ctl_func_stop, ahead_held_func_q);
    end
  end

  // An entry's walk ends with an end or a load of its tag at w4, or when
  // nd_rdma finishes the tag. An entry taken in the cycle of a finish is
  // compared as well, because its refill was decided before the finish.
  integer id_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q  <= {NUM_IDS{1'b0}};
      ended_q <= {NUM_IDS{1'b0}};
    end else begin
      for (id_index = 0; id_index < NUM_IDS; id_index = id_index + 1) begin
        if (new_valid && free_id == id_index[ID_W-1:0]) begin
          stop_q[id_index]  <= stop_of(ctl_func_stop, new_func);
          ended_q[id_index] <= fin_valid && fin_tag == new_tag;
        end else begin
          stop_q[id_index] <= stop_of(ctl_func_stop, func_q[id_index]);
          if (used_q[id_index] && ((end_valid && end_tag == tag_q[id_index]) ||
                                   (fin_valid && fin_tag == tag_q[id_index]))) begin
            ended_q[id_index] <= 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (ahead_ar_take) begin
      ahead_held_index_q <= ahead_ar_index;
      ahead_held_line_q  <= ahead_ar_line;
      ahead_held_func_q  <= ahead_ar_func;
      ahead_held_tag_q   <= ahead_ar_tag;
    end
  end

  wire r_ahead = r_id_q[RID_SLOT_W-1];
  wire [ID_W-1:0] r_walk_id = r_id_q[ID_W-1:0];
  wire r_write = r_valid_q && !r_ahead && used_q[r_walk_id];

  // entry flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q        <= {NUM_IDS{1'b0}};
      queued_q      <= {NUM_IDS{1'b0}};
      done_q        <= {NUM_IDS{1'b0}};
      first_q       <= {NUM_IDS{1'b0}};
      first_count_q <= {FIRST_W{1'b0}};
      free_count_q  <= FREE_ALL;
    end else if (clear) begin
      used_q        <= {NUM_IDS{1'b0}};
      queued_q      <= {NUM_IDS{1'b0}};
      done_q        <= {NUM_IDS{1'b0}};
      first_q       <= {NUM_IDS{1'b0}};
      first_count_q <= {FIRST_W{1'b0}};
      free_count_q  <= FREE_ALL;
    end else begin
      if (new_valid) begin
        used_q[free_id]   <= 1'b1;
        queued_q[free_id] <= !alloc_valid || !alloc_hit;
        first_q[free_id]  <= !alloc_valid;
      end
      first_count_q <= first_free ? first_less : first_more;
      free_count_q  <= fill_take ? free_fill : free_none;
      if (ar_load) begin
        queued_q[pick_id] <= 1'b0;
      end
      if (drop_found) begin
        queued_q[drop_id] <= 1'b0;
        done_q[drop_id]   <= 1'b1;
      end
      if (ar_cut_walk) begin
        done_q[ar_walk_id] <= 1'b1;
      end
      if (r_write && r_last_q) begin
        done_q[r_walk_id] <= 1'b1;
      end
      if (copy_done) begin
        done_q[copy_id] <= 1'b1;
      end
      if (fill_take) begin
        used_q[done_id] <= 1'b0;
        done_q[done_id] <= 1'b0;
      end
    end
  end

  // entry payload
  always @(posedge clk) begin
    if (new_valid) begin
      tag_q[free_id]  <= new_tag;
      line_q[free_id] <= new_line;
      func_q[free_id] <= new_func;
      slot_q[free_id] <= new_slot;
      beat_q[free_id] <= 1'b0;
      err_q[free_id]  <= 1'b0;
    end
    if (r_write) begin
      beat_q[r_walk_id] <= 1'b1;
      err_q[r_walk_id]  <= err_q[r_walk_id] || r_err_q;
    end
    if (copy_done) begin
      err_q[copy_id] <= copy_err;
    end
    if (drop_found) begin
      err_q[drop_id] <= 1'b1;
    end
    if (ar_cut_walk) begin
      err_q[ar_walk_id] <= 1'b1;
    end
  end

  // read address, one line per read
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_ptr_q   <= {ID_W{1'b0}};
    end else if (clear) begin
      ar_valid_q <= 1'b0;
      ar_ptr_q   <= {ID_W{1'b0}};
    end else begin
      if (ar_load) begin
        ar_valid_q <= 1'b1;
        ar_ptr_q   <= pick_id + 1'b1;
      end else if (ar_ahead) begin
        ar_valid_q <= 1'b1;
      end else if (ptrwalk_arready || ar_cut) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      ar_id_q   <= {{(RID_SLOT_W - ID_W) {1'b0}}, pick_id};
      ar_line_q <= line_q[pick_id];
      ar_func_q <= func_q[pick_id];
      ar_tag_q  <= tag_q[pick_id];
    end else if (ar_ahead) begin
      ar_id_q   <= {1'b1, {(RID_SLOT_W - 1 - AHEAD_W) {1'b0}}, ahead_held_index_q};
      ar_line_q <= ahead_held_line_q;
      ar_func_q <= ahead_held_func_q;
      ar_tag_q  <= ahead_held_tag_q;
    end
  end

  assign ptrwalk_arvalid = ar_valid_q && !ar_gone;
  assign ptrwalk_arid = {RID_SRC_PTRWALK, ar_id_q};
  assign ptrwalk_araddr = {ar_line_q, {LINE_SHIFT{1'b0}}};
  assign ptrwalk_arlen = LINE_BEATS_M1;
  assign ptrwalk_aruser = ar_func_q;
  assign ptrwalk_artag = ar_tag_q;

  // read data, registered once before the line store
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (clear) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= ptrwalk_rvalid || ahead_drop || ar_cut_ahead;
    end
  end

  always @(posedge clk) begin
    if (ptrwalk_rvalid) begin
      r_id_q   <= rd_rid[RID_SLOT_W-1:0];
      r_data_q <= rd_rdata;
      r_err_q  <= rd_rresp[1];
      r_last_q <= rd_rlast;
    end else if (ahead_drop) begin
      r_id_q   <= {1'b1, {(RID_SLOT_W - 1 - AHEAD_W) {1'b0}}, ahead_held_index_q};
      r_err_q  <= 1'b1;
      r_last_q <= 1'b1;
    end else if (ar_cut_ahead) begin
      r_id_q   <= ar_id_q;
      r_err_q  <= 1'b1;
      r_last_q <= 1'b1;
    end
  end

  // Reads of each function on the bus, from the AR register to the last
  // beat, taken from the next state so the busy flop rises with the AR.
  reg [NUM_IDS-1:0] host_q;
  reg [AHEAD_ENTRIES-1:0] ahead_host_q;
  reg [FUNC_W-1:0] ahead_func_q[0:AHEAD_ENTRIES-1];
  reg [NUM_IDS-1:0] host_next;
  reg [AHEAD_ENTRIES-1:0] ahead_host_next;
  reg [NUM_FUNC-1:0] busy_next;
  reg [NUM_FUNC-1:0] busy_q;
  reg [FUNC_W-1:0] ahead_func_next;
  integer busy_index;
  integer busy_func;

  wire r_ahead_last = r_valid_q && r_ahead && r_last_q;
  wire [AHEAD_W-1:0] r_ahead_index = r_id_q[AHEAD_W-1:0];

  always @(*) begin
    for (busy_index = 0; busy_index < NUM_IDS; busy_index = busy_index + 1) begin
      host_next[busy_index] = (host_q[busy_index] &&
          !(r_write && r_last_q && r_walk_id == busy_index[ID_W-1:0]) &&
          !(ar_cut_walk && ar_walk_id == busy_index[ID_W-1:0])) ||
          (ar_load && pick_id == busy_index[ID_W-1:0]);
    end
    for (busy_index = 0; busy_index < AHEAD_ENTRIES; busy_index = busy_index + 1) begin
      ahead_host_next[busy_index] = (ahead_host_q[busy_index] &&
          !(r_ahead_last && r_ahead_index == busy_index[AHEAD_W-1:0])) ||
          (ar_ahead && ahead_held_index_q == busy_index[AHEAD_W-1:0]);
    end
    busy_next = {NUM_FUNC{1'b0}};
    for (busy_func = 0; busy_func < NUM_FUNC; busy_func = busy_func + 1) begin
      for (busy_index = 0; busy_index < NUM_IDS; busy_index = busy_index + 1) begin
        if (host_next[busy_index] && func_q[busy_index] == busy_func[FUNC_W-1:0]) begin
          busy_next[busy_func] = 1'b1;
        end
      end
      for (busy_index = 0; busy_index < AHEAD_ENTRIES; busy_index = busy_index + 1) begin
        ahead_func_next = (ar_ahead && ahead_held_index_q == busy_index[AHEAD_W-1:0]) ?
            ahead_held_func_q : ahead_func_q[busy_index];
        if (ahead_host_next[busy_index] && ahead_func_next == busy_func[FUNC_W-1:0]) begin
          busy_next[busy_func] = 1'b1;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_q       <= {NUM_IDS{1'b0}};
      ahead_host_q <= {AHEAD_ENTRIES{1'b0}};
      busy_q       <= {NUM_FUNC{1'b0}};
    end else if (clear) begin
      host_q       <= {NUM_IDS{1'b0}};
      ahead_host_q <= {AHEAD_ENTRIES{1'b0}};
      busy_q       <= {NUM_FUNC{1'b0}};
    end else begin
      host_q       <= host_next;
      ahead_host_q <= ahead_host_next;
      busy_q       <= busy_next;
    end
  end

  always @(posedge clk) begin
    if (ar_ahead) begin
      ahead_func_q[ahead_held_index_q] <= ahead_held_func_q;
    end
  end

  assign func_busy = busy_q;

  // A copy writes only in a cycle that the list beats leave free.
  assign ahead_port_free = !(ptrwalk_rvalid && !rd_rid[RID_SLOT_W-1]);
  assign ahead_r_valid = r_valid_q && r_ahead;
  assign ahead_r_index = r_id_q[AHEAD_W-1:0];
  assign ahead_r_data = r_data_q;
  assign ahead_r_err = r_err_q;
  assign ahead_r_last = r_last_q;

  assign line_wr_en = r_write || copy_wr_en;
  assign line_wr_addr = r_write ? {tag_q[r_walk_id], slot_q[r_walk_id], beat_q[r_walk_id]} :
      copy_wr_addr;
  assign line_wr_data = r_write ? r_data_q : copy_wr_data;

  // finished lines, one fill at a time
  assign fill_valid = done_found;
  assign fill_tag = tag_q[done_id];
  assign fill_slot = slot_q[done_id];
  assign fill_err = err_q[done_id];

  assign fetch_idle = !(|used_q) && !ar_valid_q && !ahead_held_q;

endmodule
