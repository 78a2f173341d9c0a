-- ============================================================================
-- hy_order_msg.m  Quad ordering protocol, message level
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  TAG_COUNT    : 3;
  PIXEL_COUNT  : 2;
  BUFFER_COUNT : 2;
  PIPE_DEPTH   : 4;

  -- Each rule is one decision of the protocol; a fault run turns one off.
  RULE_DEMOTE      : true;  -- early quads behind a late one in the block go late
  RULE_CLAIM_WAITS : true;  -- a tile's first quad waits for a free buffer

type
  tag_t      : scalarset(TAG_COUNT);
  pixel_t    : 0..PIXEL_COUNT-1;
  buffer_t   : 0..BUFFER_COUNT-1;
  count_t    : 0..TAG_COUNT;
  slot_t     : 0..TAG_COUNT-1;
  pipe_len_t : 0..PIPE_DEPTH;
  pipe_idx_t : 0..PIPE_DEPTH-1;
  mask_t     : array [pixel_t] of boolean;

  -- Per-tag protocol state
  tag_state_t : enum {
    TAG_FREE,      -- on the free list
    TAG_DEPTH,     -- reserved, in the depth pipeline
    TAG_SHADER,    -- registered, request at the shader
    TAG_RETURNED,  -- payload written, waiting for predecessors
    TAG_BLEND      -- picked, late test and blend under way
  };

  buffer_state_t : enum {
    BUFFER_FREE,     -- no tile
    BUFFER_OPEN,     -- claimed by the tile being rasterized
    BUFFER_CLOSING,  -- end token between reservation and registration
    BUFFER_ENDED     -- end token passed registration
  };

  link_t : record
    valid : boolean;
    tag   : tag_t;
  end;

  quad_t : record
    state      : tag_state_t;
    buffer     : buffer_t;
    generation : boolean;
    late       : boolean;
    coverage      : mask_t;
    discard    : mask_t;
    wait       : mask_t;
    successor  : array [pixel_t] of link_t;
  end;

  -- Ghost submission order per pixel
  order_entry_t : record
    tag    : tag_t;
    tested : boolean;
  end;

  order_queue_t : record
    length : count_t;
    entry  : array [slot_t] of order_entry_t;
  end;

  buffer_rec_t : record
    state      : buffer_state_t;
    generation : boolean;
    count      : count_t;
    late_count : count_t;
    scoreboard : array [pixel_t] of link_t;
    order      : array [pixel_t] of order_queue_t;
  end;

  pipe_entry_t : record
    is_end : boolean;
    tag    : tag_t;
    buffer : buffer_t;
  end;

var
  quad           : array [tag_t] of quad_t;
  tile_buffer    : array [buffer_t] of buffer_rec_t;
  pipe           : array [pipe_idx_t] of pipe_entry_t;
  pipe_length    : pipe_len_t;
  raster_buffer  : buffer_t;
  raster_claimed : boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function mask_empty(m : mask_t) : boolean;
begin
  return forall p : pixel_t do !m[p] end;
end;

function live(t : tag_t) : boolean;
begin
  return quad[t].state != TAG_FREE;
end;

function registered(t : tag_t) : boolean;
begin
  return quad[t].state = TAG_SHADER | quad[t].state = TAG_RETURNED |
         quad[t].state = TAG_BLEND;
end;

function live_count(b : buffer_t; late_only : boolean) : count_t;
var n : count_t;
begin
  n := 0;
  for t : tag_t do
    if live(t) & quad[t].buffer = b & (quad[t].late | !late_only) then
      n := n + 1;
    end;
  end;
  return n;
end;

procedure free_quad(t : tag_t);
begin
  quad[t].state := TAG_FREE;
  undefine quad[t].buffer;
  undefine quad[t].generation;
  undefine quad[t].late;
  undefine quad[t].coverage;
  undefine quad[t].discard;
  undefine quad[t].wait;
  undefine quad[t].successor;
end;

procedure clear_link(var l : link_t);
begin
  l.valid := false;
  undefine l.tag;
end;

function order_position(b : buffer_t; p : pixel_t; t : tag_t) : count_t;
var position : count_t;
begin
  position := tile_buffer[b].order[p].length;
  for i : slot_t do
    if i < tile_buffer[b].order[p].length &
       tile_buffer[b].order[p].entry[i].tag = t then
      position := i;
    end;
  end;
  return position;
