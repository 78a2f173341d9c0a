// ============================================================================
// hy_setup_flags.sv : setup pipeline valid, advance and area flags
// ============================================================================

module hy_setup_flags
  import hy_setup_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_work_valid,
    output logic               o_work_ready,
    input  logic               i_skid_valid,
    output logic               o_adv,
    input  logic               i_area_swap,
    input  logic               i_area_zero,
    input  logic [        5:0] i_area_lead,
    // Read only by the range check
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [RECIP_W-1:0] i_recip,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               o_normal_swap,
    output logic [        5:0] o_grad_lead,
    output logic               o_box_swap,
    output logic               o_swap,
    output logic               o_zero,
    output logic               o_valid
);

  // ==========================================================================
  // Valid and advance
  // ==========================================================================

  logic adv;
  logic valid_r[STAGES];

  // The pipeline advances on its own registers. An item that the rasterizer
  // does not take is parked in the skid register, so the rasterizer's ready,
  // which arrives late, never reaches the wide stage enables.
  assign adv          = !valid_r[ST_OUT] || !i_skid_valid;
  assign o_work_ready = adv && i_rst_n;
  assign o_adv        = adv;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < STAGES; s++) begin
        valid_r[s] <= 1'b0;
      end
    end else if (adv) begin
      valid_r[0] <= i_work_valid;
      for (int s = 1; s < STAGES; s++) begin
        valid_r[s] <= valid_r[s-1];
      end
    end
  end

  // ==========================================================================
  // Area flags
  // ==========================================================================

  logic       swap_r[STAGES];
  logic       zero_r[STAGES];
  logic [5:0] lead_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (adv) begin
      swap_r[ST_ABS+1]  <= i_area_swap;
      zero_r[ST_ABS+1]  <= i_area_zero;
      lead_r[ST_NORM+1] <= i_area_lead;
      for (int s = ST_ABS + 2; s < STAGES; s++) begin
        swap_r[s] <= swap_r[s-1];
        zero_r[s] <= zero_r[s-1];
      end
      for (int s = ST_NORM + 2; s <= ST_NR; s++) begin
        lead_r[s] <= lead_r[s-1];
      end
    end
  end

  // ==========================================================================
  // Taps
  // ==========================================================================

  assign o_normal_swap = swap_r[ST_R2-1];
  assign o_grad_lead   = lead_r[ST_NR];
  assign o_box_swap    = swap_r[ST_GPROD-1];
  assign o_swap        = swap_r[ST_GPROD];
  assign o_zero        = zero_r[ST_GPROD];
  assign o_valid       = valid_r[ST_OUT];

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  property p_work_ready_follows;
    @(posedge i_clk) disable iff (!i_rst_n) (i_skid_valid && valid_r[ST_OUT]) |-> !o_work_ready;
  endproperty
  assert property (p_work_ready_follows);

  property p_recip_range;
    @(posedge i_clk) disable iff (!i_rst_n)
      (valid_r[ST_R2] && !zero_r[ST_R2]) |-> (i_recip > RECIP_W'(1 << 22));
  endproperty
  assert property (p_recip_range)
  else $error("reciprocal %0d out of range", i_recip);
`endif

endmodule
