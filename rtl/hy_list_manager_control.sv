// ============================================================================
// hy_list_manager_control.sv : heap reservation, lookup stage and flush sequence
// ============================================================================

module hy_list_manager_control
  import hy_pkg::*;
  import hy_list_manager_pkg::*;
#(
    parameter  int SETS    = 16,
    parameter  int WAYS    = 2,
    localparam int LINES   = SETS * WAYS,
    localparam int FLUSH_W = 2 + $clog2(LINES)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [ AXI_AW-1:0] i_heap_base,
    input logic [CHUNK_W-1:0] i_heap_chunks,
    input logic               i_frame_start,

    input  logic    i_bin_valid,
    output logic    o_bin_ready,
    input  hy_bin_t i_bin,

    input  logic i_pass_reset,
    output logic o_pass_reset_done,
    input  logic i_flush_req,
    output logic o_flush_done,
    output logic o_exhausted,

    output logic               o_accept,
    output logic               o_chunk_skip,
    output logic [CHUNK_W-1:0] o_chunks_used,

    output hy_lm_key_t  [1:0] o_key,
    input  hy_lm_key_t  [1:0] i_lk_key,
    output logic        [1:0] o_lk_valid,
    input  hy_lm_lane_t [1:0] i_lk_lane,
    input  logic              i_can_commit,
    output logic              o_commit,

    output logic             o_map_rd_en,
    output logic       [1:0] o_map_rd_valid,
    output hy_lm_key_t [1:0] o_map_rd_key,
    output logic       [1:0] o_map_lk_valid,
    output hy_lm_key_t [1:0] o_map_lk_key,
    output logic       [1:0] o_map_set,
    output logic             o_map_drop,
    output logic             o_map_clear,
    input  logic             i_map_clear_busy,

    input  logic                    i_drop_valid,
    input  logic       [SLOT_W-1:0] i_drop_slot,
    input  hy_lm_key_t              i_drop_key,
    input  logic                    i_drop_live,
    output logic                    o_drop_done,
    output logic       [SLOT_W-1:0] o_drop_done_slot,

    output logic       [FLUSH_W-1:0] o_flush_index,
    input  logic                     i_flush_valid,
    input  hy_lm_key_t               i_flush_key,
    output logic                     o_flush_invalidate,
    output logic                     o_tags_clear,

    output hy_lm_item_t o_push_item,
    input  logic        i_queue_full,
    input  logic        i_queue_empty,
    input  logic        i_head_valid,
    input  hy_lm_item_t i_head_item,
    output logic        o_pop,

    output logic              o_app_valid,
    output hy_lm_item_t       o_app_item,
    input  logic              i_take,
    input  logic        [1:0] i_take_alloc,
    input  logic        [1:0] i_take_entries,
    input  logic              i_app_idle,

    output logic              o_rec_valid,
    output logic [AXI_AW-1:0] o_rec_addr,
    input  logic              i_rec_ready,
    input  logic              i_wr_idle,

    output hy_lm_events_t o_events
);

  localparam int RSV_W = 8;

  typedef enum logic [2:0] {
    ST_STOP  = 3'd0,
    ST_BIN   = 3'd1,
    ST_DRAIN = 3'd2,
    ST_WALK  = 3'd3,
    ST_WAIT  = 3'd4,
    ST_RESET = 3'd5
  } state_e;

  state_e               state_r;

  // ==========================================================================
  // Input and heap reservation
  // ==========================================================================

  // Every accepted entry holds one chunk until it is appended, and a record
  // takes its chunk at once. A beat is refused only when it cannot fit
  // after every earlier beat has been appended, so the refusal point does
  // not depend on cache timing.
  logic   [CHUNK_W-1:0] ptr_r;
  logic   [  RSV_W-1:0] reserved_r;
  logic                 pair_r;
  logic   [CHUNK_W-1:0] rec_chunk_r;
  logic                 has_rec_r;
  logic   [       31:0] value_r;
  logic                 exhausted_r;

  logic                 accept;
  logic                 fits;
  logic                 rec_alloc;
  logic   [        1:0] beat_entries;
  logic   [        2:0] beat_need;
  logic                 lk_valid_r;
  logic                 lk_commit;
  logic   [CHUNK_W-1:0] rec_chunk;
  logic   [       31:0] beat_value;

  assign rec_alloc = i_bin.rec_valid && !pair_r;
  assign beat_entries = {1'b0, i_bin.ent_valid[0]} + {1'b0, i_bin.ent_valid[1]};
  assign beat_need = {2'b00, rec_alloc} + {1'b0, beat_entries};
  assign fits         = ({1'b0, ptr_r} + (CHUNK_W + 1)'(reserved_r) + (CHUNK_W + 1)'(beat_need))
                     <= {1'b0, i_heap_chunks};

  assign o_bin_ready = (state_r == ST_BIN) && !exhausted_r && fits && !i_drop_valid
                    && (i_bin.rec_valid || has_rec_r)
                    && (!i_bin.rec_valid || i_rec_ready)
                    && (!lk_valid_r || lk_commit);
  assign accept = i_bin_valid && o_bin_ready;
  assign o_exhausted = exhausted_r;

  assign rec_chunk = pair_r ? rec_chunk_r : ptr_r;
  assign beat_value = i_bin.rec_valid ? {5'd0, rec_chunk, pair_r} : value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r       <= '0;
      reserved_r  <= '0;
      pair_r      <= 1'b0;
      has_rec_r   <= 1'b0;
      exhausted_r <= 1'b0;
    end else if (state_r == ST_RESET || i_frame_start) begin
      ptr_r       <= '0;
      reserved_r  <= '0;
      pair_r      <= 1'b0;
      has_rec_r   <= 1'b0;
      exhausted_r <= 1'b0;
    end else begin
      ptr_r <= ptr_r + CHUNK_W'(accept && rec_alloc) + CHUNK_W'(i_take ? i_take_alloc : 2'd0);
      reserved_r <= reserved_r + RSV_W'(accept ? beat_entries : 2'd0)
                              - RSV_W'(i_take ? i_take_entries : 2'd0);
      if (accept && i_bin.rec_valid) begin
        pair_r    <= !pair_r;
        has_rec_r <= 1'b1;
      end
      if (i_bin_valid && state_r == ST_BIN && !fits && reserved_r == '0
          && (i_bin.rec_valid || has_rec_r)) begin
        exhausted_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept && i_bin.rec_valid) begin
      value_r <= beat_value;
      if (!pair_r) begin
        rec_chunk_r <= ptr_r;
      end
    end
  end

  assign o_accept      = accept;
  assign o_chunk_skip  = accept && rec_alloc;
  assign o_chunks_used = ptr_r;
  assign o_rec_valid   = accept && i_bin.rec_valid;
  assign o_rec_addr    = i_heap_base + (AXI_AW'(rec_chunk) << 6) + AXI_AW'({pair_r, 5'd0});

  // ==========================================================================
  // Lookup stage
  // ==========================================================================

  logic       [ 1:0] lk_lane_r;
  logic       [31:0] lk_value_r;
  hy_lm_key_t [ 1:0] in_key;

  assign in_key[0] = {i_bin.ent_group[0], i_bin.ent_index[0]};
  assign in_key[1] = {i_bin.ent_group[1], i_bin.ent_index[1]};
  assign o_key = in_key;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lk_valid_r <= 1'b0;
    end else if (accept) begin
      lk_valid_r <= (i_bin.ent_valid != '0);
    end else if (lk_commit) begin
      lk_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      lk_lane_r  <= i_bin.ent_valid;
      lk_value_r <= beat_value;
    end
  end

  assign o_lk_valid = lk_valid_r ? lk_lane_r : 2'b00;

  // ==========================================================================
  // Listed bit drops
  // ==========================================================================

  // A tile whose header write failed loses its list for the rest of the
  // pass. The drop reads the listed word in one clock and clears the bit in
  // the next, and a lookup held over it reads its own word again then.
  logic                    drop_read;
  logic                    drop_stage_r;
  logic       [SLOT_W-1:0] drop_slot_r;
  hy_lm_key_t              drop_key_r;

  assign drop_read = i_drop_valid && !drop_stage_r && (state_r != ST_RESET);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_stage_r <= 1'b0;
    end else begin
      drop_stage_r <= drop_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (drop_read) begin
      drop_slot_r <= i_drop_slot;
      drop_key_r  <= i_drop_key;
    end
  end

  // Map read port
  always_comb begin
    o_map_rd_en    = accept;
    o_map_rd_valid = i_bin.ent_valid;
    o_map_rd_key   = in_key;
    if (drop_read) begin
      o_map_rd_en    = 1'b1;
      o_map_rd_valid = 2'b01;
      o_map_rd_key   = {i_drop_key, i_drop_key};
    end
    if (drop_stage_r) begin
      o_map_rd_en    = lk_valid_r;
      o_map_rd_valid = lk_lane_r;
      o_map_rd_key   = i_lk_key;
    end
  end

  // Keep the lookup port out of the read port's process. The lookup reaches
  // the binner ready through the commit, and the read port depends on that
  // ready, so one process would form a false loop in simulation.
  always_comb begin
    o_map_lk_valid = lk_valid_r ? lk_lane_r : 2'b00;
    o_map_lk_key   = i_lk_key;
    if (drop_stage_r) begin
      o_map_lk_valid = 2'b01;
      o_map_lk_key   = {drop_key_r, drop_key_r};
    end
  end

  assign lk_commit = lk_valid_r && i_can_commit && !i_queue_full && !drop_stage_r;
  assign o_commit  = lk_commit;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      o_map_set[l] = lk_commit && lk_lane_r[l] && (i_lk_lane[l].kind == KIND_FRESH);
    end
  end

  assign o_map_drop       = drop_stage_r && i_drop_live;
  assign o_drop_done      = drop_stage_r;
  assign o_drop_done_slot = drop_slot_r;

  // ==========================================================================
  // Entry queue item
  // ==========================================================================

  always_comb begin
    o_push_item.value = lk_value_r;
    o_push_item.lane  = i_lk_lane;
    for (int l = 0; l < 2; l++) begin
      o_push_item.lane[l].valid = lk_lane_r[l];
      o_push_item.lane[l].entry = lk_lane_r[l];
    end
  end

  // ==========================================================================
  // Append and flush walk
  // ==========================================================================

  logic [FLUSH_W-1:0] flush_idx_r;
  logic               flush_invalidate;
  logic               walk_last;

  assign walk_last = (flush_idx_r == FLUSH_W'(BANKS * LINES - 1));

  always_comb begin
    o_app_valid = i_head_valid;
    o_app_item  = i_head_item;
    if (state_r == ST_WALK) begin
      o_app_valid               = i_flush_valid;
      o_app_item                = '0;
      o_app_item.lane[0].valid  = 1'b1;
      o_app_item.lane[0].kind   = KIND_FLUSH;
      o_app_item.lane[0].bank   = flush_idx_r[FLUSH_W-1:FLUSH_W-2];
      o_app_item.lane[0].line   = LINE_W'(flush_idx_r[FLUSH_W-3:0]);
      o_app_item.lane[0].evict  = 1'b1;
      o_app_item.lane[0].victim = i_flush_key;
    end
  end

  assign o_pop              = i_take && (state_r != ST_WALK);
  assign flush_invalidate   = (state_r == ST_WALK) && (i_take || !i_flush_valid);
  assign o_flush_invalidate = flush_invalidate;
  assign o_flush_index      = flush_idx_r;
  assign o_tags_clear       = (state_r == ST_RESET);

  // ==========================================================================
  // Flush and pass reset
  // ==========================================================================

  logic reset_started_r;

  assign o_map_clear = (state_r == ST_RESET) && !reset_started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= ST_STOP;
      flush_idx_r       <= '0;
      reset_started_r   <= 1'b0;
      o_flush_done      <= 1'b0;
      o_pass_reset_done <= 1'b0;
    end else begin
      o_flush_done      <= 1'b0;
      o_pass_reset_done <= 1'b0;
      case (state_r)
        ST_DRAIN: begin
          if (!lk_valid_r && i_queue_empty && i_app_idle) begin
            state_r     <= ST_WALK;
            flush_idx_r <= '0;
          end
        end
        ST_WALK: begin
          if (flush_invalidate) begin
            flush_idx_r <= flush_idx_r + 1'b1;
            if (walk_last) begin
              state_r <= ST_WAIT;
            end
          end
        end
        ST_WAIT: begin
          if (i_app_idle && i_wr_idle && !i_drop_valid && !drop_stage_r) begin
            state_r      <= ST_STOP;
            o_flush_done <= 1'b1;
          end
        end
        ST_RESET: begin
          reset_started_r <= 1'b1;
          if (reset_started_r && !i_map_clear_busy) begin
            state_r           <= ST_BIN;
            reset_started_r   <= 1'b0;
            o_pass_reset_done <= 1'b1;
          end
        end
        default: begin
          if (i_pass_reset) begin
            state_r <= ST_RESET;
          end else if (i_flush_req) begin
            state_r <= ST_DRAIN;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Counter events
  // ==========================================================================

  // An accepted entry is always written, so it counts at acceptance
  always_comb begin
    o_events = '0;
    for (int e = 0; e < 2; e++) begin
      if (accept && i_bin.ent_valid[e]) begin
        if (i_bin.ent_group[e]) begin
          o_events.group_entries = o_events.group_entries + 2'd1;
        end else begin
          o_events.tile_entries = o_events.tile_entries + 2'd1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // The descriptor may change between frames, so only binning is checked
  property p_ptr_in_heap;
    @(posedge i_clk) disable iff (!i_rst_n) state_r == ST_BIN |-> ptr_r <= i_heap_chunks;
  endproperty
  assert property (p_ptr_in_heap);

  // Allocations never outrun their reservations
  property p_alloc_reserved;
    @(posedge i_clk) disable iff (!i_rst_n) i_take |-> RSV_W'(i_take_entries) <= reserved_r;
  endproperty
  assert property (p_alloc_reserved);

  property p_exhausted_holds;
    @(posedge i_clk) disable iff (!i_rst_n)
      exhausted_r && state_r != ST_RESET && !i_frame_start |=> exhausted_r;
  endproperty
  assert property (p_exhausted_holds);

  // The record flag may rise on a held beat when binning resumes
  hy_bin_t bin_held;
  hy_bin_t bin_last_r;
  logic    bin_rec_last_r;
  logic    bin_wait_r;
  logic    bin_held_ok;

  always_comb begin
    bin_held           = i_bin;
    bin_held.rec_valid = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    bin_wait_r     <= i_rst_n && i_bin_valid && !o_bin_ready && !exhausted_r && state_r == ST_BIN;
    bin_last_r     <= bin_held;
    bin_rec_last_r <= i_bin.rec_valid;
  end

  assign bin_held_ok = i_bin_valid && bin_held == bin_last_r && (i_bin.rec_valid || !bin_rec_last_r);

  property p_bin_stable;
    @(posedge i_clk) disable iff (!i_rst_n) bin_wait_r |-> bin_held_ok;
  endproperty
  assert property (p_bin_stable);

  property p_no_beat_while_stopped;
    @(posedge i_clk) disable iff (!i_rst_n) o_bin_ready |-> state_r == ST_BIN;
  endproperty
  assert property (p_no_beat_while_stopped);

  property p_flush_drained;
    @(posedge i_clk) disable iff (!i_rst_n) o_flush_done |-> reserved_r == '0;
  endproperty
  assert property (p_flush_drained);

  property p_entries_on_accept;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_events.tile_entries != '0 || o_events.group_entries != '0) |-> accept;
  endproperty
  assert property (p_entries_on_accept);

  property p_entries_per_beat;
    @(posedge i_clk) disable iff (!i_rst_n)
      ({1'b0, o_events.tile_entries} + {1'b0, o_events.group_entries}) == 3'(beat_entries & {2{accept}});
  endproperty
  assert property (p_entries_per_beat);

  // ==========================================================================
  // Formal properties, simulation form
  // ==========================================================================

  // The bump pointer only rises within a pass and stays in the heap, and a
  // flush ends with every accepted entry appended and every write answered
  property p_formal_ptr_rises;
    @(posedge i_clk) disable iff (!i_rst_n)
      state_r != ST_RESET && !i_frame_start |=> ptr_r >= $past(
        ptr_r
    );
  endproperty
  assert property (p_formal_ptr_rises);

  property p_formal_record_in_heap;
    @(posedge i_clk) disable iff (!i_rst_n) accept && rec_alloc |-> ptr_r < i_heap_chunks;
  endproperty
  assert property (p_formal_record_in_heap);

  property p_formal_list_in_heap;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_take && (i_take_alloc != '0) |->
        ({1'b0, ptr_r} + (CHUNK_W + 1)'(accept && rec_alloc) + (CHUNK_W + 1)'(i_take_alloc))
        <= {1'b0, i_heap_chunks};
  endproperty
  assert property (p_formal_list_in_heap);

  property p_formal_flush_empty;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_flush_done |-> (reserved_r == '0) && i_queue_empty && !lk_valid_r && i_app_idle && i_wr_idle;
  endproperty
  assert property (p_formal_flush_empty);
`endif

endmodule
