// ============================================================================
// hy_list_manager.sv : heap allocator and per-tile list builder
// ============================================================================

module hy_list_manager
  import hy_pkg::*;
  import hy_list_manager_pkg::*;
#(
    parameter int SETS = 16,
    parameter int WAYS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input hy_desc_t i_desc,
    input logic     i_frame_start,

    input  logic    i_bin_valid,
    output logic    o_bin_ready,
    input  hy_bin_t i_bin,

    input  logic i_pass_reset,
    output logic o_pass_reset_done,
    input  logic i_flush_req,
    output logic o_flush_done,
    output logic o_exhausted,

    input  logic        i_map_rd,
    input  logic        i_map_group,
    input  logic [ 9:0] i_map_addr,
    output logic [63:0] o_map_data,

    output logic      o_ar_valid,
    input  logic      i_ar_ready,
    output hy_axi_a_t o_ar,
    input  logic      i_r_valid,
    // Every read is a single beat, so RLAST carries nothing new
    /* verilator lint_off UNUSEDSIGNAL */
    input  hy_axi_r_t i_r,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      o_aw_valid,
    input  logic      i_aw_ready,
    output hy_axi_a_t o_aw,
    output logic      o_w_valid,
    input  logic      i_w_ready,
    output hy_axi_w_t o_w,
    input  logic      i_b_valid,
    input  hy_axi_b_t i_b,
    output logic      o_axi_err,

    output hy_lm_events_t o_events
);

  localparam int LINES = SETS * WAYS;
  localparam int FLUSH_W = 2 + $clog2(LINES);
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
  logic   [CHUNK_W-1:0] heap_chunks;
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
  logic                 rec_ready;
  logic                 lk_valid_r;
  logic                 lk_commit;
  logic   [CHUNK_W-1:0] rec_chunk;
  logic   [       31:0] beat_value;
  logic                 take;
  logic   [        1:0] take_alloc;
  logic   [        1:0] take_entries;

  assign heap_chunks = i_desc.heap_size[31:6];
  assign rec_alloc = i_bin.rec_valid && !pair_r;
  assign beat_entries = {1'b0, i_bin.ent_valid[0]} + {1'b0, i_bin.ent_valid[1]};
  assign beat_need = {2'b00, rec_alloc} + {1'b0, beat_entries};
  assign fits         = ({1'b0, ptr_r} + (CHUNK_W + 1)'(reserved_r) + (CHUNK_W + 1)'(beat_need))
                     <= {1'b0, heap_chunks};

  assign o_bin_ready = (state_r == ST_BIN) && !exhausted_r && fits
                    && (i_bin.rec_valid || has_rec_r)
                    && (!i_bin.rec_valid || rec_ready)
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
      ptr_r <= ptr_r + CHUNK_W'(accept && rec_alloc) + CHUNK_W'(take ? take_alloc : 2'd0);
      reserved_r <= reserved_r + RSV_W'(accept ? beat_entries : 2'd0)
                              - RSV_W'(take ? take_entries : 2'd0);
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

  // ==========================================================================
  // Lookup stage
  // ==========================================================================

  hy_lm_key_t  [ 1:0] lk_key_r;
  logic        [ 1:0] lk_lane_r;
  logic        [31:0] lk_value_r;
  hy_lm_key_t  [ 1:0] in_key;
  logic        [ 1:0] listed;
  hy_lm_lane_t [ 1:0] lk_lane;
  logic               can_commit;
  logic        [ 1:0] map_set;
  logic               queue_full;

  assign in_key[0] = {i_bin.ent_group[0], i_bin.ent_index[0]};
  assign in_key[1] = {i_bin.ent_group[1], i_bin.ent_index[1]};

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
      lk_key_r   <= in_key;
      lk_lane_r  <= i_bin.ent_valid;
      lk_value_r <= beat_value;
    end
  end

  assign lk_commit = lk_valid_r && can_commit && !queue_full;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      map_set[l] = lk_commit && lk_lane_r[l] && (lk_lane[l].kind == KIND_FRESH);
    end
  end

  logic map_clear;
  logic map_clear_busy;

  hy_list_manager_map u_map (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_en     (accept),
      .i_rd_valid  (i_bin.ent_valid),
      .i_rd_key    (in_key),
      .i_lk_valid  (lk_valid_r ? lk_lane_r : 2'b00),
      .i_lk_key    (lk_key_r),
      .o_listed    (listed),
      .i_set       (map_set),
      .i_clear     (map_clear),
      .o_clear_busy(map_clear_busy),
      .i_map_rd    (i_map_rd),
      .i_map_group (i_map_group),
      .i_map_addr  (i_map_addr),
      .o_map_data  (o_map_data)
  );

  logic                     b_slot_valid;
  logic       [ SLOT_W-1:0] b_slot;
  logic                     unpin_valid;
  logic       [ SLOT_W-1:0] unpin_slot;
  logic       [  SLOTS-1:0] slot_done;
  logic       [FLUSH_W-1:0] flush_idx_r;
  logic                     flush_line_valid;
  hy_lm_key_t               flush_key;
  logic                     flush_invalidate;

  hy_list_manager_tags #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_tags (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_lk_valid        (lk_valid_r ? lk_lane_r : 2'b00),
      .i_lk_key          (lk_key_r),
      .i_listed          (listed),
      .o_lane            (lk_lane),
      .o_can_commit      (can_commit),
      .i_commit          (lk_commit),
      .i_b_done_valid    (b_slot_valid),
      .i_b_done_slot     (b_slot),
      .i_unpin_valid     (unpin_valid),
      .i_unpin_slot      (unpin_slot),
      .o_slot_done       (slot_done),
      .i_flush_bank      (flush_idx_r[FLUSH_W-1:FLUSH_W-2]),
      .i_flush_line      (flush_idx_r[FLUSH_W-3:0]),
      .o_flush_valid     (flush_line_valid),
      .o_flush_key       (flush_key),
      .i_flush_invalidate(flush_invalidate),
      .i_clear           (state_r == ST_RESET)
  );

  // ==========================================================================
  // Entry queue and header refills
  // ==========================================================================

  hy_lm_item_t [QUEUE_DEPTH-1:0]      q_item_r;
  hy_lm_hdr_t  [QUEUE_DEPTH-1:0][1:0] q_refill_r;
  logic        [QUEUE_DEPTH-1:0][1:0] q_err_r;
  logic        [QUEUE_DEPTH-1:0][1:0] q_done_r;
  logic        [QUEUE_DEPTH-1:0][1:0] q_issued_r;
  logic        [    QUEUE_W-1:0]      q_head_r;
  logic        [    QUEUE_W-1:0]      q_tail_r;
  logic        [    QUEUE_W-1:0]      q_rf_ptr_r;
  logic        [      QUEUE_W:0]      q_count_r;
  logic        [      QUEUE_W:0]      q_unissued_r;
  logic                               q_pop;
  logic                               q_head_ready;
  hy_lm_item_t                        lk_item;

  assign queue_full   = (q_count_r == (QUEUE_W + 1)'(QUEUE_DEPTH));
  assign q_head_ready = (q_count_r != '0) && (&q_done_r[q_head_r]);

  always_comb begin
    lk_item.value = lk_value_r;
    lk_item.lane  = lk_lane;
    for (int l = 0; l < 2; l++) begin
      lk_item.lane[l].valid = lk_lane_r[l];
      lk_item.lane[l].entry = lk_lane_r[l];
    end
  end

  function automatic logic [QUEUE_W-1:0] q_next(logic [QUEUE_W-1:0] ptr);
    return (ptr == QUEUE_W'(QUEUE_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Refill read for the oldest item that still needs one
  typedef struct packed {
    logic [QUEUE_W-1:0]    slot;
    logic                  lane;
    logic [BEAT_OFF_W-4:0] part;
  } track_t;

  localparam int TRACK_DEPTH = 2 * QUEUE_DEPTH;

  hy_lm_lane_t [                      1:0] rf_lanes;
  logic        [                      1:0] rf_need;
  logic                                    rf_lane;
  logic                                    rf_clear;
  logic                                    rf_room;
  logic                                    rf_step;
  logic                                    ar_take;
  logic                                    track_valid;
  track_t                                  track_head;
  logic        [$clog2(TRACK_DEPTH+1)-1:0] track_count;
  // Headers are 8-byte aligned
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [               AXI_AW-1:0] rf_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    rf_lanes = q_item_r[q_rf_ptr_r].lane;
    for (int l = 0; l < 2; l++) begin
      rf_need[l] = (q_unissued_r != '0) && rf_lanes[l].valid
                && (rf_lanes[l].kind == KIND_REFILL) && !q_issued_r[q_rf_ptr_r][l];
    end
    rf_lane  = !rf_need[0];
    rf_clear = !rf_lanes[rf_lane].wait_valid || slot_done[rf_lanes[rf_lane].wait_slot];
    rf_addr  = header_addr(i_desc.tile_hdr_base, i_desc.group_hdr_base, rf_lanes[rf_lane].key);
  end

  assign o_ar_valid  = (rf_need != '0) && rf_clear && rf_room;
  assign o_ar.addr   = {rf_addr[AXI_AW-1:BEAT_OFF_W], {BEAT_OFF_W{1'b0}}};
  assign o_ar.len    = 8'd0;
  assign ar_take     = o_ar_valid && i_ar_ready;
  assign unpin_valid = ar_take && rf_lanes[rf_lane].wait_valid;
  assign unpin_slot  = rf_lanes[rf_lane].wait_slot;
  assign rf_step     = (q_unissued_r != '0) && ((rf_need == '0) || (ar_take && (rf_need != 2'b11)));

  hy_fifo #(
      .WIDTH($bits(track_t)),
      .DEPTH(TRACK_DEPTH)
  ) u_track_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(ar_take),
      .o_ready(rf_room),
      .i_data (track_t'{slot: q_rf_ptr_r, lane: rf_lane, part: rf_addr[BEAT_OFF_W-1:3]}),
      .o_valid(track_valid),
      .i_ready(i_r_valid),
      .o_data (track_head),
      .o_count(track_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_head_r     <= '0;
      q_tail_r     <= '0;
      q_rf_ptr_r   <= '0;
      q_count_r    <= '0;
      q_unissued_r <= '0;
      q_done_r     <= '0;
      q_issued_r   <= '0;
    end else begin
      if (lk_commit) begin
        q_tail_r <= q_next(q_tail_r);
        for (int l = 0; l < 2; l++) begin
          q_done_r[q_tail_r][l]   <= !(lk_lane_r[l] && lk_lane[l].kind == KIND_REFILL);
          q_issued_r[q_tail_r][l] <= !(lk_lane_r[l] && lk_lane[l].kind == KIND_REFILL);
        end
      end
      if (q_pop) begin
        q_head_r <= q_next(q_head_r);
      end
      q_count_r    <= q_count_r + (QUEUE_W + 1)'(lk_commit) - (QUEUE_W + 1)'(q_pop);
      q_unissued_r <= q_unissued_r + (QUEUE_W + 1)'(lk_commit) - (QUEUE_W + 1)'(rf_step);
      if (rf_step) begin
        q_rf_ptr_r <= q_next(q_rf_ptr_r);
      end
      if (ar_take) begin
        q_issued_r[q_rf_ptr_r][rf_lane] <= 1'b1;
      end
      if (i_r_valid) begin
        q_done_r[track_head.slot][track_head.lane] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (lk_commit) begin
      q_item_r[q_tail_r] <= lk_item;
    end
    if (i_r_valid) begin
      // Chunk numbers are 26 bits wide, the rest of each word is zero
      /* verilator lint_off UNUSEDSIGNAL */
      logic [63:0] header;
      /* verilator lint_on UNUSEDSIGNAL */
      header = 64'(i_r.data >> (64 * track_head.part));
      q_refill_r[track_head.slot][track_head.lane] <= '{
          head: header[CHUNK_W-1:0],
          tail: header[32+CHUNK_W-1:32],
          fill: header[63:60]
      };
      q_err_r[track_head.slot][track_head.lane] <= i_r.resp[1];
    end
  end

  // ==========================================================================
  // Append and flush walk
  // ==========================================================================

  logic              app_valid;
  hy_lm_item_t       app_item;
  logic              app_idle;
  logic        [1:0] lane_wr_valid;
  hy_lm_wr_t   [1:0] lane_wr;
  logic        [1:0] lane_wr_ready;
  logic              walk_last;

  assign walk_last = (flush_idx_r == FLUSH_W'(BANKS * LINES - 1));

  always_comb begin
    app_valid = q_head_ready;
    app_item  = q_item_r[q_head_r];
    if (state_r == ST_WALK) begin
      app_valid               = flush_line_valid;
      app_item                = '0;
      app_item.lane[0].valid  = 1'b1;
      app_item.lane[0].kind   = KIND_FLUSH;
      app_item.lane[0].bank   = flush_idx_r[FLUSH_W-1:FLUSH_W-2];
      app_item.lane[0].line   = LINE_W'(flush_idx_r[FLUSH_W-3:0]);
      app_item.lane[0].evict  = 1'b1;
      app_item.lane[0].victim = flush_key;
    end
  end

  assign q_pop            = take && (state_r != ST_WALK);
  assign flush_invalidate = (state_r == ST_WALK) && (take || !flush_line_valid);

  hy_list_manager_append #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_append (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_desc      (i_desc),
      .i_valid     (app_valid),
      .i_item      (app_item),
      .i_refill    (q_refill_r[q_head_r]),
      .i_refill_err(q_err_r[q_head_r]),
      .o_take      (take),
      .i_chunk_base(ptr_r + CHUNK_W'(accept && rec_alloc)),
      .o_alloc     (take_alloc),
      .o_entries   (take_entries),
      .o_wr_valid  (lane_wr_valid),
      .o_wr        (lane_wr),
      .i_wr_ready  (lane_wr_ready),
      .o_idle      (app_idle)
  );

  // ==========================================================================
  // Write port
  // ==========================================================================

  logic wr_err;
  logic wr_idle;

  hy_list_manager_wr u_wr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rec_valid      (accept && i_bin.rec_valid),
      .o_rec_ready      (rec_ready),
      .i_rec_addr       (i_desc.heap_base + (AXI_AW'(rec_chunk) << 6) + AXI_AW'({pair_r, 5'd0})),
      .i_rec_data       (i_bin.rec),
      .i_lane_valid     (lane_wr_valid),
      .o_lane_ready     (lane_wr_ready),
      .i_lane_wr        (lane_wr),
      .o_aw_valid       (o_aw_valid),
      .i_aw_ready       (i_aw_ready),
      .o_aw             (o_aw),
      .o_w_valid        (o_w_valid),
      .i_w_ready        (i_w_ready),
      .o_w              (o_w),
      .i_b_valid        (i_b_valid),
      .i_b              (i_b),
      .o_slot_done_valid(b_slot_valid),
      .o_slot_done      (b_slot),
      .o_err            (wr_err),
      .o_idle           (wr_idle)
  );

  assign o_axi_err = wr_err || (i_r_valid && i_r.resp[1]);

  // ==========================================================================
  // Flush and pass reset
  // ==========================================================================

  logic reset_started_r;

  assign map_clear = (state_r == ST_RESET) && !reset_started_r;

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
          if (!lk_valid_r && q_count_r == '0 && app_idle) begin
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
          if (app_idle && wr_idle) begin
            state_r      <= ST_STOP;
            o_flush_done <= 1'b1;
          end
        end
        ST_RESET: begin
          reset_started_r <= 1'b1;
          if (reset_started_r && !map_clear_busy) begin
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
    @(posedge i_clk) disable iff (!i_rst_n) state_r == ST_BIN |-> ptr_r <= heap_chunks;
  endproperty
  assert property (p_ptr_in_heap);

  // Allocations never outrun their reservations
  property p_alloc_reserved;
    @(posedge i_clk) disable iff (!i_rst_n) take |-> RSV_W'(take_entries) <= reserved_r;
  endproperty
  assert property (p_alloc_reserved);

  property p_exhausted_holds;
    @(posedge i_clk) disable iff (!i_rst_n)
      exhausted_r && state_r != ST_RESET && !i_frame_start |=> exhausted_r;
  endproperty
  assert property (p_exhausted_holds);

  // The record flag may rise on a held beat when binning resumes
  hy_bin_t bin_held;

  always_comb begin
    bin_held           = i_bin;
    bin_held.rec_valid = 1'b0;
  end

  property p_bin_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_bin_valid && !o_bin_ready && !exhausted_r && state_r == ST_BIN
        |=> i_bin_valid && $stable(
        bin_held
    ) && !$fell(
        i_bin.rec_valid
    );
  endproperty
  assert property (p_bin_stable);

  property p_ar_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_ar_valid && !i_ar_ready |=> o_ar_valid && $stable(
        o_ar
    );
  endproperty
  assert property (p_ar_stable);

  property p_track_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(track_count) <= TRACK_DEPTH;
  endproperty
  assert property (p_track_bound);

  property p_r_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> track_valid;
  endproperty
  assert property (p_r_expected);

  property p_queue_count;
    @(posedge i_clk) disable iff (!i_rst_n)
      q_count_r <= (QUEUE_W + 1)'(QUEUE_DEPTH) && q_unissued_r <= q_count_r;
  endproperty
  assert property (p_queue_count);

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
`endif

`ifndef SYNTHESIS
  // ==========================================================================
  // Formal properties, simulation form
  // ==========================================================================

  // The bump pointer only rises within a pass and stays in the heap, a
  // link names a chunk handed out with it, and a flush ends with every
  // accepted entry appended and every write answered
  property p_formal_ptr_rises;
    @(posedge i_clk) disable iff (!i_rst_n)
      state_r != ST_RESET && !i_frame_start |=> ptr_r >= $past(ptr_r);
  endproperty
  assert property (p_formal_ptr_rises);

  property p_formal_record_in_heap;
    @(posedge i_clk) disable iff (!i_rst_n) accept && rec_alloc |-> ptr_r < heap_chunks;
  endproperty
  assert property (p_formal_record_in_heap);

  property p_formal_list_in_heap;
    @(posedge i_clk) disable iff (!i_rst_n)
      take && (take_alloc != '0) |->
        ({1'b0, ptr_r} + (CHUNK_W + 1)'(accept && rec_alloc) + (CHUNK_W + 1)'(take_alloc))
        <= {1'b0, heap_chunks};
  endproperty
  assert property (p_formal_list_in_heap);

  for (genvar l = 0; l < 2; l++) begin : g_formal_link
    property p_formal_link_new;
      @(posedge i_clk) disable iff (!i_rst_n)
        take && u_append.lane_link[l] |-> u_append.lane_chunk[l] >= ptr_r;
    endproperty
    assert property (p_formal_link_new);
  end

  property p_formal_flush_empty;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_flush_done |-> (reserved_r == '0) && (q_count_r == '0) && !lk_valid_r && app_idle && wr_idle;
  endproperty
  assert property (p_formal_flush_empty);
`endif

endmodule
