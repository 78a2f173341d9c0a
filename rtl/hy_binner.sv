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
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [255:0] i_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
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
  // Stream input and numbering
  // ==========================================================================

  logic              packet_done_r;
  logic       [31:0] seq_r;
  logic              setup_ready;
  logic              take;
  logic              take_tri;
  hy_record_t        in_rec;

  assign o_tready        = i_bin_en && !packet_done_r && setup_ready;
  assign take            = i_tvalid && o_tready;
  assign take_tri        = take && !i_tuser[0];

  assign in_rec.seq      = seq_r;
  assign in_rec.triangle = i_tdata[$bits(hy_tri_t)-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      packet_done_r <= 1'b0;
      seq_r         <= '0;
    end else if (i_frame_start) begin
      packet_done_r <= 1'b0;
      seq_r         <= '0;
    end else if (take) begin
      packet_done_r <= i_tlast;
      if (take_tri) begin
        seq_r <= seq_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Setup, walk and emit
  // ==========================================================================

  logic         desc_valid;
  logic         desc_ready;
  hy_bin_desc_t desc;
  logic         win_valid;
  logic         win_ready;
  hy_bin_win_t  win;
  logic         beat_push;
  logic         beat_room;
  hy_bin_t      beat;
  logic         setup_busy;
  logic         walk_busy;
  logic         emit_busy;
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
  // Output buffer and resume
  // ==========================================================================

  // Two entries decouple the list manager's ready from the pipeline enables
  localparam int OUT_DEPTH = 2;

  logic                              out_valid;
  hy_bin_t                           out_beat;
  logic    [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic                              resume_r;

  hy_fifo #(
      .WIDTH($bits(hy_bin_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(beat_push),
      .o_ready(beat_room),
      .i_data (beat),
      .o_valid(out_valid),
      .i_ready(i_bin_ready),
      .o_data (out_beat),
      .o_count(out_count)
  );

  // A beat refused on exhaustion is sent again after the pass reset with the
  // record, since the fresh heap no longer holds it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resume_r <= 1'b0;
    end else if (out_valid && i_bin_ready) begin
      resume_r <= 1'b0;
    end else if (i_resume && out_valid) begin
      resume_r <= 1'b1;
    end
  end

  always_comb begin
    o_bin           = out_beat;
    o_bin.rec_valid = out_beat.rec_valid || resume_r;
  end

  assign o_bin_valid = out_valid;
  assign o_bin_done = packet_done_r && !setup_busy && !walk_busy && !emit_busy && (out_count == '0);

  // ==========================================================================
  // Counter events
  // ==========================================================================

  // Every triangle beat counts as received, malformed ones included
  assign o_events.tri_received = take_tri;
  assign o_events.tri_culled = tri_culled;
  assign o_events.tri_malformed = tri_malformed;

`ifndef SYNTHESIS
  property p_tready_only_binning;
    @(posedge i_clk) disable iff (!i_rst_n) o_tready |-> i_bin_en;
  endproperty
  assert property (p_tready_only_binning);

  // The payload may change only by the record flag added on resume
  property p_beat_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_bin_valid && !i_bin_ready) |=> o_bin_valid && ($stable(
        o_bin
    ) || $rose(
        resume_r
    ));
  endproperty
  assert property (p_beat_stable);

  property p_done_holds;
    @(posedge i_clk) disable iff (!i_rst_n) (o_bin_done && !i_frame_start) |=> o_bin_done;
  endproperty
  assert property (p_done_holds);

  property p_no_beat_after_done;
    @(posedge i_clk) disable iff (!i_rst_n) o_bin_done |-> !o_bin_valid;
  endproperty
  assert property (p_no_beat_after_done);

  property p_received_on_handshake;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_events.tri_received |-> (i_tvalid && o_tready && !i_tuser[0]);
  endproperty
  assert property (p_received_on_handshake);
`endif

endmodule
