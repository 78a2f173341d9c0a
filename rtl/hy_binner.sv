// ============================================================================
// hy_binner.sv : triangle stream binner
// ============================================================================

module hy_binner
  import hy_pkg::*;
  import hy_binner_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic         i_tvalid,
    output logic         o_tready,
    // Bits 255:224 of a beat are reserved
    input  logic [255:0] i_tdata,
    input  logic [  0:0] i_tuser,
    input  logic         i_tlast,

    input  hy_desc_t        i_desc,
    input  hy_state_table_t i_state_table,
    input  logic            i_frame_start,
    input  logic            i_bin_en,
    input  logic            i_resume,
    output logic            o_bin_done,

    output logic    o_bin_valid,
    input  logic    i_bin_ready,
    output hy_bin_t o_bin,

    output hy_bin_events_t o_events
);

  // ==========================================================================
  // Stream input, output buffer and resume
  // ==========================================================================

  logic       take_tri;
  logic       setup_ready;
  hy_record_t in_rec;
  logic       beat_push;
  logic       beat_room;
  hy_bin_t    beat;
  logic       setup_busy;
  logic       walk_busy;
  logic       emit_busy;

  hy_binner_stream u_stream (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_tvalid     (i_tvalid),
      .o_tready     (o_tready),
      .i_tdata      (i_tdata),
      .i_tuser      (i_tuser),
      .i_tlast      (i_tlast),
      .i_frame_start(i_frame_start),
      .i_bin_en     (i_bin_en),
      .i_resume     (i_resume),
      .o_bin_done   (o_bin_done),
      .o_tri_valid  (take_tri),
      .i_tri_ready  (setup_ready),
      .o_tri_rec    (in_rec),
      .i_setup_busy (setup_busy),
      .i_walk_busy  (walk_busy),
      .i_emit_busy  (emit_busy),
      .i_beat_push  (beat_push),
      .o_beat_room  (beat_room),
      .i_beat       (beat),
      .o_bin_valid  (o_bin_valid),
      .i_bin_ready  (i_bin_ready),
      .o_bin        (o_bin)
  );

  // ==========================================================================
  // Setup, walk and emit
  // ==========================================================================

  logic         desc_valid;
  logic         desc_ready;
  hy_bin_desc_t desc;
  logic         win_valid;
  logic         win_ready;
  hy_bin_win_t  win;
  logic         tri_culled;
  logic         tri_malformed;

  hy_binner_setup u_setup (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_desc       (i_desc),
      .i_state_table(i_state_table),
      .i_valid      (take_tri),
      .o_ready      (setup_ready),
      .i_rec        (in_rec),
      .o_valid      (desc_valid),
      .i_ready      (desc_ready),
      .o_desc       (desc),
      .o_busy       (setup_busy),
      .o_culled     (tri_culled),
      .o_malformed  (tri_malformed)
  );

  hy_binner_walk u_walk (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(desc_valid),
      .o_ready(desc_ready),
      .i_desc (desc),
      .o_valid(win_valid),
      .i_ready(win_ready),
      .o_win  (win),
      .o_busy (walk_busy)
  );

  hy_binner_emit u_emit (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(win_valid),
      .o_ready(win_ready),
      .i_win  (win),
      .o_push (beat_push),
      .i_room (beat_room),
      .o_beat (beat),
      .o_busy (emit_busy)
  );

  // ==========================================================================
  // Counter events
  // ==========================================================================

  // Every triangle beat counts as received, malformed ones included
  assign o_events.tri_received = take_tri;
  assign o_events.tri_culled = tri_culled;
  assign o_events.tri_malformed = tri_malformed;

endmodule
