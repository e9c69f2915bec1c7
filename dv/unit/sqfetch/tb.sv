// nd_sqfetch with model neighbours and a host that answers out of order

module tb;

  parameter int NUM_IOQ = 128;
  parameter int NUM_TAGS = 1024;
  parameter int NUM_RD = 48;
  parameter int CYCLES = 30000;
  parameter int ERR_PCT = 3;
  parameter int NUM_VF = 32;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_regmap.vh"

  localparam int SLOTS = FETCH_SLOTS;
  localparam int QUEUES = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic ctl_clear;
  logic [NUM_FUNC-1:0] ctl_func_stop;
  // arbitration mode, drawn once per run
  bit wrr_mode = 1'($urandom_range(1));
  wire [31:0] regs_cc = {18'd0, wrr_mode ? CC_AMS_WRR : CC_AMS_RR, 11'd0};
  logic sqarb_gnt_valid;
  wire sqarb_gnt_ready;
  logic [QID_W-1:0] sqarb_gnt_qid;
  logic [BURST_W-1:0] sqarb_gnt_burst;
  logic [CREDIT_CLS_W-1:0] sqarb_gnt_cls;
  wire sqfetch_done_valid;
  wire [QID_W-1:0] sqfetch_done_qid;
  wire [BURST_W-1:0] sqfetch_done_unused;
  wire sqfetch_rfd_valid;
  wire [CREDIT_CLS_W-1:0] sqfetch_rfd_cls;
  wire [BURST_W-1:0] sqfetch_rfd_cnt;
  wire sqfetch_slot_free_valid;
  wire [CREDIT_CLS_W-1:0] sqfetch_slot_free_cls;
  wire sqfetch_ctx_rd_valid;
  wire [QID_W-1:0] sqfetch_ctx_rd_qid;
  logic [ADDR_W-1:0] qctx_sf_base;
  logic [QPTR_W-1:0] qctx_sf_size;
  logic [QPTR_W-1:0] qctx_sf_tail;
  logic [QPTR_W-1:0] qctx_sf_fhead;
  logic [QID_W-1:0] qctx_sf_cqid;
  logic qctx_sf_valid;
  logic [FUNC_W-1:0] qctx_sf_owner;
  logic [QID_W-1:0] qctx_sf_local_qid;
  logic [NUM_FUNC*TAGCNT_W-1:0] tags_func_count;
  logic [NUM_FUNC-1:0] tags_func_epoch;
  logic [NUM_FUNC*TAG_QUOTA_W-1:0] regs_func_tag_quota;
  wire sqfetch_fhead_wr_valid;
  wire [QID_W-1:0] sqfetch_fhead_wr_qid;
  wire [QPTR_W-1:0] sqfetch_fhead_wr_value;
  wire sqfetch_chead_wr_valid;
  wire [QID_W-1:0] sqfetch_chead_wr_qid;
  wire [QPTR_W-1:0] sqfetch_chead_wr_value;
  wire sqfetch_arvalid;
  logic sqfetch_arready;
  wire [AXI_ID_W-1:0] sqfetch_arid;
  wire [ADDR_W-1:0] sqfetch_araddr;
  wire [AXI_LEN_W-1:0] sqfetch_arlen;
  wire [AXI_USER_W-1:0] sqfetch_aruser;
  logic sqfetch_rvalid;
  logic [AXI_ID_W-1:0] rd_rid;
  logic [DATA_W-1:0] rd_rdata;
  logic [1:0] rd_rresp;
  logic rd_rlast;
  wire sqfetch_sqe_valid;
  logic sqfetch_sqe_ready;
  wire [QID_W-1:0] sqfetch_sqe_qid;
  wire [QID_W-1:0] sqfetch_sqe_cqid;
  wire [CREDIT_CLS_W-1:0] sqfetch_sqe_cls;
  wire [FUNC_W-1:0] sqfetch_sqe_func;
  wire [QID_W-1:0] sqfetch_sqe_local_qid;
  wire sqfetch_sqe_epoch;
  wire [SQE_W-1:0] sqfetch_sqe_data;
  wire sqfetch_cnt_inc_valid;
  wire [QID_W-1:0] sqfetch_cnt_inc_qid;
  wire [BURST_W-1:0] sqfetch_cnt_inc_cnt;
  wire [FUNC_W-1:0] sqfetch_cnt_inc_func;
  wire sqfetch_cnt_dec_valid;
  wire [QID_W-1:0] sqfetch_cnt_dec_qid;
  wire [BURST_W-1:0] sqfetch_cnt_dec_cnt;
  wire [FUNC_W-1:0] sqfetch_cnt_dec_func;
  wire sqfetch_cnt_dec_epoch;
  wire sqfetch_cfs_set;
  wire [FUNC_W-1:0] sqfetch_cfs_func;
  wire sqfetch_ev_valid;
  wire [EV_W-1:0] sqfetch_ev_data;
  wire sqfetch_idle;

  nd_sqfetch #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctl_clear              (ctl_clear),
      .ctl_func_stop          (ctl_func_stop),
      .regs_cc                (regs_cc),
      .sqarb_gnt_valid        (sqarb_gnt_valid),
      .sqarb_gnt_ready        (sqarb_gnt_ready),
      .sqarb_gnt_qid          (sqarb_gnt_qid),
      .sqarb_gnt_burst        (sqarb_gnt_burst),
      .sqarb_gnt_cls          (sqarb_gnt_cls),
      .sqfetch_done_valid     (sqfetch_done_valid),
      .sqfetch_done_qid       (sqfetch_done_qid),
      .sqfetch_done_unused    (sqfetch_done_unused),
      .sqfetch_rfd_valid      (sqfetch_rfd_valid),
      .sqfetch_rfd_cls        (sqfetch_rfd_cls),
      .sqfetch_rfd_cnt        (sqfetch_rfd_cnt),
      .sqfetch_slot_free_valid(sqfetch_slot_free_valid),
      .sqfetch_slot_free_cls  (sqfetch_slot_free_cls),
      .sqfetch_ctx_rd_valid   (sqfetch_ctx_rd_valid),
      .sqfetch_ctx_rd_qid     (sqfetch_ctx_rd_qid),
      .qctx_sf_base           (qctx_sf_base),
      .qctx_sf_size           (qctx_sf_size),
      .qctx_sf_tail           (qctx_sf_tail),
      .qctx_sf_fhead          (qctx_sf_fhead),
      .qctx_sf_cqid           (qctx_sf_cqid),
      .qctx_sf_valid          (qctx_sf_valid),
      .qctx_sf_owner          (qctx_sf_owner),
      .qctx_sf_local_qid      (qctx_sf_local_qid),
      .tags_func_count        (tags_func_count),
      .tags_func_epoch        (tags_func_epoch),
      .regs_func_tag_quota    (regs_func_tag_quota),
      .sqfetch_fhead_wr_valid (sqfetch_fhead_wr_valid),
      .sqfetch_fhead_wr_qid   (sqfetch_fhead_wr_qid),
      .sqfetch_fhead_wr_value (sqfetch_fhead_wr_value),
      .sqfetch_chead_wr_valid (sqfetch_chead_wr_valid),
      .sqfetch_chead_wr_qid   (sqfetch_chead_wr_qid),
      .sqfetch_chead_wr_value (sqfetch_chead_wr_value),
      .sqfetch_arvalid        (sqfetch_arvalid),
      .sqfetch_arready        (sqfetch_arready),
      .sqfetch_arid           (sqfetch_arid),
      .sqfetch_araddr         (sqfetch_araddr),
      .sqfetch_arlen          (sqfetch_arlen),
      .sqfetch_aruser         (sqfetch_aruser),
      .sqfetch_rvalid         (sqfetch_rvalid),
      .rd_rid                 (rd_rid),
      .rd_rdata               (rd_rdata),
      .rd_rresp               (rd_rresp),
      .rd_rlast               (rd_rlast),
      .sqfetch_sqe_valid      (sqfetch_sqe_valid),
      .sqfetch_sqe_ready      (sqfetch_sqe_ready),
      .sqfetch_sqe_qid        (sqfetch_sqe_qid),
      .sqfetch_sqe_cqid       (sqfetch_sqe_cqid),
      .sqfetch_sqe_cls        (sqfetch_sqe_cls),
      .sqfetch_sqe_func       (sqfetch_sqe_func),
      .sqfetch_sqe_local_qid  (sqfetch_sqe_local_qid),
      .sqfetch_sqe_epoch      (sqfetch_sqe_epoch),
      .sqfetch_sqe_data       (sqfetch_sqe_data),
      .sqfetch_cnt_inc_valid  (sqfetch_cnt_inc_valid),
      .sqfetch_cnt_inc_qid    (sqfetch_cnt_inc_qid),
      .sqfetch_cnt_inc_cnt    (sqfetch_cnt_inc_cnt),
      .sqfetch_cnt_inc_func   (sqfetch_cnt_inc_func),
      .sqfetch_cnt_dec_valid  (sqfetch_cnt_dec_valid),
      .sqfetch_cnt_dec_qid    (sqfetch_cnt_dec_qid),
      .sqfetch_cnt_dec_cnt    (sqfetch_cnt_dec_cnt),
      .sqfetch_cnt_dec_func   (sqfetch_cnt_dec_func),
      .sqfetch_cnt_dec_epoch  (sqfetch_cnt_dec_epoch),
      .sqfetch_cfs_set        (sqfetch_cfs_set),
      .sqfetch_cfs_func       (sqfetch_cfs_func),
      .sqfetch_ev_valid       (sqfetch_ev_valid),
      .sqfetch_ev_data        (sqfetch_ev_data),
      .sqfetch_idle           (sqfetch_idle)
  );

  // host memory contents: every 32-byte beat is a function of its address

  function automatic logic [DATA_W-1:0] beat_at(logic [ADDR_W-1:0] addr);
    logic [DATA_W-1:0] data;
    for (int i = 0; i < DATA_W / 64; i++) begin
      data[i*64+:64] = (addr + 64'(i * 8)) ^ 64'h5a5a_0000_a5a5_0000 ^ {addr[31:0], 32'(i)};
    end
    return data;
  endfunction

  // model state

  typedef struct {
    bit valid;
    logic [ADDR_W-1:0] base;
    int size;
    int tail;
    int fhead;
    int chead;
    int cqid;
    int func;
    int local_qid;
  } sq_t;

  typedef struct {
    int qid;
    int cls;
    int cqid;
    int cnt;
    logic [ADDR_W-1:0] addr;
    int new_head;
    bit err;
    int err_resp;
    int grant_time;
    int func;
    int local_qid;
    bit hidden;
  } read_t;

  typedef struct {
    int qid;
    int due;
    int unused;
  } done_t;

  typedef struct {
    int id;
    logic [ADDR_W-1:0] addr;
    int beats;
    int sent;
    int ready_at;
    int err_beat;
    logic [1:0] err_resp;
  } host_rd_t;

  sq_t sq[NUM_Q];
  bit inflight[NUM_Q];
  int qids[QUEUES];
  read_t issue_list[$];
  read_t retire_list[$];
  host_rd_t host_list[$];
  int now = 0;
  int errors = 0;

  // arbiter side slot credit
  int slots_out = 0;

  // counters for the end of test
  int sqes_seen = 0;
  int reads_seen = 0;
  int dropped_reads = 0;
  int empty_grants = 0;
  int wraps = 0;
  int max_outstanding = 0;
  int ooo_beats = 0;

  // Functions: the tags each holds as nd_tags counts them, its quota and
  // epoch. A fetched SQE leaves the count when its tag is freed, some
  // cycles after it is taken.
  typedef struct {
    int func;
    int due;
  } free_t;

  int func_count[NUM_FUNC];
  int func_quota[NUM_FUNC];
  bit func_epoch[NUM_FUNC];
  free_t free_list[$];
  int read_epoch[int];
  int cut_grants = 0;
  int zero_room_grants = 0;
  int free_delay_max = 100;

  // Function stop, as nd_ctl drives it: the stop bits of every cycle, and
  // the stops now running. The PF is never stopped.
  bit [63:0] stop_hist[int];
  bit [63:0] stop_vec = '0;
  int stop_end = 0;
  int stop_episodes = 0;
  int multi_stops = 0;
  int f2_stopped = 0;
  int hidden_reads = 0;
  int stopped_drops = 0;
  int rise_at_grant = 0;
  int rise_at_fs = 0;
  int rise_at_f2 = 0;

  function automatic bit stopped_between(int func, int first, int last);
    for (int c = first; c <= last; c++) begin
      if (stop_hist.exists(c) && stop_hist[c][func]) return 1;
    end
    return 0;
  endfunction

  function automatic bit rose_at(int func, int cycle);
    return stop_hist.exists(cycle) && stop_hist[cycle][func] &&
        !(stop_hist.exists(cycle - 1) && stop_hist[cycle-1][func]);
  endfunction

  // knobs
  int stop_pct = 0;
  int stop_len_max = 300;
  int grant_pct = 60;
  int ring_pct = 30;
  int arready_pct = 80;
  int sqe_ready_pct = 80;
  int latency_max = 60;

  function automatic int ring_add(int value, int add, int size);
    return (value + add) % (size + 1);
  endfunction

  // The burst the specification asks for: no more than the grant, the
  // entries present, the entries before the wrap and the rest of the
  // 512-byte block.
  function automatic int expected_burst(int q, int granted);
    int present = (sq[q].tail - sq[q].fhead + sq[q].size + 1) % (sq[q].size + 1);
    int before_wrap = sq[q].size + 1 - sq[q].fhead;
    int block_left = 8 - (sq[q].fhead % 8);
    int n = granted;
    if (!sq[q].valid) return 0;
    if (present < n) n = present;
    if (before_wrap < n) n = before_wrap;
    if (block_left < n) n = block_left;
    return n;
  endfunction

  // Quota room of a grant: the quota less the reserve of its class, less the
  // tags of the function and every earlier fetch of it not yet counted. The
  // PF's normal class leaves 2R under weighted round robin only.
  function automatic int room_of(int q, int cls);
    int f = sq[q].func;
    int reserve = cls == CRD_ADMIN ? 0 :
        (cls == CRD_NORMAL && f == 0 && wrr_mode) ? 2 * TAG_RESERVE : TAG_RESERVE;
    int room = func_quota[f] - reserve - func_count[f];
    foreach (inc_list[i]) if (inc_list[i].func == f) room -= inc_list[i].cnt;
    return room < 0 ? 0 : room;
  endfunction

  task automatic error(string msg);
    $error("t=%0d: %s", now, msg);
    errors++;
  endtask

  // sampling at the rising edge

  bit ctx_pending;
  int ctx_qid;
  int ctx_burst;
  int ctx_cls;
  int ctx_time;
  bit gnt_taken;
  bit ar_expect;
  int ar_shown_grant = -1;
  bit sqe_valid_last = 0;
  bit sqe_taken_last = 0;
  int sqe_shown = 0;
  read_t head_list[$];
  read_t inc_list[$];
  done_t done_list[$];
  int refund_expected[3];
  int refund_seen[3];
  int slot_grants[3];
  int slot_frees[3];

  always @(posedge clk) begin
    if (rst_n && !ctl_clear) sample ();
  end

  task automatic sample ();
    // grant taken: the context answer goes out in the next cycle
    ctx_pending = 0;
    gnt_taken   = sqarb_gnt_valid && sqarb_gnt_ready;
    if (sqarb_gnt_valid && sqarb_gnt_ready) begin
      if (rose_at(sq[sqarb_gnt_qid].func, now)) rise_at_grant++;
      if (!sqfetch_ctx_rd_valid || sqfetch_ctx_rd_qid != sqarb_gnt_qid)
        error("no context read for a grant");
      ctx_pending = 1;
      ctx_qid = sqarb_gnt_qid;
      ctx_burst = sqarb_gnt_burst;
      ctx_cls = sqarb_gnt_cls;
      ctx_time = now;
    end else if (sqfetch_ctx_rd_valid) begin
      error("context read without a grant");
    end

    // count raise and AR three cycles after the grant, head write a cycle later
    if (inc_list.size() != 0 && inc_list[0].grant_time + 3 == now) begin
      read_t rd = inc_list.pop_front();
      if (!sqfetch_cnt_inc_valid || sqfetch_cnt_inc_qid != rd.qid || sqfetch_cnt_inc_cnt != rd.cnt ||
          sqfetch_cnt_inc_func != rd.func) begin
        error("count raise does not match the read");
      end
      func_count[rd.func] += rd.cnt;
      read_epoch[rd.grant_time] = tags_func_epoch[rd.func];
      if (rose_at(rd.func, now)) rise_at_f2++;
    end else if (sqfetch_cnt_inc_valid) begin
      error("unexpected count raise");
    end
    if (head_list.size() != 0 && head_list[0].grant_time + 4 == now) begin
      read_t rd = head_list.pop_front();
      if (!sqfetch_fhead_wr_valid || sqfetch_fhead_wr_qid != rd.qid ||
          sqfetch_fhead_wr_value != rd.new_head) begin
        error($sformatf(
              "head write %0d SQ %0d value %0d, expected SQ %0d value %0d",
              sqfetch_fhead_wr_valid,
              sqfetch_fhead_wr_qid,
              sqfetch_fhead_wr_value,
              rd.qid,
              rd.new_head
              ));
      end
      sq[rd.qid].fhead = rd.new_head;
    end else if (sqfetch_fhead_wr_valid) begin
      error("unexpected head write");
    end

    // done, one cycle after the head write
    if (done_list.size() != 0 && done_list[0].due == now) begin
      done_t d = done_list.pop_front();
      if (!sqfetch_done_valid || sqfetch_done_qid != d.qid || sqfetch_done_unused != d.unused) begin
        error($sformatf(
              "done %0d SQ %0d with %0d unused, expected SQ %0d with %0d unused",
              sqfetch_done_valid,
              sqfetch_done_qid,
              sqfetch_done_unused,
              d.qid,
              d.unused
              ));
      end
      inflight[d.qid] = 0;
    end else if (sqfetch_done_valid) begin
      error("unexpected done");
    end

    if (sqfetch_rfd_valid) begin
      refund_seen[sqfetch_rfd_cls] += sqfetch_rfd_cnt;
      if (sqfetch_rfd_cnt == 0) error("refund of zero tags");
    end
    if (sqfetch_slot_free_valid) begin
      slot_frees[sqfetch_slot_free_cls]++;
      slots_out--;
      if (slots_out < 0) error("more slots returned than granted");
    end

    // AR: the oldest read past its F2 cycle is shown. One that waits in the
    // queue unshown after its function stopped is dropped instead, and one
    // shown before stays until it is taken.
    ar_expect = 0;
    if (issue_list.size() != 0 && issue_list[0].grant_time + 3 <= now) begin
      read_t rd = issue_list[0];
      if (ar_shown_grant != rd.grant_time && rd.grant_time + 3 < now && stopped_between(
              rd.func, rd.grant_time + 3, now - 1
          )) begin
        void'(issue_list.pop_front());
        rd.hidden = 1;
        rd.err = 0;
        retire_list.push_back(rd);
        hidden_reads++;
      end else begin
        ar_expect = 1;
      end
    end
    if (sqfetch_arvalid != ar_expect) begin
      error($sformatf("AR valid %0d, expected %0d", sqfetch_arvalid, ar_expect));
    end
    ar_shown_grant = -1;
    if (sqfetch_arvalid && !sqfetch_arready && ar_expect) ar_shown_grant = issue_list[0].grant_time;

    // AR: address, length and the 512-byte rule
    if (sqfetch_arvalid && sqfetch_arready && ar_expect) begin
      begin
        read_t rd = issue_list.pop_front();
        int beats = sqfetch_arlen + 1;
        if (sqfetch_araddr != rd.addr || beats != 2 * rd.cnt) begin
          error($sformatf(
                "AR %h len %0d, expected %h with %0d SQEs",
                sqfetch_araddr,
                sqfetch_arlen,
                rd.addr,
                rd.cnt
                ));
        end
        if ((sqfetch_araddr >> 9) != ((sqfetch_araddr + 64'(beats * 32) - 1) >> 9)) begin
          error($sformatf("AR %h of %0d beats crosses 512 bytes", sqfetch_araddr, beats));
        end
        if (sqfetch_arid[AXI_ID_W-1:RID_SRC_LSB] != RID_SRC_SQFETCH) error("AR ID source");
        if (sqfetch_aruser != rd.func)
          error($sformatf("AR of SQ %0d with user %0d, owner %0d", rd.qid, sqfetch_aruser, rd.func
                ));
        foreach (host_list[i]) begin
          if (host_list[i].id == sqfetch_arid)
            error($sformatf("AR ID %h reused while outstanding", sqfetch_arid));
        end
        host_list.push_back(
            '{id: sqfetch_arid, addr: sqfetch_araddr, beats: beats, sent: 0,
            ready_at: now + $urandom_range(2, latency_max),
            err_beat: ($urandom_range(99) < ERR_PCT) ? $urandom_range(beats - 1) : -1,
            err_resp: $urandom_range(1) ? AXI_RESP_SLVERR : AXI_RESP_DECERR});
        rd.err = host_list[host_list.size()-1].err_beat >= 0;
        rd.err_resp = host_list[host_list.size()-1].err_resp;
        retire_list.push_back(rd);
        reads_seen++;
        if (host_list.size() > max_outstanding) max_outstanding = host_list.size();
        if (host_list.size() > SLOTS) error("more than 16 reads outstanding");
      end
    end

    // SQEs leave in allocation order. A new SQE shows two cycles after
    // retire decided to read it.
    if (sqfetch_sqe_valid && (!sqe_valid_last || sqe_taken_last)) sqe_shown = now;
    sqe_valid_last = sqfetch_sqe_valid;
    sqe_taken_last = sqfetch_sqe_valid && sqfetch_sqe_ready;
    if (sqfetch_sqe_valid && sqfetch_sqe_ready) check_sqe();
    if (sqfetch_chead_wr_valid) check_chead();
    if (sqfetch_cnt_dec_valid || sqfetch_cfs_set || sqfetch_ev_valid) check_drop();
  endtask

  int sqe_index = 0;
  bit chead_due = 0;
  int chead_qid;
  int chead_value;

  task automatic check_sqe();
    read_t rd;
    logic [ADDR_W-1:0] addr;
    if (retire_list.size() == 0) begin
      error("SQE without a read");
      return;
    end
    rd = retire_list[0];
    if (rd.err || rd.hidden) begin
      error($sformatf("SQE of a failed or unissued read of SQ %0d delivered", rd.qid));
      return;
    end
    // a read whose function stopped before retire reached it is dropped
    if (sqe_index == 0 && stopped_between(rd.func, rd.grant_time + 3, sqe_shown - 3)) begin
      error($sformatf("SQE of SQ %0d of stopped function %0d delivered", rd.qid, rd.func));
    end
    // the head written for the last SQE has to be in before this one leaves
    if (chead_due) error("SQE taken before the consumed head of the one before it");
    addr = rd.addr + 64'(sqe_index * 64);
    if (sqfetch_sqe_qid != rd.qid || sqfetch_sqe_cqid != rd.cqid || sqfetch_sqe_cls != rd.cls) begin
      error($sformatf(
            "SQE of SQ %0d CQ %0d class %0d, expected SQ %0d CQ %0d class %0d",
            sqfetch_sqe_qid,
            sqfetch_sqe_cqid,
            sqfetch_sqe_cls,
            rd.qid,
            rd.cqid,
            rd.cls
            ));
    end
    if (sqfetch_sqe_func != rd.func || sqfetch_sqe_local_qid != rd.local_qid ||
        sqfetch_sqe_epoch != read_epoch[rd.grant_time]) begin
      error($sformatf(
            "SQE of SQ %0d with function %0d local %0d epoch %0d, expected %0d %0d %0d",
            rd.qid,
            sqfetch_sqe_func,
            sqfetch_sqe_local_qid,
            sqfetch_sqe_epoch,
            rd.func,
            rd.local_qid,
            read_epoch[rd.grant_time]
            ));
    end
    free_list.push_back('{func: rd.func, due: now + $urandom_range(free_delay_max)});
    if (sqfetch_sqe_data !== {beat_at(addr + 32), beat_at(addr)}) begin
      error($sformatf("SQE data of SQ %0d at %h", rd.qid, addr));
    end
    sqes_seen++;
    sqe_index++;
    // the consumed head moves past each SQE as it is taken
    chead_due = 1;
    chead_qid = rd.qid;
    chead_value =
        ring_add(rd.new_head, sq[rd.qid].size + 1 - (rd.cnt - sqe_index), sq[rd.qid].size);
    if (sqe_index == rd.cnt) begin
      sqe_index = 0;
      void'(retire_list.pop_front());
    end
  endtask

  task automatic check_chead();
    if (!chead_due) begin
      error("consumed head written with no SQE taken");
      return;
    end
    if (sqfetch_chead_wr_qid != chead_qid || sqfetch_chead_wr_value != chead_value) begin
      error($sformatf(
            "consumed head SQ %0d %0d, expected SQ %0d %0d",
            sqfetch_chead_wr_qid,
            sqfetch_chead_wr_value,
            chead_qid,
            chead_value
            ));
    end
    sq[chead_qid].chead = chead_value;
    chead_due = 0;
  endtask

  // A failed read is dropped with CFS and an event. A read of a function
  // that stopped before retire decided on it is dropped without them,
  // whether it failed or not, and so is a read that never went out.
  task automatic check_drop();
    read_t rd;
    bit stopped;
    if (!sqfetch_cnt_dec_valid || sqfetch_cfs_set != sqfetch_ev_valid) begin
      error("count, CFS and event of a dropped read are not together");
      return;
    end
    if (retire_list.size() == 0 || sqe_index != 0) begin
      error("read dropped out of order");
      return;
    end
    rd = retire_list[0];
    stopped = stopped_between(rd.func, rd.grant_time + 3, now - 2);
    if (!rd.err && !stopped) begin
      error($sformatf("read of SQ %0d dropped, neither failed nor stopped", rd.qid));
      return;
    end
    void'(retire_list.pop_front());
    if (sqfetch_cnt_dec_qid != rd.qid || sqfetch_cnt_dec_cnt != rd.cnt ||
        sqfetch_cnt_dec_func != rd.func || sqfetch_cnt_dec_epoch != read_epoch[rd.grant_time])
      error("count lowered wrongly");
    func_count[rd.func] -= rd.cnt;
    refund_expected[rd.cls] += rd.cnt;
    if (stopped) begin
      stopped_drops++;
      if (sqfetch_cfs_set) error($sformatf("CFS for stopped function %0d", rd.func));
      return;
    end
    dropped_reads++;
    if (!sqfetch_cfs_set) error($sformatf("no CFS for a failed read of SQ %0d", rd.qid));
    if (sqfetch_cfs_func != rd.func || sqfetch_ev_data[15:10] != rd.func)
      error($sformatf(
            "CFS of function %0d, event function %0d, expected %0d",
            sqfetch_cfs_func,
            sqfetch_ev_data[15:10],
            rd.func
            ));
    if (sqfetch_ev_data[63:56] != EV_SQ_FETCH_ERR || sqfetch_ev_data[7:0] != rd.qid ||
        sqfetch_ev_data[9:8] != rd.err_resp) begin
      error($sformatf("event %h for SQ %0d resp %0d", sqfetch_ev_data, rd.qid, rd.err_resp));
    end
  endtask

  // driving at the falling edge

  task automatic drive();
    // tags freed
    for (int i = free_list.size() - 1; i >= 0; i--) begin
      if (free_list[i].due <= now) begin
        func_count[free_list[i].func]--;
        free_list.delete(i);
      end
    end

    drive_stop();

    // context answer
    if (ctx_pending) begin
      int q = ctx_qid;
      int n = expected_burst(q, ctx_burst);
      int room = room_of(q, ctx_cls);
      if (room < n) begin
        cut_grants++;
        if (room == 0) zero_room_grants++;
        n = room;
      end
      qctx_sf_owner = FUNC_W'(sq[q].func);
      qctx_sf_local_qid = QID_W'(sq[q].local_qid);
      qctx_sf_base = sq[q].base;
      qctx_sf_size = QPTR_W'(sq[q].size);
      qctx_sf_tail = QPTR_W'(sq[q].tail);
      qctx_sf_fhead = QPTR_W'(sq[q].fhead);
      qctx_sf_cqid = QID_W'(sq[q].cqid);
      qctx_sf_valid = sq[q].valid;
      if (n > 0) begin
        read_t rd;
        rd.qid = q;
        rd.cls = ctx_cls;
        rd.cqid = sq[q].cqid;
        rd.cnt = n;
        rd.addr = sq[q].base + 64'(sq[q].fhead * 64);
        rd.new_head = ring_add(sq[q].fhead, n, sq[q].size);
        rd.grant_time = ctx_time;
        rd.func = sq[q].func;
        rd.local_qid = sq[q].local_qid;
        if (rd.new_head == 0) wraps++;
        issue_list.push_back(rd);
        head_list.push_back(rd);
        inc_list.push_back(rd);
      end else begin
        empty_grants++;
      end
      refund_expected[ctx_cls] += ctx_burst - n;
      slot_grants[ctx_cls]++;
      done_list.push_back('{qid: q, due: ctx_time + 5, unused: ctx_burst - n});
    end else begin
      qctx_sf_base = 'x;
      qctx_sf_size = 'x;
      qctx_sf_tail = 'x;
      qctx_sf_fhead = 'x;
      qctx_sf_cqid = 'x;
      qctx_sf_valid = 'x;
      qctx_sf_owner = 'x;
      qctx_sf_local_qid = 'x;
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      tags_func_count[f*TAGCNT_W+:TAGCNT_W] = TAGCNT_W'(func_count[f]);
      regs_func_tag_quota[f*TAG_QUOTA_W+:TAG_QUOTA_W] = TAG_QUOTA_W'(func_quota[f]);
      tags_func_epoch[f] = func_epoch[f];
    end

    // grants: one slot each, never to a queue still in flight, and often
    // to a function whose stop rises now
    if (!sqarb_gnt_valid || gnt_taken) begin
      sqarb_gnt_valid = 0;
      if ($urandom_range(99) < grant_pct && slots_out < SLOTS) begin
        int q = qids[$urandom_range(QUEUES-1)];
        foreach (qids[i]) begin
          if (rose_at(sq[qids[i]].func, now) && !inflight[qids[i]] && $urandom_range(1))
            q = qids[i];
        end
        if (!inflight[q]) begin
          sqarb_gnt_valid = 1;
          sqarb_gnt_qid = QID_W'(q);
          sqarb_gnt_burst = BURST_W'($urandom_range(1, 8));
          sqarb_gnt_cls = CREDIT_CLS_W'($urandom_range(2));
          inflight[q] = 1;
          slots_out++;
        end
      end
    end

    // doorbells keep the ring below full against the consumed head
    if ($urandom_range(99) < ring_pct) begin
      int q = qids[$urandom_range(QUEUES-1)];
      int used = (sq[q].tail - sq[q].chead + sq[q].size + 1) % (sq[q].size + 1);
      int room = sq[q].size - used;
      if (room > 0)
        sq[q].tail = ring_add(sq[q].tail, $urandom_range(1, room < 20 ? room : 20), sq[q].size);
    end

    // host: one beat per cycle from any read whose latency has passed
    sqfetch_rvalid = 0;
    rd_rid = 'x;
    rd_rdata = 'x;
    rd_rresp = 'x;
    rd_rlast = 'x;
    begin
      int pick = -1;
      int ready_count = 0;
      foreach (host_list[i]) begin
        if (host_list[i].ready_at <= now) begin
          ready_count++;
          if ($urandom_range(ready_count - 1) == 0) pick = i;
        end
      end
      if (pick >= 0 && $urandom_range(99) < 85) begin
        host_rd_t h = host_list[pick];
        if (pick != 0) ooo_beats++;
        sqfetch_rvalid = 1;
        rd_rid = AXI_ID_W'(h.id);
        rd_rdata = beat_at(h.addr + 64'(h.sent * 32));
        rd_rresp = (h.sent == h.err_beat) ? h.err_resp : AXI_RESP_OKAY;
        rd_rlast = h.sent == h.beats - 1;
        host_list[pick].sent++;
        if (host_list[pick].sent == h.beats) host_list.delete(pick);
      end
    end

    sqfetch_arready   = $urandom_range(99) < arready_pct;
    sqfetch_sqe_ready = $urandom_range(99) < sqe_ready_pct;
  endtask


  // Stops of this cycle. An episode stops one VF or several at once for a
  // while, as a function reset does from its stop to its clear step. The
  // function is often one whose grant is being taken or is in the fetch
  // pipeline, so the stop meets the grant and the AR decision.
  task automatic drive_stop();
    if (stop_end != 0 && now >= stop_end) begin
      stop_vec = '0;
      stop_end = 0;
    end else if (stop_end == 0 && stop_pct > 0 && $urandom_range(999) < stop_pct) begin
      int funcs = $urandom_range(3) == 0 ? $urandom_range(2, NUM_VF < 4 ? NUM_VF : 4) : 1;
      for (int i = 0; i < funcs; i++) begin
        int f = $urandom_range(1, NUM_VF);
        case ($urandom_range(
            3
        ))
          0: if (inc_list.size() != 0) f = inc_list[$urandom_range(inc_list.size()-1)].func;
          1: if (issue_list.size() != 0) f = issue_list[issue_list.size()-1].func;
          default: ;
        endcase
        if (f != 0) stop_vec[f] = 1;
      end
      if (stop_vec != 0) begin
        stop_episodes++;
        if ($countones(stop_vec) > 1) multi_stops++;
        stop_end = now + $urandom_range(4, stop_len_max);
      end
    end
    stop_hist[now] = stop_vec;
    ctl_func_stop  = stop_vec[NUM_FUNC-1:0];

    // A grant whose FS cycle is now reads nothing in F2 if its function is
    // stopped now: no count, no AR, no head write, and its burst comes back
    // whole with the done.
    for (int i = inc_list.size() - 1; i >= 0; i--) begin
      read_t rd = inc_list[i];
      if (rd.grant_time + 2 != now || !stop_vec[rd.func]) continue;
      if (rose_at(rd.func, now)) rise_at_fs++;
      f2_stopped++;
      inc_list.delete(i);
      foreach (issue_list[j]) begin
        if (issue_list[j].grant_time == rd.grant_time) begin
          issue_list.delete(j);
          break;
        end
      end
      foreach (head_list[j]) begin
        if (head_list[j].grant_time == rd.grant_time) begin
          head_list.delete(j);
          break;
        end
      end
      foreach (done_list[j]) begin
        if (done_list[j].due == rd.grant_time + 5) done_list[j].unused += rd.cnt;
      end
      refund_expected[rd.cls] += rd.cnt;
    end
  endtask

  // Quotas: every function at NUM_TAGS, or small quotas that cut bursts,
  // some below the reserve or the count
  task automatic set_quotas(bit tight);
    for (int f = 0; f < NUM_FUNC; f++) begin
      func_quota[f] = tight ? $urandom_range(0, 3 * TAG_RESERVE + 24) : NUM_TAGS;
    end
  endtask

  task automatic traffic(int cycles);
    for (int cycle = 0; cycle < cycles; cycle++) begin
      if (cycle % 2000 == 0) begin
        grant_pct = $urandom_range(20, 100);
        ring_pct = $urandom_range(5, 80);
        arready_pct = $urandom_range(30, 100);
        sqe_ready_pct = $urandom_range(20, 100);
        latency_max = $urandom_range(3, 300);
        set_quotas($urandom_range(1));
        stop_pct = NUM_VF == 0 ? 0 : $urandom_range(0, 20);
      end
      if ($urandom_range(199) == 0) begin
        int f = $urandom_range(NUM_FUNC - 1);
        func_epoch[f] = !func_epoch[f];
      end
      @(negedge clk);
      now++;
      drive();
    end
  endtask

  // Stops under a slow AR channel, so that ARs wait in the queue when the
  // stop of their function rises
  task automatic stop_traffic(int cycles);
    grant_pct = 100;
    ring_pct = 60;
    arready_pct = 15;
    sqe_ready_pct = 80;
    latency_max = 40;
    set_quotas(0);
    stop_pct = NUM_VF == 0 ? 0 : 200;
    stop_len_max = 30;
    repeat (cycles) begin
      @(negedge clk);
      now++;
      drive();
    end
  endtask

  task automatic drain();
    stop_pct = 0;
    grant_pct = 0;
    ring_pct = 0;
    arready_pct = 100;
    sqe_ready_pct = 100;
    repeat (2000) begin
      @(negedge clk);
      now++;
      drive();
    end
  endtask

  // rst_n in mid-traffic: whatever was in flight is forgotten on both sides,
  // and the first grant comes in the first cycle after the reset
  task automatic reset_in_traffic();
    @(negedge clk);
    now++;
    rst_n = 1'b0;
    sqarb_gnt_valid = 0;
    sqfetch_rvalid = 0;
    stop_vec = '0;
    stop_end = 0;
    ctl_func_stop = '0;
    ar_shown_grant = -1;
    sqe_valid_last = 0;
    sqe_taken_last = 0;
    issue_list.delete();
    retire_list.delete();
    host_list.delete();
    head_list.delete();
    inc_list.delete();
    done_list.delete();
    for (int q = 0; q < NUM_Q; q++) begin
      inflight[q] = 0;
      sq[q].chead = sq[q].fhead;
    end
    foreach (refund_seen[i]) begin
      refund_seen[i] = 0;
      refund_expected[i] = 0;
      slot_grants[i] = 0;
      slot_frees[i] = 0;
    end
    slots_out = 0;
    free_list.delete();
    foreach (func_count[f]) func_count[f] = 0;
    chead_due   = 0;
    sqe_index   = 0;
    ctx_pending = 0;
    gnt_taken   = 0;
    repeat (3) @(negedge clk);
    now += 3;
    rst_n = 1'b1;
    grant_pct = 100;
    drive();
  endtask

  task automatic setup_queues();
    for (int i = 0; i < QUEUES; i++) begin
      int q;
      do q = $urandom_range(NUM_Q - 1); while (sq[q].valid || (NUM_Q <= QUEUES && i >= NUM_Q));
      qids[i] = q;
      sq[q].valid = $urandom_range(99) < 92;
      sq[q].base = {$urandom(), $urandom_range(1023) << 12};
      case ($urandom_range(
          3
      ))
        0: sq[q].size = $urandom_range(1, 9);
        1: sq[q].size = $urandom_range(10, 64);
        2: sq[q].size = $urandom_range(65, 4000);
        default: sq[q].size = 65535;
      endcase
      sq[q].fhead = $urandom_range(sq[q].size);
      sq[q].tail = sq[q].fhead;
      sq[q].chead = sq[q].fhead;
      sq[q].cqid = $urandom_range(NUM_Q - 1);
      sq[q].func = $urandom_range(NUM_FUNC - 1);
      sq[q].local_qid = $urandom_range(NUM_Q - 1);
    end
  endtask

  initial begin
    ctl_clear = 0;
    ctl_func_stop = '0;
    sqarb_gnt_valid = 0;
    sqfetch_rvalid = 0;
    sqfetch_arready = 0;
    sqfetch_sqe_ready = 0;
    qctx_sf_owner = '0;
    qctx_sf_local_qid = '0;
    foreach (func_count[f]) begin
      func_count[f] = 0;
      func_epoch[f] = 0;
    end
    set_quotas(0);
    foreach (refund_seen[i]) begin
      refund_seen[i] = 0;
      refund_expected[i] = 0;
      slot_grants[i] = 0;
      slot_frees[i] = 0;
    end
    gnt_taken   = 0;
    ctx_pending = 0;
    for (int q = 0; q < NUM_Q; q++) begin
      sq[q] = '{
          valid: 0,
          base: 0,
          size: 1,
          tail: 0,
          fhead: 0,
          chead: 0,
          cqid: 0,
          func: 0,
          local_qid: 0
      };
      inflight[q] = 0;
    end
    if (NUM_Q < QUEUES) $fatal(1, "the testbench needs %0d queues", QUEUES);
    setup_queues();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    traffic(CYCLES / 2);
    reset_in_traffic();
    traffic(CYCLES / 2);
    stop_traffic(CYCLES / 10);
    drain();

    // a controller-reset clear while idle, then traffic again
    @(negedge clk);
    now++;
    ctl_clear = 1;
    drive();
    @(negedge clk);
    now++;
    ctl_clear = 0;
    drive();
    traffic(2000);
    drain();

    $display("sqfetch: %0d reads, %0d SQEs, %0d dropped reads, %0d empty grants, %0d wraps,",
             reads_seen, sqes_seen, dropped_reads, empty_grants, wraps);
    $display("sqfetch: up to %0d reads outstanding, %0d beats out of order", max_outstanding,
             ooo_beats);
    $display("sqfetch: %0d bursts cut to the quota room, %0d of them to zero, CC.AMS %0d",
             cut_grants, zero_room_grants, regs_cc[CC_AMS_LSB+:CC_AMS_W]);
    $display(
        "sqfetch: %0d stops (%0d of several functions), %0d grants retired in F2, %0d queued ARs dropped, %0d reads dropped at retire",
        stop_episodes, multi_stops, f2_stopped, hidden_reads, stopped_drops);
    $display(
        "sqfetch: stops rising with a grant %0d, with an FS cycle %0d, with an AR decision %0d",
        rise_at_grant, rise_at_fs, rise_at_f2);
    foreach (func_count[f]) begin
      if (func_count[f] != 0)
        error($sformatf("function %0d still counts %0d tags", f, func_count[f]));
    end
    if (!sqfetch_idle) error("not idle at the end");
    if (retire_list.size() != 0 || issue_list.size() != 0) error("reads never retired");
    if (slots_out != 0) error($sformatf("%0d slots never returned", slots_out));
    for (int c = 0; c < 3; c++) begin
      if (refund_seen[c] != refund_expected[c]) begin
        error($sformatf(
              "class %0d got %0d tags back, expected %0d", c, refund_seen[c], refund_expected[c]));
      end
      if (slot_frees[c] != slot_grants[c]) begin
        error($sformatf(
              "class %0d got %0d slots back for %0d grants", c, slot_frees[c], slot_grants[c]));
      end
    end
    if (reads_seen < CYCLES / 50 || wraps == 0 || empty_grants == 0 || ooo_beats == 0 ||
        max_outstanding < 8 || (ERR_PCT > 0 && dropped_reads == 0) || cut_grants == 0 ||
        zero_room_grants == 0) begin
      error("the traffic missed a case");
    end
    if (NUM_VF > 0 && (multi_stops == 0 || f2_stopped == 0 || hidden_reads == 0 ||
        stopped_drops == 0 || rise_at_grant == 0 || rise_at_fs == 0 || rise_at_f2 == 0)) begin
      error("the stops missed a case");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(20 * (CYCLES + 10000));
    $fatal(1, "watchdog: the test did not finish");
  end

endmodule
