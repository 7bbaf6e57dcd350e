-- Sector life cycle of one chunk at message level: reservation, fill,
-- program, safety, buffer lookup, reference counts, reset with its
-- barrier, program failure and CC.EN cancel.
--
-- A word line holds one sector here and a word line is safe once one later
-- word line has passed (the design uses three); the chunk has three word
-- lines and the buffer three slots, the smallest size at which a lookup, a
-- residency drop, a fill and a reuse of the same slot can collide.

const
  NWL:       3;     -- word lines in the chunk
  NSLOT:     3;     -- buffer slots
  NREADER:   2;     -- reads in flight
  SAFE_LAG:  1;     -- passed word lines needed after a word line for safety
  MAXGEN:    4;     -- data generations (bounds the number of writes)
  MAXRESET:  1;

type
  wl_t:    0..NWL-1;
  ptr_t:   0..NWL;
  slot_t:  0..NSLOT-1;
  gen_t:   0..MAXGEN;          -- 0 means erased or no data
  rd_t:    0..NREADER-1;
  cnt_t:   0..NREADER+2;

  wl_state_t: enum { W_EMPTY, W_RESERVED, W_PROGRAMMING, W_PASSED, W_FAILED };
  fill_t:     enum { F_NONE, F_INFLIGHT, F_CANCELLING, F_DONE };
  src_t:      enum { SRC_NONE, SRC_BUFFER, SRC_NAND, SRC_UNWRITTEN };
  rd_state_t: enum { R_IDLE, R_CHECKED, R_DONE };

  slot_rec: record
    free:      boolean;
    residency: 0..1;
    fill:      0..1;
    readers:   cnt_t;
    content:   gen_t;          -- what the slot's DRAM holds
  end;

  wl_rec: record
    state:  wl_state_t;
    slot:   slot_t;
    gen:    gen_t;             -- data this reservation carries
    fill:   fill_t;
    inring: boolean;           -- slot still in the window ring (unsafe)
  end;

  rd_rec: record
    state:    rd_state_t;
    wl:       wl_t;
    src:      src_t;
    slot:     slot_t;
    expect:   gen_t;           -- last accepted data at the check
    epoch:    0..1;            -- checked before (0) or after (1) the pending reset
  end;

var
  slots:      array [slot_t] of slot_rec;
  wls:        array [wl_t] of wl_rec;
  nand:       array [wl_t] of gen_t;     -- programmed data on the die
  accepted:   array [wl_t] of gen_t;     -- last data whose program passed
  wp:         ptr_t;
  rp:         ptr_t;
  safe:       ptr_t;
  offline:    boolean;
  reset_pending: boolean;
  erase_running: boolean;
  resets:     0..MAXRESET;
  nextgen:    gen_t;
  enabled:    boolean;
  readers:    array [rd_t] of rd_rec;

-- HELPERS

function free_slot_exists(): boolean;
begin
  for s: slot_t do
    if slots[s].free then return true; endif;
  endfor;
  return false;
end;

function slot_count(s: slot_t): cnt_t;
begin
  return slots[s].residency + slots[s].fill + slots[s].readers;
end;

procedure maybe_free(s: slot_t);
begin
  if slot_count(s) = 0 & !slots[s].free then
    slots[s].free := true;
  endif;
end;

procedure drop_residency(s: slot_t);
begin
  assert slots[s].residency = 1 "residency dropped twice";
  slots[s].residency := 0;
  maybe_free(s);
end;

-- word lines with SAFE_LAG passed successors, or all when the chunk is full
procedure advance_safety();
begin
  while safe < wp & (safe + SAFE_LAG < wp | wp = NWL) do
    if wls[safe].inring then
      wls[safe].inring := false;
      drop_residency(wls[safe].slot);
    endif;
    safe := safe + 1;
  endwhile;
end;

-- fail the word line and every later reservation that has not started
procedure fail_from(w: wl_t);
begin
  for v: wl_t do
    if v >= w & (wls[v].state = W_RESERVED) then
      wls[v].state := W_FAILED;
      if wls[v].fill = F_INFLIGHT then
        wls[v].fill := F_CANCELLING;
      endif;
      drop_residency(wls[v].slot);
    endif;
  endfor;
end;

function reads_before_reset_pending(): boolean;
begin
  for r: rd_t do
    if readers[r].state = R_CHECKED & readers[r].epoch = 0 then return true; endif;
  endfor;
  return false;
end;

-- STARTSTATE

