// nd_sqarb against a cycle model of its arbitration and credit rules

module tb;

  parameter int NUM_IOQ = 128;
  parameter int NUM_TAGS = 1024;
  parameter int NUM_RD = 48;
  parameter int NUM_VF = 32;
  parameter int CYCLES = 30000;

  `include "nd_defs.vh"
  `include "nd_params.vh"
  `include "nd_regmap.vh"

  localparam int SLOTS = FETCH_SLOTS;
  localparam int NUM_CLS = 3;
  localparam int ADMIN_GROUP = 4;
  localparam int VF_GROUP = 5;
  localparam int FALLBACK_GROUP = 6;
  localparam int NUM_GROUPS = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic ctl_clear;
  logic ctl_stop_all;
  logic ctl_stop_io;
  logic [NUM_FUNC-1:0] ctl_func_stop;
  logic [31:0] regs_cc;
  logic [2:0] regs_arb_ab;
  logic [7:0] regs_arb_hpw;
  logic [7:0] regs_arb_mpw;
  logic [7:0] regs_arb_lpw;
  logic [NUM_Q-1:0] qctx_sq_work;
  logic [CLS_W*NUM_Q-1:0] qctx_sq_class;
  logic [FUNC_W*NUM_Q-1:0] qctx_sq_owner;
  logic [NUM_Q-1:0] qctx_sq_admin;
  logic [NUM_FUNC-1:0] tags_func_room_io;
  logic [NUM_FUNC-1:0] tags_func_room_admin;
  logic tags_pf_room_urgent;
  logic [NUM_FUNC-1:0] tags_func_ample_io;
  logic [NUM_FUNC-1:0] tags_func_ample_admin;
  logic tags_pf_ample_urgent;
  wire sqarb_gnt_valid;
  logic sqarb_gnt_ready;
  wire [QID_W-1:0] sqarb_gnt_qid;
  wire [BURST_W-1:0] sqarb_gnt_burst;
  wire [CREDIT_CLS_W-1:0] sqarb_gnt_cls;
  logic sqfetch_done_valid;
  logic [QID_W-1:0] sqfetch_done_qid;
  logic [BURST_W-1:0] sqfetch_done_unused;
  logic sqfetch_rfd_valid;
  logic [CREDIT_CLS_W-1:0] sqfetch_rfd_cls;
  logic [BURST_W-1:0] sqfetch_rfd_cnt;
  logic sqfetch_slot_free_valid;
  logic [CREDIT_CLS_W-1:0] sqfetch_slot_free_cls;
  logic tags_free_valid;
  logic [CREDIT_CLS_W-1:0] tags_free_cls;
  wire [NUM_Q-1:0] sqarb_sq_busy;
  wire [1:0] sqarb_gnt_busy;
  wire [NUM_FUNC-1:0] sqarb_func_busy;

  nd_sqarb #(
      .NUM_IOQ (NUM_IOQ),
      .NUM_TAGS(NUM_TAGS),
      .NUM_RD  (NUM_RD),
      .NUM_VF  (NUM_VF)
  ) dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .ctl_clear              (ctl_clear),
      .ctl_stop_all           (ctl_stop_all),
      .ctl_stop_io            (ctl_stop_io),
      .ctl_func_stop          (ctl_func_stop),
      .regs_cc                (regs_cc),
      .regs_arb_ab            (regs_arb_ab),
      .regs_arb_hpw           (regs_arb_hpw),
      .regs_arb_mpw           (regs_arb_mpw),
      .regs_arb_lpw           (regs_arb_lpw),
      .qctx_sq_work           (qctx_sq_work),
      .qctx_sq_class          (qctx_sq_class),
      .qctx_sq_owner          (qctx_sq_owner),
      .qctx_sq_admin          (qctx_sq_admin),
      .tags_func_room_io      (tags_func_room_io),
      .tags_func_room_admin   (tags_func_room_admin),
      .tags_pf_room_urgent    (tags_pf_room_urgent),
      .tags_func_ample_io     (tags_func_ample_io),
      .tags_func_ample_admin  (tags_func_ample_admin),
      .tags_pf_ample_urgent   (tags_pf_ample_urgent),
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
      .tags_free_valid        (tags_free_valid),
      .tags_free_cls          (tags_free_cls),
      .sqarb_sq_busy          (sqarb_sq_busy),
      .sqarb_gnt_busy         (sqarb_gnt_busy),
      .sqarb_func_busy        (sqarb_func_busy)
  );

  // environment: queues, fetches in flight and credit returns

  typedef struct {
    int due;
    int cls;
    int cnt;
    int func;
  } ret_t;

  typedef struct {
    int due;
    int qid;
    int unused;
  } done_t;

  int pending[NUM_Q];
  int prio[NUM_Q];
  ret_t rfd_list[$];
  ret_t slot_list[$];
  ret_t tag_list[$];
  done_t done_list[$];
  done_t drain_list[$];
  int now = 0;

  // knobs of the current phase
  int ring_pct;
  int ready_pct;
  int tag_delay_max;
  int slot_delay_max;
  bit hold_tags;
  bit hold_slots;
  int active_lo;
  int active_hi;

  // reference model of the arbiter

  bit wrr;
  bit [NUM_Q-1:0] mask;
  bit [NUM_Q-1:0] mask_before;
  bit [NUM_Q-1:0] elig_prev;
  bit [NUM_Q-1:0] work_prev;
  bit [NUM_Q-1:0] work_raw_prev;
  bit class_work_prev[NUM_GROUPS];
  int ptr[NUM_GROUPS];
  int wrr_cur;
  int tag_used[NUM_CLS];
  int slot_used[NUM_CLS];
  int tag_total;
  int slot_total;

  // Weighted round robin credits in commands, per class. The weights are
  // registered, so full holds weight + 1 as of the last cycle.
  int credit[4];
  int full[4];
  int burst_cap = SQ_BURST_MAX;
  int refund_class;
  int refund_cnt;

  // grant output of the last cycle
  bit prev_valid;
  bit prev_take;
  int take_qid;
  int take_burst;
  int take_cls;

  // expected decision of the current cycle, checked in the next
  bit exp_valid;
  int exp_qid;
  int exp_burst;
  int exp_cls;
  int exp_wrr;
  bit exp_shared_full;
  bit exp_start;
  bit exp_clear;
  bit exp_idle[4];
  int exp_full[4];
  int exp_refund_class;
  int exp_refund_cnt;
  bit last_decided;
  int last_qid;

  int errors = 0;
  int decisions = 0;
  int urgent_reserve_grants = 0;
  int admin_reserve_grants = 0;
  int busy_cycles = 0;
  int busy_grants = 0;
  int missed_grants = 0;
  bit could_last = 0;
  int round_starts = 0;
  int weighted_grants[4];
  int weighted_sqes[4];

  // rounds of the weighted grants, for the share measurements: the round of
  // each grant waits until its fetch is modelled
  int round = 0;
  int exp_round;
  int grant_round[$];
  int round_sqes[int][4];
  bit count_rounds = 0;

  // Functions: the owner and admin bit of every SQ as nd_qctx shows them,
  // and the quota room flags of nd_tags. Pair 0 is the PF's admin SQ.
  int owner[NUM_Q];
  bit admin[NUM_Q];

  // Function stop: the stop bits of the last cycle, which stage 2 checks
  // against its candidates, and the busy bits expected in the next cycle
  // from the work, candidates and grants in flight of this one.
  bit [NUM_FUNC-1:0] stop_prev;
  bit [NUM_FUNC-1:0] busy_next;
  bit busy_armed = 0;
  int stop_episodes = 0;
  int multi_stops = 0;
  int stopped_cands = 0;
  int rise_with_grant = 0;
  int busy_fell = 0;

  function automatic bit admin_member(int q);
    return q == 0 || admin[q];
  endfunction

  function automatic bit vf_member(int q);
    return !admin_member(q) && owner[q] != 0;
  endfunction

  function automatic int group_of(int q);
    if (admin_member(q)) return ADMIN_GROUP;
    if (owner[q] != 0) return VF_GROUP;
    if (!wrr) return QPRIO_HIGH;
    return prio[q];
  endfunction

  function automatic bit weighted_class(int q);
    return wrr && group_of(q) >= QPRIO_HIGH && group_of(q) <= QPRIO_LOW;
  endfunction

  function automatic int cls_of(int q);
    if (admin_member(q)) return CRD_ADMIN;
    if (group_of(q) == QPRIO_URGENT && wrr) return CRD_URGENT;
    return CRD_NORMAL;
  endfunction

  // quota room of an SQ, by owner and class
  function automatic bit room_of(int q);
    if (admin_member(q)) return tags_func_room_admin[owner[q]];
    // round robin lets the PF's I/O SQs use the urgent reserve
    if (owner[q] == 0 && (!wrr || prio[q] == QPRIO_URGENT)) return tags_pf_room_urgent;
    return tags_func_room_io[owner[q]];
  endfunction

  function automatic bit ample_of(int q);
    if (admin_member(q)) return tags_func_ample_admin[owner[q]];
    if (owner[q] == 0 && (!wrr || prio[q] == QPRIO_URGENT)) return tags_pf_ample_urgent;
    return tags_func_ample_io[owner[q]];
  endfunction

  // Tags that a grant of an SQ may take within its function's quota: admin
  // up to the quota, urgent up to one reserve below it, normal below that.
  function automatic int level_of(int q);
    if (admin_member(q)) return 2;
    if (wrr && owner[q] == 0 && prio[q] == QPRIO_URGENT) return 1;
    return 0;
  endfunction

  // A grant of SQ g holds back SQ q while q lacks ample room, if both belong
  // to one function and g may take the tags that q needs.
  function automatic bit holds_back(int g, int q);
    return owner[g] == owner[q] && level_of(g) >= level_of(q);
  endfunction

  // SQs held back in the next cycle, by grants in flight after this cycle's
  // done and by this cycle's grant. The PF's normal and urgent SQs have
  // flags of their own, which hold whether or not the PF has such an SQ.
  bit block_prev[NUM_Q];
  bit pf_normal_block_prev;
  bit pf_urgent_block_prev;
  int held_vf_cycles = 0;

  function automatic bit in_flight_after_done(int k);
    return mask[k] && !(sqfetch_done_valid && sqfetch_done_qid == k);
  endfunction

  task automatic block_update();
    bit pf_any = exp_valid && owner[exp_qid] == 0;
    bit pf_high = pf_any && level_of(exp_qid) >= 1;
    for (int q = 0; q < NUM_Q; q++) begin
      bit held = exp_valid && holds_back(exp_qid, q);
      for (int k = 0; k < NUM_Q; k++) if (in_flight_after_done(k) && holds_back(k, q)) held = 1;
      block_prev[q] = held && !ample_of(q);
    end
    for (int k = 0; k < NUM_Q; k++) begin
      if (in_flight_after_done(k) && owner[k] == 0) begin
        pf_any = 1;
        if (level_of(k) >= 1) pf_high = 1;
      end
    end
    pf_normal_block_prev = pf_any && !(wrr ? tags_func_ample_io[0] : tags_pf_ample_urgent);
    pf_urgent_block_prev = pf_high && !tags_pf_ample_urgent;
  endtask

  function automatic int rsv_left(int used, int reserve);
    return (used < reserve) ? reserve - used : 0;
  endfunction

  // Each class draws on the shared pool first, and no class may take what is
  // left of another class's reserve. In round-robin mode there is no urgent
  // class, so its reserve is open to every queue.
  function automatic int tag_avail(int cls);
    int free = NUM_TAGS - tag_total;
    int adm = rsv_left(tag_used[CRD_ADMIN], TAG_RESERVE);
    int urg = rsv_left(tag_used[CRD_URGENT], TAG_RESERVE);
    if (!wrr) urg = 0;
    case (cls)
      CRD_ADMIN: return free - urg;
      CRD_URGENT: return free - adm;
      default: return free - adm - urg;
    endcase
  endfunction

  function automatic int slot_avail(int cls);
    int free = SLOTS - slot_total;
    int adm = rsv_left(slot_used[CRD_ADMIN], 1);
    int urg = rsv_left(slot_used[CRD_URGENT], 1);
    if (!wrr) urg = 0;
    case (cls)
      CRD_ADMIN: return free - urg;
      CRD_URGENT: return free - adm;
      default: return free - adm - urg;
    endcase
  endfunction

  function automatic bit credit_ok(int cls);
    return tag_avail(cls) > 0 && slot_avail(cls) > 0;
  endfunction

  // stage 1 as seen by stage 2: the first eligible queue of the group at or
  // after its pointer, from last cycle's eligibility less last cycle's grant
  function automatic int candidate(int group);
    if (group == VF_GROUP || group == FALLBACK_GROUP) return turn_cand[group];
    for (int step = 0; step < NUM_Q; step++) begin
      int q = (ptr[group] + step) % NUM_Q;
      if (elig_prev[q] && group_of(q) == group && !(last_decided && last_qid == q)) begin
        return q;
      end
    end
    return -1;
  endfunction

  // A candidate registered as the stop of its function rose is passed over,
  // and so is one of a group that waits in its turns. A VF candidate is also
  // passed over while a grant of its function holds it back or while its VF
  // waits in its turns.
  function automatic int live_candidate(int group);
    int q = candidate(group);
    if (q >= 0 && stop_prev[owner[q]]) return -1;
    if (q >= 0 && group < VF_GROUP && group_wait[group]) return -1;
    return q;
  endfunction

  function automatic int free_candidate(int group);
    int q = live_candidate(group);
    if (q >= 0 && (block_prev[q] || vf_hold[q])) return -1;
    return q;
  endfunction

  // Turns between functions. The VF and fallback candidates depend on the
  // served marks of the cycle before, so they are kept as registers of the
  // model and formed at the end of each cycle from that cycle's state.
  int turn_cand[NUM_GROUPS];
  bit served[NUM_Q];
  bit debt[NUM_Q];
  bit pf_served;
  bit all_debt;
  bit admin_last;
  bit exp_round_end;
  bit exp_pf_cand;
  int exp_group;
  int func_grants[NUM_FUNC];

  // Round-robin pick of the VF searches: the first request among the SQs
  // ahead of their VF's last grant, else the first request.
  function automatic int first_ahead(bit req[NUM_Q]);
    for (int q = 0; q < NUM_Q; q++) if (req[q] && ahead[q]) return q;
    for (int q = 0; q < NUM_Q; q++) if (req[q]) return q;
    return -1;
  endfunction

  // Turns inside a group. Every VF has a pointer, the ahead bits of its SQs,
  // and every other group uses ptr. A grant marks the SQs of its group (or
  // VF) that lie between the last grant and itself, if the group has a fetch
  // in flight, and otherwise clears the group's marks. A group waits while a
  // marked SQ holds work and one of its fetches is in flight. A VF SQ is
  // also skipped while it is behind the pointer and an SQ ahead of it holds
  // work. All of it comes from the raw work and the grant mask as they stand
  // in the cycle of the grant.
  bit ahead[NUM_Q];
  bit mark[NUM_Q];
  bit skip[NUM_Q];
  bit vf_wait[NUM_Q];
  bit vf_hold[NUM_Q];
  bit wrap_hold[NUM_Q];
  bit group_wait[VF_GROUP];
  int wrap_holds = 0;

  function automatic bit between(int start, int q, int granted);
    if (q == granted) return 0;
    if (start <= granted) return q >= start && q < granted;
    return q >= start || q < granted;
  endfunction

  function automatic bit vf_between(int q, int granted);
    if (q == granted) return 0;
    if (ahead[granted]) return ahead[q] && q < granted;
    return ahead[q] || q < granted;
  endfunction

  function automatic bit same_vf(int q, int c);
    return c >= 0 && vf_member(q) && owner[q] == owner[c];
  endfunction

  task automatic turn_update(int granted, int left);
    bit mark_next[NUM_Q] = mark;
    bit ahead_before[NUM_Q] = ahead;
    bit wrapped = granted >= 0 && !ahead[granted];
    bit func_ahead[NUM_FUNC];
    bit func_held[NUM_FUNC];
    bit func_busy[NUM_FUNC];
    bit busy = 0;
    bit later = 0;
    bit held = 0;
    foreach (func_ahead[f]) begin
      func_ahead[f] = 0;
      func_held[f]  = 0;
      func_busy[f]  = 0;
    end

    // the PF groups and the admin group
    for (int g = 0; g < VF_GROUP; g++) begin
      bit taken = exp_valid && exp_group == g;
      bit group_busy = 0;
      bit group_held = 0;
      bit group_held_after = 0;
      for (int q = 0; q < NUM_Q; q++) begin
        if (group_of(q) != g) continue;
        if (mask[q]) group_busy = 1;
        if (mark[q] && work_raw_prev[q]) group_held = 1;
        if (taken && q != exp_qid && (mark[q] || between(ptr[g], q, exp_qid)) && work_raw_prev[q])
          group_held_after = 1;
      end
      group_wait[g] = group_busy && (taken ? group_held_after : group_held);
      if (taken)
        for (int q = 0; q < NUM_Q; q++)
        if (group_of(q) == g)
          mark_next[q] = group_busy && q != exp_qid && (mark[q] || between(ptr[g], q, exp_qid));
    end

    // the VFs, which wait on any fetch of theirs, an admin one included
    for (int q = 0; q < NUM_Q; q++) begin
      if (mask[q]) func_busy[owner[q]] = 1;
      if (!vf_member(q)) continue;
      if (ahead[q] && work_raw_prev[q]) func_ahead[owner[q]] = 1;
      if (mark[q] && work_raw_prev[q]) func_held[owner[q]] = 1;
    end
    if (granted >= 0) begin
      busy = func_busy[owner[granted]];
      for (int q = 0; q < NUM_Q; q++) begin
        if (!same_vf(q, granted)) continue;
        if (q > granted && work_raw_prev[q]) later = 1;
        if (q != granted && (mark[q] || vf_between(q, granted)) && work_raw_prev[q]) held = 1;
      end
      for (int q = 0; q < NUM_Q; q++)
      if (same_vf(q, granted))
        mark_next[q] = busy && q != granted && (mark[q] || vf_between(q, granted));
    end
    for (int q = 0; q < NUM_Q; q++) begin
      bit ahead_work;
      if (!vf_member(q)) begin
        ahead[q] = 0;
        skip[q] = 0;
        vf_wait[q] = 0;
        vf_hold[q] = 0;
        wrap_hold[q] = 0;
        continue;
      end
      if (same_vf(q, granted)) begin
        ahead[q]   = q > granted;
        ahead_work = later;
        vf_wait[q] = busy && held;
      end else begin
        ahead_work = func_ahead[owner[q]];
        vf_wait[q] = func_held[owner[q]] && func_busy[owner[q]];
      end
      skip[q] = (!ahead[q] && ahead_work) || vf_wait[q];
      // The candidates of the next cycle were found with the old pointer,
      // which a grant that wrapped round its VF leaves behind it.
      wrap_hold[q] = same_vf(q, granted) && q > granted && wrapped && ahead_before[q];
      vf_hold[q] = vf_wait[q] || (same_vf(q, granted) && q <= granted) || wrap_hold[q] ||
          (same_vf(q, left) && q != left);
    end
    mark = mark_next;
  endtask

  // end of the cycle just predicted: stage 1 of the VF and fallback groups
  // and the marks, from this cycle's eligibility and decision
  task automatic turns_update();
    bit req[NUM_Q];
    bit vf_elig[NUM_Q];
    int next_vf;
    int next_fb;
    int vf_owner = turn_cand[VF_GROUP] >= 0 ? owner[turn_cand[VF_GROUP]] : 0;
    int fb_owner = turn_cand[FALLBACK_GROUP] >= 0 ? owner[turn_cand[FALLBACK_GROUP]] : 0;
    bit take_vf = exp_valid && exp_group == VF_GROUP;
    bit take_fb = exp_valid && exp_group == FALLBACK_GROUP;
    bit take_end = exp_valid && exp_round_end;
    bit fresh = all_debt && !exp_pf_cand;
    bit vf_was_served = turn_cand[VF_GROUP] >= 0 && served[turn_cand[VF_GROUP]];
    bit any_free = 0;
    for (int q = 0; q < NUM_Q; q++) vf_elig[q] = elig_prev[q] && vf_member(q) && !skip[q];

    // VF group
    if (take_vf) begin
      for (int q = 0; q < NUM_Q; q++) req[q] = vf_elig[q] && !served[q] && q != turn_cand[VF_GROUP];
    end else if (take_end) begin
      for (int q = 0; q < NUM_Q; q++)
      req[q] = vf_elig[q] && !(debt[q] && !fresh) &&
            !(q == turn_cand[FALLBACK_GROUP] && !exp_pf_cand);
    end else begin
      for (int q = 0; q < NUM_Q; q++) req[q] = vf_elig[q] && !served[q];
    end
    next_vf = first_ahead(req);

    // fallback group, which skips the VF candidate
    if (take_fb) begin
      for (int q = 0; q < NUM_Q; q++) req[q] = vf_elig[q] && q != turn_cand[FALLBACK_GROUP];
    end else begin
      for (int q = 0; q < NUM_Q; q++) req[q] = vf_elig[q] && q != turn_cand[VF_GROUP];
    end
    next_fb = first_ahead(req);

    // all in debt, as registered for the next cycle
    for (int q = 0; q < NUM_Q; q++) begin
      bit in_debt = debt[q] || (take_vf && vf_was_served && vf_member(q) && owner[q] == vf_owner);
      if (vf_elig[q] && !in_debt) any_free = 1;
    end

    // marks
    if (take_end) begin
      pf_served = exp_group != FALLBACK_GROUP;
      for (int q = 0; q < NUM_Q; q++) begin
        served[q] = (debt[q] && !fresh) || (take_fb && vf_member(q) && owner[q] == fb_owner);
        debt[q]   = 0;
      end
    end else begin
      if (exp_valid && exp_group <= QPRIO_LOW && exp_group != QPRIO_URGENT) pf_served = 1;
      if (take_vf) begin
        for (int q = 0; q < NUM_Q; q++) begin
          if (vf_member(q) && owner[q] == vf_owner) begin
            if (vf_was_served) debt[q] = 1;
            else served[q] = 1;
          end
        end
      end
    end
    all_debt   = !take_end && !any_free;
    admin_last = exp_valid && exp_group == ADMIN_GROUP && !ctl_stop_io;
    turn_update(take_vf ? turn_cand[VF_GROUP] : take_fb ? turn_cand[FALLBACK_GROUP] : -1,
                take_vf ? -1 : turn_cand[VF_GROUP]);
    turn_cand[VF_GROUP] = next_vf;
    turn_cand[FALLBACK_GROUP] = next_fb;
    if ((next_vf >= 0 && wrap_hold[next_vf]) || (next_fb >= 0 && wrap_hold[next_fb])) wrap_holds++;
  endtask

  function automatic int weight(int group);
    case (group)
      QPRIO_HIGH: return regs_arb_hpw;
      QPRIO_MEDIUM: return regs_arb_mpw;
      default: return regs_arb_lpw;
    endcase
  endfunction

  function automatic int min2(int a, int b);
    return a < b ? a : b;
  endfunction

  // Weighted round robin in commands. A class may be granted while its
  // credit is above zero, and its burst is cut to that credit. The turn
  // stays with the class of the last grant while it has a candidate and
  // credit, and then passes in the order high, medium, low to the next class
  // that has both. A class with work and credit but no candidate keeps the
  // round open, so a class without credit then waits. A round starts in a
  // cycle in which some class has a candidate and no class with work has
  // credit, and that cycle's grant sees the credits after the round add.
  function automatic bit weighted_live();
    for (int g = QPRIO_HIGH; g <= QPRIO_LOW; g++) if (class_work_prev[g] && credit[g] > 0) return 1;
    return 0;
  endfunction

  function automatic bit weighted_ok(int g, bit start);
    return live_candidate(g) >= 0 && (credit[g] > 0 || start);
  endfunction

  // the PF's I/O SQs can be granted in this cycle
  function automatic bit pf_grantable();
    bit start = 0;
    if (pf_normal_block_prev) return 0;
    if (!wrr) return live_candidate(QPRIO_HIGH) >= 0;
    for (int g = QPRIO_HIGH; g <= QPRIO_LOW; g++) if (live_candidate(g) >= 0) start = 1;
    start = start && !weighted_live();
    for (int g = QPRIO_HIGH; g <= QPRIO_LOW; g++) if (weighted_ok(g, start)) return 1;
    return 0;
  endfunction

  task automatic predict();
    bit out_free = !sqarb_gnt_valid || sqarb_gnt_ready;
    bit any_weighted = 0;
    bit in_flight[NUM_GROUPS];
    int cand[NUM_GROUPS];
    int cap = burst_cap;
    bit ok_urgent;
    bit pf_turn;
    bit vf_present = live_candidate(VF_GROUP) >= 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      cand[g] = live_candidate(g);
      if (candidate(g) >= 0 && stop_prev[owner[candidate(g)]]) stopped_cands++;
    end
    cand[ADMIN_GROUP] = free_candidate(ADMIN_GROUP);
    cand[VF_GROUP] = free_candidate(VF_GROUP);
    cand[FALLBACK_GROUP] = free_candidate(FALLBACK_GROUP);

    // credit state of this cycle, whatever the decision
    foreach (in_flight[g]) in_flight[g] = 0;
    for (int q = 1; q < NUM_Q; q++) if (mask_before[q]) in_flight[group_of(q)] = 1;
    for (int g = QPRIO_HIGH; g <= QPRIO_LOW; g++) begin
      exp_full[g] = full[g];
      exp_idle[g] = !wrr || (!class_work_prev[g] && !in_flight[g]);
      if (cand[g] >= 0) any_weighted = 1;
    end
    exp_start = wrr && any_weighted && !weighted_live();
    exp_clear = ctl_clear;
    exp_refund_class = refund_class;
    exp_refund_cnt = refund_cnt;
    if (exp_start) round++;
    exp_round = round;
    mask_before = mask;

    exp_valid = 0;
    exp_qid = -1;
    exp_wrr = -1;
    exp_group = -1;
    exp_round_end = 0;
    exp_pf_cand = pf_grantable();
    if (!out_free || ctl_stop_all || ctl_clear) return;
    // admin never twice in a row while the PF's urgent class can go
    ok_urgent = wrr && cand[QPRIO_URGENT] >= 0 && credit_ok(CRD_URGENT) && !pf_urgent_block_prev;
    pf_turn   = !pf_served && exp_pf_cand;
    if (cand[ADMIN_GROUP] >= 0 && credit_ok(CRD_ADMIN) && !(admin_last && ok_urgent)) begin
      exp_group = ADMIN_GROUP;
    end else if (!ctl_stop_io) begin
      if (ok_urgent) begin
        exp_group = QPRIO_URGENT;
      end else if (credit_ok(CRD_NORMAL)) begin
        if (pf_turn) begin
          exp_group = QPRIO_HIGH;
        end else if (cand[VF_GROUP] >= 0) begin
          exp_group = VF_GROUP;
        end else if (!vf_present && (exp_pf_cand || cand[FALLBACK_GROUP] >= 0)) begin
          exp_round_end = 1;
          exp_group = exp_pf_cand ? QPRIO_HIGH : FALLBACK_GROUP;
        end
      end
    end
    // the PF's own mechanism
    if (exp_group == QPRIO_HIGH && wrr) begin
      int order[3];
      int cur = wrr_cur - 1;
      order[0]  = wrr_cur;
      order[1]  = 1 + (cur + 1) % 3;
      order[2]  = 1 + (cur + 2) % 3;
      exp_group = -1;
      foreach (order[i]) begin
        if (exp_group < 0 && cand[order[i]] >= 0 && (credit[order[i]] > 0 || exp_start)) begin
          exp_group = order[i];
          exp_wrr   = order[i];
        end
      end
    end
    if (exp_group >= 0) begin
      exp_valid = 1;
      exp_qid   = cand[exp_group];
    end
    if (exp_valid) begin
      exp_cls   = cls_of(exp_qid);
      exp_burst = min2(tag_avail(exp_cls), cap);
      func_grants[owner[exp_qid]]++;
      if (exp_wrr >= 0) exp_burst = min2(exp_burst, exp_start ? full[exp_wrr] : credit[exp_wrr]);
      exp_shared_full = tag_avail(CRD_NORMAL) <= 0 || slot_avail(CRD_NORMAL) <= 0;
    end
  endtask

  // Whether anything could be granted in this cycle, from the candidates and
  // credits alone. A VF candidate held back by a grant of its function in
  // the cycle before leaves the VF turn empty for that cycle.
  function automatic bit could_grant();
    bit out_free = !sqarb_gnt_valid || sqarb_gnt_ready;
    int vf = live_candidate(VF_GROUP);
    bit io = free_candidate(VF_GROUP) >= 0 || free_candidate(FALLBACK_GROUP) >= 0;
    bit urgent_ok = wrr && live_candidate(
        QPRIO_URGENT
    ) >= 0 && credit_ok(
        CRD_URGENT
    ) && !pf_urgent_block_prev;
    bit pf = pf_grantable();
    if (!out_free || ctl_stop_all || ctl_clear) return 0;
    // An admin SQ that yields to the urgent SQ loses the one cycle in which
    // ctl_stop_io rises, because the stop comes too late for the pick.
    if (free_candidate(
            ADMIN_GROUP
        ) >= 0 && credit_ok(
            CRD_ADMIN
        ) && !(admin_last && urgent_ok && ctl_stop_io))
      return 1;
    if (ctl_stop_io) return 0;
    if (urgent_ok) return 1;
    if (!credit_ok(CRD_NORMAL)) return 0;
    if (vf >= 0 && (block_prev[vf] || vf_hold[vf])) begin
      if (!(pf && !pf_served)) held_vf_cycles++;
      return pf && !pf_served;
    end
    return io || pf;
  endfunction

  // Credit update of the cycle just decided: the round add and the refund
  // first, then the debit of a weighted grant, capped at 2 x (weight + 1).
  // An idle class is held at weight + 1.
  task automatic update_credits(bit decided, int burst);
    for (int g = QPRIO_HIGH; g <= QPRIO_LOW; g++) begin
      int sum = credit[g];
      if (exp_clear || exp_idle[g]) begin
        credit[g] = exp_full[g];
        continue;
      end
      if (exp_start) sum += exp_full[g];
      if (exp_refund_class == g) sum += exp_refund_cnt;
      if (decided && exp_wrr == g) sum -= burst;
      if (sum < 0) begin
        $error("t=%0d: class %0d credit %0d after a grant of %0d", now, g, sum, burst);
        errors++;
      end
      credit[g] = min2(sum, 2 * exp_full[g]);
    end
  endtask

  // bookkeeping of a decision, in the order the hardware applies it
  task automatic apply_decision(int qid, int burst, int cls);
    int group = group_of(qid);
    mask[qid] = 1;
    tag_used[cls] += burst;
    tag_total += burst;
    slot_used[cls] += 1;
    slot_total += 1;
    if (group != VF_GROUP) ptr[group] = (qid + 1) % NUM_Q;
    if (weighted_class(qid)) begin
      wrr_cur = group;
      weighted_grants[group]++;
      grant_round.push_back(exp_round);
    end
  endtask

  task automatic reset_model();
    mask = '0;
    foreach (ahead[q]) begin
      ahead[q] = 0;
      mark[q] = 0;
      skip[q] = 0;
      vf_wait[q] = 0;
      vf_hold[q] = 0;
      wrap_hold[q] = 0;
    end
    foreach (group_wait[g]) group_wait[g] = 0;
    foreach (block_prev[q]) block_prev[q] = 0;
    pf_normal_block_prev = 0;
    pf_urgent_block_prev = 0;
    mask_before = '0;
    elig_prev = '0;
    work_prev = '0;
    work_raw_prev = '0;
    foreach (ptr[i]) ptr[i] = 0;
    foreach (turn_cand[i]) turn_cand[i] = -1;
    for (int q = 0; q < NUM_Q; q++) begin
      served[q] = 0;
      debt[q]   = 0;
    end
    pf_served = 0;
    all_debt = 0;
    admin_last = 0;
    wrr_cur = QPRIO_LOW;
    foreach (class_work_prev[i]) class_work_prev[i] = 0;
    foreach (tag_used[i]) begin
      tag_used[i]  = 0;
      slot_used[i] = 0;
    end
    tag_total = 0;
    slot_total = 0;
    exp_valid = 0;
    last_decided = 0;
    refund_class = -1;
    rfd_list.delete();
    slot_list.delete();
    tag_list.delete();
    done_list.delete();
    drain_list.delete();
    grant_round.delete();
    prev_take = 0;
    prev_valid = 0;
    sqfetch_done_valid = 0;
    sqfetch_rfd_valid = 0;
    sqfetch_slot_free_valid = 0;
    tags_free_valid = 0;
  endtask

  // Quota of every function, as nd_sqfetch and nd_tags keep it. A fetch is
  // sized from the exact count, and the count that the room flags are
  // registered from takes a burst three cycles after the grant is taken and
  // a tag free two cycles after it leaves. The fetch reads no more than
  // leaves the count within the limit of its class.
  localparam int AMPLE = SQ_BURST_MAX * 7;

  bit quota_on = 0;
  int quota[NUM_FUNC];
  int quota_count[NUM_FUNC];
  int quota_seen[NUM_FUNC];
  ret_t quota_seen_list[$];
  int quota_zero;
  int quota_cut;
  int quota_reads;
  int quota_full_cycles;
  int quota_funcs;
  int turn_breaks;
  int passed_by[NUM_Q][NUM_Q];

  function automatic int quota_limit(int q);
    int limit = quota[owner[q]];
    if (admin_member(q)) return limit;
    if (owner[q] == 0 && wrr && prio[q] != QPRIO_URGENT) return limit - 2 * TAG_RESERVE;
    return limit - TAG_RESERVE;
  endfunction

  // An SQ of a group that holds SQEs must read before any other SQ of the
  // group reads twice. The groups are the classes of a function. An SQ
  // counts as holding SQEs from TURN_LAG cycles after its entries were rung,
  // because grants decided before the arbiter saw the work cannot know of it.
  // The check runs on every grant that reads, in every phase.
  localparam int TURN_LAG = 3;
  bit holding[NUM_Q];
  int holding_since[NUM_Q];
  int turn_reads = 0;
  int turn_breaks_all = 0;

  task automatic holding_update();
    for (int q = 0; q < NUM_Q; q++) begin
      if (pending[q] == 0) begin
        holding[q] = 0;
      end else if (!holding[q]) begin
        holding[q] = 1;
        holding_since[q] = now;
        for (int k = 0; k < NUM_Q; k++) passed_by[q][k] = 0;
      end
    end
  endtask

  function automatic void turn_check(int qid, int fetched);
    if (fetched == 0) return;
    quota_reads++;
    turn_reads++;
    for (int q = 0; q < NUM_Q; q++) begin
      passed_by[qid][q] = 0;
      if (q == qid || owner[q] != owner[qid] || group_of(q) != group_of(qid)) continue;
      if (!holding[q] || now - holding_since[q] < TURN_LAG) begin
        passed_by[q][qid] = 0;
      end else if (++passed_by[q][qid] == 2) begin
        turn_breaks++;
        turn_breaks_all++;
        if (turn_breaks_all <= 5) begin
          $display("sqarb: t=%0d: SQ %0d read twice while SQ %0d held %0d SQEs", now, qid, q,
                   pending[q]);
        end
      end
    end
  endfunction

  function automatic int quota_fetch(int qid, int want);
    int func = owner[qid];
    int room = quota_limit(qid) - quota_count[func];
    int fetched = want;
    if (room < 0) room = 0;
    if (fetched > room) begin
      if (room == 0) quota_zero++;
      else quota_cut++;
      fetched = room;
    end
    quota_count[func] += fetched;
    quota_seen_list.push_back('{due: now + 3, cls: 0, cnt: fetched, func: func});
    return fetched;
  endfunction

  task automatic quota_flags();
    int r = TAG_RESERVE;
    for (int i = quota_seen_list.size() - 1; i >= 0; i--) begin
      if (quota_seen_list[i].due <= now) begin
        quota_seen[quota_seen_list[i].func] += quota_seen_list[i].cnt;
        quota_seen_list.delete(i);
      end
    end
    for (int f = 0; f < NUM_FUNC; f++) begin
      int io = quota_seen[f] + (f == 0 ? 2 * r : r);
      tags_func_room_admin[f]  = quota_seen[f] < quota[f];
      tags_func_ample_admin[f] = quota_seen[f] + AMPLE <= quota[f];
      tags_func_room_io[f]     = io < quota[f];
      tags_func_ample_io[f]    = io + AMPLE <= quota[f];
    end
    tags_pf_room_urgent  = quota_seen[0] + r < quota[0];
    tags_pf_ample_urgent = quota_seen[0] + r + AMPLE <= quota[0];
    for (int f = 0; f < quota_funcs; f++) begin
      if (!tags_func_room_io[f] || !tags_pf_room_urgent) begin
        quota_full_cycles++;
        break;
      end
    end
  endtask

  // one cycle

  // One cycle, entered at a falling edge: last cycle's grant and returns
  // are booked, this cycle's inputs driven and its decision predicted.
  task automatic cycle();
    bit decided;
    now++;

    // grant taken in the last cycle: nd_sqfetch writes the head three cycles
    // later, the work bit follows a cycle after that, and so does done
    holding_update();
    if (prev_take) begin
      int fetched = pending[take_qid] < take_burst ? pending[take_qid] : take_burst;
      if (quota_on) fetched = quota_fetch(take_qid, fetched);
      turn_check(take_qid, fetched);
      pending[take_qid] -= fetched;
      drain_list.push_back('{due: now + 3, qid: take_qid, unused: 0});
      done_list.push_back('{due: now + 3, qid: take_qid, unused: take_burst - fetched});
      if (fetched < take_burst) begin
        rfd_list.push_back('{due: now + 2, cls: take_cls, cnt: take_burst - fetched, func: -1});
      end
      slot_list.push_back('{due: fetched == 0 ? now + 2 : now + $urandom_range(2, slot_delay_max),
                          cls: take_cls, cnt: 1, func: -1});
      for (int i = 0; i < fetched; i++) begin
        tag_list.push_back('{due: now + $urandom_range(6, tag_delay_max), cls: take_cls, cnt: 1,
                           func: quota_on ? owner[take_qid] : -1});
      end
      if (weighted_class(take_qid)) begin
        int r = grant_round.pop_front();
        weighted_sqes[group_of(take_qid)] += fetched;
        if (count_rounds) begin
          if (!round_sqes.exists(r)) round_sqes[r] = '{0, 0, 0, 0};
          round_sqes[r][group_of(take_qid)] += fetched;
        end
      end
    end

    // decision of the last cycle, seen as a new grant now
    decided = sqarb_gnt_valid && (!prev_valid || prev_take);
    if (decided != exp_valid) begin
      $error("t=%0d: decision %0d, expected %0d (expected SQ %0d)", now, decided, exp_valid,
             exp_qid);
      errors++;
    end else if (decided) begin
      decisions++;
      sq_grants[sqarb_gnt_qid]++;
      grant_log.push_back(sqarb_gnt_qid);
      if (sqarb_gnt_qid != exp_qid || sqarb_gnt_burst != exp_burst || sqarb_gnt_cls != exp_cls) begin
        $error("t=%0d: grant SQ %0d burst %0d class %0d, expected SQ %0d burst %0d class %0d", now,
               sqarb_gnt_qid, sqarb_gnt_burst, sqarb_gnt_cls, exp_qid, exp_burst, exp_cls);
        errors++;
      end
      if (mask[sqarb_gnt_qid]) begin
        $error("t=%0d: SQ %0d granted again before its done", now, sqarb_gnt_qid);
        errors++;
      end
      if (exp_shared_full && exp_cls == CRD_URGENT) urgent_reserve_grants++;
      if (exp_shared_full && exp_cls == CRD_ADMIN) admin_reserve_grants++;
    end
    if (could_last && !decided) begin
      $error("t=%0d: no grant in a cycle that could grant (stop_io %0d, admin last %0d)", now,
             ctl_stop_io, admin_last);
      errors++;
      missed_grants++;
    end
    update_credits(decided && exp_valid, sqarb_gnt_burst);
    if (decided) apply_decision(sqarb_gnt_qid, sqarb_gnt_burst, sqarb_gnt_cls);
    last_decided = decided;
    last_qid = sqarb_gnt_qid;

    // returns driven in the last cycle; a done's refund reaches the credit
    // in the cycle after it
    refund_class = -1;
    if (sqfetch_done_valid) begin
      mask[sqfetch_done_qid] = 0;
      if (weighted_class(sqfetch_done_qid)) begin
        refund_class = group_of(sqfetch_done_qid);
        refund_cnt   = sqfetch_done_unused;
      end
    end

    // busy of every function, from the last cycle's state
    if (busy_armed && sqarb_func_busy != busy_next) begin
      $error("t=%0d: function busy %h, expected %h", now, sqarb_func_busy, busy_next);
      errors++;
    end

    // grants in flight, per class
    begin
      bit [1:0] busy_exp = 0;
      for (int q = 0; q < NUM_Q; q++) if (mask[q]) busy_exp[!admin_member(q)] = 1;
      if (sqarb_gnt_busy != busy_exp) begin
        $error("t=%0d: grants in flight %b, expected %b", now, sqarb_gnt_busy, busy_exp);
        errors++;
      end
    end
    for (int q = 0; q < NUM_Q; q++) begin
      if (mask[q] && !sqarb_sq_busy[q]) begin
        $error("t=%0d: SQ %0d has a grant in flight but is not shown busy", now, q);
        errors++;
      end
    end
    if (sqfetch_rfd_valid) begin
      tag_used[sqfetch_rfd_cls] -= sqfetch_rfd_cnt;
      tag_total -= sqfetch_rfd_cnt;
    end
    if (tags_free_valid) begin
      tag_used[tags_free_cls] -= 1;
      tag_total -= 1;
    end
    if (sqfetch_slot_free_valid) begin
      slot_used[sqfetch_slot_free_cls] -= 1;
      slot_total -= 1;
    end
    for (int c = 0; c < NUM_CLS; c++) begin
      if (tag_used[c] < 0 || slot_used[c] < 0) begin
        $error("t=%0d: class %0d returned more than it took (tags %0d, slots %0d)", now, c,
               tag_used[c], slot_used[c]);
        errors++;
      end
    end
    if (tag_total > NUM_TAGS || slot_total > SLOTS) begin
      $error("t=%0d: %0d tags and %0d slots in use", now, tag_total, slot_total);
      errors++;
    end

    drive_inputs();
    prev_valid = sqarb_gnt_valid;
    prev_take  = sqarb_gnt_valid && sqarb_gnt_ready;
    take_qid   = sqarb_gnt_qid;
    take_burst = sqarb_gnt_burst;
    take_cls   = sqarb_gnt_cls;
    could_last = could_grant();
    predict();
    if (exp_start) round_starts++;
    if (exp_valid && ctl_func_stop[owner[exp_qid]] && !stop_prev[owner[exp_qid]]) rise_with_grant++;
    busy_expect();
    // the arbiter registers the work vector and the weights
    for (int q = 0; q < NUM_Q; q++) elig_prev[q] = work_prev[q] && !mask[q];
    turns_update();
    foreach (class_work_prev[g]) class_work_prev[g] = 0;
    for (int q = 1; q < NUM_Q; q++) if (work_raw_prev[q]) class_work_prev[group_of(q)] = 1;
    work_raw_prev = qctx_sq_work;
    block_update();
    for (int q = 0; q < NUM_Q; q++) begin
      work_prev[q] = qctx_sq_work[q] && room_of(q) && !ctl_func_stop[owner[q]] && !block_prev[q];
    end
    stop_prev = ctl_func_stop;
    full[QPRIO_HIGH] = regs_arb_hpw + 1;
    full[QPRIO_MEDIUM] = regs_arb_mpw + 1;
    full[QPRIO_LOW] = regs_arb_lpw + 1;
    burst_cap = (regs_arb_ab >= 3) ? SQ_BURST_MAX : (1 << regs_arb_ab);

    if (qctx_sq_work[NUM_Q-1:1] != 0 && !ctl_stop_all && !ctl_stop_io) begin
      busy_cycles++;
      if (exp_valid) busy_grants++;
    end
    @(negedge clk);
  endtask

  // Busy of every function in the next cycle: an SQ of it in the work
  // register, a candidate register or the mask, as they stand in this one.
  task automatic busy_expect();
    bit state[NUM_Q];
    for (int q = 0; q < NUM_Q; q++) state[q] = work_prev[q] || mask[q];
    for (int g = 0; g < NUM_GROUPS; g++) begin
      int q = (g == VF_GROUP || g == FALLBACK_GROUP) ? turn_cand[g] : candidate(g);
      if (q >= 0) state[q] = 1;
    end
    busy_next = '0;
    for (int q = 0; q < NUM_Q; q++) if (state[q]) busy_next[owner[q]] = 1;
    busy_armed = 1;
  endtask

  // first due entry of a return list, at most one per channel and cycle
  function automatic bit pop_due(ref ret_t list[$], output ret_t entry, input bit hold);
    if (hold) return 0;
    foreach (list[i]) begin
      if (list[i].due <= now) begin
        entry = list[i];
        list.delete(i);
        return 1;
      end
    end
    return 0;
  endfunction

  // The work vector is registered in nd_qctx: a fetch head written three
  // cycles after the grant shows in the cycle after that. The entries are
  // taken from pending at once, so work is kept from the drained copy.
  int work_count[NUM_Q];

  // an SQ that the host rings one entry at a time, whenever it is empty
  int trickle_q = 0;

  task automatic drive_inputs();
    ret_t entry;
    sqfetch_done_valid = 0;
    foreach (done_list[i]) begin
      if (done_list[i].due <= now) begin
        sqfetch_done_valid = 1;
        sqfetch_done_qid = QID_W'(done_list[i].qid);
        sqfetch_done_unused = BURST_W'(done_list[i].unused);
        done_list.delete(i);
        break;
      end
    end
    for (int i = drain_list.size() - 1; i >= 0; i--) begin
      if (drain_list[i].due <= now) begin
        work_count[drain_list[i].qid] = pending[drain_list[i].qid];
        drain_list.delete(i);
      end
    end

    sqfetch_rfd_valid = pop_due(rfd_list, entry, 0);
    sqfetch_rfd_cls = CREDIT_CLS_W'(entry.cls);
    sqfetch_rfd_cnt = BURST_W'(entry.cnt);
    sqfetch_slot_free_valid = pop_due(slot_list, entry, hold_slots);
    sqfetch_slot_free_cls = CREDIT_CLS_W'(entry.cls);
    tags_free_valid = pop_due(tag_list, entry, hold_tags);
    tags_free_cls = CREDIT_CLS_W'(entry.cls);
    if (tags_free_valid && entry.func >= 0) begin
      quota_count[entry.func]--;
      quota_seen_list.push_back('{due: now + 2, cls: 0, cnt: -1, func: entry.func});
    end
    if (quota_on) quota_flags();

    // doorbells
    if (trickle_q > 0 && pending[trickle_q] == 0) begin
      pending[trickle_q] = 1;
      if (!in_drain(trickle_q)) work_count[trickle_q] = 1;
    end
    if ($urandom_range(99) < ring_pct) begin
      int q = $urandom_range(active_hi, active_lo);
      pending[q] += $urandom_range(1, 12);
      if (!in_drain(q)) work_count[q] = pending[q];
    end
    for (int q = 0; q < NUM_Q; q++) qctx_sq_work[q] = work_count[q] > 0;

    sqarb_gnt_ready = $urandom_range(99) < ready_pct;
  endtask

  function automatic bit in_drain(int q);
    foreach (drain_list[i]) if (drain_list[i].qid == q) return 1;
    return 0;
  endfunction

  // phases

  task automatic set_phase(int ring, int ready, int tag_delay, bit tags_held, bit slots_held,
                           int lo, int hi);
    ring_pct = ring;
    ready_pct = ready;
    tag_delay_max = tag_delay;
    slot_delay_max = tag_delay < 40 ? 3 : 40;
    hold_tags = tags_held;
    hold_slots = slots_held;
    active_lo = lo;
    active_hi = hi;
  endtask

  // stop fetches, let every return come back, then pulse ctl_clear and
  // change the arbitration setup, as nd_ctl does at a controller reset
  task automatic quiesce_and_clear(bit new_wrr);
    trickle_q = 0;
    set_phase(0, 100, 50, 0, 0, 0, NUM_Q - 1);
    ctl_stop_all = 1;
    repeat (400) cycle();
    for (int q = 0; q < NUM_Q; q++) begin
      pending[q] = 0;
      work_count[q] = 0;
    end
    hold_tags  = 0;
    hold_slots = 0;
    repeat (4) cycle();
    ctl_clear = 1;
    cycle();
    ctl_clear = 0;
    reset_model();
    wrr = new_wrr;
    regs_cc[CC_AMS_LSB+:CC_AMS_W] = new_wrr ? CC_AMS_WRR : CC_AMS_RR;
    regs_arb_ab = 3'($urandom_range(7));
    regs_arb_hpw = 8'($urandom_range(4));
    regs_arb_mpw = 8'($urandom_range(3));
    regs_arb_lpw = 8'($urandom_range(2));
    for (int q = 1; q < NUM_Q; q++) begin
      prio[q] = $urandom_range(3);
      qctx_sq_class[q*CLS_W+:CLS_W] = CLS_W'(prio[q]);
    end
    ctl_stop_all = 0;
    repeat (2) cycle();
  endtask

  task automatic traffic(int cycles);
    for (int i = 0; i < cycles; i++) begin
      if (i % 1000 == 0) begin
        ctl_stop_io = $urandom_range(9) == 0;
        // new weights under traffic, so a credit can lie above the new cap
        if (wrr && $urandom_range(2) == 0) begin
          regs_arb_hpw = $urandom_range(3) == 0 ? 8'd255 : 8'($urandom_range(4));
          regs_arb_mpw = 8'($urandom_range(3));
          regs_arb_lpw = 8'($urandom_range(2));
        end
        set_phase($urandom_range(5, 90), $urandom_range(30, 100), $urandom_range(20, 400), 0, 0, 0,
                  NUM_Q - 1);
      end
      cycle();
    end
    ctl_stop_io = 0;
  endtask

  // Filler queues take every shared tag (or slot) and keep it, then the
  // probe queue rings and must still be granted from its own reserve. SQ 1
  // is the urgent queue and every other I/O queue is normal.
  task automatic reserve_test(bit probe_admin, bit slots, bit weighted);
    int probe = probe_admin ? 0 : 1;
    quiesce_and_clear(weighted);
    for (int q = 1; q < NUM_Q; q++) begin
      prio[q] = (q == 1) ? QPRIO_URGENT : $urandom_range(QPRIO_LOW, QPRIO_HIGH);
      qctx_sq_class[q*CLS_W+:CLS_W] = CLS_W'(prio[q]);
    end
    regs_arb_ab = slots ? 3'd0 : 3'd3;
    set_phase(0, 100, 50, !slots, slots, 0, 0);
    cycle();
    for (int q = 0; q < NUM_Q; q++) begin
      if (q != probe) pending[q] = 2 * NUM_TAGS;
      work_count[q] = pending[q];
    end
    repeat (NUM_TAGS + 300) cycle();
    if (tag_avail(CRD_NORMAL) > 0 && slot_avail(CRD_NORMAL) > 0) begin
      $error("the shared pool is not used up: %0d tags, %0d slots", tag_avail(CRD_NORMAL),
             slot_avail(CRD_NORMAL));
      errors++;
    end
    pending[probe] += 4;
    work_count[probe] = pending[probe];
    repeat (50) cycle();
    // a held slot allows one grant of one SQE, held tags TAG_RESERVE SQEs
    if (pending[probe] != 4 - (slots ? 1 : (TAG_RESERVE < 4 ? TAG_RESERVE : 4))) begin
      $error("probe SQ %0d still holds %0d entries", probe, pending[probe]);
      errors++;
    end
  endtask

  // many queues always eligible and credits returned fast: a grant in
  // nearly every cycle
  task automatic rate_test();
    int start_grants;
    quiesce_and_clear(0);
    regs_arb_ab = 3'd0;
    set_phase(100, 100, 10, 0, 0, 1, NUM_Q - 1);
    for (int q = 1; q < NUM_Q; q++) begin
      pending[q] = 1000;
      work_count[q] = pending[q];
    end
    repeat (20) cycle();
    start_grants = decisions;
    repeat (1000) cycle();
    if (NUM_IOQ >= 8 && decisions - start_grants < 900) begin
      $error("%0d grants in 1000 cycles with every queue ringing", decisions - start_grants);
      errors++;
    end
  endtask

  // Two SQs per weighted class that never run dry, one SQE per grant and
  // fast credit returns. Each SQ is masked for about eight cycles after its
  // grant, so no class can be granted in every cycle, and a class with
  // credit keeps the round open until it has used its weight.
  task automatic share_test();
    int  total = 0;
    int  hpw = 7;
    int  mpw = 3;
    int  lpw = 1;
    real share;
    real expected  [4];
    quiesce_and_clear(1);
    regs_arb_ab = 3'd0;
    regs_arb_hpw = 8'(hpw);
    regs_arb_mpw = 8'(mpw);
    regs_arb_lpw = 8'(lpw);
    expected[QPRIO_HIGH] = 8.0 / 14;
    expected[QPRIO_MEDIUM] = 4.0 / 14;
    expected[QPRIO_LOW] = 2.0 / 14;
    for (int q = 1; q < NUM_Q; q++) begin
      prio[q] = (q > 6) ? QPRIO_URGENT : QPRIO_HIGH + (q - 1) / 2;
      qctx_sq_class[q*CLS_W+:CLS_W] = CLS_W'(prio[q]);
    end
    set_phase(0, 100, 10, 0, 0, 1, 6);
    cycle();
    for (int q = 1; q <= 6 && q < NUM_Q; q++) begin
      pending[q] = 100000;
      work_count[q] = pending[q];
    end
    repeat (20) cycle();
    foreach (weighted_grants[g]) weighted_grants[g] = 0;
    repeat (3000) cycle();
    for (int g = QPRIO_HIGH; g <= QPRIO_LOW; g++) total += weighted_grants[g];
    for (int g = QPRIO_HIGH; g <= QPRIO_LOW && NUM_IOQ >= 6; g++) begin
      share = real'(weighted_grants[g]) / total;
      $display("sqarb: class %0d took %0d of %0d weighted grants, share %0.3f, expected %0.3f", g,
               weighted_grants[g], total, share, expected[g]);
      if (share < 0.95 * expected[g] || share > 1.05 * expected[g]) begin
        $error("class %0d share %0.3f, expected %0.3f within 5%%", g, share, expected[g]);
        errors++;
      end
    end
  endtask

  // Weighted round robin in commands. The share phases count the SQEs that
  // the fetch model reads for each class, over whole rounds of the model.

  function automatic real share_of(int sqes[4], int g);
    int total = sqes[QPRIO_HIGH] + sqes[QPRIO_MEDIUM] + sqes[QPRIO_LOW];
    return total == 0 ? 0.0 : real'(sqes[g]) / total;
  endfunction

  task automatic check_shares(string name, int sqes[4], real expected[4], real tolerance);
    for (int g = QPRIO_HIGH; g <= QPRIO_LOW; g++) begin
      real share = share_of(sqes, g);
      $display("sqarb: %s: class %0d took %0d SQEs, share %0.4f, expected %0.4f", name, g, sqes[g],
               share, expected[g]);
      if (share < (1.0 - tolerance) * expected[g] || share > (1.0 + tolerance) * expected[g]) begin
        $error("%s: class %0d share %0.4f, expected %0.4f within %0.0f%%", name, g, share,
               expected[g], 100 * tolerance);
        errors++;
      end
    end
  endtask

  // SQEs per class over the rounds that start after the call, until they
  // hold at least min_sqes. A round's last grants are read a few cycles
  // after the next round starts, so the count waits for them.
  task automatic measure_rounds(string name, int min_sqes, output int sqes[4]);
    int first;
    int last = -1;
    int start = now;
    foreach (sqes[g]) sqes[g] = 0;
    round_sqes.delete();
    count_rounds = 1;
    first = round + 1;
    while (last < 0 && now - start < 40000) begin
      int total = 0;
      cycle();
      for (int r = first; r < round; r++) begin
        if (round_sqes.exists(r)) total += round_sqes[r][1] + round_sqes[r][2] + round_sqes[r][3];
      end
      if (total >= min_sqes) last = round - 1;
    end
    repeat (4) cycle();
    count_rounds = 0;
    if (last < 0) begin
      $error("%s: fewer than %0d weighted SQEs in whole rounds", name, min_sqes);
      errors++;
      return;
    end
    for (int r = first; r <= last; r++) begin
      if (round_sqes.exists(r)) begin
        for (int g = QPRIO_HIGH; g <= QPRIO_LOW; g++) sqes[g] += round_sqes[r][g];
      end
    end
    $display("sqarb: %s: rounds %0d to %0d, %0d SQEs", name, first, last,
             sqes[1] + sqes[2] + sqes[3]);
  endtask

  // SQEs per class over a window of at least min_sqes, whatever the rounds
  task automatic measure_window(string name, int min_sqes, output int sqes[4]);
    int start_sqes  [4] = weighted_sqes;
    int start = now;
    int total = 0;
    while (total < min_sqes && now - start < 40000) begin
      cycle();
      total = 0;
      for (int g = QPRIO_HIGH; g <= QPRIO_LOW; g++) total += weighted_sqes[g] - start_sqes[g];
    end
    for (int g = 0; g < 4; g++) sqes[g] = weighted_sqes[g] - start_sqes[g];
    if (total < min_sqes) begin
      $error("%s: only %0d weighted SQEs", name, total);
      errors++;
    end
  endtask

  // Weighted classes of equal size from SQ 1 up, every other SQ urgent and
  // never rung. Fast credit returns and a ready fetch.
  task automatic weighted_setup(int ab, int hpw, int mpw, int lpw, int per_class);
    quiesce_and_clear(1);
    regs_arb_ab  = 3'(ab);
    regs_arb_hpw = 8'(hpw);
    regs_arb_mpw = 8'(mpw);
    regs_arb_lpw = 8'(lpw);
    for (int q = 1; q < NUM_Q; q++) begin
      prio[q] = (q <= 3 * per_class) ? QPRIO_HIGH + (q - 1) % 3 : QPRIO_URGENT;
      qctx_sq_class[q*CLS_W+:CLS_W] = CLS_W'(prio[q]);
    end
    set_phase(0, 100, 10, 0, 0, 1, 1);
    cycle();
  endtask

  task automatic fill(int lo, int hi, int entries);
    for (int q = lo; q <= hi && q < NUM_Q; q++) begin
      pending[q] = entries;
      if (!in_drain(q)) work_count[q] = entries;
    end
  endtask

  // Twelve SQs per class, so that every class has a candidate in every
  // cycle. Each round then grants weight + 1 commands per class.
  task automatic weighted_shares(int ab, int hpw, int mpw, int lpw);
    string name = $sformatf("AB %0d, weights %0d %0d %0d", ab, hpw, mpw, lpw);
    int per_class = 12;
    int sqes[4];
    real sum = hpw + mpw + lpw + 3;
    real expected[4];
    expected[QPRIO_HIGH] = (hpw + 1) / sum;
    expected[QPRIO_MEDIUM] = (mpw + 1) / sum;
    expected[QPRIO_LOW] = (lpw + 1) / sum;
    weighted_setup(ab, hpw, mpw, lpw, per_class);
    fill(1, 3 * per_class, 1000000);
    repeat (50) cycle();
    measure_rounds(name, 1000, sqes);
    check_shares(name, sqes, expected, 0.05);
  endtask

  // A high SQ that the host rings one entry at a time against a full low
  // SQ, AB = 3. A high grant reads one SQE and returns the rest, so high
  // pays one command per grant. With weights of 0 every grant is one SQE,
  // and both SQs are granted each time their fetch is done.
  task automatic one_entry_high(int weight);
    string name = $sformatf("one-entry high SQ, weights %0d", weight);
    int sqes[4];
    int start_grants[4] = weighted_grants;
    real expected[4];
    weighted_setup(3, weight, weight, weight, 1);
    prio[1] = QPRIO_HIGH;
    prio[2] = QPRIO_LOW;
    prio[3] = QPRIO_URGENT;
    for (int q = 1; q <= 3; q++) qctx_sq_class[q*CLS_W+:CLS_W] = CLS_W'(prio[q]);
    cycle();
    fill(2, 2, 1000000);
    trickle_q = 1;
    repeat (50) cycle();
    measure_window(name, 1000, sqes);
    trickle_q = 0;
    $display("sqarb: %s: %0d high grants, %0d high SQEs, %0d low SQEs", name,
             weighted_grants[QPRIO_HIGH] - start_grants[QPRIO_HIGH], sqes[QPRIO_HIGH],
             sqes[QPRIO_LOW]);
    if (weight == 0) begin
      expected[QPRIO_HIGH] = 0.5;
      expected[QPRIO_MEDIUM] = 0.0;
      expected[QPRIO_LOW] = 0.5;
      check_shares(name, sqes, expected, 0.05);
    end
  endtask

  function automatic bit medium_left(int per_class);
    for (int q = 1; q <= 3 * per_class; q++) begin
      if (prio[q] == QPRIO_MEDIUM && (pending[q] != 0 || mask[q])) return 1;
    end
    return 0;
  endfunction

  // The medium class runs out of entries within a round, and the shares of
  // high and low then follow their own weights.
  task automatic drain_mid_round();
    string name = "medium drained";
    int per_class = 12;
    int sqes[4];
    real expected[4];
    weighted_setup(3, 7, 3, 1, per_class);
    for (int q = 1; q <= 3 * per_class; q++) begin
      pending[q] = (prio[q] == QPRIO_MEDIUM) ? 3 : 1000000;
      work_count[q] = pending[q];
    end
    for (int i = 0; i < 3000 && medium_left(per_class); i++) cycle();
    repeat (10) cycle();
    for (int q = 1; q <= 3 * per_class; q++) begin
      if (prio[q] == QPRIO_MEDIUM && (pending[q] != 0 || mask[q])) begin
        $error("%s: SQ %0d still holds %0d entries", name, q, pending[q]);
        errors++;
      end
    end
    measure_rounds(name, 1000, sqes);
    expected[QPRIO_HIGH] = 0.8;
    expected[QPRIO_MEDIUM] = 0.0;
    expected[QPRIO_LOW] = 0.2;
    check_shares(name, sqes, expected, 0.05);
  endtask

  // A doorbell after an idle period is granted as soon as the pipeline
  // allows, whatever the class used before it went idle: the work input,
  // the work register, stage 1 and stage 2.
  task automatic idle_doorbell(int weight);
    string name = $sformatf("doorbell after idle, weight %0d", weight);
    int start_decisions;
    int rung;
    weighted_setup(3, weight, weight, weight, 1);
    fill(3, 3, 8);
    repeat (60) cycle();
    if (pending[3] != 0) begin
      $error("%s: %0d entries left before the idle period", name, pending[3]);
      errors++;
    end
    repeat (100) cycle();
    start_decisions = decisions;
    rung = now + 1;
    fill(3, 3, 8);
    while (decisions == start_decisions && now - rung < 50) cycle();
    $display("sqarb: %s: granted %0d cycles after the doorbell", name, now - rung);
    if (now - rung > 3) begin
      $error("%s: granted %0d cycles after the doorbell, expected 3", name, now - rung);
      errors++;
    end
    repeat (40) cycle();
  endtask

  // One full SQ per class. Each SQ is masked for about eight cycles after
  // its grant, and the arbiter waits for the high SQ while high has credit,
  // so the shares still follow the weights.
  task automatic one_sq_per_class(int ab);
    string name = $sformatf("one SQ per class, AB %0d", ab);
    int sqes[4];
    real expected[4];
    weighted_setup(ab, 7, 3, 1, 1);
    fill(1, 3, 1000000);
    repeat (50) cycle();
    measure_window(name, 1100, sqes);
    expected[QPRIO_HIGH] = 8.0 / 14;
    expected[QPRIO_MEDIUM] = 4.0 / 14;
    expected[QPRIO_LOW] = 2.0 / 14;
    check_shares(name, sqes, expected, 0.05);
  endtask

  // functions

  int sq_grants[NUM_Q];
  int grant_log[$];

  // turn events seen inside the arbiter, for the report
  int round_ends = 0;
  int fresh_rounds = 0;
  int debt_grants = 0;
  int admin_yields = 0;

  always @(posedge clk) begin
    if (rst_n && dut.take && dut.round_end) begin
      if (dut.fresh_round) fresh_rounds++;
      else round_ends++;
    end
    if (rst_n && dut.vf_debt_take) debt_grants++;
    if (rst_n && dut.take && dut.cand_valid_q[4] && dut.credit_adm && dut.admin_last_q &&
        dut.ok_urgent)
      admin_yields++;
  end

  // every function far from its quota
  task automatic open_room();
    tags_func_room_io = '1;
    tags_func_room_admin = '1;
    tags_pf_room_urgent = 1;
    tags_func_ample_io = '1;
    tags_func_ample_admin = '1;
    tags_pf_ample_urgent = 1;
  endtask

  task automatic drive_owners();
    for (int q = 0; q < NUM_Q; q++) begin
      qctx_sq_owner[q*FUNC_W+:FUNC_W] = FUNC_W'(owner[q]);
      qctx_sq_admin[q] = admin_member(q);
    end
  endtask

  // Owners change only while the controller is stopped and the SQs are
  // empty, as at a queue creation.
  task automatic func_setup(bit weighted, int funcs, bit interleaved, bit admin_sqs);
    int per = (NUM_Q - 1) / funcs;
    quiesce_and_clear(weighted);
    for (int q = 1; q < NUM_Q; q++) begin
      owner[q] = interleaved ? (q - 1) % funcs : ((q - 1) / per < funcs ? (q - 1) / per : 0);
      admin[q] = 0;
    end
    // the first SQ of every VF is its admin SQ
    if (admin_sqs) begin
      for (int f = 1; f < funcs; f++) begin
        for (int q = 1; q < NUM_Q; q++) begin
          if (owner[q] == f) begin
            admin[q] = 1;
            break;
          end
        end
      end
    end
    drive_owners();
    open_room();
    repeat (3) cycle();
  endtask

  task automatic func_release();
    quiesce_and_clear(0);
    for (int q = 0; q < NUM_Q; q++) begin
      owner[q] = 0;
      admin[q] = 0;
    end
    drive_owners();
    open_room();
    repeat (3) cycle();
  endtask

  function automatic int func_count();
    return NUM_FUNC < 8 ? NUM_FUNC : 8;
  endfunction

  // Eight functions with full I/O SQs, one SQE per grant and fast credit
  // returns. Over 1,000 grants each function must get 119 to 131.
  task automatic func_shares(bit weighted, bit interleaved);
    string name = $sformatf(
        "%s SQs, %s",
        interleaved ? "interleaved" : "contiguous",
        weighted ? "weighted round robin" : "round robin"
    );
    int funcs = 8;
    int counts[8];
    func_setup(weighted, funcs, interleaved, 0);
    for (int q = 1; q < NUM_Q; q++) begin
      prio[q] = QPRIO_HIGH + q % 3;
      qctx_sq_class[q*CLS_W+:CLS_W] = CLS_W'(prio[q]);
    end
    regs_arb_ab  = 3'd0;
    regs_arb_hpw = 8'd3;
    regs_arb_mpw = 8'd1;
    regs_arb_lpw = 8'd0;
    set_phase(0, 100, 10, 0, 0, 1, 1);
    cycle();
    fill(1, NUM_Q - 1, 1000000);
    repeat (200) cycle();
    grant_log.delete();
    while (grant_log.size() < 1000) cycle();
    foreach (counts[f]) counts[f] = 0;
    for (int i = 0; i < 1000; i++) counts[owner[grant_log[i]]]++;
    for (int f = 0; f < funcs; f++) begin
      $display("sqarb: shares, %s: function %0d took %0d of 1000 grants", name, f, counts[f]);
      if (counts[f] < 119 || counts[f] > 131) begin
        $error("%s: function %0d took %0d of 1000 grants, expected 119 to 131", name, f, counts[f]);
        errors++;
      end
    end
  endtask

  // The admin SQs of every function ring together while every I/O SQ is
  // full. They are all fetched first, one grant per cycle.
  task automatic func_admin_first();
    int funcs = func_count();
    int admins[$];
    int start;
    func_setup(0, funcs, 1, 1);
    regs_arb_ab = 3'd0;
    set_phase(0, 100, 10, 0, 0, 1, 1);
    cycle();
    for (int q = 1; q < NUM_Q; q++) if (!admin[q]) fill(q, q, 1000000);
    repeat (100) cycle();
    for (int q = 0; q < NUM_Q; q++) if (admin_member(q)) admins.push_back(q);
    foreach (admins[i]) fill(admins[i], admins[i], 2);
    start = now;
    grant_log.delete();
    repeat (3 + admins.size() + 20) cycle();
    foreach (admins[i]) begin
      if (pending[admins[i]] != 0) begin
        $error("admin SQ %0d of function %0d still holds %0d entries %0d cycles after its doorbell",
               admins[i], owner[admins[i]], pending[admins[i]], now - start);
        errors++;
      end
    end
    // A few grants after the doorbell still come from the I/O work in the
    // pipeline, and from the first admin grant on every admin SQ is granted,
    // one per cycle.
    begin
      int first = 0;
      while (first < grant_log.size() && !admin_member(grant_log[first])) first++;
      $display("sqarb: admin first, %0d I/O grants before the first admin grant", first);
      if (first > 3) begin
        $error("%0d I/O grants after the admin doorbells", first);
        errors++;
      end
      for (int i = first; i < first + admins.size() && i < grant_log.size(); i++) begin
        if (!admin_member(grant_log[i])) begin
          $error("grant %0d after the admin doorbells went to I/O SQ %0d", i, grant_log[i]);
          errors++;
          break;
        end
      end
    end
    $display("sqarb: admin first, %0d admin SQs fetched while every I/O SQ was full",
             admins.size());
  endtask

  // Weighted round robin with the PF's urgent SQ full and the admin SQ of
  // every function full: admin never takes two grants in a row while the
  // urgent SQ can be granted.
  task automatic func_urgent();
    int funcs = func_count();
    int urgent_q = -1;
    int urgent_grants = 0;
    int admin_grants = 0;
    int gap = 0;
    int max_gap = 0;
    func_setup(1, funcs, 1, 1);
    for (int q = 1; q < NUM_Q; q++) begin
      if (urgent_q < 0 && owner[q] == 0 && !admin[q]) urgent_q = q;
    end
    for (int q = 1; q < NUM_Q; q++) begin
      prio[q] = (q == urgent_q) ? QPRIO_URGENT : QPRIO_HIGH + q % 3;
      qctx_sq_class[q*CLS_W+:CLS_W] = CLS_W'(prio[q]);
    end
    regs_arb_ab = 3'd0;
    set_phase(0, 100, 10, 0, 0, 1, 1);
    repeat (3) cycle();
    for (int q = 0; q < NUM_Q; q++) fill(q, q, 1000000);
    repeat (100) cycle();
    grant_log.delete();
    repeat (2000) cycle();
    foreach (grant_log[i]) begin
      if (grant_log[i] == urgent_q) begin
        urgent_grants++;
        gap = 0;
      end else begin
        gap++;
        if (gap > max_gap) max_gap = gap;
      end
      if (admin_member(grant_log[i])) admin_grants++;
    end
    $display(
        "sqarb: urgent with every admin SQ full: %0d urgent and %0d admin grants, %0d grants at most between urgent grants",
        urgent_grants, admin_grants, max_gap);
    // the urgent SQ is masked from its grant to its done, about eight cycles
    if (urgent_q < 0 || urgent_grants < 2000 / 12 || max_gap > 10) begin
      $error("urgent SQ %0d got %0d grants, up to %0d grants apart", urgent_q, urgent_grants,
             max_gap);
      errors++;
    end
  endtask

  // A function without quota room is not granted, and the others share
  // what it leaves. The PF's urgent flag gates only its urgent SQ.
  task automatic func_quota();
    int funcs = func_count();
    int gated = funcs - 1;
    int urgent_q = -1;
    int bad = 0;
    int pf_normal = 0;
    func_setup(1, funcs, 0, 1);
    for (int q = 1; q < NUM_Q; q++) begin
      if (urgent_q < 0 && owner[q] == 0 && !admin[q]) urgent_q = q;
    end
    for (int q = 1; q < NUM_Q; q++) begin
      prio[q] = (q == urgent_q) ? QPRIO_URGENT : QPRIO_HIGH + q % 3;
      qctx_sq_class[q*CLS_W+:CLS_W] = CLS_W'(prio[q]);
    end
    regs_arb_ab = 3'd0;
    set_phase(0, 100, 10, 0, 0, 1, 1);
    repeat (3) cycle();
    // admin SQs go first, so only the gated function's admin SQ rings
    for (int q = 0; q < NUM_Q; q++) begin
      if (!admin_member(q) || owner[q] == gated) fill(q, q, 1000000);
    end
    repeat (100) cycle();
    tags_func_room_io[gated] = 0;
    tags_func_room_admin[gated] = 0;
    tags_pf_room_urgent = 0;
    tags_func_ample_io[gated] = 0;
    tags_func_ample_admin[gated] = 0;
    tags_pf_ample_urgent = 0;
    // the flags pass the work register and the two stages
    repeat (3) cycle();
    grant_log.delete();
    repeat (1000) cycle();
    foreach (grant_log[i]) begin
      if (owner[grant_log[i]] == gated || grant_log[i] == urgent_q) bad++;
      if (owner[grant_log[i]] == 0 && !admin_member(grant_log[i]) && grant_log[i] != urgent_q)
        pf_normal++;
    end
    $display(
        "sqarb: quota room off for function %0d and the PF's urgent SQ: %0d of %0d grants to them, %0d to the PF's other SQs",
        gated, bad, grant_log.size(), pf_normal);
    if (bad != 0 || pf_normal == 0) begin
      $error("room gating: %0d grants without room, %0d PF normal grants", bad, pf_normal);
      errors++;
    end
    // room back: the function is granted again
    tags_func_room_io[gated] = 1;
    tags_func_room_admin[gated] = 1;
    tags_pf_room_urgent = 1;
    tags_func_ample_io[gated] = 1;
    tags_func_ample_admin[gated] = 1;
    tags_pf_ample_urgent = 1;
    grant_log.delete();
    repeat (200) cycle();
    bad = 0;
    foreach (grant_log[i]) if (owner[grant_log[i]] == gated || grant_log[i] == urgent_q) bad++;
    if (bad == 0) begin
      $error("room gating: function %0d not granted after its room came back", gated);
      errors++;
    end
  endtask

  // Random traffic with random owners, admin SQs and room flags. Only I/O
  // SQs change owner, because a function has one admin SQ at the ports (the
  // PF's pair 0, or the pair that a VF enable loads and its reset deletes).
  task automatic func_traffic(int cycles);
    int funcs = NUM_FUNC < 6 ? NUM_FUNC : $urandom_range(2, 6);
    func_setup($urandom_range(1), funcs, $urandom_range(1), 1);
    for (int q = 1; q < NUM_Q; q++) begin
      if (!$urandom_range(3)) begin
        int f = $urandom_range(NUM_FUNC - 1);
        if (!admin[q]) owner[q] = f;
      end
    end
    drive_owners();
    repeat (3) cycle();
    for (int i = 0; i < cycles; i++) begin
      if (i % 500 == 0) begin
        tags_func_room_io = NUM_FUNC'({$urandom(), $urandom()}) | NUM_FUNC'($urandom_range(1));
        tags_func_room_admin = NUM_FUNC'({$urandom(), $urandom()}) | NUM_FUNC'(1);
        tags_pf_room_urgent = $urandom_range(3) != 0;
        tags_func_ample_io = tags_func_room_io & NUM_FUNC'({$urandom(), $urandom()});
        tags_func_ample_admin = tags_func_room_admin & NUM_FUNC'({$urandom(), $urandom()});
        tags_pf_ample_urgent = tags_pf_room_urgent && $urandom_range(1);
        ctl_stop_io = $urandom_range(9) == 0;
        set_phase($urandom_range(5, 90), $urandom_range(30, 100), $urandom_range(20, 400), 0, 0, 0,
                  NUM_Q - 1);
      end
      stop_tick();
      cycle();
    end
    ctl_stop_io = 0;
    ctl_func_stop = '0;
    stop_end = 0;
  endtask

  // Stop episodes of one VF or several at once, as function resets make
  // them, often of the function whose VF candidate may be granted now. A
  // stop that has lasted 60 cycles has taken every SQ of its functions out
  // of the arbiter, even with SQEs still rung in them.
  int stop_end = 0;
  int stop_start = 0;

  task automatic stop_tick();
    if (stop_end != 0 && now >= stop_end) begin
      for (int f = 1; f < NUM_FUNC; f++) begin
        if (ctl_func_stop[f] && now - stop_start >= 60) begin
          if (sqarb_func_busy[f]) begin
            $error("t=%0d: function %0d still busy %0d cycles after its stop", now, f,
                   now - stop_start);
            errors++;
          end else begin
            busy_fell++;
          end
        end
      end
      ctl_func_stop = '0;
      stop_end = 0;
    end else if (stop_end == 0 && $urandom_range(99) < 2) begin
      int funcs = $urandom_range(3) == 0 ? 3 : 1;
      for (int i = 0; i < funcs; i++) begin
        int f = $urandom_range(1, NUM_FUNC - 1);
        if ($urandom_range(1) && turn_cand[VF_GROUP] >= 0) f = owner[turn_cand[VF_GROUP]];
        if (f != 0) ctl_func_stop[f] = 1;
      end
      if (ctl_func_stop != 0) begin
        stop_episodes++;
        if ($countones(ctl_func_stop) > 1) multi_stops++;
        stop_start = now;
        stop_end   = now + $urandom_range(2, 200);
      end
    end
  endtask

  // Two VFs stopped at once while their SQs hold rung SQEs and every other
  // function keeps running: their SQs leave the arbiter, their busy bits
  // fall, the others are still granted, and after the stop they are
  // granted again.
  task automatic func_stop_rung();
    int funcs = func_count();
    int stopped[2];
    int bad = 0;
    int others = 0;
    int again = 0;
    func_setup(0, funcs, 1, 1);
    regs_arb_ab = 3'd0;
    set_phase(0, 100, 10, 0, 0, 1, 1);
    cycle();
    fill(1, NUM_Q - 1, 1000000);
    repeat (100) cycle();
    stopped[0] = funcs - 1;
    stopped[1] = funcs > 2 ? funcs - 2 : funcs - 1;
    foreach (stopped[i]) ctl_func_stop[stopped[i]] = 1;
    cycle();
    // a grant decided as the stop rises may still be registered
    repeat (2) cycle();
    grant_log.delete();
    repeat (100) cycle();
    foreach (grant_log[i]) begin
      if (ctl_func_stop[owner[grant_log[i]]]) bad++;
      else others++;
    end
    foreach (stopped[i]) begin
      bit rung = 0;
      for (int q = 1; q < NUM_Q; q++) if (owner[q] == stopped[i] && qctx_sq_work[q]) rung = 1;
      if (!rung || sqarb_func_busy[stopped[i]]) begin
        $error("stopped function %0d: rung SQEs %0d, busy %0d", stopped[i], rung,
               sqarb_func_busy[stopped[i]]);
        errors++;
      end
    end
    $display(
        "sqarb: functions %0d and %0d stopped with rung SQs: %0d grants to them, %0d to the others",
        stopped[0], stopped[1], bad, others);
    if (bad != 0 || others == 0) begin
      $error("stop: %0d grants of stopped functions, %0d of the others", bad, others);
      errors++;
    end
    ctl_func_stop = '0;
    grant_log.delete();
    repeat (100) cycle();
    foreach (grant_log[i]) if (owner[grant_log[i]] == stopped[0]) again++;
    if (again == 0) begin
      $error("stop: function %0d not granted after its stop fell", stopped[0]);
      errors++;
    end
  endtask

  // Functions at their quota with full SQs and tags freed 6 to 200 cycles
  // after their fetch. No fetch may be sized to zero by the quota, and in
  // every group an SQ with SQEs reads before another SQ reads twice.
  task automatic quota_start(int funcs, bit weighted, int pf_quota, int vf_quota);
    func_setup(weighted, funcs, 0, funcs > 1);
    quota_funcs  = funcs;
    regs_arb_ab  = 3'd3;
    regs_arb_hpw = 8'd7;
    regs_arb_mpw = 8'd7;
    regs_arb_lpw = 8'd7;
    set_phase(0, 100, 200, 0, 0, 1, 1);
    foreach (quota[f]) begin
      quota[f] = f == 0 ? pf_quota : vf_quota;
      quota_count[f] = 0;
      quota_seen[f] = 0;
    end
    quota_seen_list.delete();
    foreach (passed_by[q, k]) passed_by[q][k] = 0;
    quota_zero = 0;
    quota_cut = 0;
    quota_reads = 0;
    quota_full_cycles = 0;
    turn_breaks = 0;
    quota_on = 1;
    cycle();
  endtask

  task automatic quota_stop();
    quota_on = 0;
    for (int q = 0; q < NUM_Q; q++) begin
      pending[q] = 0;
      work_count[q] = 0;
    end
    repeat (300) cycle();
    open_room();
    repeat (3) cycle();
  endtask

  task automatic quota_finish(string name, int cycles);
    repeat (cycles) cycle();
    $display(
        "sqarb: quota, %s: %0d reading fetches, %0d cut and %0d sized to zero by the quota, %0d turns broken, %0d cycles at the limit",
        name, quota_reads, quota_cut, quota_zero, turn_breaks, quota_full_cycles);
    if (quota_zero != 0 || turn_breaks != 0 || quota_full_cycles == 0 || quota_reads < 100) begin
      $error("quota, %s: %0d fetches sized to zero, %0d turns broken, %0d cycles at the limit",
             name, quota_zero, turn_breaks, quota_full_cycles);
      errors++;
    end
    quota_stop();
  endtask

  // The PF alone with three full I/O SQs, in round robin, with every SQ
  // medium, and with an urgent SQ beside them
  task automatic quota_pf(bit weighted, int pf_quota, bit urgent);
    string name = $sformatf(
        "PF, %s%s, quota %0d",
        weighted ? "weighted round robin" : "round robin",
        urgent ? " with an urgent SQ" : "",
        pf_quota
    );
    quota_start(1, weighted, pf_quota, 0);
    for (int q = 1; q < NUM_Q; q++) begin
      prio[q] = (urgent && q == 4) ? QPRIO_URGENT : QPRIO_MEDIUM;
      qctx_sq_class[q*CLS_W+:CLS_W] = CLS_W'(prio[q]);
    end
    cycle();
    fill(1, urgent ? 4 : 3, 1000000);
    quota_finish(name, 8000);
  endtask

  // Eight VFs with two full I/O SQs each, next to each other, at a quota
  // of 20 (6 in a small build), and the admin SQs of every function full as
  // well.
  task automatic quota_vf(bit admin_full);
    string name = admin_full ? "eight VFs, admin SQs full" : "eight VFs";
    int funcs = 9;
    quota_start(funcs, 0, ample_quota, NUM_TAGS >= 512 ? 20 : 6);
    for (int q = 1; q < NUM_Q; q++) begin
      int first = -1;
      for (int k = 1; k < NUM_Q; k++) if (first < 0 && owner[k] == owner[q] && !admin[k]) first = k;
      if (owner[q] != 0 && !admin[q] && q - first < 2) fill(q, q, 1000000);
      if (admin_full && admin_member(q)) fill(q, q, 1000000);
    end
    quota_finish(name, 12000);
  endtask

  // Two I/O SQs of one VF beside full SQs of four more VFs, one SQE per
  // grant. The first VF's lower SQ a is granted while its upper SQ b is
  // empty, and b is rung while a's fetch is in flight, so b takes the next
  // turn of the VF before a. The grant of a after that ends the VF's turns,
  // and a must not be granted again before b, although the VF pointer
  // reaches a first once the other VFs have been granted.
  task automatic vf_turn_close();
    int a = -1;
    int b = -1;
    int others [$];
    quota_start(6, 0, NUM_TAGS, NUM_TAGS);
    regs_arb_ab = 3'd0;
    for (int q = 1; q < NUM_Q; q++) begin
      if (owner[q] == 1 && !admin[q] && a < 0) a = q;
      else if (owner[q] == 1 && !admin[q] && b < 0) b = q;
      else if (owner[q] > 1 && !admin[q] && (others.size() == 0 || owner[others[$]] != owner[q]))
        others.push_back(q);
    end
    cycle();
    for (int round = 0; round < 20; round++) begin
      int start = sq_grants[a];
      fill(a, a, 6);
      foreach (others[i]) fill(others[i], others[i], 1000000);
      while (sq_grants[a] == start) cycle();
      fill(b, b, 6);
      repeat (200) cycle();
      foreach (others[i]) fill(others[i], others[i], 0);
      repeat (40) cycle();
    end
    $display(
        "sqarb: VF turns ended by the lower SQ: SQs %0d and %0d, %0d reading fetches, %0d turns broken",
        a, b, quota_reads, turn_breaks);
    if (turn_breaks != 0 || quota_zero != 0) begin
      $error("VF turns ended by the lower SQ: %0d turns broken, %0d fetches sized to zero",
             turn_breaks, quota_zero);
      errors++;
    end
    quota_stop();
  endtask

  // Three PF SQs of one group rung a few entries at a time, so that they run
  // dry and come back while the others are fetched, with the fetch often
  // not ready, so that grants meet fetches of their own group in flight.
  // Every grant that reads SQEs is checked against the turns of its group.
  task automatic turn_sets(string name, bit weighted);
    int reads = turn_reads;
    int breaks = turn_breaks_all;
    func_setup(weighted, 1, 0, 0);
    for (int q = 1; q < NUM_Q; q++) begin
      prio[q] = QPRIO_HIGH;
      qctx_sq_class[q*CLS_W+:CLS_W] = CLS_W'(prio[q]);
    end
    regs_arb_ab  = 3'd1;
    regs_arb_hpw = 8'd255;
    set_phase(6, 30, 60, 0, 0, 1, 3);
    repeat (6000) cycle();
    set_phase(0, 100, 60, 0, 0, 1, 3);
    repeat (200) cycle();
    $display("sqarb: turn sets, %s: %0d reading fetches, %0d turns broken", name,
             turn_reads - reads, turn_breaks_all - breaks);
    if (turn_breaks_all != breaks || turn_reads - reads < 500) begin
      $error("turn sets, %s: %0d turns broken in %0d reading fetches", name,
             turn_breaks_all - breaks, turn_reads - reads);
      errors++;
    end
  endtask

  // Two VFs with three I/O SQs each beside a full SQ of the PF, which sits
  // near its quota, so that its turn often goes unused and the turns of the
  // VFs come from both the VF group and the fallback. The SQs of VF 2 are
  // full, so its sets of turns follow each other without a break, and those
  // of VF 1 are rung a few entries at a time, so they run dry and come back
  // while its other SQs have fetches in flight.
  task automatic vf_turn_sets(string name, int ab, int ring);
    int reads = turn_reads;
    int breaks = turn_breaks_all;
    int first[3] = '{-1, -1, -1};
    quota_start(3, 0, NUM_TAGS >= 512 ? 60 : 30, NUM_TAGS);
    for (int q = NUM_Q - 1; q >= 1; q--) if (owner[q] != 0 && !admin[q]) first[owner[q]] = q;
    regs_arb_ab = 3'(ab);
    set_phase(ring, 60, 200, 0, 0, first[1], first[1] + 2);
    cycle();
    fill(1, 1, 1000000);
    fill(first[2], first[2] + 2, 1000000);
    repeat (6000) cycle();
    $display(
        "sqarb: VF turn sets, %s: SQs %0d to %0d and %0d to %0d, %0d reading fetches, %0d turns broken",
        name, first[1], first[1] + 2, first[2], first[2] + 2, turn_reads - reads,
        turn_breaks_all - breaks);
    if (turn_breaks_all != breaks || turn_reads - reads < 500) begin
      $error("VF turn sets, %s: %0d turns broken in %0d reading fetches", name,
             turn_breaks_all - breaks, turn_reads - reads);
      errors++;
    end
    quota_stop();
  endtask

  // One VF with three I/O SQs a < b < c alone, one SQE per grant. SQs a
  // and b stay full, so after a grant of b the next grant of a wraps round
  // the VF, and b, whose fetch ends then, comes after a. SQ c gets one SQE
  // at every offset from a grant of b in turn, so that in some rounds c
  // becomes eligible in the very cycle in which a is granted. The candidate
  // found in that cycle still sees the pointer after b and may be c, which
  // must not be granted before b.
  task automatic vf_turn_wrap();
    int reads = turn_reads;
    int breaks = turn_breaks_all;
    int holds = wrap_holds;
    int a = -1;
    int b = -1;
    int c = -1;
    func_setup(0, 2, 0, 1);
    for (int q = 1; q < NUM_Q; q++) begin
      if (owner[q] != 1 || admin[q]) continue;
      if (a < 0) a = q;
      else if (b < 0) b = q;
      else if (c < 0) c = q;
    end
    regs_arb_ab = 3'd0;
    set_phase(0, 100, 10, 0, 0, 1, 1);
    cycle();
    fill(a, b, 1000000);
    for (int round = 0; round < 120; round++) begin
      int seen = sq_grants[b];
      while (sq_grants[b] == seen) cycle();
      repeat (round % 12) cycle();
      fill(c, c, 1);
      while (pending[c] != 0 || mask[c]) cycle();
      repeat (2) cycle();
    end
    $display(
        "sqarb: VF turn wrap: SQs %0d, %0d and %0d, %0d reading fetches, %0d candidates held after a wrap, %0d turns broken",
        a, b, c, turn_reads - reads, wrap_holds - holds, turn_breaks_all - breaks);
    if (turn_breaks_all != breaks || wrap_holds == holds) begin
      $error("VF turn wrap: %0d turns broken, %0d candidates held after a wrap",
             turn_breaks_all - breaks, wrap_holds - holds);
      errors++;
    end
    quota_stop();
  endtask

  task automatic func_tests();
    if (NUM_FUNC < 8 || NUM_IOQ < 16) begin
      $display("sqarb: function share phases skipped, they need 8 functions and 16 I/O SQs");
    end else begin
      func_shares(0, 0);
      func_shares(0, 1);
      func_shares(1, 1);
    end
    if (NUM_FUNC < 2 || NUM_IOQ < 4) begin
      $display("sqarb: function phases skipped, the build has %0d functions and %0d I/O SQs",
               NUM_FUNC, NUM_IOQ);
    end else begin
      func_admin_first();
      func_urgent();
      func_quota();
      func_stop_rung();
      func_traffic(CYCLES / 3);
    end
    if (NUM_FUNC < 9 || NUM_IOQ < 36) begin
      $display("sqarb: VF quota phases skipped, they need 9 functions and 36 I/O SQs");
    end else begin
      quota_vf(0);
      quota_vf(1);
    end
    if (NUM_FUNC < 6 || NUM_IOQ < 18) begin
      $display("sqarb: VF turn phase skipped, it needs 6 functions and 18 I/O SQs");
    end else begin
      vf_turn_close();
    end
    if (NUM_FUNC < 3 || NUM_IOQ < 16) begin
      $display("sqarb: VF turn set phases skipped, they need 3 functions and 16 I/O SQs");
    end else begin
      vf_turn_sets("AB 2", 2, 10);
      vf_turn_sets("AB 0", 0, 10);
    end
    if (NUM_FUNC < 2 || NUM_IOQ < 8) begin
      $display("sqarb: VF turn wrap phase skipped, it needs 2 functions and 8 I/O SQs");
    end else begin
      vf_turn_wrap();
    end
    func_release();
  endtask

  // The larger quota lets the ample flags rise and fall, and stays within
  // the tags of a small build.
  int ample_quota = NUM_TAGS >= 128 ? 100 : 60;

  task automatic quota_tests();
    if (NUM_IOQ >= 3) begin
      turn_sets("round robin", 0);
      turn_sets("one weighted class", 1);
    end
    if (NUM_IOQ < 4) begin
      $display("sqarb: PF quota phases skipped, the build has %0d I/O SQs", NUM_IOQ);
      return;
    end
    quota_pf(0, 40, 0);
    quota_pf(1, 40, 0);
    quota_pf(1, ample_quota, 1);
    quota_pf(0, ample_quota, 0);
  endtask

  task automatic weighted_tests();
    if (NUM_IOQ < 36) begin
      $display("sqarb: weighted share phases skipped, they need 36 I/O SQs and the build has %0d",
               NUM_IOQ);
    end else begin
      weighted_shares(0, 7, 3, 1);
      weighted_shares(0, 0, 1, 3);
      weighted_shares(0, 255, 0, 1);
      weighted_shares(0, 3, 255, 255);
      weighted_shares(7, 0, 0, 0);
      weighted_shares(7, 3, 1, 0);
      weighted_shares(7, 1, 255, 3);
      weighted_shares(7, 255, 255, 255);
      drain_mid_round();
    end
    if (NUM_IOQ < 3) begin
      $display("sqarb: phases of one SQ per class skipped, the build has %0d I/O SQ", NUM_IOQ);
    end else begin
      one_entry_high(0);
      one_entry_high(7);
      idle_doorbell(0);
      idle_doorbell(7);
      one_sq_per_class(0);
      one_sq_per_class(3);
    end
  endtask

  initial begin
    ctl_clear = 0;
    ctl_stop_all = 0;
    ctl_stop_io = 0;
    ctl_func_stop = '0;
    regs_cc = '0;
    regs_arb_ab = 3'd3;
    regs_arb_hpw = 0;
    regs_arb_mpw = 0;
    regs_arb_lpw = 0;
    qctx_sq_work = '0;
    qctx_sq_class = '0;
    qctx_sq_owner = '0;
    qctx_sq_admin = 1;
    open_room();
    sqarb_gnt_ready = 0;
    sqfetch_done_valid = 0;
    sqfetch_rfd_valid = 0;
    sqfetch_slot_free_valid = 0;
    tags_free_valid = 0;
    prev_valid = 0;
    prev_take = 0;
    for (int g = 0; g < 4; g++) begin
      credit[g] = 1;
      full[g] = 1;
      exp_full[g] = 1;
      exp_idle[g] = 1;
    end
    exp_refund_class = -1;
    exp_clear = 0;
    exp_start = 0;
    for (int q = 0; q < NUM_Q; q++) begin
      pending[q] = 0;
      work_count[q] = 0;
      prio[q] = QPRIO_URGENT;
      owner[q] = 0;
      admin[q] = 0;
      sq_grants[q] = 0;
    end
    foreach (func_grants[f]) func_grants[f] = 0;
    wrr = 0;
    reset_model();
    set_phase(0, 100, 50, 0, 0, 0, NUM_Q - 1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    quiesce_and_clear(0);
    traffic(CYCLES / 2);
    rate_test();
    quiesce_and_clear(1);
    traffic(CYCLES / 2);
    reserve_test(0, 0, 1);
    reserve_test(1, 0, 1);
    reserve_test(0, 1, 1);
    reserve_test(1, 1, 1);
    reserve_test(1, 0, 0);
    reserve_test(1, 1, 0);
    share_test();
    weighted_tests();
    quota_tests();
    func_tests();
    quiesce_and_clear(1);

    $display(
        "sqarb: %0d decisions, %0d of %0d busy cycles granted, %0d urgent and %0d admin grants on reserves",
        decisions, busy_grants, busy_cycles, urgent_reserve_grants, admin_reserve_grants);
    $display(
        "sqarb: %0d round starts, %0d cycles could grant and did not, %0d cycles with the VF turn held",
        round_starts, missed_grants, held_vf_cycles);
    $display("sqarb: %0d round ends, %0d fresh rounds, %0d grants into debt, %0d admin yields",
             round_ends, fresh_rounds, debt_grants, admin_yields);
    $display(
        "sqarb: %0d stops (%0d of several functions), %0d with a grant of theirs, %0d candidates passed over, %0d busy bits fallen",
        stop_episodes, multi_stops, rise_with_grant, stopped_cands, busy_fell);
    if (NUM_FUNC >= 2 && NUM_IOQ >= 4 && (multi_stops == 0 || rise_with_grant == 0 ||
        stopped_cands == 0 || busy_fell == 0)) begin
      $error("the stops missed a case");
      errors++;
    end
    if (decisions < CYCLES / 10) begin
      $error("only %0d decisions", decisions);
      errors++;
    end
    $display(
        "sqarb: %0d reading fetches checked against the turns of their group, %0d turns broken",
        turn_reads, turn_breaks_all);
    if (turn_breaks_all != 0) begin
      $error("%0d turns broken", turn_breaks_all);
      errors++;
    end
    if (urgent_reserve_grants == 0 || admin_reserve_grants == 0) begin
      $error("no grant on a reserve while the shared pool was used up");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(20 * (CYCLES + 80000));
    $fatal(1, "watchdog: the test did not finish");
  end

endmodule
