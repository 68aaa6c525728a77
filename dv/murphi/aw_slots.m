-- ============================================================================
-- aw_slots.m : page slot, append and error-drain message model
-- ============================================================================
--
-- Two jobs of two pages share two page slots and three read tags. Job 0
-- appends into its last page. Translation runs ahead of slot allocation, so
-- the append can land before its page has a slot. Read responses and write
-- responses return in any order. One error scenario is chosen at the start
-- and held.

const
  NJOB  : 2;
  NPAGE : 2;
  NSLOT : 2;
  NTAG  : 3;
  NSCEN : 7;

type
  job_t   : 0..NJOB-1;
  page_t  : 0..NPAGE-1;
  pcount_t: 0..NPAGE;
  slot_t  : 0..NSLOT-1;
  sq_t    : 0..NSLOT;
  tag_t   : 0..NTAG-1;
  half_t  : 0..1;
  scen_t  : 0..NSCEN-1;
  own_t   : enum { FREE, FILLING, COMPUTING };
  st_t    : enum { ST_OK, ST_FAULT, ST_BUSERR };
  -- program-order rank: page * 4 + step, step 0 translate, 1 append, 2 KV
  rank_t  : 0..15;

  half_rec : record
    own     : own_t;
    issued  : boolean;
    err     : boolean;
    data_ok : boolean;
  end;

  slot_rec : record
    job  : job_t;
    page : page_t;
    hold : boolean;
    half : array [half_t] of half_rec;
  end;

  tag_rec : record
    busy : boolean;
    slot : slot_t;
    half : half_t;
  end;

var
  scen        : scen_t;
  xlated      : array [job_t] of pcount_t;
  xlate_end   : array [job_t] of boolean;
  next_page   : array [job_t] of pcount_t;
  has_err     : array [job_t] of boolean;
  err_rank    : array [job_t] of rank_t;
  err_st      : array [job_t] of st_t;
  recorded    : array [job_t] of boolean;
  last_qk     : array [job_t] of 0..NPAGE;
  last_pv     : array [job_t] of 0..NPAGE;
  slots       : array [slot_t] of slot_rec;
  squeue      : array [0..NSLOT-1] of slot_t;
  sq_len      : sq_t;
  qk_pos      : sq_t;
  tags        : array [tag_t] of tag_rec;
  app_issued  : boolean;
  app_resp    : array [half_t] of boolean;
  app_ok      : boolean;
  app_fail    : boolean;
  app_landed  : boolean;

-- ---- Scenario tables ----

function fault (s : scen_t; j : job_t; p : page_t) : boolean;
begin
  return (s = 1 & j = 1 & p = 1) | (s = 5 & j = 1 & p = 1);
end;

function kv_err (s : scen_t; j : job_t; p : page_t; h : half_t) : boolean;
begin
  return (s = 2 & j = 0 & p = 0 & h = 0)
       | (s = 3 & j = 0 & p = 1 & h = 1)
       | (s = 5 & j = 1 & p = 0 & h = 1)
       | (s = 6 & j = 1 & p = 1 & h = 0);
end;

function app_err (s : scen_t) : boolean;
begin
  return s = 4;
end;

function is_tail (j : job_t; p : page_t) : boolean;
begin
  return j = 0 & p = NPAGE-1;
end;

-- expected status and rank of a job from the scenario in program order
function expect_rank (s : scen_t; j : job_t) : rank_t;
begin
  for p : page_t do
    if fault(s, j, p) then return p * 4 + 0; endif;
    if is_tail(j, p) & app_err(s) then return p * 4 + 1; endif;
    if kv_err(s, j, p, 0) | kv_err(s, j, p, 1) then return p * 4 + 2; endif;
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

function slot_free (s : slot_t) : boolean;
begin
  return slots[s].half[0].own = FREE & slots[s].half[1].own = FREE;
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
    if !slot_free(s) & slots[s].job = j then return false; endif;
  endfor;
  if j = 0 & app_issued & !(app_ok | app_fail) then return false; endif;
  return true;
end;

procedure init_state ();
begin
  for j : job_t do
    xlated[j]     := 0;
    xlate_end[j]  := false;
    next_page[j]  := 0;
    has_err[j]    := false;
    err_rank[j]   := 15;
    err_st[j]     := ST_OK;
    recorded[j]   := false;
    last_qk[j]    := 0;
    last_pv[j]    := 0;
  endfor;
  undefine slots;
  for s : slot_t do
    for h : half_t do
      slots[s].half[h].own := FREE;
    endfor;
  endfor;
  undefine squeue;
  sq_len := 0;
  qk_pos := 0;
  undefine tags;
  for t : tag_t do
    tags[t].busy := false;
  endfor;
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
    for h : half_t do
      slots[s].half[h].own    := FILLING;
      slots[s].half[h].issued := false;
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