startstate
begin
  for s: slot_t do
    slots[s].free := true;
    slots[s].residency := 0;
    slots[s].fill := 0;
    slots[s].readers := 0;
    slots[s].content := 0;
  endfor;
  for w: wl_t do
    wls[w].state := W_EMPTY;
    wls[w].slot := 0;
    wls[w].gen := 0;
    wls[w].fill := F_NONE;
    wls[w].inring := false;
    nand[w] := 0;
    accepted[w] := 0;
  endfor;
  for r: rd_t do
    readers[r].state := R_IDLE;
    readers[r].wl := 0;
    readers[r].src := SRC_NONE;
    readers[r].slot := 0;
    readers[r].expect := 0;
    readers[r].epoch := 0;
  endfor;
  wp := 0;
  rp := 0;
  safe := 0;
  offline := false;
  reset_pending := false;
  erase_running := false;
  resets := 0;
  nextgen := 1;
  enabled := true;
end;

-- HOST WRITE: reserve the word line at RP with a free slot

ruleset s: slot_t do
  rule "reserve"
    enabled & !offline & !reset_pending & rp < NWL & nextgen < MAXGEN
    & slots[s].free & wls[rp].state = W_EMPTY
    & (wls[rp].fill = F_NONE | wls[rp].fill = F_DONE)
  ==>
  begin
    slots[s].free := false;
    slots[s].residency := 1;
    slots[s].fill := 1;
    wls[rp].state := W_RESERVED;
    wls[rp].slot := s;
    wls[rp].gen := nextgen;
    wls[rp].fill := F_INFLIGHT;
    wls[rp].inring := false;
    nextgen := nextgen + 1;
    rp := rp + 1;
  end;
endruleset;

-- host data lands in DRAM; the fill reference guards the slot
ruleset w: wl_t do
  rule "fill beats land"
    wls[w].fill = F_INFLIGHT | wls[w].fill = F_CANCELLING
  ==>
  var s: slot_t;
  begin
    s := wls[w].slot;
    assert slots[s].fill = 1 "fill data landing in a slot without a fill reference";
    assert !slots[s].free "fill data landing in a free slot";
    if wls[w].fill = F_INFLIGHT then
      slots[s].content := wls[w].gen;
      wls[w].fill := F_DONE;
    else
      -- cancelled transfer drains; no new data is used
      wls[w].fill := F_DONE;
    endif;
    slots[s].fill := 0;
    maybe_free(s);
  end;
endruleset;

-- PROGRAM: head of the die queue, in word-line order, data complete

ruleset w: wl_t do
  rule "program start"
    wls[w].state = W_RESERVED & wls[w].fill = F_DONE & !erase_running
    & (w = 0 | wls[w - 1].state = W_PASSED)
  ==>
  begin
    wls[w].state := W_PROGRAMMING;
  end;

  rule "program pass"
    wls[w].state = W_PROGRAMMING
  ==>
  begin
    assert w = wp "program passed out of word-line order";
    nand[w] := slots[wls[w].slot].content;
    assert nand[w] = wls[w].gen "programmed data is not the reservation's data";
    wls[w].state := W_PASSED;
    wls[w].inring := true;
    accepted[w] := wls[w].gen;
    wp := wp + 1;
    advance_safety();
  end;

  rule "program fail"
    wls[w].state = W_PROGRAMMING
  ==>
  begin
    wls[w].state := W_FAILED;
    offline := true;
    drop_residency(wls[w].slot);
    fail_from(w);
    rp := wp;
  end;
endruleset;

-- CC.EN CANCEL: reservations that never started fail, RP returns to WP

rule "cc.en cancel"
  enabled
==>
var first: ptr_t;
begin
  enabled := false;
  -- RP returns to the first word line that never started; a program
  -- already on the die still moves WP up to it
  first := rp;
  for w: wl_t do
    if wls[w].state = W_RESERVED & w < first then
      first := w;
    endif;
  endfor;
  for w: wl_t do
    if wls[w].state = W_RESERVED then
      fail_from(w);
    endif;
  endfor;
  rp := first;
end;

rule "cc.en set"
  !enabled & forall w: wl_t do wls[w].state != W_RESERVED endforall
==>
begin
  enabled := true;
end;

-- READS: check against WP, then look up the ring in the count pipeline

