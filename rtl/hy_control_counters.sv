// ============================================================================
// hy_control_counters.sv : performance counters and their read path
// ============================================================================

module hy_control_counters
  import hy_pkg::*;
#(
    parameter  int COUNTERS = 18,
    parameter  int INC_W    = 3,
    localparam int INDEX_W  = $clog2(COUNTERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Control's own events
    input logic i_frame_active,
    input logic i_partial_start,

    // Unit events
    input hy_bin_events_t    i_bin_events,
    input hy_lm_events_t     i_lm_events,
    input hy_raster_events_t i_raster_events,
    input logic              i_axi_rd_beat,
    input logic              i_axi_wr_beat,

    // Pipeline taps
    input logic          [ LANES-1:0] i_early_valid,
    input logic                       i_early_ready,
    input hy_early_tap_t [ LANES-1:0] i_early,
    input logic          [ LANES-1:0] i_late_valid,
    input logic                       i_late_ready,
    input hy_late_tap_t  [ LANES-1:0] i_late,
    input logic          [STATES-1:0] i_may_discard,
    input logic          [ LANES-1:0] i_shd_req_valid,
    input logic          [ LANES-1:0] i_shd_req_ready,
    input logic          [ LANES-1:0] i_retire_valid,
    input logic                       i_tile_done,

    // Control and read port
    input  logic               i_clear,
    input  logic               i_freeze,
    input  logic               i_rd,
    input  logic [INDEX_W-1:0] i_rd_index,
    input  logic               i_rd_hi,
    output logic [       31:0] o_rd_data
);

  // ==========================================================================
  // Counter slots, by offset from 0x100 in steps of 8
  // ==========================================================================

  localparam int CNT_ACTIVE = 0;
  localparam int CNT_TRI_RECEIVED = 1;
  localparam int CNT_TRI_CULLED = 2;
  localparam int CNT_TRI_MALFORMED = 3;
  localparam int CNT_TILE_ENTRIES = 4;
  localparam int CNT_GROUP_ENTRIES = 5;
  localparam int CNT_EMPTY_ENTRIES = 6;
  localparam int CNT_COARSE_REJECT = 7;
  localparam int CNT_QUADS_RASTER = 8;
  localparam int CNT_QUADS_KILLED = 9;
  localparam int CNT_QUADS_SHADED = 10;
  localparam int CNT_QUADS_DISCARD = 11;
  localparam int CNT_QUADS_RETIRED = 12;
  localparam int CNT_TILES = 13;
  localparam int CNT_PARTIAL = 14;
  localparam int CNT_AXI_RD_BEATS = 15;
  localparam int CNT_AXI_WR_BEATS = 16;
  localparam int CNT_SHADER_STALL = 17;

  // ==========================================================================
  // Pipeline tap events
  // ==========================================================================

  logic [INC_W-1:0] killed;
  logic [INC_W-1:0] shaded;
  logic [INC_W-1:0] discarded;
  logic [INC_W-1:0] retired;

  always_comb begin
    killed    = '0;
    shaded    = '0;
    discarded = '0;
    retired   = '0;
    for (int l = 0; l < LANES; l++) begin
      if (i_early_valid[l] && i_early_ready && !i_early[l].kind_end && i_early[l].cov == '0) begin
        killed = killed + 1'b1;
      end
      if (i_shd_req_valid[l] && i_shd_req_ready[l]) begin
        shaded = shaded + 1'b1;
      end
      if (i_late_valid[l] && i_late_ready && i_late[l].discard != '0
          && i_may_discard[i_late[l].state]) begin
        discarded = discarded + 1'b1;
      end
      if (i_retire_valid[l]) begin
        retired = retired + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Increments
  // ==========================================================================

  // Increments are registered once here because the events come from every
  // corner of the block
  logic [COUNTERS-1:0][INC_W-1:0] inc_nxt;
  logic [COUNTERS-1:0][INC_W-1:0] inc_r;

  always_comb begin
    inc_nxt                    = '0;
    inc_nxt[CNT_ACTIVE]        = INC_W'(i_frame_active);
    inc_nxt[CNT_TRI_RECEIVED]  = INC_W'(i_bin_events.tri_received);
    inc_nxt[CNT_TRI_CULLED]    = INC_W'(i_bin_events.tri_culled);
    inc_nxt[CNT_TRI_MALFORMED] = INC_W'(i_bin_events.tri_malformed);
    inc_nxt[CNT_TILE_ENTRIES]  = INC_W'(i_lm_events.tile_entries);
    inc_nxt[CNT_GROUP_ENTRIES] = INC_W'(i_lm_events.group_entries);
    inc_nxt[CNT_EMPTY_ENTRIES] = INC_W'(i_raster_events.empty_entry);
    inc_nxt[CNT_COARSE_REJECT] = INC_W'(i_raster_events.coarse_reject);
    inc_nxt[CNT_QUADS_RASTER]  = INC_W'(i_raster_events.quads);
    inc_nxt[CNT_QUADS_KILLED]  = killed;
    inc_nxt[CNT_QUADS_SHADED]  = shaded;
    inc_nxt[CNT_QUADS_DISCARD] = discarded;
    inc_nxt[CNT_QUADS_RETIRED] = retired;
    inc_nxt[CNT_TILES]         = INC_W'(i_tile_done);
    inc_nxt[CNT_PARTIAL]       = INC_W'(i_partial_start);
    inc_nxt[CNT_AXI_RD_BEATS]  = INC_W'(i_axi_rd_beat);
    inc_nxt[CNT_AXI_WR_BEATS]  = INC_W'(i_axi_wr_beat);
    inc_nxt[CNT_SHADER_STALL]  = INC_W'((i_shd_req_valid & ~i_shd_req_ready) != '0);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_r <= '0;
    end else begin
      inc_r <= inc_nxt;
    end
  end

  // ==========================================================================
  // Counting
  // ==========================================================================

  logic [COUNTERS-1:0][63:0] count_r;
  logic [        31:0]       hi_shadow_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r <= '0;
    end else if (!i_freeze) begin
      for (int k = 0; k < COUNTERS; k++) begin
        count_r[k] <= count_r[k] + 64'(inc_r[k]);
      end
    end
  end

  // ==========================================================================
  // Read path
  // ==========================================================================

  // A LO read captures the HI word so that the pair reads one value
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hi_shadow_r <= '0;
    end else if (i_rd && !i_rd_hi) begin
      hi_shadow_r <= count_r[i_rd_index][63:32];
    end
  end

  assign o_rd_data = i_rd_hi ? hi_shadow_r : count_r[i_rd_index][31:0];

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  if (COUNTERS != CNT_SHADER_STALL + 1 || (1 << INC_W) <= 2 * LANES) begin : g_size_check
    $error("counter slots or increment width do not fit the events");
  end

  property p_index_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd |-> (int'(i_rd_index) < COUNTERS);
  endproperty
  assert property (p_index_range);

  property p_killed_on_handshake;
    @(posedge i_clk) disable iff (!i_rst_n) (killed != '0) |-> i_early_ready;
  endproperty
  assert property (p_killed_on_handshake);

  property p_discard_on_handshake;
    @(posedge i_clk) disable iff (!i_rst_n) (discarded != '0) |-> i_late_ready;
  endproperty
  assert property (p_discard_on_handshake);

  property p_shaded_bound;
    @(posedge i_clk) disable iff (!i_rst_n) shaded <= INC_W'(LANES);
  endproperty
  assert property (p_shaded_bound);
`endif

endmodule
