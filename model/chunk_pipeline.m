-- Chunk table check pipeline of sm_chunk cycle by cycle against an atomic
-- copy of the table updated in issue order.
--
-- C1 reads the RAM, C2 holds the registered RAM word, C3 computes the
-- verdict and the new row and writes the RAM. The RAM returns the old word
-- when a row is read and written in the same cycle, and the pipeline never
-- stalls. Two chunks are the smallest size at which a forward to the wrong
-- row can be seen.
--
-- A reserved word line ends by a pass or by a drop. The row counts the word
-- lines reserved and not yet ended, and a drop makes the chunk drain: writes
-- fail until the count is back at zero and the scheduler has answered the
-- mark free that this sends, and RP then equals WP. The answer comes back as
-- a drain end request at any later cycle. Ghost flags
-- outside the pipeline record which word lines are reserved, so a second
-- reservation of a word line still pending is caught. Program failure is a
-- drop here, because both end the word line without moving WP. To keep the
-- state count down, drops and resets reach chunk 0 only and reads chunk 1
-- only. Both chunks see writes and passes, which is enough to catch a
-- forward from the wrong row.

const
  NCHUNK:  2;
  MAXPTR:  2;        -- word lines in a chunk

type
  chunk_t: 0..NCHUNK-1;
  ptr_t:   0..MAXPTR;
  wl_t:    0..MAXPTR-1;
  cop_t:   enum { C_NONE, C_WRITE, C_READ, C_RESET, C_PASS, C_DROP, C_ERASED, C_DRAIN_END };

  row_t: record
    rp:      ptr_t;
    wp:      ptr_t;
    pending: boolean;        -- reset pending
    resv:    ptr_t;          -- word lines reserved and not yet ended
    drain:   boolean;
  end;

  stage_t: record
    op:      cop_t;
    chunk:   chunk_t;
    arg:     ptr_t;          -- write: word line at which the run starts; read: word line
    row:     row_t;          -- row taken at C2
    expect:  boolean;        -- verdict of the atomic table at issue
  end;

var
  ram:      array [chunk_t] of row_t;
  atomic:   array [chunk_t] of row_t;
  c1, c2, c3: stage_t;
  c2_ram:   row_t;           -- RAM word registered for C2
  cw_valid: boolean;         -- row written one cycle ago
  cw_chunk: chunk_t;
  cw_row:   row_t;
  reserved: array [chunk_t] of array [wl_t] of boolean;   -- ghost
  dropped:  array [chunk_t] of ptr_t;                     -- ghost: lowest dropped pending word line, MAXPTR if none

function verdict(op: cop_t; r: row_t; arg: ptr_t): boolean;
begin
  switch op
  case C_WRITE: return !r.pending & !r.drain & arg = r.rp & r.rp < MAXPTR;
  case C_READ:  return !r.pending & arg < r.wp;
  case C_RESET: return !r.pending;
  else return true;
  endswitch;
end;

function update(op: cop_t; r: row_t; arg: ptr_t): row_t;
var n: row_t;
begin
  n := r;
  switch op
  case C_WRITE:
    if verdict(op, r, arg) then n.rp := r.rp + 1; n.resv := r.resv + 1; endif;
  case C_RESET:
    if verdict(op, r, arg) then n.pending := true; endif;
  case C_PASS:
    if r.wp < r.rp then n.wp := r.wp + 1; endif;
    if r.resv > 0 then n.resv := r.resv - 1; endif;
  case C_DROP:
    if r.resv > 0 then n.resv := r.resv - 1; endif;
    n.drain := true;
  case C_DRAIN_END:
    if r.drain & r.resv = 0 then
      n.rp := r.wp; n.drain := false;
    endif;
  case C_ERASED:
    if r.pending & r.resv = 0 then
      n.pending := false; n.wp := 0; n.rp := 0;
    endif;
  else
  endswitch;
  return n;
end;

startstate
begin
  for c: chunk_t do
    ram[c].rp := 0; ram[c].wp := 0; ram[c].pending := false;
    ram[c].resv := 0; ram[c].drain := false;
    atomic[c] := ram[c];
    for w: wl_t do reserved[c][w] := false; endfor;
    dropped[c] := MAXPTR;
  endfor;
  undefine c1;
  c1.op := C_NONE;
  c2 := c1;
  c3 := c1;
  undefine c2_ram;
  cw_valid := false;
  undefine cw_chunk;
  undefine cw_row;
end;

-- Word lines of a chunk end in order, except that the one on the die may
-- pass after a later one was dropped at the queue head. Nothing passes above
-- a dropped word line.
function oldest(c: chunk_t): ptr_t;
begin
  for w: wl_t do
    if reserved[c][w] then return w; endif;
  endfor;
  return MAXPTR;
end;

