// ============================================================================
// hy_binner_stream.sv : binner stream input, output buffer and resume
// ============================================================================

module hy_binner_stream
  import hy_pkg::*;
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

    input  logic i_frame_start,
    input  logic i_bin_en,
    input  logic i_resume,
    output logic o_bin_done,

    output logic       o_tri_valid,
    input  logic       i_tri_ready,
    output hy_record_t o_tri_rec,
    input  logic       i_setup_busy,
    input  logic       i_walk_busy,
    input  logic       i_emit_busy,

    input  logic    i_beat_push,
    output logic    o_beat_room,
    input  hy_bin_t i_beat,

    output logic    o_bin_valid,
    input  logic    i_bin_ready,
    output hy_bin_t o_bin
);

  // ==========================================================================
  // Stream input and numbering
  // ==========================================================================

  logic              packet_done_r;
  logic       [31:0] seq_r;
  logic              take;
  logic              take_tri;
  hy_record_t        in_rec;

  assign o_tready        = i_bin_en && !packet_done_r && i_tri_ready;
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

  assign o_tri_valid = take_tri;
  assign o_tri_rec   = in_rec;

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
      .i_valid(i_beat_push),
      .o_ready(o_beat_room),
      .i_data (i_beat),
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
  assign o_bin_done = packet_done_r && !i_setup_busy && !i_walk_busy && !i_emit_busy && (out_count == '0);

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
    @(posedge i_clk) disable iff (!i_rst_n) o_tri_valid |-> (i_tvalid && o_tready && !i_tuser[0]);
  endproperty
  assert property (p_received_on_handshake);
`endif

endmodule