ruleset r: rd_t; w: wl_t do
  rule "read check"
    enabled & readers[r].state = R_IDLE
  ==>
  begin
    readers[r].wl := w;
    readers[r].epoch := (reset_pending ? 1 : 0);
    if reset_pending | w >= wp then
      readers[r].src := SRC_UNWRITTEN;
      readers[r].expect := 0;
    elsif wls[w].inring then
      -- lookup takes its reference before any later drop
      readers[r].src := SRC_BUFFER;
      readers[r].slot := wls[w].slot;
      assert !slots[wls[w].slot].free "lookup hit a free slot";
      slots[wls[w].slot].readers := slots[wls[w].slot].readers + 1;
      readers[r].expect := accepted[w];
    else
      readers[r].src := SRC_NAND;
      readers[r].expect := accepted[w];
    endif;
    readers[r].state := R_CHECKED;
  end;
endruleset;

ruleset r: rd_t do
  rule "read data"
    readers[r].state = R_CHECKED
  ==>
  var s: slot_t;
  begin
    switch readers[r].src
    case SRC_BUFFER:
      s := readers[r].slot;
      assert slots[s].readers > 0 "reader without its reference";
      assert slots[s].content = readers[r].expect "buffer read returned other data";
      slots[s].readers := slots[s].readers - 1;
      maybe_free(s);
    case SRC_NAND:
      assert nand[readers[r].wl] = readers[r].expect "NAND read returned other data";
    else
    endswitch;
    readers[r].state := R_DONE;
  end;

  rule "read retire"
    readers[r].state = R_DONE
  ==>
  begin
    readers[r].state := R_IDLE;
    readers[r].src := SRC_NONE;
  end;
endruleset;

-- RESET: mark pending, erase waits for earlier reads and for programs in
-- flight, window released at erase start

rule "reset check"
  enabled & !reset_pending & !offline & resets < MAXRESET
==>
begin
  reset_pending := true;
  resets := resets + 1;
end;

-- The erase sits behind the chunk's earlier programs in the die's
-- program/erase queue, so every reservation made before the reset has
-- ended when it starts.
rule "erase start"
  reset_pending & !erase_running & !reads_before_reset_pending()
  & forall w: wl_t do wls[w].state != W_PROGRAMMING & wls[w].state != W_RESERVED endforall
==>
begin
  erase_running := true;
  for w: wl_t do
    if wls[w].inring then
      wls[w].inring := false;
      drop_residency(wls[w].slot);
    endif;
  endfor;
end;

rule "erase pass"
  erase_running
==>
begin
  erase_running := false;
  reset_pending := false;
  for w: wl_t do
    nand[w] := 0;
    accepted[w] := 0;
    wls[w].state := W_EMPTY;
    wls[w].inring := false;
  endfor;
  wp := 0;
  rp := 0;
  safe := 0;
end;

-- a reset of an offline chunk fails but releases its window, so the
-- unsafe word lines are read from NAND afterwards
rule "offline chunk reset"
  enabled & offline & exists w: wl_t do wls[w].inring endexists
==>
begin
  for w: wl_t do
    if wls[w].inring then
      wls[w].inring := false;
      drop_residency(wls[w].slot);
    endif;
  endfor;
end;

-- INVARIANTS

invariant "free slot holds no reference"
  forall s: slot_t do slots[s].free -> slot_count(s) = 0 endforall;

invariant "referenced slot is not free"
  forall s: slot_t do slot_count(s) > 0 -> !slots[s].free endforall;

invariant "ring slot is resident"
  forall w: wl_t do wls[w].inring -> slots[wls[w].slot].residency = 1 endforall;

invariant "reserved word line owns a resident slot"
  forall w: wl_t do wls[w].state = W_RESERVED | wls[w].state = W_PROGRAMMING
    -> (slots[wls[w].slot].residency = 1 & !slots[wls[w].slot].free) endforall;

invariant "write pointer within reservations"
  wp <= rp | reset_pending | offline | !enabled;

invariant "safe pointer at most WP"
  safe <= wp;

invariant "passed word lines below WP"
  forall w: wl_t do wls[w].state = W_PASSED -> w < wp endforall;

-- PROGRESS

liveness "every reservation ends"
  forall w: wl_t do wls[w].state != W_RESERVED & wls[w].state != W_PROGRAMMING endforall;

liveness "every fill drains"
  forall w: wl_t do wls[w].fill != F_INFLIGHT & wls[w].fill != F_CANCELLING endforall;

liveness "every read completes"
  forall r: rd_t do readers[r].state != R_CHECKED endforall;
