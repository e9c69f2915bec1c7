-- Completion engine pipeline, cycle by cycle: one CQ, C0 to C3, holding list
-- in a link RAM, drain engine, queue context with its one-cycle read

const
  NT: 3;      -- tags
  QSIZE: 2;   -- CQ entries
  FIFO: 2;    -- outstanding CQE writes; C3 waits while they are all in use

  -- design variants, all false for the shipped design
  VAR_C1_HEAD: false;       -- C2 decides full from the head read in C1
  VAR_NO_C1_SNOOP: false;   -- C1 misses a head doorbell committing in its cycle
  VAR_NO_TAIL_BYPASS: false;-- C1 misses the tail written by C2 in its cycle
  VAR_NO_PARK_MARK: false;  -- a park on a CQ with room does not mark it
  VAR_NO_DB_MARK: false;    -- a head doorbell does not mark a CQ with parked tags
  VAR_PICK_SAME: false;     -- drain pick does not exclude the CQ popped this cycle
  VAR_STALE_APPEND: false;  -- append decides an empty list before a pop in the same cycle

type
  tag_t: 0..NT-1;
  tagx_t: 0..NT;          -- NT means none
  slot_t: 0..QSIZE-1;
  slotx_t: 0..QSIZE;      -- QSIZE means no doorbell
  cnt_t: 0..NT;
  fcnt_t: 0..FIFO;

  -- T_RUN: with the back end, or finished and not yet presented
  tstate_t: enum {T_RUN, T_CQ, T_RPLREQ, T_WAITB};

  ctx_t: record
    head: slot_t;
    tail: slot_t;
    phase: boolean;
  end;

  stage_t: record
    valid: boolean;
    tag: tag_t;
    replay: boolean;
    first: boolean;   -- C1 only: context comes from the read port
    ctx: ctx_t;
  end;

  c3_t: record
    valid: boolean;
    tag: tag_t;
    slot: slot_t;
    phase: boolean;
  end;

  mem_t: record
    tag: tag_t;
    phase: boolean;
  end;

var
  -- environment: nd_tags
  tstate: array [tag_t] of tstate_t;
  pres_valid: boolean;
  pres_tag: tag_t;
  pres_replay: boolean;

  -- nd_qctx
  qctx: ctx_t;
  qrd: ctx_t;

  -- nd_cq pipeline
  c0: stage_t;
  c1: stage_t;
  c2: stage_t;
  c3: c3_t;
  ofifo: array [0..FIFO-1] of tag_t;
  ofifo_cnt: fcnt_t;

  -- holding list
  cnt: cnt_t;
  lhead: tag_t;
  ltail: tag_t;
  link: array [tag_t] of tag_t;
  rpl_busy: boolean;
  mark: boolean;
  pop_pend: boolean;     -- link read of the popped head returns next cycle
  link_rd: tag_t;
  rq_valid: boolean;     -- registered replay request
  rq_tag: tag_t;

  -- host
  mem: array [slot_t] of mem_t;
  hhead: slot_t;
  hphase: boolean;
  hrel: slot_t;

  -- ghosts
  owned: array [slot_t] of boolean;
  wpar: array [slot_t] of boolean;
  unreaped: array [tag_t] of boolean;
  parked: array [tag_t] of boolean;
  ord: array [0..NT-1] of tag_t;   -- arrival order of records not yet posted
  ord_cnt: cnt_t;

function inc(s: slot_t): slot_t;
begin
  if s = QSIZE - 1 then return 0; else return s + 1; endif;
end;

function dist(a: slot_t; b: slot_t): 0..QSIZE-1;
begin
  if b >= a then return b - a; else return b + QSIZE - a; endif;
end;

function replay_waiting(): boolean;
begin
  return exists t: tag_t do tstate[t] = T_RPLREQ endexists;
end;

function parked_count(): cnt_t;
var n: cnt_t;
begin
  n := 0;
  for t: tag_t do if parked[t] then n := n + 1; endif; endfor;
  return n;
