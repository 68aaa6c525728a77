-- ============================================================================
-- aw_slots.m : Quarter ownership, append and error drain messages
-- ============================================================================
--
-- Two jobs of two pages share two page slots of four quarters each (K0, K1,
-- V0, V1). Each quarter is read by one burst, and at most three bursts are
-- in flight. Job 0 appends into its last page. Translation runs ahead of slot
-- allocation, so the append can land before its page has a slot. Read and
-- write responses return in any order, and a read error reaches aw_sched
-- some time after its close. One error scenario is chosen at the start and
-- held.

const
  NJOB  : 2;
  NPAGE : 2;
  NSLOT : 2;
  NTAG  : 3;
  NSCEN : 8;

type
  job_t    : 0..NJOB-1;
  page_t   : 0..NPAGE-1;
  pcount_t : 0..NPAGE;
  slot_t   : 0..NSLOT-1;
  sq_t     : 0..NSLOT;
  qtr_t    : 0..3;
  half_t   : 0..1;
  scen_t   : 0..NSCEN-1;
  own_t    : enum { FREE, FILLING, COMPUTING };
  step_t   : enum { AT_TAKE, AT_TOKEN32 };
  st_t     : enum { ST_OK, ST_FAULT, ST_BUSERR };
  -- program-order rank: page * 4 + step, step 0 translate, 1 append, 2 KV
  rank_t   : 0..15;

  qtr_rec : record
    own      : own_t;
    issued   : boolean;
    err      : boolean;
    drop     : boolean;
    released : boolean;
    data_ok  : boolean;
  end;

  slot_rec : record
    job  : job_t;
    page : page_t;
    hold : boolean;
    skip : boolean;
    q    : array [qtr_t] of qtr_rec;
  end;

  -- the one burst of a quarter, kept apart from the slot so that a late
  -- burst outlives the slot's next allocation
  burst_rec : record
    busy  : boolean;
    job   : job_t;
    page  : page_t;
    fresh : boolean;
  end;

var
  scen       : scen_t;
  xlated     : array [job_t] of pcount_t;
  xlate_end  : array [job_t] of boolean;
  next_page  : array [job_t] of pcount_t;
  has_err    : array [job_t] of boolean;
  err_rank   : array [job_t] of rank_t;
  err_st     : array [job_t] of st_t;
  kv_pend    : array [job_t] of boolean;
  kv_rank    : array [job_t] of rank_t;
  recorded   : array [job_t] of boolean;
  last_qk    : array [job_t] of pcount_t;
  last_pv    : array [job_t] of pcount_t;
  computed   : array [job_t] of pcount_t;
  slots      : array [slot_t] of slot_rec;
  bursts     : array [slot_t] of array [qtr_t] of burst_rec;
  squeue     : array [0..NSLOT-1] of slot_t;
  sq_len     : sq_t;
  qk_pos     : sq_t;
  qk_step    : step_t;
  pv_step    : step_t;
  app_issued : boolean;
  app_resp   : array [half_t] of boolean;
  app_ok     : boolean;
  app_fail   : boolean;
  app_landed : boolean;

-- ---- Scenario tables ----

function fault (s : scen_t; j : job_t; p : page_t) : boolean;
begin
  return (s = 1 | s = 5) & j = 1 & p = 1;
end;

function kv_err (s : scen_t; j : job_t; p : page_t; q : qtr_t) : boolean;
begin
  return (s = 2 & j = 0 & p = 0 & q = 1)
       | (s = 3 & j = 0 & p = 1 & q = 3)
       | (s = 5 & j = 1 & p = 0 & q = 2)
       | (s = 6 & j = 1 & p = 1 & q = 0)
       | (s = 7 & j = 0 & p = 0 & q = 2);
end;

function app_err (s : scen_t) : boolean;
begin
  return s = 4 | s = 7;
end;

function is_tail (j : job_t; p : page_t) : boolean;
begin
  return j = 0 & p = NPAGE-1;
end;

-- status rank of a job in program order
function expect_rank (s : scen_t; j : job_t) : rank_t;
begin
  for p : page_t do
    if fault(s, j, p) then return p * 4 + 0; endif;
    if is_tail(j, p) & app_err(s) then return p * 4 + 1; endif;
    for q : qtr_t do
      if kv_err(s, j, p, q) then return p * 4 + 2; endif;
    endfor;
  endfor;
  return 15;
end;

procedure note_err (j : job_t; r : rank_t; st : st_t);
begin
  if !has_err[j] | r < err_rank[j] then
    has_err[j]  := true;
    err_rank[j] := r;
    err_st[j]   := st;
  endif;
end;

-- ---- Slot and quarter helpers ----

function slot_free (s : slot_t) : boolean;
begin
  for q : qtr_t do
    if slots[s].q[q].own != FREE then return false; endif;
  endfor;
  return true;