-- ---- KV burst issue ----

ruleset s : slot_t; h : half_t; t : tag_t do
  rule "kv issue"
    slots[s].half[h].own = FILLING & !slots[s].half[h].issued & !tags[t].busy
    & (h = 0 | slots[s].half[0].issued)
    & (!slots[s].hold | app_ok)
  ==>
  begin
    assert !slots[s].hold | app_landed "tail page read before its append landed";
    slots[s].half[h].issued := true;
    tags[t].busy := true;
    tags[t].slot := s;
    tags[t].half := h;
  endrule;
endruleset;

ruleset s : slot_t do
  rule "kv skip after append failure"
    slots[s].half[0].own = FILLING & !slots[s].half[0].issued
    & slots[s].half[1].own = FILLING & !slots[s].half[1].issued
    & slots[s].hold & app_fail
  ==>
  begin
    for h : half_t do
      slots[s].half[h].own     := COMPUTING;
      slots[s].half[h].issued  := true;
      slots[s].half[h].err     := true;
      slots[s].half[h].data_ok := false;
    endfor;
  endrule;
endruleset;

-- ---- Read responses in any order ----

ruleset t : tag_t do
  rule "kv response"
    tags[t].busy
  ==>
  var s : slot_t; h : half_t; j : job_t; p : page_t;
  begin
    s := tags[t].slot;
    h := tags[t].half;
    j := slots[s].job;
    p := slots[s].page;
    assert slots[s].half[h].own = FILLING "buffer written outside FILLING";
    slots[s].half[h].data_ok := !is_tail(j, p) | app_landed;
    slots[s].half[h].own     := COMPUTING;
    slots[s].half[h].err     := kv_err(scen, j, p, h);
    if kv_err(scen, j, p, h) then
      note_err(j, p * 4 + 2, ST_BUSERR);
    endif;
    tags[t].busy := false;
    undefine tags[t].slot;
    undefine tags[t].half;
  endrule;
endruleset;

-- ---- Arrays in slot order ----

rule "qk page"
  qk_pos < sq_len & slots[squeue[qk_pos]].half[0].own = COMPUTING
==>
var s : slot_t; j : job_t; p : page_t;
begin
  s := squeue[qk_pos];
  j := slots[s].job;
  p := slots[s].page;
  assert slots[s].half[0].err | slots[s].half[0].data_ok "K half holds stale data";
  assert p = last_qk[j] "pages of a job out of order in aw_qk";
  last_qk[j] := p + 1;
  slots[s].half[0].own := FREE;
  undefine slots[s].half[0].err;
  undefine slots[s].half[0].data_ok;
  qk_pos := qk_pos + 1;
endrule;

rule "pv page"
  sq_len > 0 & qk_pos > 0 & slots[squeue[0]].half[1].own = COMPUTING
==>
var s : slot_t; j : job_t; p : page_t;
begin
  s := squeue[0];
  j := slots[s].job;
  p := slots[s].page;
  assert slots[s].half[0].own = FREE "V computed before K released";
  assert slots[s].half[1].err | slots[s].half[1].data_ok "V half holds stale data";
  assert p = last_pv[j] "pages of a job out of order in aw_pv";
  last_pv[j] := p + 1;
  slots[s].half[1].own := FREE;
  undefine slots[s].half[1].err;
  undefine slots[s].half[1].data_ok;
  undefine slots[s].job;
  undefine slots[s].page;
  undefine slots[s].hold;
  for i : 0..NSLOT-2 do
    if i + 1 < sq_len then squeue[i] := squeue[i+1]; else undefine squeue[i]; endif;
  endfor;
  undefine squeue[NSLOT-1];
  sq_len := sq_len - 1;
  qk_pos := qk_pos - 1;
endrule;

-- ---- Job end and record ----

ruleset j : job_t do
  rule "record"
    !recorded[j] & stream_end(j) & job_quiet(j)
    & (j != 0 | app_ok | app_fail | has_err[0])
  ==>
  begin
    assert err_rank[j] = expect_rank(scen, j) "status does not follow program order";
    recorded[j] := true;
  endrule;
endruleset;

rule "next round"
  recorded[0] & recorded[1]
==>
begin
  init_state();
end;

invariant "one owner per half"
  forall s : slot_t do
    forall h : half_t do
      (slots[s].half[h].own = FILLING) -> forall i : 0..NSLOT-1 do
        i >= qk_pos | i >= sq_len | squeue[i] != s | h = 1
      end
    end
  end;
