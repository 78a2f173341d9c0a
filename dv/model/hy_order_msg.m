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
  RAM_COUNT    : 1;
  PIPE_DEPTH   : 4;

  -- Each rule is one decision of the protocol; a fault run turns one off.
  RULE_DEMOTE      : true;  -- early quads behind a late one in the block go late
  RULE_CLAIM_WAITS : true;  -- a tile's first quad waits for a free buffer
  RULE_RAM_CLAIM   : true;  -- and for the RAM owner's late quads to retire
  RULE_OWNER_PICK  : true;  -- only the RAM owner's quads are picked

type
  tag_t      : scalarset(TAG_COUNT);
  pixel_t    : 0..PIXEL_COUNT-1;
  buffer_t   : 0..BUFFER_COUNT-1;
  ram_t      : 0..RAM_COUNT-1;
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
    buffer : buffer_t;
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
    written    : mask_t;  -- ghost: a blend wrote the pixel since the claim
  end;

  -- Buffers b, b + RAM_COUNT, ... keep their samples and scoreboard in RAM
  -- buffer b mod RAM_COUNT, and take turns in it.
  ram_rec_t : record
    owner      : buffer_t;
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
  ram            : array [ram_t] of ram_rec_t;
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

function ram_of(b : buffer_t) : ram_t;
begin
  return b % RAM_COUNT;
end;

function owns(b : buffer_t) : boolean;
begin
  return ram[ram_of(b)].owner = b;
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
  position := ram[ram_of(b)].order[p].length;
  for i : slot_t do
    if i < ram[ram_of(b)].order[p].length &
       ram[ram_of(b)].order[p].entry[i].tag = t then
      position := i;
    end;
  end;
  return position;
end;

procedure order_remove(b : buffer_t; p : pixel_t; position : count_t);
var length : count_t;
begin
  length := ram[ram_of(b)].order[p].length;
  for i : slot_t do
    if i >= position & i + 1 < length then
      ram[ram_of(b)].order[p].entry[i] := ram[ram_of(b)].order[p].entry[i + 1];
    end;
  end;
  undefine ram[ram_of(b)].order[p].entry[length - 1];
  ram[ram_of(b)].order[p].length := length - 1;
end;

-- A depth test at a pixel must follow every older quad's test there.
procedure depth_test(b : buffer_t; p : pixel_t; t : tag_t);
var position : count_t;
begin
  position := order_position(b, p, t);
  assert position < ram[ram_of(b)].order[p].length "depth test of unknown quad";
  assert !ram[ram_of(b)].order[p].entry[position].tested "second depth test";
  for i : slot_t do
    if i < position then
      assert ram[ram_of(b)].order[p].entry[i].tested "depth test out of order";
    end;
  end;
  ram[ram_of(b)].order[p].entry[position].tested := true;
end;

-- A blend (or its skip) at a pixel must be the oldest one left there.
procedure blend(b : buffer_t; p : pixel_t; t : tag_t);
begin
  assert ram[ram_of(b)].order[p].length > 0 "blend of unknown quad";
  assert ram[ram_of(b)].order[p].entry[0].tag = t "blend out of order";
  assert ram[ram_of(b)].order[p].entry[0].tested "blend before depth test";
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
    for p : pixel_t do
      tile_buffer[raster_buffer].written[p] := false;
    end;
    tile_buffer[raster_buffer].state := BUFFER_OPEN;
    tile_buffer[raster_buffer].generation :=
      !tile_buffer[raster_buffer].generation;
    raster_claimed := true;
  end;
end;

