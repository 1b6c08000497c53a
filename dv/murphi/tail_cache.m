-- List-unit tail cache against AXI's independent read and write channels.
-- Two cache lines and three tiles, so lines are evicted while fills and
-- write-backs of the same table entry are still in flight. A table entry is
-- abstracted to the number of appends it holds. Reads and writes each keep
-- their order (one AXI ID), but a read may be served before or after an
-- older write to the same address has reached memory.

const
  NTILE          : 3;
  NLINE          : 2;
  MAXAPP         : 4;
  QDEPTH         : 2;
  -- the rule of the specification: a fill read waits for the tile's write response
  WAIT_FOR_WRITE : true;

type
  tile_t  : 0..NTILE-1;
  line_t  : 0..NLINE-1;
  count_t : 0..MAXAPP;
  slot_t  : 0..QDEPTH-1;
  fill_t  : 0..QDEPTH;
  lstate_t : enum { L_INVALID, L_FILLING, L_VALID };

  line_rec : record
    state   : lstate_t;
    tile    : tile_t;
    value   : count_t;
    pending : count_t;
  end;

  read_rec : record
    line   : line_t;
    tile   : tile_t;
    sent   : boolean;
    served : boolean;
    data   : count_t;
  end;

  write_rec : record
    tile      : tile_t;
    data      : count_t;
    committed : boolean;
  end;

var
  mem      : array [tile_t] of count_t;
  ghost    : array [tile_t] of count_t;
  issued   : count_t;
  lines    : array [line_t] of line_rec;
  reads    : array [slot_t] of read_rec;
  nreads   : fill_t;
  writes   : array [slot_t] of write_rec;
  nwrites  : fill_t;

function write_pending(t : tile_t) : boolean;
begin
  for s : slot_t do
    if s < nwrites & writes[s].tile = t then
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

function line_of(t : tile_t) : 0..NLINE;
begin
  for l : line_t do
    if lines[l].state != L_INVALID & lines[l].tile = t then
      return l;
    endif;
  endfor;
  return NLINE;
end;

procedure clear_line(l : line_t);
begin
  lines[l].state := L_INVALID;
  undefine lines[l].tile;
  undefine lines[l].value;
  undefine lines[l].pending;
end;

procedure push_write(t : tile_t; v : count_t);
begin
  assert nwrites < QDEPTH "write queue overflow";
  writes[nwrites].tile := t;
  writes[nwrites].data := v;
  writes[nwrites].committed := false;
  nwrites := nwrites + 1;
end;

procedure reset_all();
begin
  for t : tile_t do
    mem[t] := 0;
    ghost[t] := 0;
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

-- append to a tile whose tail is cached or being filled
ruleset t : tile_t do
  rule "append hit"
    issued < MAXAPP & line_of(t) != NLINE
  ==>
  var l : line_t;
  begin
    l := line_of(t);
    if lines[l].state = L_VALID then
      lines[l].value := lines[l].value + 1;
    else
      lines[l].pending := lines[l].pending + 1;
    endif;
    ghost[t] := ghost[t] + 1;
    issued := issued + 1;
  end;
end;

-- append that misses into a free line
ruleset t : tile_t; l : line_t do
  rule "append miss"
    issued < MAXAPP & line_of(t) = NLINE & lines[l].state = L_INVALID &
    nreads < QDEPTH
  ==>
  begin
    lines[l].state := L_FILLING;
    lines[l].tile := t;
    lines[l].pending := 1;
    undefine lines[l].value;
    reads[nreads].line := l;
    reads[nreads].tile := t;
    reads[nreads].sent := false;
    reads[nreads].served := false;
    undefine reads[nreads].data;
    nreads := nreads + 1;
    ghost[t] := ghost[t] + 1;
    issued := issued + 1;
  end;
end;

-- write back a valid line to free it
ruleset l : line_t do
  rule "evict"
    lines[l].state = L_VALID & nwrites < QDEPTH
  ==>
  begin
    push_write(lines[l].tile, lines[l].value);
    clear_line(l);
  end;
end;

-- The oldest unsent fill read goes out on AR, only once no write-back of
-- its tile awaits a response.
rule "send read"
  first_unsent() < nreads &
  (!WAIT_FOR_WRITE | !write_pending(reads[first_unsent()].tile))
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
  reads[first].data := mem[reads[first].tile];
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
  mem[writes[first].tile] := writes[first].data;
end;

-- read response for the oldest read
rule "R"
  nreads > 0 & reads[0].served
==>
var l : line_t;
begin
  l := reads[0].line;
  if lines[l].state != L_FILLING | lines[l].tile != reads[0].tile then
    error "read data for a line that is not filling";
  endif;
  lines[l].value := reads[0].data + lines[l].pending;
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

invariant "cached tail holds every append"
  forall l : line_t do
    lines[l].state = L_VALID -> lines[l].value = ghost[lines[l].tile]
  endforall;

invariant "memory holds every append once flushed"
  (nreads = 0 & nwrites = 0 &
   forall l : line_t do lines[l].state = L_INVALID endforall)
  -> forall t : tile_t do mem[t] = ghost[t] endforall;