end;

procedure clear_stage(var s: stage_t);
begin
  s.valid := false;
  undefine s.tag;
  undefine s.replay;
  undefine s.first;
  undefine s.ctx;
end;

startstate
begin
  for t: tag_t do
    tstate[t] := T_RUN;
    unreaped[t] := false;
    parked[t] := false;
    undefine link[t];
  endfor;
  pres_valid := false;
  undefine pres_tag;
  undefine pres_replay;
  qctx.head := 0;
  qctx.tail := 0;
  qctx.phase := true;
  qrd := qctx;
  clear_stage(c0);
  clear_stage(c1);
  clear_stage(c2);
  c3.valid := false;
  undefine c3.tag;
  undefine c3.slot;
  undefine c3.phase;
  undefine ofifo;
  ofifo_cnt := 0;
  cnt := 0;
  undefine lhead;
  undefine ltail;
  rpl_busy := false;
  mark := false;
  pop_pend := false;
  undefine link_rd;
  rq_valid := false;
  undefine rq_tag;
  for s: slot_t do
    undefine mem[s].tag;
    mem[s].phase := false;
    owned[s] := false;
    wpar[s] := true;
  endfor;
  hhead := 0;
  hphase := true;
  hrel := 0;
  undefine ord;
  ord_cnt := 0;
end;

-- host reaps by phase; doorbells are clock inputs below
rule "host reaps"
  mem[hhead].phase = hphase
==>
var t: tag_t;
begin
  assert !isundefined(mem[hhead].tag) "host reaps power-on bytes";
  t := mem[hhead].tag;
  assert unreaped[t] "host reaps a stale or duplicate entry";
  unreaped[t] := false;
  if hhead = QSIZE - 1 then hphase := !hphase; endif;
  hhead := inc(hhead);
end;

