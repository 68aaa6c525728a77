-- ============================================================================
-- aw_sched_tables.m : scheduler and buffer tables, cycle by cycle
-- ============================================================================
--
-- One rule is one clock cycle. Two slots serve a bulk job of three pages
-- and an urgent job of one page that arrives at any cycle. Each half is read
-- by one burst. The memory returns any outstanding burst in any cycle, and
-- the translation of each job's next page arrives in any cycle. Only the
-- stalls of the specification are modelled: setup, the bulk slot limit, the
-- bulk pause while an urgent job waits for its first burst and a slot is
-- free, and the KV burst limit.

const
  NSLOT     : 2;
  BULK_MAX  : 1;     -- bulk pages hold at most NSLOT - 1 slots
  INFLIGHT  : 2;     -- KV burst limit
  BPAGES    : 3;
  UPAGES    : 1;

type
  slot_t  : 0..NSLOT-1;
  half_t  : 0..1;
  job_t   : 0..1;    -- 0 bulk, 1 urgent
  own_t   : enum { FREE, FILLING, COMPUTING };
  cnt_t   : 0..3;

  half_rec : record
    own    : own_t;
    issued : boolean;
  end;

  slot_rec : record
    job  : job_t;
    page : cnt_t;
    half : array [half_t] of half_rec;
  end;

var
  u_arrived   : boolean;
  u_first_kv  : boolean;
  queued      : array [job_t] of cnt_t;   -- translated, waiting for a slot
  translated  : array [job_t] of cnt_t;   -- pages translated so far
  allocated   : array [job_t] of cnt_t;
  computed    : array [job_t] of cnt_t;
  slots       : array [slot_t] of slot_rec;
  order       : array [0..NSLOT-1] of slot_t;
  order_len   : 0..NSLOT;
  qk_pos      : 0..NSLOT;
  inflight    : 0..INFLIGHT;

function pages_of (j : job_t) : cnt_t;
begin
  if j = 0 then return BPAGES; else return UPAGES; endif;
end;

function slot_free (s : slot_t) : boolean;
begin
  return slots[s].half[0].own = FREE & slots[s].half[1].own = FREE;
end;

function any_free () : boolean;
begin
  for s : slot_t do
    if slot_free(s) then return true; endif;
  endfor;
  return false;
end;

function bulk_held () : 0..NSLOT;
var n : 0..NSLOT;
begin
  n := 0;
  for s : slot_t do
    if !slot_free(s) & slots[s].job = 0 then n := n + 1; endif;
  endfor;
  return n;
end;

function bulk_pause () : boolean;
begin
  return u_arrived & !u_first_kv & computed[1] < UPAGES & any_free();
end;

startstate "reset"
  u_arrived  := false;
  u_first_kv := false;
  for j : job_t do
    queued[j]     := 0;
    translated[j] := 0;
    allocated[j]  := 0;
    computed[j]   := 0;
  endfor;
  undefine slots;
  for s : slot_t do
    for h : half_t do
      slots[s].half[h].own := FREE;
    endfor;
  endfor;
  undefine order;
  order_len := 0;
  qk_pos    := 0;
  inflight  := 0;
endstartstate;

