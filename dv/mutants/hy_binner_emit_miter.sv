// ============================================================================
// hy_binner_emit_miter.sv : binner emitter against its faulted copy
// ============================================================================

// Both emitters take the windows of one walker, wired as in the binner, and
// must agree on every handshake and on every pushed beat. A beat that is not
// pushed is not compared, because the beat register has no reset.
module hy_binner_emit_miter
  import hy_pkg::*;
  import hy_binner_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_desc_valid,
    input hy_bin_desc_t i_desc,
    input logic         i_room
);

  logic        desc_ready;
  logic        walk_busy;
  logic        win_valid;
  hy_bin_win_t win;
  logic        gold_ready;
  logic        gold_push;
  hy_bin_t     gold_beat;
  logic        gold_busy;
  logic        gate_ready;
  logic        gate_push;
  hy_bin_t     gate_beat;
  logic        gate_busy;

  hy_binner_walk u_walk (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_desc_valid),
      .o_ready(desc_ready),
      .i_desc (i_desc),
      .o_valid(win_valid),
      .i_ready(gold_ready),
      .o_win  (win),
      .o_busy (walk_busy)
  );

  hy_binner_emit u_gold (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(win_valid),
      .o_ready(gold_ready),
      .i_win  (win),
      .o_push (gold_push),
      .i_room (i_room),
      .o_beat (gold_beat),
      .o_busy (gold_busy)
  );

  hy_binner_emit_mutant u_gate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(win_valid),
      .o_ready(gate_ready),
      .i_win  (win),
      .o_push (gate_push),
      .i_room (i_room),
      .o_beat (gate_beat),
      .o_busy (gate_busy)
  );

  // ==========================================================================
  // Reset and comparison
  // ==========================================================================

  // The solver starts every register at any value, so the first clock is a
  // reset clock
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  always_comb begin
    if (started_r) begin
      assert (gold_ready == gate_ready);
      assert (gold_push == gate_push);
      assert (gold_busy == gate_busy);
      assert (!gold_push || gold_beat == gate_beat);
    end
  end

endmodule
