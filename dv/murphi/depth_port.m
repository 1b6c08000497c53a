-- Early and late depth on the shared depth port across tile changes

const
  NQUAD            : 3;
  NTILE            : 3;
  NTAG             : 2;
  PIPE             : 5;
  -- the rule of the specification: count a late quad when it is decided
  INC_AT_DECISION  : true;
  -- a pending handover holds one scoreboard count until release sends it
  HOLD_COUNT       : true;

type
  quad_t  : 0..NQUAD-1;
  next_t  : 0..NQUAD;
  tile_t  : 0..NTILE-1;
  count_t : 0..2*NQUAD;
  slot_t  : 0..PIPE-1;
  fill_t  : 0..PIPE;
  kind_t  : enum { K_QUAD, K_TOKEN, K_HANDOVER };

  -- late on a token means its handover is still pending
  item_rec : record
    kind   : kind_t;
    quad   : quad_t;
    late   : boolean;
    tested : boolean;
    ready  : boolean;
    tile   : tile_t;
  end;

var
  tile      : array [quad_t] of tile_t;
  early_ok  : array [quad_t] of boolean;
  next      : next_t;
  rast_tile : tile_t;           -- last tile begun by the rasterizer
  pending   : boolean;          -- the rasterizer waits for a handover by release
  owner     : tile_t;           -- tile that owns the depth buffer
  sb        : count_t;          -- scoreboard count at the position
  pipe      : array [slot_t] of item_rec;
  npipe     : fill_t;
  port      : array [slot_t] of item_rec;  -- the rasterizer's depth requests
  nport     : fill_t;
  queue     : array [slot_t] of item_rec;
  nqueue    : fill_t;
  tags      : 0..NTAG;
  last_done : -1..NQUAD-1;
  done      : array [quad_t] of boolean;

procedure clear_progress();
begin
  next := 0;
  rast_tile := 0;
  pending := false;
  owner := 0;
  sb := 0;
  for s : slot_t do
    undefine pipe[s];
    undefine port[s];
    undefine queue[s];
  endfor;
  npipe := 0;
  nport := 0;
  nqueue := 0;
  tags := NTAG;
  last_done := -1;
  for q : quad_t do
    done[q] := false;
  endfor;
end;

procedure pipe_push(k : kind_t; q : quad_t; late : boolean; t : tile_t);
begin
  assert npipe < PIPE "rasterizer pipe overflow";
  pipe[npipe].kind := k;
  pipe[npipe].quad := q;
  pipe[npipe].late := late;
  pipe[npipe].tested := false;
  pipe[npipe].ready := (k != K_QUAD);
  pipe[npipe].tile := t;
  npipe := npipe + 1;
end;

procedure port_push(k : kind_t; q : quad_t; t : tile_t);
begin
  assert nport < PIPE "rasterizer depth port overflow";
  port[nport].kind := k;
  port[nport].quad := q;
  port[nport].late := false;
  port[nport].tested := false;
  port[nport].ready := true;
  port[nport].tile := t;
  nport := nport + 1;
end;

procedure port_pop();
begin
  for s : slot_t do
    if s + 1 < nport then
      port[s] := port[s + 1];
    endif;
  endfor;
  nport := nport - 1;
  undefine port[nport];
end;

procedure pipe_pop();
begin
  for s : slot_t do
    if s + 1 < npipe then
      pipe[s] := pipe[s + 1];
    endif;
  endfor;
  npipe := npipe - 1;
  undefine pipe[npipe];
end;

procedure queue_pop();
begin
  for s : slot_t do
    if s + 1 < nqueue then
      queue[s] := queue[s + 1];
    endif;
  endfor;
  nqueue := nqueue - 1;
  undefine queue[nqueue];
end;

procedure depth_test(q : quad_t);
begin
  if owner != tile[q] then
    error "depth access by a tile that does not own the buffer";
  endif;
  if q <= last_done then
    error "depth tests out of submission order";
  endif;
  last_done := q;
  done[q] := true;
end;

procedure hand_to(t : tile_t);
begin
  if t < owner then
    error "depth buffer handed back to an older tile";
  endif;
  owner := t;
end;

function order_wants_port() : boolean;
begin
  return nqueue > 0 &
         ((queue[0].kind = K_QUAD & queue[0].late & queue[0].ready) |
          (queue[0].kind = K_TOKEN & queue[0].late));
end;

function rast_hand_waits() : boolean;
begin
  return nport > 0 & port[0].kind = K_HANDOVER;
end;

