-- ============================================================================
-- aw_sched_tables.m : Scheduler and quarter tables, cycle by cycle
-- ============================================================================
--
-- One rule is one clock cycle. Three slots of four quarters serve a bulk job
-- of three pages and an urgent append job of one page that arrives in any
-- cycle. Each quarter is read by one burst. The memory returns any
-- outstanding burst in any cycle, the translation of each job's next page
-- arrives in any cycle, and the urgent append ends ok or failed in any cycle
-- after its page is translated. Only the stalls of the specification are
-- modelled: the bulk slot limit, the bulk pause while the urgent job waits
-- and a slot is free, the hold of the append page, the KV burst limit, and
-- the arrays waiting for their next quarter.

const
  NSLOT    : 3;
  BULK_MAX : 2;     -- bulk pages hold at most NSLOT - 1 slots
  INFLIGHT : 2;     -- KV burst limit
  BPAGES   : 3;
  UPAGES   : 1;

type
  slot_t : 0..NSLOT-1;
  qtr_t  : 0..3;
  job_t  : 0..1;    -- 0 bulk, 1 urgent
  own_t  : enum { FREE, FILLING, COMPUTING };
  step_t : enum { AT_TAKE, AT_TOKEN32 };
  app_t  : enum { APP_NONE, APP_OK, APP_FAIL };
  cnt_t  : 0..BPAGES;

  qtr_rec : record
    own    : own_t;
    issued : boolean;
    err    : boolean;
    drop   : boolean;
  end;

  slot_rec : record
    job  : job_t;
    page : cnt_t;
    skip : boolean;
    q    : array [qtr_t] of qtr_rec;
  end;

var
  u_arrived  : boolean;
  u_wait     : boolean;
  u_err      : boolean;
  app        : app_t;
  translated : array [job_t] of cnt_t;
  queued     : array [job_t] of cnt_t;
  allocated  : array [job_t] of cnt_t;
  passed     : array [job_t] of cnt_t;
  slots      : array [slot_t] of slot_rec;
  order      : array [0..NSLOT-1] of slot_t;
  order_len  : 0..NSLOT;
  qk_pos     : 0..NSLOT;
  qk_step    : step_t;
  pv_step    : step_t;

function pages_of (j : job_t) : cnt_t;
begin
  if j = 0 then return BPAGES; else return UPAGES; endif;
end;

function slot_free (s : slot_t) : boolean;
begin
  for q : qtr_t do
    if slots[s].q[q].own != FREE then return false; endif;
  endfor;
  return true;
end;

function any_free () : boolean;
begin
  for s : slot_t do
    if slot_free(s) then return true; endif;
  endfor;
  return false;
end;

function held_by (j : job_t) : 0..NSLOT;
var n : 0..NSLOT;
begin
  n := 0;
  for s : slot_t do
    if !slot_free(s) then
      if slots[s].job = j then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function in_flight () : 0..NSLOT*4;
var n : 0..NSLOT*4;
begin
  n := 0;
  for s : slot_t do
    for q : qtr_t do
      if slots[s].q[q].own = FILLING & slots[s].q[q].issued then n := n + 1; endif;
    endfor;
  endfor;
  return n;
end;

function job_err (s : slot_t) : boolean;
begin
  return slots[s].job = 1 & u_err;
end;

function bad (s : slot_t; q : qtr_t) : boolean;
begin
  return slots[s].q[q].own = COMPUTING & slots[s].q[q].err;
end;

-- the next quarter of a slot in quarter order that has no burst yet
function next_qtr (s : slot_t) : 0..4;
begin
  for q : qtr_t do
    if slots[s].q[q].own = FILLING & !slots[s].q[q].issued then return q; endif;
  endfor;
  return 4;
end;

function job_done (j : job_t) : boolean;
begin
  return translated[j] = pages_of(j) & queued[j] = 0 & passed[j] = allocated[j]
         & held_by(j) = 0 & (j = 0 | app != APP_NONE);
end;

procedure init_jobs ();
begin
  u_arrived := false;
  u_wait    := false;
  u_err     := false;
  app       := APP_NONE;
  for j : job_t do
    translated[j] := 0;
    queued[j]     := 0;
    allocated[j]  := 0;
    passed[j]     := 0;
  endfor;
end;

startstate "reset"
  init_jobs();
  undefine slots;
  for s : slot_t do
    for q : qtr_t do
      slots[s].q[q].own := FREE;
    endfor;
  endfor;
  undefine order;
  order_len := 0;
  qk_pos    := 0;
  qk_step   := AT_TAKE;
  pv_step   := AT_TAKE;