end;

procedure order_remove(b : buffer_t; p : pixel_t; position : count_t);
var length : count_t;
begin
  length := tile_buffer[b].order[p].length;
  for i : slot_t do
    if i >= position & i + 1 < length then
      tile_buffer[b].order[p].entry[i] := tile_buffer[b].order[p].entry[i + 1];
    end;
  end;
  undefine tile_buffer[b].order[p].entry[length - 1];
  tile_buffer[b].order[p].length := length - 1;
end;

-- A depth test at a pixel must follow every older quad's test there.
procedure depth_test(b : buffer_t; p : pixel_t; t : tag_t);
var position : count_t;
begin
  position := order_position(b, p, t);
  assert position < tile_buffer[b].order[p].length "depth test of unknown quad";
  assert !tile_buffer[b].order[p].entry[position].tested "second depth test";
  for i : slot_t do
    if i < position then
      assert tile_buffer[b].order[p].entry[i].tested "depth test out of order";
    end;
  end;
  tile_buffer[b].order[p].entry[position].tested := true;
end;

-- A blend (or its skip) at a pixel must be the oldest one left there.
procedure blend(b : buffer_t; p : pixel_t; t : tag_t);
begin
  assert tile_buffer[b].order[p].length > 0 "blend of unknown quad";
  assert tile_buffer[b].order[p].entry[0].tag = t "blend out of order";
  assert tile_buffer[b].order[p].entry[0].tested "blend before depth test";
  order_remove(b, p, 0);
end;

procedure pipe_pop();
begin
  for i : pipe_idx_t do
    if i + 1 < pipe_length then
      pipe[i] := pipe[i + 1];
    end;
  end;
  undefine pipe[pipe_length - 1];
  pipe_length := pipe_length - 1;
end;

-- Claim the raster tile's buffer on its first quad or end token
procedure claim();
begin
  if !raster_claimed then
    tile_buffer[raster_buffer].state := BUFFER_OPEN;
    tile_buffer[raster_buffer].generation :=
      !tile_buffer[raster_buffer].generation;
    raster_claimed := true;
  end;
end;

function can_claim() : boolean;
begin
  return raster_claimed | tile_buffer[raster_buffer].state = BUFFER_FREE |
         !RULE_CLAIM_WAITS;
end;

-- ----------------------------------------------------------------------------
-- Reservation: raster quad takes a tag before the depth pipeline
-- ----------------------------------------------------------------------------

ruleset t : tag_t; c0 : boolean; c1 : boolean; forced_late : boolean do
  rule "reserve"
    quad[t].state = TAG_FREE & (c0 | c1) & pipe_length < PIPE_DEPTH &
    can_claim()
  ==>
  var b : buffer_t;
  begin
    claim();
    b := raster_buffer;
    quad[t].state := TAG_DEPTH;
    quad[t].buffer := b;
    quad[t].generation := tile_buffer[b].generation;
    quad[t].coverage[0] := c0;
    quad[t].coverage[1] := c1;
    quad[t].late := forced_late | (RULE_DEMOTE & tile_buffer[b].late_count > 0);
    tile_buffer[b].count := tile_buffer[b].count + 1;
    if quad[t].late then
      tile_buffer[b].late_count := tile_buffer[b].late_count + 1;
    end;
    for p : pixel_t do
      if quad[t].coverage[p] then
        tile_buffer[b].order[p].entry[tile_buffer[b].order[p].length].tag := t;
        tile_buffer[b].order[p].entry[tile_buffer[b].order[p].length].tested :=
          false;
        tile_buffer[b].order[p].length := tile_buffer[b].order[p].length + 1;
      end;
    end;
    pipe[pipe_length].is_end := false;
    pipe[pipe_length].tag := t;
    undefine pipe[pipe_length].buffer;
    pipe_length := pipe_length + 1;
  end;
end;

rule "end token"
  pipe_length < PIPE_DEPTH & can_claim()
==>
begin
  claim();
  tile_buffer[raster_buffer].state := BUFFER_CLOSING;
  pipe[pipe_length].is_end := true;
  undefine pipe[pipe_length].tag;
  pipe[pipe_length].buffer := raster_buffer;
  pipe_length := pipe_length + 1;
  raster_buffer := (raster_buffer + 1) % BUFFER_COUNT;
  raster_claimed := false;
