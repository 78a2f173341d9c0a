-- ============================================================================
-- hy_order_pipe.m  Quad ordering pipeline, cycle level
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and design rules
-- ----------------------------------------------------------------------------

const
  TAG_COUNT    : 3;
  LANE_COUNT   : 2;
  PIXEL_COUNT  : 2;
  BUFFER_COUNT : 2;
  DEPTH_FIFO   : 1;

  -- Each rule is one decision of the pipeline; a fault run turns one off.
  RULE_FORWARD_TAG     : true;  -- REG1 takes the tag written one cycle earlier
  RULE_VALID_AT_REG1   : true;  -- scoreboard valid flops are read in REG1
  RULE_RETIRE_COMPARE  : true;  -- a predecessor retiring now is not linked
  RULE_SET_BEATS_CLEAR : true;  -- registration's valid set wins a clear

type
  tag_t      : 0..TAG_COUNT-1;
  lane_t     : 0..LANE_COUNT-1;
  pixel_t    : 0..PIXEL_COUNT-1;
  buffer_t   : 0..BUFFER_COUNT-1;
  count_t    : 0..TAG_COUNT;
  slot_t     : 0..TAG_COUNT-1;
  fifo_len_t : 0..DEPTH_FIFO;
  fifo_idx_t : 0..DEPTH_FIFO-1;
  mask_t     : array [pixel_t] of boolean;

  -- Where a tag is (ghost, the RTL keeps this in its own tables)
  location_t : enum {
    LOC_FREE,      -- free bitmap
    LOC_PREFETCH,  -- next tag register of its lane
    LOC_DEPTH,     -- depth pipeline
    LOC_REG0,      -- registration, scoreboard read
    LOC_REG1,      -- registration, link and write
    LOC_SHADER,    -- request at the shader
    LOC_RETURNED,  -- payload written
    LOC_BLEND,     -- picked, late test and blend
    LOC_RETIRE     -- retirement input register
  };

  buffer_state_t : enum {
    BUFFER_FREE,
    BUFFER_OPEN,
    BUFFER_CLOSING,
    BUFFER_ENDED
  };

  link_t : record
    valid : boolean;
    tag   : tag_t;
  end;

  quad_t : record
    location   : location_t;
    buffer     : buffer_t;
    coverage   : mask_t;
    wait       : mask_t;
    successor  : array [pixel_t] of link_t;
  end;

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
    count      : count_t;
    order      : array [pixel_t] of order_queue_t;
  end;

  stage_t : record
    valid  : boolean;
    is_end : boolean;
    tag    : tag_t;
    buffer : buffer_t;
  end;

  -- REG1 also holds the scoreboard read data
  reg1_t : record
    stage      : stage_t;
    read_tag   : array [pixel_t] of tag_t;
    read_valid : mask_t;
  end;

  forward_t : record
    valid  : boolean;
    buffer : buffer_t;
    tag    : tag_t;
    write  : mask_t;
  end;

  offer_t : 0..1 + LANE_COUNT * 3;

var
  quad             : array [tag_t] of quad_t;
  tile_buffer      : array [buffer_t] of buffer_rec_t;

  -- Free lists
  free             : array [tag_t] of boolean;
  prefetch         : array [lane_t] of link_t;

  -- Input registers
  retire_in        : array [lane_t] of link_t;

  -- Depth pipeline (outside this unit)
  depth_fifo       : array [fifo_idx_t] of stage_t;
  depth_length     : fifo_len_t;

  -- Registration
  reg0             : stage_t;
  reg1             : reg1_t;
  forward          : forward_t;
  scoreboard_tag   : array [buffer_t] of array [pixel_t] of tag_t;
  scoreboard_valid : array [buffer_t] of array [pixel_t] of boolean;

  -- Picker
  pointer          : array [lane_t] of 0..1;
  first_lane       : lane_t;

  -- Tile sequence
  raster_buffer    : buffer_t;
  raster_claimed   : boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function lane_of(t : tag_t) : lane_t;
begin
  return t % LANE_COUNT;
end;