-- one clock cycle
--   db: head doorbell committing this cycle (QSIZE for none)
--   wr: the write mux takes the CQE in C3
--   b:  a CQE write response arrives
--   rr: nd_tags takes the replay request
--   p:  tag that nd_tags starts to present (NT for none)
ruleset db: slotx_t; wr: boolean; b: boolean; rr: boolean; p: tagx_t do
  rule "clock"
    (db = QSIZE | (db != hrel & dist(hrel, db) <= dist(hrel, hhead))) &
    (!wr | c3.valid) &
    (!b | ofifo_cnt > 0) &
    (!rr | rq_valid) &
    (p = NT |
      ((replay_waiting() -> tstate[p] = T_RPLREQ) &
       (tstate[p] = T_RPLREQ | (tstate[p] = T_RUN & !unreaped[p]))))
  ==>
  var
    dbv: boolean;
    live_head: slot_t;
    full: boolean;
    hold_busy: boolean;
    c2_park: boolean;
    c2_post: boolean;
    c2_leave: boolean;
    c3_done: boolean;
    c3_free: boolean;
    c1_leave: boolean;
    c0_leave: boolean;
    rec_ready: boolean;
    accept: boolean;
    pop: boolean;
    new_tail: slot_t;
    new_phase: boolean;
    c1ctx: ctx_t;
    cnt_start: cnt_t;
    rpl_busy_start: boolean;
    mark_set: boolean;
    mark_clr: boolean;
    mark_start: boolean;
    lhead_start: tagx_t;
    pick_ok: boolean;
    t: tag_t;
    n_c0: stage_t;
    n_c1: stage_t;
    n_c2: stage_t;
  begin
    dbv := db != QSIZE;
    cnt_start := cnt;
    rpl_busy_start := rpl_busy;
    mark_set := false;
    mark_clr := false;
    mark_start := mark;
    if cnt = 0 then lhead_start := NT; else lhead_start := lhead; endif;

    -- C3: the CQE lands in host memory when the mux takes it
    c3_done := c3.valid & wr & ofifo_cnt < FIFO;
    if c3_done then
      assert !owned[c3.slot] "CQE overwrites a slot not yet released";
      assert c3.phase = wpar[c3.slot] "CQE phase is not the wrap parity of its slot";
      assert tstate[c3.tag] = T_CQ "CQE for a tag not in the completion engine";
      wpar[c3.slot] := !wpar[c3.slot];
      owned[c3.slot] := true;
      mem[c3.slot].tag := c3.tag;
      mem[c3.slot].phase := c3.phase;
      unreaped[c3.tag] := true;
      tstate[c3.tag] := T_WAITB;
    endif;
    c3_free := !c3.valid | c3_done;

    -- B response frees the oldest outstanding CQE
    if b then
      t := ofifo[0];
      assert tstate[t] = T_WAITB "free of a tag without a CQE write";
      tstate[t] := T_RUN;
      for i: 0..FIFO-2 do
        if i + 1 < ofifo_cnt then ofifo[i] := ofifo[i + 1]; else undefine ofifo[i]; endif;
      endfor;
      undefine ofifo[FIFO - 1];
      ofifo_cnt := ofifo_cnt - 1;
    endif;
    if c3_done then
      assert ofifo_cnt < FIFO "outstanding FIFO overflow";
      ofifo[ofifo_cnt] := c3.tag;
      ofifo_cnt := ofifo_cnt + 1;
    endif;

    -- pending head update of the pop one cycle ago
    if pop_pend then
      if cnt > 0 then
        lhead := link_rd;
      endif;
      pop_pend := false;
      undefine link_rd;
    endif;

    -- replay request handshake pops the list head
    pop := rq_valid & rr;
    if pop then
      assert parked[rq_tag] "replay of a tag that is not parked";
      assert lhead = rq_tag "replay request is not the list head";
      parked[rq_tag] := false;
      tstate[rq_tag] := T_RPLREQ;
      rpl_busy := true;
      if cnt > 1 then
        link_rd := link[lhead];
        pop_pend := true;
      endif;
      undefine link[rq_tag];
      cnt := cnt - 1;
      if cnt = 0 then undefine lhead; undefine ltail; endif;
      rq_valid := false;
      undefine rq_tag;
    endif;

    -- C2: full test with the live head
    c2_park := false;
    c2_post := false;
    new_tail := qctx.tail;
    new_phase := qctx.phase;
    if c2.valid then
      if dbv & !VAR_C1_HEAD then live_head := db; else live_head := c2.ctx.head; endif;
      full := inc(c2.ctx.tail) = live_head;
      hold_busy := cnt_start != 0 | rpl_busy_start;
      if full | (!c2.replay & hold_busy) then
        c2_park := true;
      elsif c3_free then
        c2_post := true;
      endif;

      if c2_post then
        assert ord_cnt > 0 & ord[0] = c2.tag "completion posts out of arrival order";
        for i: 0..NT-2 do
          if i + 1 < ord_cnt then ord[i] := ord[i + 1]; else undefine ord[i]; endif;
        endfor;
        undefine ord[NT - 1];
        ord_cnt := ord_cnt - 1;
        assert c2.ctx.tail = qctx.tail "C2 tail is stale";
        new_tail := inc(c2.ctx.tail);
        new_phase := c2.ctx.phase;
        if c2.ctx.tail = QSIZE - 1 then new_phase := !new_phase; endif;
        c3.valid := true;
        c3.tag := c2.tag;
        c3.slot := c2.ctx.tail;
        c3.phase := c2.ctx.phase;
        if c2.replay then
          rpl_busy := false;
          if cnt_start = 0 then mark_clr := true; endif;
        endif;
      elsif c2_park then
        parked[c2.tag] := true;
        if c2.replay then
          -- back to the front of the list
          rpl_busy := false;
          if cnt = 0 then
            ltail := c2.tag;
          else
            link[c2.tag] := lhead;
          endif;
          lhead := c2.tag;
          cnt := cnt + 1;
          mark_clr := true;
        else
          -- append; the list may have been emptied by a pop this cycle
          if cnt = 0 & !(VAR_STALE_APPEND & pop) then
            lhead := c2.tag;
          elsif cnt != 0 then
            link[ltail] := c2.tag;
          endif;
          ltail := c2.tag;
          cnt := cnt + 1;
          if !full & !VAR_NO_PARK_MARK then mark_set := true; endif;
        endif;
      endif;
    endif;
    if c3_done & !c2_post then
      c3.valid := false;
      undefine c3.tag;
      undefine c3.slot;
      undefine c3.phase;
    endif;
    c2_leave := c2_park | c2_post;

    -- head doorbell marks a CQ with parked tags or a replay in flight
    if dbv & (cnt_start != 0 | rpl_busy_start) & !VAR_NO_DB_MARK then
      mark_set := true;
    endif;
    if mark_set then
      mark := true;
    elsif mark_clr then
      mark := false;
    endif;

    -- C1 context: read port data on the first cycle, then kept current
    if c1.valid then
      if c1.first then c1ctx := qrd; else c1ctx := c1.ctx; endif;
      if dbv & !VAR_NO_C1_SNOOP then c1ctx.head := db; endif;
      if c2_post & !VAR_NO_TAIL_BYPASS then
        c1ctx.tail := new_tail;
        c1ctx.phase := new_phase;
      endif;
    endif;
    c1_leave := c1.valid & (!c2.valid | c2_leave);
    c0_leave := c0.valid & (!c1.valid | c1_leave);
    rec_ready := !c0.valid | c0_leave;
    accept := pres_valid & rec_ready;

    -- stage registers
    if c2.valid & !c2_leave then
      n_c2 := c2;
      if dbv then n_c2.ctx.head := db; endif;
    elsif c1_leave then
      n_c2 := c1;
      n_c2.first := false;
      n_c2.ctx := c1ctx;
    else
      clear_stage(n_c2);
    endif;
    if c1.valid & !c1_leave then
      n_c1 := c1;
      n_c1.first := false;
      n_c1.ctx := c1ctx;
    elsif c0_leave then
      n_c1 := c0;
      n_c1.first := true;
    else
      clear_stage(n_c1);
    endif;
    if c0.valid & !c0_leave then
      n_c0 := c0;
    elsif accept then
      clear_stage(n_c0);
      n_c0.valid := true;
      n_c0.tag := pres_tag;
      n_c0.replay := pres_replay;
    else
      clear_stage(n_c0);
    endif;
    c0 := n_c0;
    c1 := n_c1;
    c2 := n_c2;

    -- nd_tags presentation register
    if accept then
      pres_valid := false;
      undefine pres_tag;
      undefine pres_replay;
    endif;
    if p != NT & !pres_valid then
      pres_valid := true;
      pres_tag := p;
      pres_replay := tstate[p] = T_RPLREQ;
      if tstate[p] = T_RUN then
        ord[ord_cnt] := p;
        ord_cnt := ord_cnt + 1;
      endif;
      tstate[p] := T_CQ;
    endif;

    -- drain pick, registered
    if !rq_valid then
      pick_ok := mark_start & cnt_start != 0 & !rpl_busy_start &
                 (!pop | VAR_PICK_SAME);
      if pick_ok then
        rq_valid := true;
        rq_tag := lhead_start;
      endif;
    endif;

    -- queue context writes and the read port
    if dbv then qctx.head := db; endif;
    if c2_post then
      qctx.tail := new_tail;
      qctx.phase := new_phase;
    endif;
    qrd := qctx;

    -- host releases slots up to the doorbell
    if dbv then
      while hrel != db do
        owned[hrel] := false;
        hrel := inc(hrel);
      endwhile;
    endif;
  end;
end;

invariant "list count matches parked tags"
  parked_count() = cnt;

invariant "parked tags on a CQ with room have a drain pending"
  (cnt != 0 & inc(qctx.tail) != qctx.head & !rpl_busy) -> (mark | rq_valid);

liveness "every completion can post once the host advances"
  forall t: tag_t do tstate[t] = T_RUN endforall;
