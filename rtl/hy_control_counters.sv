// ============================================================================
// hy_control_counters.sv : performance counters and their read path
// ============================================================================

module hy_control_counters #(
  parameter int COUNTERS = 18,
  parameter int INC_W    = 2,
  localparam int INDEX_W = $clog2(COUNTERS)
) (
  input  logic                           i_clk,
  input  logic                           i_rst_n,
  input  logic [COUNTERS-1:0][INC_W-1:0] i_inc,
  input  logic                           i_clear,
  input  logic                           i_freeze,
  input  logic                           i_rd,
  input  logic [INDEX_W-1:0]             i_rd_index,
  input  logic                           i_rd_hi,
  output logic [31:0]                    o_rd_data
);

  logic [COUNTERS-1:0][63:0] count_r;
  logic [31:0]               hi_shadow_r;

  // ==========================================================================
  // Counting
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      count_r <= '0;
    end else if (!i_freeze) begin
      for (int k = 0; k < COUNTERS; k++) begin
        count_r[k] <= count_r[k] + 64'(i_inc[k]);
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
  property p_index_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd |-> (int'(i_rd_index) < COUNTERS);
  endproperty
  assert property (p_index_range);
`endif

endmodule