-- Offer 0 is idle, 1 an end token, and 2 onwards a quad (lane, mask)
function offer_lane(offer : offer_t) : lane_t;
begin
  return (offer - 2) / 3;
end;

function offer_covers(offer : offer_t; p : pixel_t) : boolean;
begin
  return (offer - 2) % 3 != 1 - p;
end;

function mask_empty(m : mask_t) : boolean;
begin
  return forall p : pixel_t do !m[p] end;
end;

function live(t : tag_t) : boolean;
begin
  return quad[t].location != LOC_FREE & quad[t].location != LOC_PREFETCH;
end;

function registered(t : tag_t) : boolean;
begin
  return quad[t].location = LOC_SHADER | quad[t].location = LOC_RETURNED |
         quad[t].location = LOC_BLEND | quad[t].location = LOC_RETIRE;
end;

function ready(t : tag_t) : boolean;
begin
  return quad[t].location = LOC_RETURNED & mask_empty(quad[t].wait);
end;

function live_count(b : buffer_t) : count_t;
var n : count_t;
begin
  n := 0;
  for t : tag_t do
    if live(t) & quad[t].buffer = b then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Reservation takes the raster offer this clock
function reservation_accepts(offer : offer_t; deliver_now : boolean) : boolean;
begin
  return (depth_length < DEPTH_FIFO | deliver_now) &
         (raster_claimed | tile_buffer[raster_buffer].state = BUFFER_FREE) &
         (offer = 1 | prefetch[offer_lane(offer)].valid);
end;

procedure release(t : tag_t);
begin
  quad[t].location := LOC_FREE;
  undefine quad[t].buffer;
  undefine quad[t].coverage;
  undefine quad[t].wait;
  undefine quad[t].successor;
  free[t] := true;
end;

procedure clear_stage(var s : stage_t);
begin
  s.valid := false;
  undefine s.is_end;
  undefine s.tag;
  undefine s.buffer;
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

procedure blend(b : buffer_t; p : pixel_t; t : tag_t);
begin
  assert tile_buffer[b].order[p].length > 0 "blend of unknown quad";
  assert tile_buffer[b].order[p].entry[0].tag = t "blend out of order";
  assert tile_buffer[b].order[p].entry[0].tested "blend before depth test";
  order_remove(b, p, 0);
end;

-- ----------------------------------------------------------------------------
-- Inputs: each sets an input register that the next clock consumes
-- ----------------------------------------------------------------------------

ruleset t : tag_t do
  rule "shader returns"
    quad[t].location = LOC_SHADER
  ==>
  begin
    quad[t].location := LOC_RETURNED;
  end;

  rule "blend retires"
    quad[t].location = LOC_BLEND & !retire_in[lane_of(t)].valid
  ==>
  begin
    quad[t].location := LOC_RETIRE;
    retire_in[lane_of(t)].valid := true;
    retire_in[lane_of(t)].tag := t;
  end;
end;

-- ----------------------------------------------------------------------------
-- One clock
-- ----------------------------------------------------------------------------