function below(c: chunk_t; x: ptr_t): ptr_t;
var n: ptr_t;
begin
  n := 0;
  for w: wl_t do
    if w < x & reserved[c][w] then n := n + 1; endif;
  endfor;
  return n;
end;

-- One clock. C2 forwards from two places: the row C3 writes now and the
-- row written one cycle earlier, which the registered read missed.
ruleset cop: cop_t; ch: chunk_t; arg: ptr_t do
  rule "clock"
    (cop != C_PASS   | (oldest(ch) = atomic[ch].wp & atomic[ch].wp < dropped[ch]))
    & (cop != C_DROP | (arg < MAXPTR & reserved[ch][arg] & below(ch, arg) <= 1))
    & (cop != C_ERASED | (atomic[ch].pending & atomic[ch].resv = 0))
    & (cop != C_DRAIN_END | (atomic[ch].drain & atomic[ch].resv = 0))
    & ((cop = C_WRITE | cop = C_READ | cop = C_DROP) | arg = 0)
    & ((cop != C_DROP & cop != C_RESET & cop != C_ERASED & cop != C_DRAIN_END) | ch = 0)
    & (cop != C_READ | ch = 1)
    & (cop != C_NONE | (ch = 0 & arg = 0))
  ==>
  var row3: row_t;
  var fwd: row_t;
  var old_ram: array [chunk_t] of row_t;
  begin
    old_ram := ram;

    -- C3
    undefine row3;
    if c3.op != C_NONE then
      assert verdict(c3.op, c3.row, c3.arg) = c3.expect "check verdict differs from the atomic table";
      row3 := update(c3.op, c3.row, c3.arg);
      ram[c3.chunk] := row3;
    endif;

    -- C2 to C3
    if c2.op != C_NONE then
      fwd := c2_ram;
      if cw_valid then
        if cw_chunk = c2.chunk then
          fwd := cw_row;
        endif;
      endif;
      if c3.op != C_NONE then
        if c3.chunk = c2.chunk then
          fwd := row3;
        endif;
      endif;
    else
      undefine fwd;
    endif;
    cw_valid := (c3.op != C_NONE);
    if cw_valid then
      cw_chunk := c3.chunk;
      cw_row := row3;
    endif;
    c3 := c2;
    if c2.op != C_NONE then
      c3.row := fwd;
    endif;

    if !cw_valid then
      undefine cw_chunk;
      undefine cw_row;
    endif;
    if c3.op = C_NONE then
      undefine c3;
      c3.op := C_NONE;
    endif;

    -- C1 to C2
    c2 := c1;
    if c1.op != C_NONE then
      c2_ram := old_ram[c1.chunk];
    else
      undefine c2_ram;
    endif;

    -- issue; idle fields stay undefined to keep the state count down
    undefine c1;
    c1.op := cop;
    if cop != C_NONE then
      c1.chunk := ch;
      c1.arg := arg;
      c1.expect := verdict(cop, atomic[ch], arg);

      -- ghost reservations
      switch cop
      case C_WRITE:
        if c1.expect then
          assert !reserved[ch][arg] "word line reserved again while still pending";
          reserved[ch][arg] := true;
        endif;
      case C_PASS:
        reserved[ch][atomic[ch].wp] := false;
      case C_DROP:
        reserved[ch][arg] := false;
        if arg < dropped[ch] then dropped[ch] := arg; endif;
      else
      endswitch;
      if oldest(ch) = MAXPTR then dropped[ch] := MAXPTR; endif;

      atomic[ch] := update(cop, atomic[ch], arg);
    endif;
  end;
endruleset;

invariant "RAM and atomic table agree once no operation on the row is in flight"
  forall c: chunk_t do
    ((c1.op = C_NONE | c1.chunk != c) & (c2.op = C_NONE | c2.chunk != c) & (c3.op = C_NONE | c3.chunk != c))
    -> (ram[c].rp = atomic[c].rp & ram[c].wp = atomic[c].wp & ram[c].pending = atomic[c].pending
        & ram[c].resv = atomic[c].resv & ram[c].drain = atomic[c].drain) endforall;

invariant "the pending count matches the reserved word lines"
  forall c: chunk_t do
    atomic[c].resv = below(c, MAXPTR)
  endforall;

invariant "every reserved word line lies below RP"
  forall c: chunk_t do forall w: wl_t do
    reserved[c][w] -> w < atomic[c].rp
  endforall endforall;

invariant "a chunk with nothing pending and no drain left has RP at WP"
  forall c: chunk_t do
    (atomic[c].resv = 0 & !atomic[c].drain) -> atomic[c].rp = atomic[c].wp
  endforall;

invariant "write pointer never passes the reservation pointer"
  forall c: chunk_t do ram[c].wp <= ram[c].rp endforall;
