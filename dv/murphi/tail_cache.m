-- List-unit tail cache against AXI's independent read and write channels.
-- A line holds the tails of a tile pair, one beat of the tile table. Two
-- lines and two pairs, so a pair is evicted and missed again, on either of
-- its tiles, while its write-back or fill is still in flight. A table entry
-- is abstracted to the number of appends it holds. Reads and writes each keep
-- their order (one AXI ID), but a read may be served before or after an
-- older write to the same address has reached memory.

const
  NPAIR          : 2;
  NLINE          : 2;
  MAXAPP         : 4;
  QDEPTH         : 2;
  -- the rule of the specification: a fill read waits for the pair's write response
  WAIT_FOR_WRITE : true;

type
  pair_t  : 0..NPAIR-1;
  half_t  : 0..1;
  line_t  : 0..NLINE-1;
  count_t : 0..MAXAPP;
  slot_t  : 0..QDEPTH-1;
  fill_t  : 0..QDEPTH;
  lstate_t : enum { L_INVALID, L_FILLING, L_VALID };
  beat_t  : array [half_t] of count_t;

  line_rec : record
    state   : lstate_t;
    pair    : pair_t;
    value   : beat_t;
    pending : beat_t;
  end;

  read_rec : record
    line   : line_t;
    pair   : pair_t;
    sent   : boolean;
    served : boolean;
    data   : beat_t;
  end;

  write_rec : record
    pair      : pair_t;
    data      : beat_t;
    committed : boolean;
  end;

var
  mem      : array [pair_t] of beat_t;
  ghost    : array [pair_t] of beat_t;
  issued   : count_t;
  lines    : array [line_t] of line_rec;
  reads    : array [slot_t] of read_rec;
  nreads   : fill_t;
  writes   : array [slot_t] of write_rec;
  nwrites  : fill_t;

function write_pending(p : pair_t) : boolean;
begin
  for s : slot_t do
    if s < nwrites & writes[s].pair = p then
      return true;
    endif;
  endfor;
  return false;
end;

-- Reads leave in queue order, so the first unsent one is the only one that can go.
function first_unsent() : fill_t;
begin
  for s : slot_t do
    if s < nreads & !reads[s].sent then
      return s;
    endif;
  endfor;
  return nreads;
end;

function line_of(p : pair_t) : 0..NLINE;
begin
  for l : line_t do
    if lines[l].state != L_INVALID & lines[l].pair = p then
      return l;
    endif;
  endfor;
  return NLINE;
end;

procedure clear_line(l : line_t);
begin
  lines[l].state := L_INVALID;
  undefine lines[l].pair;
  undefine lines[l].value;
  undefine lines[l].pending;
end;

procedure push_write(p : pair_t; v : beat_t);
begin
  assert nwrites < QDEPTH "write queue overflow";
  writes[nwrites].pair := p;
  writes[nwrites].data := v;
  writes[nwrites].committed := false;
  nwrites := nwrites + 1;
end;

procedure reset_all();
begin
  for p : pair_t do
    for h : half_t do
      mem[p][h] := 0;
      ghost[p][h] := 0;
    endfor;
  endfor;
  issued := 0;
  for l : line_t do
    clear_line(l);
  endfor;
  for s : slot_t do
    undefine reads[s];
    undefine writes[s];
  endfor;
  nreads := 0;
  nwrites := 0;
end;

startstate "reset"
  reset_all();
end;

-- append to a tile whose pair is cached or being filled
ruleset p : pair_t; h : half_t do
  rule "append hit"
    issued < MAXAPP & line_of(p) != NLINE
  ==>
  var l : line_t;
  begin
    l := line_of(p);
    if lines[l].state = L_VALID then
      lines[l].value[h] := lines[l].value[h] + 1;
    else
      lines[l].pending[h] := lines[l].pending[h] + 1;
    endif;
    ghost[p][h] := ghost[p][h] + 1;
    issued := issued + 1;
  end;