-- Deliver 0 is idle, 1 kills every pixel, 2 keeps the coverage. A raster
-- offer that reservation would stall is left out, as it changes no state.
ruleset offer : offer_t; deliver : 0..2 do
  rule "clock"
    (offer = 0 | reservation_accepts(offer, deliver != 0)) &
    (deliver = 0 |
     (depth_length > 0 &
      (depth_fifo[0].is_end -> deliver = 2)))
  ==>
  var
    pick            : array [lane_t] of link_t;
    lane            : lane_t;
    candidate       : 0..2 * LANE_COUNT - 1;
    next_reg1       : reg1_t;
    next_forward    : forward_t;
    reg1_write      : mask_t;
    t               : tag_t;
    b               : buffer_t;
    predecessor     : tag_t;
    linked          : boolean;
    successor       : tag_t;
    count_now       : array [buffer_t] of count_t;
    state_now       : array [buffer_t] of buffer_state_t;
    successor_now   : array [tag_t] of array [pixel_t] of link_t;
    refill          : array [lane_t] of link_t;
    survive         : mask_t;
    r               : tag_t;
  begin
    -- Snapshot of flops read after they are written below
    for i : buffer_t do
      count_now[i] := tile_buffer[i].count;
      state_now[i] := tile_buffer[i].state;
    end;
    for u : tag_t do
      successor_now[u] := quad[u].successor;
    end;

    -- Pick: one quad bank in this model, so one pick per cycle
    for l : lane_t do
      pick[l].valid := false;
      undefine pick[l].tag;
    end;
    for k : lane_t do
      lane := (first_lane + k) % LANE_COUNT;
      if !pick[0].valid & !pick[1].valid then
        for j : 0..1 do
          candidate := ((pointer[lane] + j) % 2) * LANE_COUNT + lane;
          if !pick[lane].valid & candidate < TAG_COUNT then
            if ready(candidate) then
              pick[lane].valid := true;
              pick[lane].tag := candidate;
            end;
          end;
        end;
      end;
    end;
    for l : lane_t do
      if pick[l].valid then
        t := pick[l].tag;
        b := quad[t].buffer;
        for p : pixel_t do
          if quad[t].coverage[p] then
            blend(b, p, t);
          end;
        end;
        quad[t].location := LOC_BLEND;
        pointer[l] := (t / LANE_COUNT + 1) % 2;
        first_lane := (l + 1) % LANE_COUNT;
      end;
    end;

    -- REG0 scoreboard read; the RAM returns data from before this edge
    next_reg1.stage := reg0;
    undefine next_reg1.read_tag;
    undefine next_reg1.read_valid;
    if reg0.valid & !reg0.is_end then
      for p : pixel_t do
        next_reg1.read_valid[p] := scoreboard_valid[reg0.buffer][p];
        if scoreboard_valid[reg0.buffer][p] then
          next_reg1.read_tag[p] := scoreboard_tag[reg0.buffer][p];
        end;
      end;
    end;

    -- Free-list refill candidates, from the bitmap before releases
    for l : lane_t do
      refill[l].valid := false;
      undefine refill[l].tag;
      for j : 0..1 do
        candidate := (1 - j) * LANE_COUNT + l;
        if candidate < TAG_COUNT then
          if free[candidate] then
            refill[l].valid := true;
            refill[l].tag := candidate;
          end;
        end;
      end;
    end;

    -- REG1: link, write, release killed quads
    next_forward.valid := false;
    undefine next_forward.buffer;
    undefine next_forward.tag;
    for p : pixel_t do
      reg1_write[p] := false;
    end;
    if reg1.stage.valid & reg1.stage.is_end then
      b := reg1.stage.buffer;
      assert tile_buffer[b].state = BUFFER_CLOSING "unexpected end token";
      tile_buffer[b].state := BUFFER_ENDED;
    elsif reg1.stage.valid then
      t := reg1.stage.tag;
      b := reg1.stage.buffer;
      assert quad[t].location = LOC_REG1 "registration of unreserved tag";
      if mask_empty(quad[t].coverage) then
        tile_buffer[b].count := tile_buffer[b].count - 1;
        release(t);
      else
        for p : pixel_t do
          quad[t].wait[p] := false;
          quad[t].successor[p].valid := false;
          undefine quad[t].successor[p].tag;
        end;
        for p : pixel_t do
          if quad[t].coverage[p] then
            -- Predecessor tag and valid
            if RULE_FORWARD_TAG & forward.valid & forward.buffer = b &
               forward.write[p] then
              predecessor := forward.tag;
              linked := true;
            else
              if RULE_VALID_AT_REG1 then
                linked := scoreboard_valid[b][p];
              else
                linked := reg1.read_valid[p];
              end;
              if linked then
                if isundefined(reg1.read_tag[p]) then
                  -- The flop was set after the RAM read: a stale tag
                  error "scoreboard tag read before its write";
                else
                  predecessor := reg1.read_tag[p];
                end;
              end;
            end;
            if RULE_VALID_AT_REG1 & !scoreboard_valid[b][p] then
              linked := false;
            end;
            if linked & RULE_RETIRE_COMPARE then
              for l : lane_t do
                if retire_in[l].valid & retire_in[l].tag = predecessor then
                  linked := false;
                end;
              end;
            end;

            if linked then
              assert registered(predecessor) "link to a retired quad";
              assert quad[predecessor].buffer = b &
                     quad[predecessor].coverage[p] "link to a foreign quad";
              assert !quad[predecessor].successor[p].valid "second successor";
              quad[predecessor].successor[p].valid := true;
              quad[predecessor].successor[p].tag := t;
              quad[t].wait[p] := true;
            end;
            scoreboard_tag[b][p] := t;
            scoreboard_valid[b][p] := true;
            reg1_write[p] := true;
          end;
        end;
        next_forward.valid := true;
        next_forward.buffer := b;
        next_forward.tag := t;
        quad[t].location := LOC_SHADER;
      end;
    end;
    next_forward.write := reg1_write;

    -- Retirement
    for l : lane_t do
      if retire_in[l].valid then
        r := retire_in[l].tag;
        assert quad[r].location = LOC_RETIRE "unexpected retirement";
        b := quad[r].buffer;
        for p : pixel_t do
          if quad[r].coverage[p] then
            if successor_now[r][p].valid then
              successor := successor_now[r][p].tag;
              assert registered(successor) "successor is not live";
              assert quad[successor].wait[p] "wait bit already clear";
              quad[successor].wait[p] := false;
            elsif !(RULE_SET_BEATS_CLEAR & reg1_write[p] &
                    reg1.stage.buffer = b) then
              scoreboard_valid[b][p] := false;
              undefine scoreboard_tag[b][p];
            end;
          end;
        end;
        assert tile_buffer[b].count > 0 "count underflow";
        tile_buffer[b].count := tile_buffer[b].count - 1;
        release(r);
        retire_in[l].valid := false;
        undefine retire_in[l].tag;
      end;
    end;

    -- Advance REG0 to REG1
    reg1 := next_reg1;
    if reg1.stage.valid & !reg1.stage.is_end then
      quad[reg1.stage.tag].location := LOC_REG1;
    end;
    forward := next_forward;
    if !forward.valid then
      undefine forward.write;
    end;

    -- Depth pipeline delivers to REG0 with its early result
    clear_stage(reg0);
    if deliver != 0 then
      reg0 := depth_fifo[0];
      if !reg0.is_end then
        t := reg0.tag;
        b := reg0.buffer;
        for p : pixel_t do
          survive[p] := deliver = 2 & quad[t].coverage[p];
          if quad[t].coverage[p] then
            depth_test(b, p, t);
            if !survive[p] then
              order_remove(b, p, order_position(b, p, t));
            end;
          end;
        end;
        quad[t].coverage := survive;
        quad[t].location := LOC_REG0;
      end;
      for i : fifo_idx_t do
        if i + 1 < depth_length then
          depth_fifo[i] := depth_fifo[i + 1];
        end;
      end;
      clear_stage(depth_fifo[depth_length - 1]);
      depth_length := depth_length - 1;
    end;

    -- Reservation, claim and mode choice
    if offer != 0 then
      b := raster_buffer;
      if !raster_claimed then
        tile_buffer[b].state := BUFFER_OPEN;
        raster_claimed := true;
      end;
      depth_fifo[depth_length].valid := true;
      depth_fifo[depth_length].buffer := b;
      if offer = 1 then
        tile_buffer[b].state := BUFFER_CLOSING;
        depth_fifo[depth_length].is_end := true;
        undefine depth_fifo[depth_length].tag;
        raster_buffer := (raster_buffer + 1) % BUFFER_COUNT;
        raster_claimed := false;
      else
        lane := offer_lane(offer);
        t := prefetch[lane].tag;
        assert quad[t].location = LOC_PREFETCH "reservation of a foreign tag";
        prefetch[lane].valid := false;
        undefine prefetch[lane].tag;
        quad[t].location := LOC_DEPTH;
        quad[t].buffer := b;
        tile_buffer[b].count := tile_buffer[b].count + 1;
        for p : pixel_t do
          quad[t].coverage[p] := offer_covers(offer, p);
          if quad[t].coverage[p] then
            tile_buffer[b].order[p].entry[tile_buffer[b].order[p].length].tag := t;
            tile_buffer[b].order[p].entry[tile_buffer[b].order[p].length].tested :=
              false;
            tile_buffer[b].order[p].length := tile_buffer[b].order[p].length + 1;
          end;
        end;
        depth_fifo[depth_length].is_end := false;
        depth_fifo[depth_length].tag := t;
      end;
      depth_length := depth_length + 1;
    end;

    -- Free-list refill into empty next-tag registers
    for l : lane_t do
      if !prefetch[l].valid & refill[l].valid then
        prefetch[l] := refill[l];
        assert free[refill[l].tag] "refill of an owned tag";
        free[refill[l].tag] := false;
        quad[refill[l].tag].location := LOC_PREFETCH;
      end;
    end;

    -- Buffer free once the end token passed and the count drained
    for i : buffer_t do
      if state_now[i] = BUFFER_ENDED & count_now[i] = 0 then
        for p : pixel_t do
          assert tile_buffer[i].order[p].length = 0 "quad lost before resolve";
          assert !scoreboard_valid[i][p] "scoreboard left set";
        end;
        tile_buffer[i].state := BUFFER_FREE;
      end;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------

