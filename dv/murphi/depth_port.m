-- Early and late depth on the shared depth port across a tile change.
-- Three quads at one quad position, each from tile 0 or 1 in submission
-- order, each allowed or not to run early. The rasterizer decides early or
-- late in order, early tests go through its in-order pipe, quads wait for one
-- of two tags, the shaders return in any order, and release runs the late
-- tests in order. Release has priority at the depth port. A tile token in the
-- ordered queue hands the depth buffer over unless the rasterizer already
-- did, which it may only do while no late quad is pending.

const
  NQUAD            : 3;
  NTAG             : 2;
  PIPE             : 5;
  -- the rule of the specification: count a late quad when it is decided
  INC_AT_DECISION  : true;

type
  quad_t  : 0..NQUAD-1;
  next_t  : 0..NQUAD;
  tile_t  : 0..1;
  count_t : 0..NQUAD;
  slot_t  : 0..PIPE-1;
  fill_t  : 0..PIPE;
  kind_t  : enum { K_QUAD, K_TOKEN, K_HANDOVER };

  item_rec : record
    kind   : kind_t;
    quad   : quad_t;
    late   : boolean;
    tested : boolean;
    ready  : boolean;
    handed : boolean;
  end;

var
  tile      : array [quad_t] of tile_t;
  early_ok  : array [quad_t] of boolean;
  next      : next_t;
  rast_tile : tile_t;           -- tile whose depth the rasterizer may test
  owner     : tile_t;           -- tile that owns the depth buffer
  sb        : count_t;          -- pending late quads at the position
  pipe      : array [slot_t] of item_rec;
  npipe     : fill_t;
  queue     : array [slot_t] of item_rec;
  nqueue    : fill_t;
  tags      : 0..NTAG;
  last_done : -1..NQUAD-1;
  done      : array [quad_t] of boolean;

procedure clear_progress();
begin
  next := 0;
  rast_tile := 0;
  owner := 0;
  sb := 0;
  for s : slot_t do
    undefine pipe[s];
    undefine queue[s];
  endfor;
  npipe := 0;
  nqueue := 0;
  tags := NTAG;
  last_done := -1;
  for q : quad_t do
    done[q] := false;
  endfor;
end;

procedure pipe_push(k : kind_t; q : quad_t; late : boolean; handed : boolean);
begin
  assert npipe < PIPE "rasterizer pipe overflow";
  pipe[npipe].kind := k;
  pipe[npipe].quad := q;
  pipe[npipe].late := late;
  pipe[npipe].tested := false;
  pipe[npipe].ready := (k != K_QUAD);
  pipe[npipe].handed := handed;
  npipe := npipe + 1;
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

function order_wants_port() : boolean;
begin
  return nqueue > 0 &
         ((queue[0].kind = K_QUAD & queue[0].late & queue[0].ready) |
          (queue[0].kind = K_TOKEN & !queue[0].handed));
end;

ruleset t1 : tile_t; t2 : tile_t; e0 : boolean; e1 : boolean; e2 : boolean do
  startstate "configuration"
    tile[0] := 0;
    tile[1] := t1;
    tile[2] := (t1 = 1) ? 1 : t2;
    early_ok[0] := e0;
    early_ok[1] := e1;
    early_ok[2] := e2;
    clear_progress();
  end;
end;

-- decide the next quad, closing the old tile first at a tile change
rule "decide"
  next < NQUAD & npipe + 2 <= PIPE
==>
var q : quad_t;
var handed : boolean;
var late : boolean;
begin
  q := next;
  if q > 0 & tile[q] != tile[q - 1] then
    handed := (sb = 0);
    pipe_push(K_TOKEN, q, false, handed);
    if handed then
      pipe_push(K_HANDOVER, q, false, true);
      rast_tile := tile[q];
    endif;
  endif;
  late := !(early_ok[q] & sb = 0 & rast_tile = tile[q]);
  if late & INC_AT_DECISION then
    sb := sb + 1;
  endif;
  pipe_push(K_QUAD, q, late, false);
  next := next + 1;
end;

-- rasterizer's depth request at the head of its pipe, when release is idle
rule "rast depth"
  npipe > 0 & !order_wants_port() &
  ((pipe[0].kind = K_QUAD & !pipe[0].late & !pipe[0].tested) |
   pipe[0].kind = K_HANDOVER)
==>
begin
  if pipe[0].kind = K_HANDOVER then
    owner := owner + 1;
    pipe_pop();
  else
    depth_test(pipe[0].quad);
    pipe[0].tested := true;
  endif;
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

-- release in order; late tests and token handover win the depth port
rule "release"
  nqueue > 0 & queue[0].ready
==>
begin
  if queue[0].kind = K_TOKEN then
    if !queue[0].handed then
      owner := owner + 1;
      rast_tile := owner;
    endif;
  elsif queue[0].late then
    depth_test(queue[0].quad);
    sb := sb - 1;
  endif;
  queue_pop();
end;

rule "restart"
  next = NQUAD & npipe = 0 & nqueue = 0
==>
begin
  clear_progress();
end;

invariant "tags conserved"
  tags <= NTAG;

invariant "every quad tested once at the end"
  (next = NQUAD & npipe = 0 & nqueue = 0) -> forall q : quad_t do done[q] endforall;