end;

function in_flight () : 0..NSLOT*4;
var n : 0..NSLOT*4;
begin
  n := 0;
  for s : slot_t do
    for q : qtr_t do
      if bursts[s][q].busy then n := n + 1; endif;
    endfor;
  endfor;
  return n;
end;

-- bursts and cancellations go in quarter order
function prev_issued (s : slot_t; q : qtr_t) : boolean;
begin
  if q = 0 then return true; endif;
  return slots[s].q[q-1].issued;
end;

function prev_closed (s : slot_t; q : qtr_t) : boolean;
begin
  if q = 0 then return true; endif;
  return slots[s].q[q-1].own != FILLING;
end;

function bad (s : slot_t; q : qtr_t) : boolean;
begin
  return slots[s].q[q].own = COMPUTING & slots[s].q[q].err;
end;

-- a queued page whose KV read ranks above the recorded error gets no slot
function page_dropped (j : job_t; p : page_t) : boolean;
begin
  return has_err[j] & err_rank[j] < p * 4 + 2;
end;

function stream_end (j : job_t) : boolean;
begin
  return xlate_end[j] & next_page[j] = xlated[j];
end;

function job_quiet (j : job_t) : boolean;
begin
  for s : slot_t do
    if !slot_free(s) then
      if slots[s].job = j then return false; endif;
    endif;
    for q : qtr_t do
      if bursts[s][q].busy then
        if bursts[s][q].job = j then return false; endif;
      endif;
    endfor;
  endfor;
  if kv_pend[j] then return false; endif;
  if j = 0 & app_issued & !(app_ok | app_fail) then return false; endif;
  return true;
end;

procedure clear_if_free (s : slot_t);
begin
  if slot_free(s) then
    undefine slots[s];
    for q : qtr_t do
      slots[s].q[q].own := FREE;
    endfor;
  endif;
end;

-- a close reports the quarter to aw_kvbuf and its error to aw_sched
procedure close (s : slot_t; q : qtr_t; e : boolean);
begin
  assert slots[s].q[q].own = FILLING "close of a quarter that is not FILLING";
  slots[s].q[q].err := e;
  if e then
    if !kv_pend[slots[s].job] | slots[s].page * 4 + 2 < kv_rank[slots[s].job] then
      kv_rank[slots[s].job] := slots[s].page * 4 + 2;
    endif;
    kv_pend[slots[s].job] := true;
  endif;
  if slots[s].q[q].drop then
    assert slots[s].q[q].released "dropped quarter closed without its release";
    slots[s].q[q].own := FREE;
    clear_if_free(s);
  else
    slots[s].q[q].own := COMPUTING;
  endif;
end;

-- release by the quarter's array, plain or drop
procedure release (s : slot_t; q : qtr_t; drop : boolean);
begin
  assert slots[s].q[q].own != FREE "release of a FREE quarter";
  assert !slots[s].q[q].released "quarter released twice";
  slots[s].q[q].released := true;
  if slots[s].q[q].own = COMPUTING then
    slots[s].q[q].own := FREE;
  else
    assert drop "plain release of a FILLING quarter";
    slots[s].q[q].drop := true;
  endif;
end;

procedure read (s : slot_t; q : qtr_t);
begin
  assert slots[s].q[q].own = COMPUTING "read of a quarter that is not COMPUTING";
  assert !slots[s].q[q].err "read of a quarter closed with an error";
  assert slots[s].q[q].data_ok "quarter holds stale data";
end;

procedure init_state ();
begin
  for j : job_t do
    xlated[j]    := 0;
    xlate_end[j] := false;
    next_page[j] := 0;
    has_err[j]   := false;
    err_rank[j]  := 15;
    err_st[j]    := ST_OK;
    kv_pend[j]   := false;
    kv_rank[j]   := 15;
    recorded[j]  := false;
    last_qk[j]   := 0;
    last_pv[j]   := 0;
    computed[j]  := 0;
  endfor;
  undefine slots;
  undefine bursts;
  for s : slot_t do
    for q : qtr_t do
      slots[s].q[q].own := FREE;
      bursts[s][q].busy := false;
    endfor;
  endfor;
  undefine squeue;
  sq_len     := 0;
  qk_pos     := 0;
  qk_step    := AT_TAKE;
  pv_step    := AT_TAKE;
  app_issued := false;
  app_ok     := false;
  app_fail   := false;
  app_landed := false;
  for h : half_t do app_resp[h] := false; endfor;
end;

ruleset sc : scen_t do
  startstate "scenario"
    scen := sc;
    init_state();
  endstartstate;
endruleset;

-- ---- Translation ----