end;

-- append that misses into a free line and reads the pair's beat
ruleset p : pair_t; h : half_t; l : line_t do
  rule "append miss"
    issued < MAXAPP & line_of(p) = NLINE & lines[l].state = L_INVALID &
    nreads < QDEPTH
  ==>
  begin
    lines[l].state := L_FILLING;
    lines[l].pair := p;
    lines[l].pending[0] := 0;
    lines[l].pending[1] := 0;
    lines[l].pending[h] := 1;
    undefine lines[l].value;
    reads[nreads].line := l;
    reads[nreads].pair := p;
    reads[nreads].sent := false;
    reads[nreads].served := false;
    undefine reads[nreads].data;
    nreads := nreads + 1;
    ghost[p][h] := ghost[p][h] + 1;
    issued := issued + 1;
  end;
end;

-- write the whole beat back to free a valid line
ruleset l : line_t do
  rule "evict"
    lines[l].state = L_VALID & nwrites < QDEPTH
  ==>
  begin
    push_write(lines[l].pair, lines[l].value);
    clear_line(l);
  end;
end;

-- The oldest unsent fill read goes out on AR, only once no write-back of
-- its pair awaits a response.
rule "send read"
  first_unsent() < nreads &
  (!WAIT_FOR_WRITE | !write_pending(reads[first_unsent()].pair))
==>
begin
  reads[first_unsent()].sent := true;
end;

-- memory serves the oldest unserved read now
rule "serve read"
  exists s : slot_t do s < nreads & reads[s].sent & !reads[s].served endexists
==>
var first : slot_t;
begin
  first := 0;
  while reads[first].served do
    first := first + 1;
  endwhile;
  reads[first].served := true;
  reads[first].data := mem[reads[first].pair];
end;

-- memory commits the oldest uncommitted write now
rule "commit write"
  exists s : slot_t do s < nwrites & !writes[s].committed endexists
==>
var first : slot_t;
begin
  first := 0;
  while writes[first].committed do
    first := first + 1;
  endwhile;
  writes[first].committed := true;
  mem[writes[first].pair] := writes[first].data;
end;

-- read response for the oldest read, with the appends that waited on either tile
rule "R"
  nreads > 0 & reads[0].served
==>
var l : line_t;
begin
  l := reads[0].line;
  if lines[l].state != L_FILLING | lines[l].pair != reads[0].pair then
    error "read data for a line that is not filling";
  endif;
  for h : half_t do
    lines[l].value[h] := reads[0].data[h] + lines[l].pending[h];
  endfor;
  lines[l].state := L_VALID;
  undefine lines[l].pending;
  for s : slot_t do
    if s + 1 < nreads then
      reads[s] := reads[s + 1];
    endif;
  endfor;
  nreads := nreads - 1;
  undefine reads[nreads];
end;

-- write response for the oldest write
rule "B"
  nwrites > 0 & writes[0].committed
==>
begin
  for s : slot_t do
    if s + 1 < nwrites then
      writes[s] := writes[s + 1];
    endif;
  endfor;
  nwrites := nwrites - 1;
  undefine writes[nwrites];
end;

-- after the flush the model starts over, so a stuck state is a real deadlock
rule "restart"
  issued = MAXAPP & nreads = 0 & nwrites = 0 &
  forall l : line_t do lines[l].state = L_INVALID endforall
==>
begin
  reset_all();
end;

invariant "cached tails hold every append"
  forall l : line_t do
    lines[l].state = L_VALID ->
      forall h : half_t do lines[l].value[h] = ghost[lines[l].pair][h] endforall
  endforall;

invariant "memory holds every append once flushed"
  (nreads = 0 & nwrites = 0 &
   forall l : line_t do lines[l].state = L_INVALID endforall)
  -> forall p : pair_t do forall h : half_t do mem[p][h] = ghost[p][h] endforall endforall;
