-- Completion ring, message level: one CQ shared by NCMD commands

const
  NCMD: 3;
  QSIZE: 2;   -- CQ entries
  DBQ: 2;     -- head doorbells in flight

  -- design variants, all false for the shipped design
  VAR_MSIX_AT_AW: false;      -- MSI-X sent with the CQE write, not after its response
  VAR_CQE_AT_DATA_AW: false;  -- CQE released when the data write is issued
  VAR_CONSUMED_IS_FREE: false; -- a slot the host has reaped counts as free before its doorbell
  VAR_FRESH_OVERTAKES: false; -- a fresh completion posts past parked ones

type
  cmd_t: 0..NCMD-1;
  slot_t: 0..QSIZE-1;
  cnt_t: 0..NCMD;
  dbcnt_t: 0..DBQ;

  cstate_t: enum {C_IDLE, C_DATA, C_READY, C_PARKED, C_CQE, C_FREED};

  cqe_t: record
    slot: slot_t;
    cmd: cmd_t;
    phase: boolean;
  end;

  mem_t: record
    cmd: cmd_t;         -- undefined while the slot holds power-on bytes
    phase: boolean;
  end;

var
  -- controller
  cstate: array [cmd_t] of cstate_t;
  ctail: slot_t;
  cphase: boolean;
  chead: slot_t;
  hold: array [0..NCMD-1] of cmd_t;
  hold_cnt: cnt_t;

  -- host write channels, one per AXI ID, each in order
  dwr: array [0..NCMD-1] of cmd_t;
  dwr_cnt: cnt_t;
  drsp: array [0..NCMD-1] of cmd_t;
  drsp_cnt: cnt_t;
  cwr: array [0..NCMD-1] of cqe_t;
  cwr_cnt: cnt_t;
  crsp: array [0..NCMD-1] of cmd_t;
  crsp_cnt: cnt_t;
  mwr: array [0..NCMD-1] of cmd_t;
  mwr_cnt: cnt_t;

  -- head doorbells, in order
  db: array [0..DBQ-1] of slot_t;
  db_cnt: dbcnt_t;

  -- host
  mem: array [slot_t] of mem_t;
  hhead: slot_t;
  hphase: boolean;
  hrel: slot_t;                         -- head last written to the doorbell
  submitted: array [cmd_t] of boolean;  -- CID in use, not yet reaped

  -- ghosts
  data_landed: array [cmd_t] of boolean;
  cqe_landed: array [cmd_t] of boolean;
  owned: array [slot_t] of boolean;     -- written and not yet released
  wpar: array [slot_t] of boolean;      -- phase the next write of the slot must carry

function inc(s: slot_t): slot_t;
begin
  if s = QSIZE - 1 then return 0; else return s + 1; endif;
end;

function cq_full(): boolean;
begin
  return inc(ctail) = chead;
end;

-- ring distance from a to b
function dist(a: slot_t; b: slot_t): 0..QSIZE-1;
begin
  if b >= a then return b - a; else return b + QSIZE - a; endif;
end;

procedure post(c: cmd_t; fresh: boolean);
begin
  assert !fresh | hold_cnt = 0 "fresh completion overtakes a parked one";
  assert cwr_cnt < NCMD "CQE channel overflow";
  cwr[cwr_cnt].slot := ctail;
  cwr[cwr_cnt].cmd := c;
  cwr[cwr_cnt].phase := cphase;
  cwr_cnt := cwr_cnt + 1;
  if ctail = QSIZE - 1 then cphase := !cphase; endif;
  ctail := inc(ctail);
  cstate[c] := C_CQE;
  if VAR_MSIX_AT_AW then
    mwr[mwr_cnt] := c;
    mwr_cnt := mwr_cnt + 1;
  endif;
end;