-- A buffer whose RAM buffer still has an older owner may be claimed once
-- the owner has no late quad left
function can_claim() : boolean;
var owner : buffer_t;
begin
  owner := ram[ram_of(raster_buffer)].owner;
  return raster_claimed | !RULE_CLAIM_WAITS |
         (tile_buffer[raster_buffer].state = BUFFER_FREE &
          (owner = raster_buffer | tile_buffer[owner].late_count = 0 | !RULE_RAM_CLAIM));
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
        ram[ram_of(b)].order[p].entry[ram[ram_of(b)].order[p].length].tag := t;
        ram[ram_of(b)].order[p].entry[ram[ram_of(b)].order[p].length].buffer := b;
        ram[ram_of(b)].order[p].entry[ram[ram_of(b)].order[p].length].tested :=
          false;
        ram[ram_of(b)].order[p].length := ram[ram_of(b)].order[p].length + 1;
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
        if ram[ram_of(b)].scoreboard[p].valid then
          predecessor := ram[ram_of(b)].scoreboard[p].tag;
          assert registered(predecessor) "scoreboard holds a dead quad";
          assert !quad[predecessor].successor[p].valid "second successor";
          quad[predecessor].successor[p].valid := true;
          quad[predecessor].successor[p].tag := t;
          quad[t].wait[p] := true;
        end;
        ram[ram_of(b)].scoreboard[p].valid := true;
        ram[ram_of(b)].scoreboard[p].tag := t;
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
    quad[t].state = TAG_RETURNED & mask_empty(quad[t].wait) &
    (owns(quad[t].buffer) | !RULE_OWNER_PICK)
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
        tile_buffer[b].written[p] := true;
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
          assert ram[ram_of(b)].scoreboard[p].valid &
                 ram[ram_of(b)].scoreboard[p].tag = t "scoreboard lost its tail";
          clear_link(ram[ram_of(b)].scoreboard[p]);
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
-- Resolve frees the buffer, in turn on its RAM buffer
-- ----------------------------------------------------------------------------

-- The resolve reads every pixel of the RAM buffer, so no other buffer on it
-- may have blended since its own claim.
ruleset b : buffer_t do
  rule "resolve"
    tile_buffer[b].state = BUFFER_ENDED & tile_buffer[b].count = 0 & owns(b)
  ==>
  begin
    for p : pixel_t do
      for i : slot_t do
        if i < ram[ram_of(b)].order[p].length then
          assert ram[ram_of(b)].order[p].entry[i].buffer != b "quad lost before resolve";
        end;
      end;
      assert !(ram[ram_of(b)].scoreboard[p].valid &
               quad[ram[ram_of(b)].scoreboard[p].tag].buffer = b) "scoreboard left set";
      for other : buffer_t do
        if other != b & ram_of(other) = ram_of(b) then
          assert !tile_buffer[other].written[p] "RAM buffer written before the owner's resolve";
        end;
      end;
      tile_buffer[b].written[p] := false;
    end;
    tile_buffer[b].state := BUFFER_FREE;
    ram[ram_of(b)].owner := (b + RAM_COUNT) % BUFFER_COUNT;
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
      tile_buffer[b].written[p] := false;
    end;
  end;
  for r : ram_t do
    ram[r].owner := r;
    for p : pixel_t do
      clear_link(ram[r].scoreboard[p]);
      ram[r].order[p].length := 0;
      undefine ram[r].order[p].entry;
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
  forall r : ram_t do forall p : pixel_t do
    ram[r].scoreboard[p].valid ->
    (registered(ram[r].scoreboard[p].tag) &
     ram_of(quad[ram[r].scoreboard[p].tag].buffer) = r &
     quad[ram[r].scoreboard[p].tag].coverage[p] &
     !quad[ram[r].scoreboard[p].tag].successor[p].valid)
  end end;

invariant "wait bits only on live predecessors"
  forall s : tag_t do forall p : pixel_t do
    (registered(s) & quad[s].wait[p]) ->
    exists t : tag_t do
      registered(t) & quad[t].successor[p].valid &
      quad[t].successor[p].tag = s & ram_of(quad[t].buffer) = ram_of(quad[s].buffer)
    end
  end end;

invariant "successor links are live and waiting"
  forall t : tag_t do forall p : pixel_t do
    (registered(t) & quad[t].successor[p].valid) ->
    (registered(quad[t].successor[p].tag) &
     quad[quad[t].successor[p].tag].wait[p] &
     ram_of(quad[quad[t].successor[p].tag].buffer) = ram_of(quad[t].buffer))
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
