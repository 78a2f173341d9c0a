// ============================================================================
// hy_quad_order_reserve.sv : buffer claim, tag reservation, mode choice
// ============================================================================

module hy_quad_order_reserve
  import hy_pkg::*;
#(
    parameter  int TAG_COUNT = TAGS,
    localparam int TAG_BITS  = $clog2(TAG_COUNT),
    localparam int LANE_TAGS = TAG_COUNT / LANES,
    localparam int INDEX_W   = $clog2(LANE_TAGS),
    localparam int RELEASES  = 2 * LANES
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input hy_late_fields_t [STATES-1:0] i_state_late,

    // Rasterizer
    input  logic     [LANES-1:0] i_quad_valid,
    output logic                 o_quad_ready,
    input  hy_quad_t [LANES-1:0] i_quad,

    // Depth pipeline
    output logic      [LANES-1:0] o_tquad_valid,
    input  logic                  i_tquad_ready,
    output hy_tquad_t [LANES-1:0] o_tquad,

    // Tile buffers
    output logic                            o_tile_start_valid,
    output hy_tile_info_t                   o_tile_start,
    input  logic                            i_reload_done,
    input  logic                            i_buf_free_valid,
    input  logic            [    BUF_W-1:0] i_buf_free_id,
    input  hy_block_flags_t                 i_late_busy,
    output logic            [TILE_BUFS-1:0] o_ram_owned,

    // Released tags
    input logic [RELEASES-1:0]               i_release_valid,
    input logic [RELEASES-1:0][TAG_BITS-1:0] i_release_tag,

    // Count events
    output logic [LANES-1:0]                  o_count_valid,
    output logic [LANES-1:0][      BUF_W-1:0] o_count_buf,
    output logic [LANES-1:0][BLOCK_IDX_W-1:0] o_count_block,
    output logic [LANES-1:0]                  o_count_late
);

  // ==========================================================================
  // Free lists
  // ==========================================================================

  // One bitmap per lane. The lowest free tag is moved into a next-tag
  // register ahead of use, so reservation never waits on the search.
  logic [LANES-1:0][LANE_TAGS-1:0] free_r;
  logic [LANES-1:0]                next_valid_r;
  logic [LANES-1:0][  INDEX_W-1:0] next_index_r;
  logic [LANES-1:0]                take;

  // Helpers take whole fields and read part of them
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TAG_BITS-1:0] make_tag(int lane, logic [INDEX_W-1:0] index);
    if (LANES > 1) begin
      return TAG_BITS'({index, LANE_W'(lane)});
    end
    return TAG_BITS'(index);
  endfunction

  function automatic int tag_lane(logic [TAG_BITS-1:0] tag);
    if (LANES > 1) begin
      return int'(tag[LANE_W-1:0]);
    end
    return 0;
  endfunction

  function automatic logic [INDEX_W-1:0] tag_index(logic [TAG_BITS-1:0] tag);
    if (LANES > 1) begin
      return INDEX_W'(tag >> LANE_W);
    end
    return INDEX_W'(tag);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [LANES-1:0]                refill;
  logic [LANES-1:0][  INDEX_W-1:0] refill_index;
  logic [LANES-1:0][LANE_TAGS-1:0] free_nxt;

  always_comb begin
    free_nxt = free_r;
    for (int l = 0; l < LANES; l++) begin
      logic [LANE_TAGS-1:0] lowest;
      lowest          = free_r[l] & (~free_r[l] + 1'b1);
      refill[l]       = (!next_valid_r[l] || take[l]) && (free_r[l] != '0);
      refill_index[l] = '0;
      for (int i = 0; i < LANE_TAGS; i++) begin
        if (lowest[i]) begin
          refill_index[l] = INDEX_W'(i);
        end
      end
      if (refill[l]) begin
        free_nxt[l][refill_index[l]] = 1'b0;
      end
    end
    for (int r = 0; r < RELEASES; r++) begin
      if (i_release_valid[r]) begin
        free_nxt[tag_lane(i_release_tag[r])][tag_index(i_release_tag[r])] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r       <= '1;
      next_valid_r <= '0;
    end else begin
      free_r <= free_nxt;
      for (int l = 0; l < LANES; l++) begin
        if (refill[l]) begin
          next_valid_r[l] <= 1'b1;
        end else if (take[l]) begin
          next_valid_r[l] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (refill[l]) begin
        next_index_r[l] <= refill_index[l];
      end
    end
  end

  // ==========================================================================
  // RAM buffer turns
  // ==========================================================================

  // Buffers b, b + TILE_RAMS and so on share one RAM buffer and are claimed
  // and released in that order. The owner of a RAM buffer is its oldest
  // buffer not yet released, and only the owner's quads may blend or run a
  // late test.
  localparam int TURNS = TILE_BUFS / TILE_RAMS;
  localparam int TURN_W = (TURNS > 1) ? $clog2(TURNS) : 1;
  localparam int RAM_W = (TILE_RAMS > 1) ? $clog2(TILE_RAMS) : 1;

  logic [TILE_RAMS-1:0][TURN_W-1:0] owner_r;
  logic [TILE_BUFS-1:0]             ram_owned;
  logic [TILE_BUFS-1:0]             buf_busy_r;

  function automatic logic [RAM_W-1:0] ram_of(int buf_id);
    return RAM_W'(ram_buffer(buf_id, TILE_RAMS));
  endfunction

  function automatic logic [TURN_W-1:0] turn_of(int buf_id);
    return TURN_W'(buf_id >> $clog2(TILE_RAMS));
  endfunction

  always_comb begin
    for (int b = 0; b < TILE_BUFS; b++) begin
      ram_owned[b] = (TURNS == 1) || (owner_r[ram_of(b)] == turn_of(b));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owner_r <= '0;
    end else if (TURNS > 1) begin
      for (int b = 0; b < TILE_BUFS; b++) begin
        if (i_buf_free_valid && (i_buf_free_id == BUF_W'(b))) begin
          owner_r[ram_of(b)] <= (turn_of(b) == TURN_W'(TURNS - 1)) ? '0 : turn_of(b) + 1'b1;
        end
      end
    end
  end

  assign o_ram_owned = ram_owned;

  // A buffer may be claimed while the previous buffer on its RAM buffer still
  // owns it, once that buffer is done with depth and stencil: its end has
  // passed, none of its late quads is in flight, and no store or spill reads
  // it. A reload writes color too, so a reloading tile waits for the owner.
  // Both terms are registered to keep the late counts off the claim path.
  hy_tile_op_t [TILE_BUFS-1:0] claim_op_r;
  logic        [TILE_BUFS-1:0] late_idle_r;
  logic        [TILE_BUFS-1:0] ds_done;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < TILE_BUFS; b++) begin
      late_idle_r[b] <= (i_late_busy[b] == '0);
    end
  end

  // A buffer released in the claim clock still shows its old tile's turn, so
  // its new tile counts as owner only once that release has taken effect.
  logic [TILE_BUFS-1:0] claim_owned;

  always_comb begin
    for (int b = 0; b < TILE_BUFS; b++) begin
      logic [BUF_W-1:0] previous;
      previous = BUF_W'(b + TILE_BUFS - TILE_RAMS);
      claim_owned[b] = (TURNS == 1) || (ram_owned[b] && !buf_busy_r[b]);
      ds_done[b] = claim_owned[b] || (late_idle_r[previous] && !claim_op_r[previous].spill &&
                                      !claim_op_r[previous].store_ds);
    end
  end

  // ==========================================================================
  // Buffer claim
  // ==========================================================================

  logic [TILE_BUFS-1:0] buf_free;
  logic                 claimed_r;
  logic                 reload_wait_r;
  logic                 beat;
  logic                 beat_end;
  logic                 beat_last;
  logic [    BUF_W-1:0] beat_buf;
  logic                 claim;
  logic                 owned;
  logic                 accept;

  // A buffer is free again in the clock of its release, and a tile's first
  // beat goes in the clock of its claim unless the tile waits for a reload.
  // The start pulse follows one clock later and still sets the clear flags
  // before that beat's early test reads them.
  always_comb begin
    for (int b = 0; b < TILE_BUFS; b++) begin
      buf_free[b] = !buf_busy_r[b] || (i_buf_free_valid && (i_buf_free_id == BUF_W'(b)));
    end
  end

  assign beat = i_quad_valid[0];
  assign beat_end = i_quad[0].kind_end;
  assign beat_last = i_quad[0].tile_last;
  assign beat_buf = i_quad[0].info.buf_id;
  assign claim = beat && i_quad[0].tile_first && !claimed_r && buf_free[beat_buf] &&
      (i_quad[0].info.op.reload ? claim_owned[beat_buf] : ds_done[beat_buf]);
  assign owned = claimed_r || (claim && !i_quad[0].info.op.reload);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf_busy_r         <= '0;
      claimed_r          <= 1'b0;
      reload_wait_r      <= 1'b0;
      o_tile_start_valid <= 1'b0;
    end else begin
      o_tile_start_valid <= claim;
      if (accept && beat_last) begin
        claimed_r <= 1'b0;
      end else if (claim) begin
        claimed_r <= 1'b1;
      end
      if (claim) begin
        reload_wait_r <= i_quad[0].info.op.reload;
      end else if (i_reload_done) begin
        reload_wait_r <= 1'b0;
      end
      for (int b = 0; b < TILE_BUFS; b++) begin
        if (claim && (beat_buf == BUF_W'(b))) begin
          buf_busy_r[b] <= 1'b1;
        end else if (i_buf_free_valid && (i_buf_free_id == BUF_W'(b))) begin
          buf_busy_r[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (claim) begin
      o_tile_start <= i_quad[0].info;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_op_r <= '0;
    end else if (claim) begin
      claim_op_r[beat_buf] <= i_quad[0].info.op;
    end
  end

  // ==========================================================================
  // Tag choice
  // ==========================================================================

  // A pair takes one tag of each lane. A lone quad alternates between lanes
  // so that neither shader lane runs dry while the other idles.
  logic                           pair;
  logic                           alone;
  logic                           alternate_r;
  logic                           lone_lane;
  logic                           tags_ok;
  logic [LANES-1:0][TAG_BITS-1:0] pos_tag;
  logic                           out_free;

  assign pair  = (LANES > 1) && beat && !beat_end && i_quad_valid[LANES-1];
  assign alone = beat && !beat_end && !pair;

  always_comb begin
    lone_lane = 1'b0;
    if (LANES > 1) begin
      lone_lane = alternate_r;
      if (!next_valid_r[LANE_W'(alternate_r)]) begin
        lone_lane = !alternate_r;
      end
    end
  end

  always_comb begin
    tags_ok = 1'b1;
    pos_tag = '0;
    if (pair) begin
      tags_ok = &next_valid_r;
      for (int l = 0; l < LANES; l++) begin
        pos_tag[l] = make_tag(l, next_index_r[l]);
      end
    end else if (alone) begin
      tags_ok    = next_valid_r[LANE_W'(lone_lane)];
      pos_tag[0] = make_tag(int'(lone_lane), next_index_r[LANE_W'(lone_lane)]);
    end
  end

  // The tags taken depend on the accept, which depends on tags_ok, so they
  // are formed apart from it
  always_comb begin
    take = '0;
    if (pair) begin
      take = {LANES{accept}};
    end else if (alone) begin
      take[LANE_W'(lone_lane)] = accept;
    end
  end

  assign out_free     = !o_tquad_valid[0] || i_tquad_ready;
  assign accept       = beat && owned && !reload_wait_r && tags_ok && out_free;
  assign o_quad_ready = accept;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alternate_r <= 1'b0;
    end else if (accept && alone) begin
      alternate_r <= !lone_lane;
    end
  end

  // ==========================================================================
  // Mode choice and output register
  // ==========================================================================

  logic [LANES-1:0] pos_late;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      pos_late[l] = !i_quad[l].kind_end &&
          (state_needs_late(i_state_late[i_quad[l].state]) ||
           i_late_busy[i_quad[l].info.buf_id][block_index(i_quad[l].qx, i_quad[l].qy)]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tquad_valid <= '0;
    end else if (accept) begin
      o_tquad_valid <= i_quad_valid;
    end else if (i_tquad_ready) begin
      o_tquad_valid <= '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      for (int l = 0; l < LANES; l++) begin
        o_tquad[l].q    <= i_quad[l];
        o_tquad[l].tag  <= TAG_W'(pos_tag[l]);
        o_tquad[l].late <= pos_late[l];
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      o_count_valid[l] = accept && i_quad_valid[l] && !beat_end;
      o_count_buf[l]   = i_quad[l].info.buf_id;
      o_count_block[l] = block_index(i_quad[l].qx, i_quad[l].qy);
      o_count_late[l]  = pos_late[l];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  property p_beat_on_lane0;
    @(posedge i_clk) disable iff (!i_rst_n) (o_tquad_valid != '0) |-> o_tquad_valid[0];
  endproperty
  assert property (p_beat_on_lane0);

  property p_tquad_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_tquad_valid[0] && !i_tquad_ready) |=> (o_tquad_valid == $past(
        o_tquad_valid
    )) && (o_tquad == $past(
        o_tquad
    ));
  endproperty
  assert property (p_tquad_hold);

  if (LANES > 1) begin : g_pair_check
    property p_pair_two_lanes;
      @(posedge i_clk) disable iff (!i_rst_n)
        (o_tquad_valid[0] && o_tquad_valid[LANES-1]) |->
        (o_tquad[0].tag[0] != o_tquad[LANES-1].tag[0]);
    endproperty
    assert property (p_pair_two_lanes);
  end

  property p_release_claimed;
    @(posedge i_clk) disable iff (!i_rst_n) i_buf_free_valid |-> buf_busy_r[i_buf_free_id];
  endproperty
  assert property (p_release_claimed);

  // Buffers sharing a RAM buffer are released in turn, and a claim ahead of
  // the owner's release finds the owner done with depth and stencil
  property p_release_in_turn;
    @(posedge i_clk) disable iff (!i_rst_n) i_buf_free_valid |-> ram_owned[i_buf_free_id];
  endproperty
  assert property (p_release_in_turn);

  if (TURNS > 1) begin : g_turn_check
    logic [BUF_W-1:0] claim_previous;

    assign claim_previous = BUF_W'(beat_buf + BUF_W'(TILE_BUFS - TILE_RAMS));

    property p_claim_owner_done;
      @(posedge i_clk) disable iff (!i_rst_n)
        (claim && !claim_owned[beat_buf]) |->
          buf_busy_r[claim_previous] && (i_late_busy[claim_previous] == '0) &&
          !claim_op_r[claim_previous].spill && !claim_op_r[claim_previous].store_ds &&
          !i_quad[0].info.op.reload;
    endproperty
    assert property (p_claim_owner_done);
  end

  // A tag is in exactly one place: free, next-tag register or in use
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        assert (!(next_valid_r[l] && free_r[l][next_index_r[l]]))
        else $error("hy_quad_order_reserve: next tag still free");
      end
      for (int r = 0; r < RELEASES; r++) begin
        if (i_release_valid[r]) begin
          assert (!free_r[tag_lane(i_release_tag[r])][tag_index(i_release_tag[r])])
          else $error("hy_quad_order_reserve: release of a free tag");
          assert (!(next_valid_r[tag_lane(
              i_release_tag[r]
          )] && next_index_r[tag_lane(
              i_release_tag[r]
          )] == tag_index(
              i_release_tag[r]
          )))
          else $error("hy_quad_order_reserve: release of the next tag");
          for (int s = r + 1; s < RELEASES; s++) begin
            assert (!(i_release_valid[s] && i_release_tag[s] == i_release_tag[r]))
            else $error("hy_quad_order_reserve: tag released twice in one clock");
          end
        end
      end
    end
  end
`endif

endmodule