ruleset j : job_t do
  rule "translate"
    !xlate_end[j] & !has_err[j]
  ==>
  var p : page_t;
  begin
    p := xlated[j];
    if fault(scen, j, p) then
      note_err(j, p * 4, ST_FAULT);
      xlate_end[j] := true;
    else
      xlated[j] := p + 1;
      if xlated[j] = NPAGE then xlate_end[j] := true; endif;
    endif;
  endrule;

  rule "translation stops on error"
    !xlate_end[j] & has_err[j]
  ==>
  begin
    xlate_end[j] := true;
  endrule;

  rule "KV error recorded"
    kv_pend[j]
  ==>
  begin
    note_err(j, kv_rank[j], ST_BUSERR);
    kv_pend[j] := false;
    kv_rank[j] := 15;
  endrule;
endruleset;

-- ---- Slot allocation in page order ----

ruleset j : job_t; s : slot_t do
  rule "allocate"
    next_page[j] < xlated[j] & !page_dropped(j, next_page[j])
    & slot_free(s) & sq_len < NSLOT
  ==>
  var p : page_t;
  begin
    p := next_page[j];
    slots[s].job  := j;
    slots[s].page := p;
    slots[s].hold := is_tail(j, p);
    slots[s].skip := false;
    for q : qtr_t do
      slots[s].q[q].own      := FILLING;
      slots[s].q[q].issued   := false;
      slots[s].q[q].err      := false;
      slots[s].q[q].drop     := false;
      slots[s].q[q].released := false;
    endfor;
    squeue[sq_len] := s;
    sq_len := sq_len + 1;
    next_page[j] := p + 1;
  endrule;
endruleset;

ruleset j : job_t do
  rule "drop queued page"
    next_page[j] < xlated[j] & page_dropped(j, next_page[j])
  ==>
  begin
    next_page[j] := next_page[j] + 1;
  endrule;
endruleset;

-- ---- Append (job 0) ----

rule "append issue"
  !app_issued & !app_fail & xlated[0] = NPAGE & !has_err[0]
==>
begin
  app_issued := true;
end;

rule "append abort"
  !app_issued & !app_fail & has_err[0]
==>
begin
  app_fail := true;
end;

ruleset h : half_t do
  rule "append response"
    app_issued & !app_resp[h] & !app_ok & !app_fail
  ==>
  begin
    app_resp[h] := true;
    if app_resp[0] & app_resp[1] then
      if app_err(scen) then
        app_fail := true;
        note_err(0, (NPAGE-1) * 4 + 1, ST_BUSERR);
      else
        app_ok     := true;
        app_landed := true;
      endif;
    endif;
  endrule;
endruleset;

-- ---- KV bursts in quarter order ----

ruleset s : slot_t; q : qtr_t do
  rule "kv issue"
    slots[s].q[q].own = FILLING & !slots[s].q[q].issued & !bursts[s][q].busy
    & prev_issued(s, q)
    & (!slots[s].hold | app_ok) & in_flight() < NTAG
  ==>
  begin
    assert !slots[s].hold | app_landed "tail page read before its append landed";
    slots[s].q[q].issued := true;
    bursts[s][q].busy  := true;
    bursts[s][q].job   := slots[s].job;
    bursts[s][q].page  := slots[s].page;
    bursts[s][q].fresh := !is_tail(slots[s].job, slots[s].page) | app_landed;
  endrule;

  -- After an append failure the hold page issues nothing, and its quarters
  -- close with an error, lowest first.
  rule "kv cancel"
    slots[s].q[q].own = FILLING & !slots[s].q[q].issued
    & slots[s].hold & app_fail & prev_closed(s, q)
  ==>
  begin
    slots[s].q[q].issued  := true;
    slots[s].q[q].data_ok := false;
    close(s, q, true);
  endrule;

  rule "kv response"
    bursts[s][q].busy
  ==>
  var e : boolean;
  begin
    assert slots[s].q[q].own != FREE "KV beat written to a FREE quarter";
    assert slots[s].job = bursts[s][q].job & slots[s].page = bursts[s][q].page
      "KV beat written into a slot given to another page";
    e := kv_err(scen, bursts[s][q].job, bursts[s][q].page, q);
    slots[s].q[q].data_ok := bursts[s][q].fresh;
    undefine bursts[s][q];
    bursts[s][q].busy := false;
    close(s, q, e);
  endrule;
endruleset;

-- ---- aw_qk in slot order ----
-- It drops the page when it takes it or while it waits for K0 if the job is
-- in error or a K quarter is COMPUTING with its error flag, and at token 32
-- and while it waits there if the job is in error or K1 is. It never waits
-- for a FILLING quarter to close.

function qk_take_drop (s : slot_t) : boolean;
begin
  return has_err[slots[s].job] | bad(s, 0) | bad(s, 1);
end;

function qk_token32_drop (s : slot_t) : boolean;
begin
  return has_err[slots[s].job] | bad(s, 1);
end;