end;

-- ----------------------------------------------------------------------------
-- Early test and registration, in order
-- ----------------------------------------------------------------------------

rule "end token registers"
  pipe_length > 0 & pipe[0].is_end
==>
var b : buffer_t;
begin
  b := pipe[0].buffer;
  assert tile_buffer[b].state = BUFFER_CLOSING "unexpected end token";
  tile_buffer[b].state := BUFFER_ENDED;
  pipe_pop();
end;

ruleset s0 : boolean; s1 : boolean do
  rule "register"
    pipe_length > 0 & !pipe[0].is_end
  ==>
  var t : tag_t;
      b : buffer_t;
      survive : mask_t;
      predecessor : tag_t;
  begin
    t := pipe[0].tag;
    b := quad[t].buffer;
    assert quad[t].state = TAG_DEPTH "registration of unreserved tag";
    assert tile_buffer[b].state != BUFFER_FREE "registration into free buffer";
    survive[0] := s0 & quad[t].coverage[0];
    survive[1] := s1 & quad[t].coverage[1];

    if quad[t].late then
      -- Late quads keep full coverage, so fire once per rule set
      if s0 | s1 then
        return;
      end;
    else
      -- Only one survive mask per outcome
      if (s0 & !quad[t].coverage[0]) | (s1 & !quad[t].coverage[1]) then
        return;
      end;
      for p : pixel_t do
        if quad[t].coverage[p] then
          depth_test(b, p, t);
          if !survive[p] then
            order_remove(b, p, order_position(b, p, t));
          end;
        end;
      end;
      quad[t].coverage := survive;
    end;
    pipe_pop();

    -- Early kill of every pixel releases the tag
    if mask_empty(quad[t].coverage) then
      tile_buffer[b].count := tile_buffer[b].count - 1;
      free_quad(t);
      return;
    end;

    -- Link behind the youngest live quad at each pixel
    for p : pixel_t do
      quad[t].wait[p] := false;
      clear_link(quad[t].successor[p]);
      if quad[t].coverage[p] then
        if tile_buffer[b].scoreboard[p].valid then
          predecessor := tile_buffer[b].scoreboard[p].tag;
          assert registered(predecessor) "scoreboard holds a dead quad";
          assert !quad[predecessor].successor[p].valid "second successor";
          quad[predecessor].successor[p].valid := true;
          quad[predecessor].successor[p].tag := t;
          quad[t].wait[p] := true;
        end;
        tile_buffer[b].scoreboard[p].valid := true;
        tile_buffer[b].scoreboard[p].tag := t;
      end;
    end;
    quad[t].state := TAG_SHADER;
  end;
end;

-- ----------------------------------------------------------------------------
-- Shader return, any order
-- ----------------------------------------------------------------------------

ruleset t : tag_t; d0 : boolean; d1 : boolean do
  rule "return"
    quad[t].state = TAG_SHADER &
    (quad[t].coverage[0] | !d0) & (quad[t].coverage[1] | !d1)
  ==>
  begin
    assert quad[t].state = TAG_SHADER "unexpected return";
    quad[t].state := TAG_RETURNED;
    quad[t].discard[0] := d0;
    quad[t].discard[1] := d1;
  end;
end;

-- ----------------------------------------------------------------------------
-- Pick: late test and blend
-- ----------------------------------------------------------------------------

ruleset t : tag_t do
  rule "pick"
    quad[t].state = TAG_RETURNED & mask_empty(quad[t].wait)
  ==>
  var b : buffer_t;
  begin
    b := quad[t].buffer;
    for p : pixel_t do
      if quad[t].coverage[p] then
        if quad[t].late then
          depth_test(b, p, t);
        end;
        blend(b, p, t);
      end;
    end;
    quad[t].state := TAG_BLEND;
  end;
end;

-- ----------------------------------------------------------------------------
-- Retirement and release
-- ----------------------------------------------------------------------------