startstate
begin
  for t : tag_t do
    release(t);
  end;
  for l : lane_t do
    prefetch[l].valid := false;
    undefine prefetch[l].tag;
    retire_in[l].valid := false;
    undefine retire_in[l].tag;
    pointer[l] := 0;
  end;

  for b : buffer_t do
    tile_buffer[b].state := BUFFER_FREE;
    tile_buffer[b].count := 0;
    for p : pixel_t do
      tile_buffer[b].order[p].length := 0;
      undefine tile_buffer[b].order[p].entry;
      scoreboard_valid[b][p] := false;
      undefine scoreboard_tag[b][p];
    end;
  end;
  for i : fifo_idx_t do
    clear_stage(depth_fifo[i]);
  end;
  depth_length := 0;
  clear_stage(reg0);
  clear_stage(reg1.stage);
  undefine reg1.read_tag;
  undefine reg1.read_valid;
  forward.valid := false;
  undefine forward.buffer;
  undefine forward.tag;
  undefine forward.write;
  first_lane := 0;
  raster_buffer := 0;
  raster_claimed := false;
end;

-- ----------------------------------------------------------------------------
-- Invariants
-- ----------------------------------------------------------------------------

invariant "tag owned once"
  forall t : tag_t do
    (free[t] = (quad[t].location = LOC_FREE)) &
    ((quad[t].location = LOC_PREFETCH) =
     (prefetch[lane_of(t)].valid & prefetch[lane_of(t)].tag = t)) &
    ((quad[t].location = LOC_DEPTH) =
     (exists i : fifo_idx_t do
        i < depth_length & !depth_fifo[i].is_end & depth_fifo[i].tag = t end)) &
    ((quad[t].location = LOC_REG0) =
     (reg0.valid & !reg0.is_end & reg0.tag = t)) &
    ((quad[t].location = LOC_REG1) =
     (reg1.stage.valid & !reg1.stage.is_end & reg1.stage.tag = t))
  end;

invariant "scoreboard holds the live tail"
  forall b : buffer_t do forall p : pixel_t do
    scoreboard_valid[b][p] ->
    (registered(scoreboard_tag[b][p]) &
     quad[scoreboard_tag[b][p]].buffer = b &
     quad[scoreboard_tag[b][p]].coverage[p] &
     !quad[scoreboard_tag[b][p]].successor[p].valid)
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
     quad[quad[t].successor[p].tag].wait[p])
  end end;

invariant "counts match live quads"
  forall b : buffer_t do
    tile_buffer[b].count = live_count(b)
  end;

invariant "block counts belong to one tile"
  forall t : tag_t do
    live(t) ->
    tile_buffer[quad[t].buffer].state != BUFFER_FREE
  end;

liveness "every quad retires"
  forall t : tag_t do !live(t) end;