procedure qk_next (s : slot_t);
begin
  assert slots[s].page = last_qk[slots[s].job] "pages of a job out of order in aw_qk";
  last_qk[slots[s].job] := slots[s].page + 1;
  qk_pos  := qk_pos + 1;
  qk_step := AT_TAKE;
  clear_if_free(s);
end;

rule "qk drop at take"
  qk_pos < sq_len & qk_step = AT_TAKE & qk_take_drop(squeue[qk_pos])
==>
var s : slot_t;
begin
  s := squeue[qk_pos];
  release(s, 0, true);
  release(s, 1, true);
  slots[s].skip := true;
  qk_next(s);
end;

rule "qk reads K0"
  qk_pos < sq_len & qk_step = AT_TAKE & !qk_take_drop(squeue[qk_pos])
  & slots[squeue[qk_pos]].q[0].own = COMPUTING
==>
var s : slot_t;
begin
  s := squeue[qk_pos];
  read(s, 0);
  release(s, 0, false);
  qk_step := AT_TOKEN32;
  clear_if_free(s);
end;

rule "qk drop at token 32"
  qk_pos < sq_len & qk_step = AT_TOKEN32 & qk_token32_drop(squeue[qk_pos])
==>
var s : slot_t;
begin
  s := squeue[qk_pos];
  release(s, 1, true);
  slots[s].skip := true;
  qk_next(s);
end;

rule "qk reads K1"
  qk_pos < sq_len & qk_step = AT_TOKEN32 & !qk_token32_drop(squeue[qk_pos])
  & slots[squeue[qk_pos]].q[1].own = COMPUTING
==>
var s : slot_t;
begin
  s := squeue[qk_pos];
  read(s, 1);
  release(s, 1, false);
  qk_next(s);
end;

-- ---- aw_pv in slot order, behind aw_qk ----

function pv_take_drop (s : slot_t) : boolean;
begin
  return slots[s].skip | has_err[slots[s].job] | bad(s, 2) | bad(s, 3);
end;

function pv_token32_drop (s : slot_t) : boolean;
begin
  return has_err[slots[s].job] | bad(s, 3);
end;

procedure pv_page (s : slot_t; done : boolean);
var j : job_t;
begin
  j := slots[s].job;
  assert slots[s].page = last_pv[j] "pages of a job out of order in aw_pv";
  last_pv[j] := slots[s].page + 1;
  if done then computed[j] := computed[j] + 1; endif;
end;

procedure pv_next (s : slot_t);
begin
  for i : 0..NSLOT-2 do
    if i + 1 < sq_len then squeue[i] := squeue[i+1]; else undefine squeue[i]; endif;
  endfor;
  undefine squeue[NSLOT-1];
  sq_len  := sq_len - 1;
  qk_pos  := qk_pos - 1;
  pv_step := AT_TAKE;
  clear_if_free(s);
end;

rule "pv drop at take"
  qk_pos > 0 & pv_step = AT_TAKE & pv_take_drop(squeue[0])
==>
var s : slot_t;
begin
  s := squeue[0];
  pv_page(s, false);
  release(s, 2, true);
  release(s, 3, true);
  pv_next(s);
end;

rule "pv reads V0"
  qk_pos > 0 & pv_step = AT_TAKE & !pv_take_drop(squeue[0])
  & slots[squeue[0]].q[2].own = COMPUTING
==>
var s : slot_t;
begin
  s := squeue[0];
  read(s, 2);
  release(s, 2, false);
  pv_step := AT_TOKEN32;
  clear_if_free(s);
end;

rule "pv drop at token 32"
  qk_pos > 0 & pv_step = AT_TOKEN32 & pv_token32_drop(squeue[0])
==>
var s : slot_t;
begin
  s := squeue[0];
  pv_page(s, false);
  release(s, 3, true);
  pv_next(s);
end;

rule "pv reads V1"
  qk_pos > 0 & pv_step = AT_TOKEN32 & !pv_token32_drop(squeue[0])
  & slots[squeue[0]].q[3].own = COMPUTING
==>
var s : slot_t;
begin
  s := squeue[0];
  read(s, 3);
  pv_page(s, true);
  release(s, 3, false);
  pv_next(s);
end;

-- ---- Job end and record ----

ruleset j : job_t do
  rule "record"
    !recorded[j] & stream_end(j) & job_quiet(j)
    & (j != 0 | app_ok | app_fail)
  ==>
  begin
    assert err_rank[j] = expect_rank(scen, j) "status does not follow program order";
    assert has_err[j] | computed[j] = NPAGE "ok job with a page not computed";
    recorded[j] := true;
  endrule;
endruleset;

rule "next round"
  recorded[0] & recorded[1]
==>
begin
  for s : slot_t do
    assert slot_free(s) "slot held after both records";
  endfor;
  init_state();
end;