ruleset t : tag_t do
  rule "retire"
    quad[t].state = TAG_BLEND
  ==>
  var b : buffer_t;
      successor : tag_t;
  begin
    assert quad[t].state = TAG_BLEND "unexpected retirement";
    b := quad[t].buffer;
    for p : pixel_t do
      if quad[t].coverage[p] then
        if quad[t].successor[p].valid then
          successor := quad[t].successor[p].tag;
          assert registered(successor) "successor is not live";
          assert quad[successor].wait[p] "wait bit already clear";
          quad[successor].wait[p] := false;
        else
          assert tile_buffer[b].scoreboard[p].valid &
                 tile_buffer[b].scoreboard[p].tag = t "scoreboard lost its tail";
          clear_link(tile_buffer[b].scoreboard[p]);
        end;
      end;
    end;
    assert tile_buffer[b].count > 0 "count underflow";
    tile_buffer[b].count := tile_buffer[b].count - 1;
    if quad[t].late then
      assert tile_buffer[b].late_count > 0 "late count underflow";
      tile_buffer[b].late_count := tile_buffer[b].late_count - 1;
    end;
    free_quad(t);
  end;
end;

-- ----------------------------------------------------------------------------
-- Resolve frees the buffer
-- ----------------------------------------------------------------------------

ruleset b : buffer_t do
  rule "resolve"
    tile_buffer[b].state = BUFFER_ENDED & tile_buffer[b].count = 0
  ==>
  begin
    for p : pixel_t do
      assert tile_buffer[b].order[p].length = 0 "quad lost before resolve";
      assert !tile_buffer[b].scoreboard[p].valid "scoreboard left set";
    end;
    tile_buffer[b].state := BUFFER_FREE;
  end;
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------

startstate
begin
  for t : tag_t do
    free_quad(t);
  end;
  for b : buffer_t do
    tile_buffer[b].state := BUFFER_FREE;
    tile_buffer[b].generation := false;
    tile_buffer[b].count := 0;
    tile_buffer[b].late_count := 0;
    for p : pixel_t do
      clear_link(tile_buffer[b].scoreboard[p]);
      tile_buffer[b].order[p].length := 0;
      undefine tile_buffer[b].order[p].entry;
    end;
  end;
  undefine pipe;
  pipe_length := 0;
  raster_buffer := 0;
  raster_claimed := false;
end;

-- ----------------------------------------------------------------------------
-- Invariants
-- ----------------------------------------------------------------------------

-- Every reserved tag sits in the depth pipeline exactly once
invariant "tag owned once"
  forall t : tag_t do
    (quad[t].state = TAG_DEPTH) =
    (exists i : pipe_idx_t do i < pipe_length & !pipe[i].is_end &
                               pipe[i].tag = t end) &
    forall i : pipe_idx_t do forall j : pipe_idx_t do
      (i < j & j < pipe_length & !pipe[i].is_end & !pipe[j].is_end) ->
      pipe[i].tag != pipe[j].tag
    end end
  end;

invariant "scoreboard holds the live tail"
  forall b : buffer_t do forall p : pixel_t do
    tile_buffer[b].scoreboard[p].valid ->
    (registered(tile_buffer[b].scoreboard[p].tag) &
     quad[tile_buffer[b].scoreboard[p].tag].buffer = b &
     quad[tile_buffer[b].scoreboard[p].tag].coverage[p] &
     !quad[tile_buffer[b].scoreboard[p].tag].successor[p].valid)
  end end;

invariant "wait bits only on live predecessors"
  forall s : tag_t do forall p : pixel_t do
    (registered(s) & quad[s].wait[p]) ->
    exists t : tag_t do
      registered(t) & quad[t].successor[p].valid &
      quad[t].successor[p].tag = s & quad[t].buffer = quad[s].buffer
    end
  end end;

invariant "successor links are live and waiting"
  forall t : tag_t do forall p : pixel_t do
    (registered(t) & quad[t].successor[p].valid) ->
    (registered(quad[t].successor[p].tag) &
     quad[quad[t].successor[p].tag].wait[p] &
     quad[quad[t].successor[p].tag].buffer = quad[t].buffer)
  end end;

invariant "counts match live quads"
  forall b : buffer_t do
    tile_buffer[b].count = live_count(b, false) &
    tile_buffer[b].late_count = live_count(b, true)
  end;

invariant "block counts belong to one tile"
  forall t : tag_t do
    live(t) ->
    (tile_buffer[quad[t].buffer].state != BUFFER_FREE &
     quad[t].generation = tile_buffer[quad[t].buffer].generation)
  end;

liveness "every quad retires"
  forall t : tag_t do quad[t].state = TAG_FREE end;