startstate
begin
  for c: cmd_t do
    cstate[c] := C_IDLE;
    submitted[c] := false;
    data_landed[c] := false;
    cqe_landed[c] := false;
  endfor;
  ctail := 0;
  cphase := true;
  chead := 0;
  undefine hold;
  hold_cnt := 0;
  undefine dwr; dwr_cnt := 0;
  undefine drsp; drsp_cnt := 0;
  undefine cwr; cwr_cnt := 0;
  undefine crsp; crsp_cnt := 0;
  undefine mwr; mwr_cnt := 0;
  undefine db; db_cnt := 0;
  for s: slot_t do
    -- new CQ memory: random bytes with the phase bit cleared
    undefine mem[s].cmd;
    mem[s].phase := false;
    owned[s] := false;
    wpar[s] := true;
  endfor;
  hhead := 0;
  hphase := true;
  hrel := 0;
end;

-- host submits a command, the back end finishes it and its data goes out
ruleset c: cmd_t do
  rule "submit and write data"
    cstate[c] = C_IDLE & !submitted[c] & dwr_cnt < NCMD
  ==>
  begin
    submitted[c] := true;
    data_landed[c] := false;
    cqe_landed[c] := false;
    dwr[dwr_cnt] := c;
    dwr_cnt := dwr_cnt + 1;
    cstate[c] := C_DATA;
    if VAR_CQE_AT_DATA_AW then
      cstate[c] := C_READY;
    endif;
  end;
end;

rule "host takes data write"
  dwr_cnt > 0
==>
var c: cmd_t;
begin
  c := dwr[0];
  for i: 0..NCMD-2 do
    if i + 1 < dwr_cnt then dwr[i] := dwr[i + 1]; else undefine dwr[i]; endif;
  endfor;
  undefine dwr[NCMD - 1];
  dwr_cnt := dwr_cnt - 1;
  data_landed[c] := true;
  drsp[drsp_cnt] := c;
  drsp_cnt := drsp_cnt + 1;
end;

rule "controller takes data response"
  drsp_cnt > 0
==>
var c: cmd_t;
begin
  c := drsp[0];
  for i: 0..NCMD-2 do
    if i + 1 < drsp_cnt then drsp[i] := drsp[i + 1]; else undefine drsp[i]; endif;
  endfor;
  undefine drsp[NCMD - 1];
  drsp_cnt := drsp_cnt - 1;
  if !VAR_CQE_AT_DATA_AW then
    assert cstate[c] = C_DATA "data response for a command not writing data";
    cstate[c] := C_READY;
  endif;
end;

-- producer: a joined completion posts or parks
ruleset c: cmd_t do
  rule "completion joins"
    cstate[c] = C_READY & cwr_cnt < NCMD & mwr_cnt < NCMD
  ==>
  begin
    if cq_full() | (hold_cnt > 0 & !VAR_FRESH_OVERTAKES) then
      hold[hold_cnt] := c;
      hold_cnt := hold_cnt + 1;
      cstate[c] := C_PARKED;
    else
      post(c, true);
    endif;
  end;
end;

rule "drain holding queue"
  hold_cnt > 0 & !cq_full() & cwr_cnt < NCMD & mwr_cnt < NCMD
==>
var c: cmd_t;
begin
  c := hold[0];
  for i: 0..NCMD-2 do
    if i + 1 < hold_cnt then hold[i] := hold[i + 1]; else undefine hold[i]; endif;
  endfor;
  undefine hold[NCMD - 1];
  hold_cnt := hold_cnt - 1;
  assert cstate[c] = C_PARKED "holding queue names a command that is not parked";
  post(c, false);
end;

rule "host takes CQE write"
  cwr_cnt > 0