-- ---- One clock cycle ----
-- arrive: the urgent doorbell lands this cycle
-- xb, xu: a translation of the bulk or urgent job lands this cycle
-- ret:    the outstanding burst of this slot and half returns this cycle (0 none)
ruleset arrive : boolean; xb : boolean; xu : boolean; ret : 0..NSLOT*2 do
  rule "cycle"
    (!arrive | !u_arrived)
    & (!xb | translated[0] < BPAGES)
    & (!xu | (u_arrived & translated[1] < UPAGES))
    & (ret = 0 | (slots[(ret-1) / 2].half[(ret-1) % 2].own = FILLING
                  & slots[(ret-1) / 2].half[(ret-1) % 2].issued))
  ==>
  var s : slot_t; h : half_t; pick : 0..2; chosen : 0..NSLOT; pause : boolean;
      issued_one : boolean; next_slots : array [slot_t] of slot_rec;
  begin
    pause := bulk_pause();
    next_slots := slots;

    -- memory return
    if ret != 0 then
      s := (ret-1) / 2;
      h := (ret-1) % 2;
      assert slots[s].half[h].own = FILLING "return into a half that is not filling";
      next_slots[s].half[h].own := COMPUTING;
      inflight := inflight - 1;
    endif;

    -- arrays: aw_qk then aw_pv, one page step per cycle each, in slot order
    if qk_pos < order_len then
      s := order[qk_pos];
      if slots[s].half[0].own = COMPUTING then
        next_slots[s].half[0].own := FREE;
        qk_pos := qk_pos + 1;
      endif;
    endif;
    if order_len > 0 & qk_pos > 0 then
      s := order[0];
      if slots[s].half[1].own = COMPUTING & slots[s].half[0].own = FREE then
        assert slots[s].page = computed[slots[s].job] "pages computed out of order";
        computed[slots[s].job] := computed[slots[s].job] + 1;
        next_slots[s].half[1].own := FREE;
        undefine next_slots[s].job;
        undefine next_slots[s].page;
        undefine next_slots[s].half[0].issued;
        undefine next_slots[s].half[1].issued;
        for i : 0..NSLOT-2 do
          if i + 1 < order_len then order[i] := order[i+1]; else undefine order[i]; endif;
        endfor;
        undefine order[NSLOT-1];
        order_len := order_len - 1;
        qk_pos := qk_pos - 1;
      endif;
    endif;

    -- KV issue: one burst per cycle, urgent slot first, then oldest
    issued_one := false;
    if inflight < INFLIGHT then
      for i : 0..NSLOT-1 do
        if !issued_one & i < order_len then
          s := order[i];
          if slots[s].job = 1 then
            for hh : half_t do
              if !issued_one & slots[s].half[hh].own = FILLING & !slots[s].half[hh].issued
                 & (hh = 0 | slots[s].half[0].issued) then
                next_slots[s].half[hh].issued := true;
                issued_one := true;
                u_first_kv := true;
              endif;
            endfor;
          endif;
        endif;
      endfor;
      for i : 0..NSLOT-1 do
        if !issued_one & !pause & i < order_len then
          s := order[i];
          if slots[s].job = 0 then
            for hh : half_t do
              if !issued_one & slots[s].half[hh].own = FILLING & !slots[s].half[hh].issued
                 & (hh = 0 | slots[s].half[0].issued) then
                next_slots[s].half[hh].issued := true;
                issued_one := true;
              endif;
            endfor;
          endif;
        endif;
      endfor;
      if issued_one then inflight := inflight + 1; endif;
    endif;

    -- slot allocation on this cycle's table, urgent first
    chosen := NSLOT;
    for i : slot_t do
      if chosen = NSLOT & slot_free(i) then chosen := i; endif;
    endfor;
    pick := 2;
    if queued[1] > 0 then
      pick := 1;
    elsif queued[0] > 0 & bulk_held() < BULK_MAX then
      pick := 0;
    endif;
    if chosen != NSLOT & pick != 2 & order_len < NSLOT then
      next_slots[chosen].job  := pick;
      next_slots[chosen].page := allocated[pick];
      for hh : half_t do
        assert slots[chosen].half[hh].own = FREE "allocation of a slot that is not free";
        next_slots[chosen].half[hh].own    := FILLING;
        next_slots[chosen].half[hh].issued := false;
      endfor;
      order[order_len] := chosen;
      order_len := order_len + 1;
      allocated[pick] := allocated[pick] + 1;
      queued[pick] := queued[pick] - 1;
    endif;

    slots := next_slots;

    -- translation and doorbell
    if xb then
      translated[0] := translated[0] + 1;
      queued[0] := queued[0] + 1;
    endif;
    if xu then
      translated[1] := translated[1] + 1;
      queued[1] := queued[1] + 1;
    endif;
    if arrive then u_arrived := true; endif;
  endrule;
endruleset;

rule "both jobs done, start over"
  computed[0] = BPAGES & computed[1] = UPAGES
==>
begin
  u_arrived  := false;
  u_first_kv := false;
  for j : job_t do
    queued[j]     := 0;
    translated[j] := 0;
    allocated[j]  := 0;
    computed[j]   := 0;
  endfor;
  inflight := 0;
endrule;

invariant "one owner per half and a filling half has no reader"
  forall i : 0..NSLOT-1 do
    (i < qk_pos & i < order_len) -> slots[order[i]].half[0].own = FREE
  end;

invariant "bulk slot limit"
  bulk_held() <= BULK_MAX;

liveness "every job can finish"
  computed[0] = BPAGES & computed[1] = UPAGES;