function handovers_owed() : count_t;
var n : count_t;
begin
  n := 0;
  for s : slot_t do
    if s < npipe & pipe[s].kind = K_TOKEN & pipe[s].late then
      n := n + 1;
    endif;
    if s < nqueue & queue[s].kind = K_TOKEN & queue[s].late then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- quad 0 in tile 0, each later quad in the same tile or up to two tiles on,
-- so a tile with no quad can sit between two changes
ruleset t1 : 0..2; t2 : 0..2; e0 : boolean; e1 : boolean; e2 : boolean do
  startstate "configuration"
    tile[0] := 0;
    tile[1] := t1;
    tile[2] := (t1 + t2 > NTILE - 1) ? NTILE - 1 : t1 + t2;
    early_ok[0] := e0;
    early_ok[1] := e1;
    early_ok[2] := e2;
    clear_progress();
  end;
end;

-- begin the next tile, handing depth over at once when nothing is pending
rule "begin tile"
  next < NQUAD & rast_tile < tile[next] & npipe < PIPE & nport < PIPE
==>
begin
  rast_tile := rast_tile + 1;
  if sb = 0 then
    pipe_push(K_TOKEN, 0, false, rast_tile);
    port_push(K_HANDOVER, 0, rast_tile);
  else
    pipe_push(K_TOKEN, 0, true, rast_tile);
    pending := true;
    if HOLD_COUNT then
      sb := sb + 1;
    endif;
  endif;
end;

-- decide the next quad of the current tile
rule "decide"
  next < NQUAD & rast_tile = tile[next] & npipe < PIPE & nport < PIPE
==>
var q : quad_t;
var late : boolean;
begin
  q := next;
  late := !(early_ok[q] & sb = 0 & !pending);
  if late & INC_AT_DECISION then
    sb := sb + 1;
  endif;
  pipe_push(K_QUAD, q, late, tile[q]);
  if !late then
    port_push(K_QUAD, q, tile[q]);
  endif;
  next := next + 1;
end;

-- an empty scoreboard ends a pending handover, and the rasterizer repeats it
rule "handover done"
  pending & sb = 0 & nport < PIPE
==>
begin
  pending := false;
  port_push(K_HANDOVER, 0, rast_tile);
end;

-- The rasterizer's requests leave in decision order. Its tests wait for
-- release, but a waiting handover goes first, as in the depth pipeline.
rule "rast depth"
  nport > 0 & (port[0].kind = K_HANDOVER | !order_wants_port())
==>
begin
  if port[0].kind = K_HANDOVER then
    hand_to(port[0].tile);
  else
    depth_test(port[0].quad);
    for s : slot_t do
      if s < npipe & pipe[s].kind = K_QUAD & pipe[s].quad = port[0].quad then
        pipe[s].tested := true;
      endif;
    endfor;
  endif;
  port_pop();
end;

-- allocate the head of the pipe into the ordered queue
rule "allocate"
  npipe > 0 & nqueue < PIPE &
  (pipe[0].kind = K_TOKEN |
   (pipe[0].kind = K_QUAD & tags > 0 & (pipe[0].late | pipe[0].tested)))
==>
begin
  if pipe[0].kind = K_QUAD then
    tags := tags - 1;
    if pipe[0].late & !INC_AT_DECISION then
      sb := sb + 1;
    endif;
  endif;
  queue[nqueue] := pipe[0];
  nqueue := nqueue + 1;
  pipe_pop();
end;

-- a shader return in any order frees its tag
ruleset s : slot_t do
  rule "return"
    s < nqueue & queue[s].kind = K_QUAD & !queue[s].ready
  ==>
  begin
    queue[s].ready := true;
    tags := tags + 1;
  end;
end;

-- release in order; late tests and pending handovers win the depth port
rule "release"
  nqueue > 0 & queue[0].ready & !(order_wants_port() & rast_hand_waits())
==>
begin
  if queue[0].kind = K_TOKEN then
    if queue[0].late then
      hand_to(queue[0].tile);
      if HOLD_COUNT then
        sb := sb - 1;
      endif;
    endif;
  elsif queue[0].late then
    depth_test(queue[0].quad);
    sb := sb - 1;
  endif;
  queue_pop();
end;

rule "restart"
  next = NQUAD & npipe = 0 & nport = 0 & nqueue = 0 & !pending
==>
begin
  clear_progress();
end;

invariant "tags conserved"
  tags <= NTAG;

invariant "every quad tested once at the end"
  (next = NQUAD & npipe = 0 & nport = 0 & nqueue = 0 & !pending) ->
    forall q : quad_t do done[q] endforall;

invariant "every handover left to release holds a count"
  HOLD_COUNT -> handovers_owed() <= sb;
