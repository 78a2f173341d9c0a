// ============================================================================
// hy_list_manager_queue.sv : entry queue and header refill reads
// ============================================================================

module hy_list_manager_queue
  import hy_pkg::*;
  import hy_list_manager_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [ AXI_AW-1:0] i_tile_hdr_base,
    input logic [ AXI_AW-1:0] i_group_hdr_base,
    input logic [CHUNK_W-1:0] i_chunks_used,

    input  logic        i_push,
    input  hy_lm_item_t i_push_item,
    output logic        o_full,
    output logic        o_empty,

    output logic              o_head_valid,
    output hy_lm_item_t       o_head_item,
    output hy_lm_hdr_t  [1:0] o_head_refill,
    output logic        [1:0] o_head_err,
    input  logic              i_pop,

    input  logic [ SLOTS-1:0] i_slot_done,
    input  logic [ SLOTS-1:0] i_slot_err,
    output logic              o_unpin_valid,
    output logic [SLOT_W-1:0] o_unpin_slot,

    output logic                   o_ar_valid,
    input  logic                   i_ar_ready,
    output logic      [AXI_AW-1:0] o_ar_header,
    input  logic                   i_r_valid,
    // Every read is a single beat, so RLAST carries nothing new
    /* verilator lint_off UNUSEDSIGNAL */
    input  hy_axi_r_t              i_r
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // Queue storage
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
  logic        [            1:0]      push_refill;

  assign o_full        = (q_count_r == (QUEUE_W + 1)'(QUEUE_DEPTH));
  assign o_empty       = (q_count_r == '0);
  assign o_head_valid  = !o_empty && (&q_done_r[q_head_r]);
  assign o_head_item   = q_item_r[q_head_r];
  assign o_head_refill = q_refill_r[q_head_r];
  assign o_head_err    = q_err_r[q_head_r];

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      push_refill[l] = i_push_item.lane[l].valid && (i_push_item.lane[l].kind == KIND_REFILL);
    end
  end

  function automatic logic [QUEUE_W-1:0] q_next(logic [QUEUE_W-1:0] ptr);
    return (ptr == QUEUE_W'(QUEUE_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // ==========================================================================
  // Refill reads
  // ==========================================================================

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
  logic        [               AXI_AW-1:0] rf_addr;

  always_comb begin
    rf_lanes = q_item_r[q_rf_ptr_r].lane;
    for (int l = 0; l < 2; l++) begin
      rf_need[l] = (q_unissued_r != '0) && rf_lanes[l].valid
                && (rf_lanes[l].kind == KIND_REFILL) && !q_issued_r[q_rf_ptr_r][l];
    end
    rf_lane  = !rf_need[0];
    rf_clear = !rf_lanes[rf_lane].wait_valid || i_slot_done[rf_lanes[rf_lane].wait_slot];
    rf_addr  = header_addr(i_tile_hdr_base, i_group_hdr_base, rf_lanes[rf_lane].key);
  end

  assign o_ar_valid = (rf_need != '0) && rf_clear && rf_room;
  assign o_ar_header = rf_addr;
  assign ar_take = o_ar_valid && i_ar_ready;
  assign o_unpin_valid = ar_take && rf_lanes[rf_lane].wait_valid;
  assign o_unpin_slot = rf_lanes[rf_lane].wait_slot;
  assign rf_step = (q_unissued_r != '0) && ((rf_need == '0) || (ar_take && (rf_need != 2'b11)));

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

  // ==========================================================================
  // Pointers and flags
  // ==========================================================================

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
      if (i_push) begin
        q_tail_r             <= q_next(q_tail_r);
        q_done_r[q_tail_r]   <= ~push_refill;
        q_issued_r[q_tail_r] <= ~push_refill;
      end
      if (i_pop) begin
        q_head_r <= q_next(q_head_r);
      end
      q_count_r    <= q_count_r + (QUEUE_W + 1)'(i_push) - (QUEUE_W + 1)'(i_pop);
      q_unissued_r <= q_unissued_r + (QUEUE_W + 1)'(i_push) - (QUEUE_W + 1)'(rf_step);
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

  // ==========================================================================
  // Items and refilled headers
  // ==========================================================================

  // Only the word of the refilled header is kept from the beat. The other
  // words may belong to headers whose eviction writes are still outstanding.
  logic [63:0] r_header_word;
  logic        r_header_bad;

  assign r_header_word = 64'(i_r.data >> (64 * track_head.part));

  // A header whose write was dropped reads back stale, and its tail can lie
  // past the heap end, so such a header starts its list again. A valid tail
  // was allocated before its header was written and lies below the chunks
  // allocated so far. Whole words are compared to catch stale upper bits.
  assign r_header_bad = (r_header_word[63:60] == 4'd0)
                     || (r_header_word[31:0] > 32'(r_header_word[59:32]))
                     || (r_header_word[59:32] >= 28'(i_chunks_used));

  // A refill that waited for a failed eviction write reads a stale header,
  // so the failure is kept from the read address on
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      q_item_r[q_tail_r] <= i_push_item;
      q_err_r[q_tail_r]  <= '0;
    end
    if (ar_take) begin
      q_err_r[q_rf_ptr_r][rf_lane] <= rf_lanes[rf_lane].wait_valid
                                   && i_slot_err[rf_lanes[rf_lane].wait_slot];
    end
    if (i_r_valid) begin
      q_refill_r[track_head.slot][track_head.lane] <= '{
          head: r_header_word[CHUNK_W-1:0],
          tail: r_header_word[32+CHUNK_W-1:32],
          fill: r_header_word[63:60]
      };
      q_err_r[track_head.slot][track_head.lane] <= q_err_r[track_head.slot][track_head.lane]
                                                || i_r.resp[1] || r_header_bad;
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Only the key and the word within the beat are checked
  /* verilator lint_off UNUSEDSIGNAL */
  hy_lm_lane_t              r_lane;
  logic        [AXI_AW-1:0] r_header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign r_lane   = q_item_r[track_head.slot].lane[track_head.lane];
  assign r_header = header_addr(i_tile_hdr_base, i_group_hdr_base, r_lane.key);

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

  property p_no_push_full;
    @(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full;
  endproperty
  assert property (p_no_push_full);

  property p_pop_ready;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid;
  endproperty
  assert property (p_pop_ready);

  logic              ar_wait_r;
  logic [AXI_AW-1:0] ar_last_r;

  always_ff @(posedge i_clk) begin
    ar_wait_r <= i_rst_n && o_ar_valid && !i_ar_ready;
    ar_last_r <= o_ar_header;
  end

  property p_ar_stable;
    @(posedge i_clk) disable iff (!i_rst_n) ar_wait_r |-> o_ar_valid && o_ar_header == ar_last_r;
  endproperty
  assert property (p_ar_stable);

  // A returned beat fills a refill lane still waiting for it, and the word
  // kept is that lane's own header
  property p_r_lane_waiting;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> r_lane.valid && r_lane.kind == KIND_REFILL
                    && !q_done_r[track_head.slot][track_head.lane];
  endproperty
  assert property (p_r_lane_waiting);

  property p_r_own_word;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_r_valid |-> track_head.part == r_header[BEAT_OFF_W-1:3];
  endproperty
  assert property (p_r_own_word);
`endif

endmodule