endstartstate;

-- ---- One clock cycle ----
-- arrive:  the urgent doorbell lands this cycle
-- xb, xu:  a translation of the bulk or urgent job lands this cycle
-- ret:     the outstanding burst of quarter ret - 1 (slot * 4 + quarter)
--          returns this cycle, 0 for none
-- ends:    the urgent append ends this cycle, ok or failed
ruleset arrive : boolean; xb : boolean; xu : boolean; ret : 0..NSLOT*4; ends : app_t do
  rule "cycle"
    (!arrive | !u_arrived)
    & (!xb | translated[0] < BPAGES)
    & (!xu | (u_arrived & translated[1] < UPAGES))
    & (ends = APP_NONE | (app = APP_NONE & translated[1] = UPAGES))
    & (ret = 0 | (slots[(ret-1) / 4].q[(ret-1) % 4].own = FILLING
                  & slots[(ret-1) / 4].q[(ret-1) % 4].issued))
  ==>
  var s : slot_t; q : 0..4; chosen : 0..NSLOT; pick : 0..2; pause : boolean;
      issued_one : boolean; cancelled : boolean; popped : boolean; qk_start : 0..NSLOT;
      close : array [slot_t] of array [qtr_t] of boolean;
      close_err : array [slot_t] of array [qtr_t] of boolean;
      rel : array [slot_t] of array [qtr_t] of boolean;
      drop : array [slot_t] of array [qtr_t] of boolean;
      next : array [slot_t] of slot_rec;
  begin
    pause := u_wait & any_free();
    qk_start := qk_pos;
    next := slots;
    for i : slot_t do
      for k : qtr_t do
        close[i][k]     := false;
        close_err[i][k] := false;
        rel[i][k]       := false;
        drop[i][k]      := false;
      endfor;
    endfor;

    -- memory return closes its quarter
    if ret != 0 then
      close[(ret-1) / 4][(ret-1) % 4] := true;
    endif;

    -- append failed: the hold page closes its quarters with an error, one
    -- a cycle, lowest first, without a burst
    cancelled := false;
    for i : slot_t do
      if !cancelled & !slot_free(i) & app = APP_FAIL then
        q := next_qtr(i);
        if slots[i].job = 1 & q != 4 then
          next[i].q[q].issued := true;
          close[i][q]     := true;
          close_err[i][q] := true;
          cancelled := true;
        endif;
      endif;
    endfor;

    -- aw_qk, one quarter step a cycle. A dropped page is passed at once,
    -- whatever state its quarters are in.
    if qk_pos < order_len then
      s := order[qk_pos];
      if qk_step = AT_TAKE then
        if job_err(s) | bad(s, 0) | bad(s, 1) then
          drop[s][0] := true;
          drop[s][1] := true;
          next[s].skip := true;
          qk_pos := qk_pos + 1;
        elsif slots[s].q[0].own = COMPUTING then
          rel[s][0] := true;
          qk_step := AT_TOKEN32;
        endif;
      else
        if job_err(s) | bad(s, 1) then
          drop[s][1] := true;
          next[s].skip := true;
          qk_pos := qk_pos + 1;
          qk_step := AT_TAKE;
        elsif slots[s].q[1].own = COMPUTING then
          rel[s][1] := true;
          qk_pos := qk_pos + 1;
          qk_step := AT_TAKE;
        endif;
      endif;
    endif;

    -- aw_pv behind aw_qk, in slot order
    popped := false;
    if qk_start > 0 then
      s := order[0];
      if pv_step = AT_TAKE then
        if slots[s].skip | job_err(s) | bad(s, 2) | bad(s, 3) then
          drop[s][2] := true;
          drop[s][3] := true;
          popped := true;
        elsif slots[s].q[2].own = COMPUTING then
          rel[s][2] := true;
          pv_step := AT_TOKEN32;
        endif;
      else
        if job_err(s) | bad(s, 3) then
          drop[s][3] := true;
          popped := true;
        elsif slots[s].q[3].own = COMPUTING then
          rel[s][3] := true;
          popped := true;
        endif;
      endif;
      if popped then
        assert slots[s].page = passed[slots[s].job] "pages of a job out of order";
        passed[slots[s].job] := passed[slots[s].job] + 1;
        for i : 0..NSLOT-2 do
          if i + 1 < order_len then order[i] := order[i+1]; else undefine order[i]; endif;
        endfor;
        undefine order[NSLOT-1];
        order_len := order_len - 1;
        qk_pos    := qk_pos - 1;
        pv_step   := AT_TAKE;
      endif;
    endif;

    -- quarter owners of the next cycle
    for i : slot_t do
      for k : qtr_t do
        if slots[i].q[k].own = FILLING then
          assert !rel[i][k] "plain release of a FILLING quarter";
          if close[i][k] then
            next[i].q[k].err := close_err[i][k];
            if slots[i].q[k].drop | drop[i][k] then
              next[i].q[k].own := FREE;
            else
              next[i].q[k].own := COMPUTING;
            endif;
          elsif drop[i][k] then
            next[i].q[k].drop := true;
          endif;
        elsif slots[i].q[k].own = COMPUTING then
          assert !close[i][k] "close of a quarter that is not FILLING";
          if rel[i][k] | drop[i][k] then
            next[i].q[k].own := FREE;
          endif;
        else
          assert !(close[i][k] | rel[i][k] | drop[i][k]) "event on a FREE quarter";
        endif;
      endfor;
    endfor;

    -- KV issue: one burst a cycle, urgent slot first, then oldest. Bulk
    -- waits on the pause, the hold page on its append.
    issued_one := false;
    if in_flight() < INFLIGHT then
      for urgent : 0..1 do
        for i : 0..NSLOT-1 do
          if !issued_one & i < order_len then
            s := order[i];
            q := next_qtr(s);
            if q != 4 & slots[s].job = 1 - urgent
               & (slots[s].job = 0 | app = APP_OK) & (slots[s].job = 1 | !pause) then
              next[s].q[q].issued := true;
              issued_one := true;
              if slots[s].job = 1 then u_wait := false; endif;
            endif;
          endif;
        endfor;
      endfor;
    endif;

    -- slot allocation on this cycle's table, urgent first
    chosen := NSLOT;
    for i : slot_t do
      if chosen = NSLOT & slot_free(i) then chosen := i; endif;
    endfor;
    pick := 2;
    if queued[1] > 0 & !u_err then
      pick := 1;
    elsif queued[0] > 0 & held_by(0) < BULK_MAX then
      pick := 0;
    endif;
    if chosen != NSLOT & pick != 2 & order_len < NSLOT then
      next[chosen].job  := pick;
      next[chosen].page := allocated[pick];
      next[chosen].skip := false;
      for k : qtr_t do
        next[chosen].q[k].own    := FILLING;
        next[chosen].q[k].issued := false;
        next[chosen].q[k].err    := false;
        next[chosen].q[k].drop   := false;
      endfor;
      order[order_len] := chosen;
      order_len := order_len + 1;
      allocated[pick] := allocated[pick] + 1;
      queued[pick] := queued[pick] - 1;
    endif;

    -- a queued urgent page ranks above the append error and gets no slot
    if u_err & queued[1] > 0 then
      queued[1] := 0;
    endif;

    -- the table of the next cycle, with free slots undefined
    slots := next;
    for i : slot_t do
      if slot_free(i) then
        undefine slots[i];
        for k : qtr_t do slots[i].q[k].own := FREE; endfor;
      endif;
    endfor;

    -- the urgent wait ends at its first burst (above), at its recorded
    -- error, or once its stream is over with no page queued or held
    if u_err | (translated[1] = UPAGES & queued[1] = 0 & held_by(1) = 0) then
      u_wait := false;
    endif;

    -- translation, doorbell and append outcome
    if xb then
      translated[0] := translated[0] + 1;
      queued[0] := queued[0] + 1;
    endif;
    if xu then
      translated[1] := translated[1] + 1;
      queued[1] := queued[1] + 1;
    endif;
    if arrive then
      u_arrived := true;
      u_wait    := true;
    endif;
    if ends != APP_NONE then
      app := ends;
      if ends = APP_FAIL then u_err := true; endif;
    endif;
  endrule;
endruleset;

rule "both jobs done, start over"
  job_done(0) & job_done(1)
==>
begin
  init_jobs();
end;

invariant "a slot in the order is held"
  forall i : 0..NSLOT-1 do
    i < order_len -> !slot_free(order[i])
  end;

invariant "a quarter passed by aw_qk is not COMPUTING unread"
  forall i : 0..NSLOT-1 do
    (i < qk_pos & i < order_len) -> (slots[order[i]].q[0].own != COMPUTING
                                     & slots[order[i]].q[1].own != COMPUTING)
  end;

invariant "bulk slot limit"
  held_by(0) <= BULK_MAX;

liveness "both jobs can finish"
  job_done(0) & job_done(1);
