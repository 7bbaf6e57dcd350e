-- Chunk table check pipeline of sm_chunk cycle by cycle against an atomic
-- copy of the table updated in issue order.
--
-- C1 reads the RAM, C2 holds the registered RAM word, C3 computes the
-- verdict and the new row and writes the RAM. The RAM returns the old word
-- when a row is read and written in the same cycle, and the pipeline never
-- stalls. Two chunks are the smallest size at which a forward to the wrong
-- row can be seen.

const
  NCHUNK:  2;
  MAXPTR:  2;        -- word lines in a chunk

type
  chunk_t: 0..NCHUNK-1;
  ptr_t:   0..MAXPTR;
  cop_t:   enum { C_NONE, C_WRITE, C_READ, C_RESET, C_PASS, C_ERASED };

  row_t: record
    rp:      ptr_t;
    wp:      ptr_t;
    pending: boolean;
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

function verdict(op: cop_t; r: row_t; arg: ptr_t): boolean;
begin
  switch op
  case C_WRITE: return !r.pending & arg = r.rp & r.rp < MAXPTR;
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
    if verdict(op, r, arg) then n.rp := r.rp + 1; endif;
  case C_RESET:
    if verdict(op, r, arg) then n.pending := true; endif;
  case C_PASS:
    if r.wp < r.rp then n.wp := r.wp + 1; endif;
  case C_ERASED:
    if r.pending & r.wp = r.rp then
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
    atomic[c] := ram[c];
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

-- One clock. C2 forwards from two places: the row C3 writes now and the
-- row written one cycle earlier, which the registered read missed.
ruleset cop: cop_t; ch: chunk_t; arg: ptr_t do
  rule "clock"
    (cop != C_PASS   | atomic[ch].wp < atomic[ch].rp)
    & (cop != C_ERASED | (atomic[ch].pending & atomic[ch].wp = atomic[ch].rp))
    & ((cop = C_WRITE | cop = C_READ) | arg = 0)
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
      atomic[ch] := update(cop, atomic[ch], arg);
    endif;
  end;
endruleset;

invariant "RAM and atomic table agree once no operation on the row is in flight"
  forall c: chunk_t do
    ((c1.op = C_NONE | c1.chunk != c) & (c2.op = C_NONE | c2.chunk != c) & (c3.op = C_NONE | c3.chunk != c))
    -> (ram[c].rp = atomic[c].rp & ram[c].wp = atomic[c].wp & ram[c].pending = atomic[c].pending) endforall;

invariant "write pointer never passes the reservation pointer"
  forall c: chunk_t do ram[c].wp <= ram[c].rp endforall;
