-- Slot reference-count pipeline of sm_wbuf cycle by cycle against atomic
-- counts updated in issue order.
--
-- K1 reads the 1R1W register file, K2 holds the registered word, K3
-- writes the new count and frees the slot when a drop takes it to zero.
-- Reservations, lookups (a reference only while the slot is resident),
-- residency drops and reader drops enter one a cycle with no stall. Two
-- slots are the smallest size at which a forward to the wrong slot can be
-- seen.

const
  NSLOT:   2;
  MAXCNT:  3;

type
  slot_t:  0..NSLOT-1;
  cnt_t:   0..MAXCNT;
  kop_t:   enum { K_NONE, K_RESERVE, K_LOOKUP, K_DROP_RES, K_DROP_READ };

  stage_t: record
    op:         kop_t;
    slot:       slot_t;
    count:      cnt_t;       -- count taken at K2
    res:        boolean;     -- residency taken at K2
    expect_hit: boolean;     -- lookup: residency in the atomic table at issue
  end;

var
  ram_cnt:  array [slot_t] of cnt_t;
  ram_res:  array [slot_t] of boolean;
  a_cnt:    array [slot_t] of cnt_t;       -- atomic counts
  a_res:    array [slot_t] of boolean;
  a_free:   array [slot_t] of boolean;     -- free list as the atomic table sees it
  p_free:   array [slot_t] of boolean;     -- free list as the pipeline leaves it
  readers:  array [slot_t] of cnt_t;       -- references that reads hold
  k1, k2, k3: stage_t;
  k2_cnt:   cnt_t;
  k2_res:   boolean;
  kw_valid: boolean;
  kw_slot:  slot_t;
  kw_cnt:   cnt_t;
  kw_res:   boolean;

function kcount(op: kop_t; c: cnt_t; res: boolean): cnt_t;
begin
  switch op
  case K_RESERVE:   return c + 1;
  case K_LOOKUP:    if res then return c + 1; else return c; endif;
  case K_DROP_RES:  return c - 1;
  case K_DROP_READ: return c - 1;
  else return c;
  endswitch;
end;

function kres(op: kop_t; res: boolean): boolean;
begin
  switch op
  case K_RESERVE:  return true;
  case K_DROP_RES: return false;
  else return res;
  endswitch;
end;

startstate
begin
  for s: slot_t do
    ram_cnt[s] := 0; ram_res[s] := false;
    a_cnt[s] := 0; a_res[s] := false; a_free[s] := true; p_free[s] := true;
    readers[s] := 0;
  endfor;
  k1.op := K_NONE; k1.slot := 0; k1.count := 0; k1.res := false; k1.expect_hit := false;
  k2 := k1; k3 := k1; k2_cnt := 0; k2_res := false;
  kw_valid := false; kw_slot := 0; kw_cnt := 0; kw_res := false;
end;

-- One clock. The fill reference is left out here; the sector life cycle
-- model covers it, and it passes through the same stages as a drop.
ruleset kop: kop_t; sl: slot_t do
  rule "clock"
    (kop != K_RESERVE   | a_free[sl])
    & (kop != K_DROP_RES  | a_res[sl])
    & (kop != K_DROP_READ | readers[sl] > 0)
    & (kop != K_LOOKUP    | a_cnt[sl] < MAXCNT)
    & (kop != K_NONE | sl = 0)
  ==>
  var cnt3: cnt_t;
  var res3: boolean;
  var kc: cnt_t;
  var kr: boolean;
  var old_cnt: array [slot_t] of cnt_t;
  var old_res: array [slot_t] of boolean;
  begin
    old_cnt := ram_cnt;
    old_res := ram_res;

    -- K3
    cnt3 := k3.count;
    res3 := k3.res;
    if k3.op != K_NONE then
      cnt3 := kcount(k3.op, k3.count, k3.res);
      res3 := kres(k3.op, k3.res);
      if k3.op = K_LOOKUP then
        assert k3.res = k3.expect_hit "lookup saw other residency than the atomic table";
        if k3.res then readers[k3.slot] := readers[k3.slot] + 1; endif;
      endif;
      if k3.op = K_DROP_RES then
        assert k3.count >= 1 "residency drop below zero";
      endif;
      ram_cnt[k3.slot] := cnt3;
      ram_res[k3.slot] := res3;
      if k3.op = K_RESERVE then
        assert p_free[k3.slot] "reserved a slot that is in use";
        p_free[k3.slot] := false;
      endif;
      if cnt3 = 0 & (k3.op = K_DROP_RES | k3.op = K_DROP_READ) then
        assert !p_free[k3.slot] "slot freed twice";
        p_free[k3.slot] := true;
      endif;
    endif;

    -- K2 to K3
    kc := k2_cnt;
    kr := k2_res;
    if kw_valid & kw_slot = k2.slot then
      kc := kw_cnt;
      kr := kw_res;
    endif;
    if k3.op != K_NONE & k3.slot = k2.slot then
      kc := cnt3;
      kr := res3;
    endif;
    kw_valid := (k3.op != K_NONE);
    kw_slot := k3.slot;
    kw_cnt := cnt3;
    kw_res := res3;
    k3 := k2;
    k3.count := kc;
    k3.res := kr;

    -- K1 to K2
    k2 := k1;
    k2_cnt := old_cnt[k1.slot];
    k2_res := old_res[k1.slot];

    -- issue
    k1.op := kop;
    k1.slot := sl;
    k1.expect_hit := a_res[sl];
    if kop = K_RESERVE then
      a_free[sl] := false;
    endif;
    a_cnt[sl] := kcount(kop, a_cnt[sl], a_res[sl]);
    a_res[sl] := kres(kop, a_res[sl]);
    if kop = K_DROP_READ then
      readers[sl] := readers[sl] - 1;
    endif;
    if (kop = K_DROP_RES | kop = K_DROP_READ) & a_cnt[sl] = 0 then
      a_free[sl] := true;
    endif;
  end;
endruleset;

invariant "a slot is never free while referenced"
  forall s: slot_t do p_free[s] -> (readers[s] = 0 & !ram_res[s] & ram_cnt[s] = 0) endforall;

invariant "pipeline counts and free list agree with the atomic ones once idle"
  forall s: slot_t do
    ((k1.op = K_NONE | k1.slot != s) & (k2.op = K_NONE | k2.slot != s) & (k3.op = K_NONE | k3.slot != s))
    -> (ram_cnt[s] = a_cnt[s] & ram_res[s] = a_res[s] & p_free[s] = a_free[s]) endforall;