==>
var e: cqe_t;
begin
  e := cwr[0];
  for i: 0..NCMD-2 do
    if i + 1 < cwr_cnt then cwr[i] := cwr[i + 1]; else undefine cwr[i]; endif;
  endfor;
  undefine cwr[NCMD - 1];
  cwr_cnt := cwr_cnt - 1;
  assert !owned[e.slot] "CQE overwrites a slot the host has not released";
  assert e.phase = wpar[e.slot] "CQE phase is not the wrap parity of its slot";
  assert data_landed[e.cmd] "CQE lands before its data";
  assert !cqe_landed[e.cmd] "second CQE for one command";
  wpar[e.slot] := !wpar[e.slot];
  owned[e.slot] := true;
  mem[e.slot].cmd := e.cmd;
  mem[e.slot].phase := e.phase;
  cqe_landed[e.cmd] := true;
  crsp[crsp_cnt] := e.cmd;
  crsp_cnt := crsp_cnt + 1;
end;

rule "controller takes CQE response"
  crsp_cnt > 0
==>
var c: cmd_t;
begin
  c := crsp[0];
  for i: 0..NCMD-2 do
    if i + 1 < crsp_cnt then crsp[i] := crsp[i + 1]; else undefine crsp[i]; endif;
  endfor;
  undefine crsp[NCMD - 1];
  crsp_cnt := crsp_cnt - 1;
  assert cstate[c] = C_CQE "CQE response for a command without a CQE write";
  cstate[c] := C_FREED;
  if !VAR_MSIX_AT_AW then
    mwr[mwr_cnt] := c;
    mwr_cnt := mwr_cnt + 1;
  endif;
end;

rule "host takes MSI-X write"
  mwr_cnt > 0
==>
var c: cmd_t;
begin
  c := mwr[0];
  for i: 0..NCMD-2 do
    if i + 1 < mwr_cnt then mwr[i] := mwr[i + 1]; else undefine mwr[i]; endif;
  endfor;
  undefine mwr[NCMD - 1];
  mwr_cnt := mwr_cnt - 1;
  assert cqe_landed[c] "MSI-X before its CQE is in host memory";
end;

-- host consumer
rule "host reaps by phase"
  mem[hhead].phase = hphase
==>
var c: cmd_t;
begin
  assert !isundefined(mem[hhead].cmd) "host reaps power-on bytes";
  c := mem[hhead].cmd;
  assert submitted[c] "host reaps a stale or duplicate entry";
  submitted[c] := false;
  if hhead = QSIZE - 1 then hphase := !hphase; endif;
  hhead := inc(hhead);
  if VAR_CONSUMED_IS_FREE then chead := hhead; endif;
end;

-- any head between the last one written and the consumer head, so
-- doorbells can be withheld and batched
ruleset v: slot_t do
  rule "host writes head doorbell"
    db_cnt < DBQ & v != hrel & dist(hrel, v) <= dist(hrel, hhead)
  ==>
  begin
    while hrel != v do
      owned[hrel] := false;
      hrel := inc(hrel);
    endwhile;
    db[db_cnt] := v;
    db_cnt := db_cnt + 1;
  end;
end;

rule "controller takes head doorbell"
  db_cnt > 0
==>
var v: slot_t;
begin
  v := db[0];
  for i: 0..DBQ-2 do
    if i + 1 < db_cnt then db[i] := db[i + 1]; else undefine db[i]; endif;
  endfor;
  undefine db[DBQ - 1];
  db_cnt := db_cnt - 1;
  -- the register check: a head may not pass the tail
  if !VAR_CONSUMED_IS_FREE then
    assert dist(chead, v) <= dist(chead, ctail) "head doorbell beyond the last posted entry";
    chead := v;
  endif;
end;

ruleset c: cmd_t do
  rule "command retires"
    cstate[c] = C_FREED & !submitted[c] &
    !exists i: 0..NCMD-1 do i < mwr_cnt & mwr[i] = c endexists
  ==>
  begin
    cstate[c] := C_IDLE;
  end;
end;

invariant "parked commands are in the holding queue"
  forall c: cmd_t do
    cstate[c] = C_PARKED ->
      exists i: 0..NCMD-1 do i < hold_cnt & hold[i] = c endexists
  endforall;

liveness "every command can finish once the host advances"
  forall c: cmd_t do cstate[c] = C_IDLE endforall;
