// ============================================================================
// hy_depth_stencil_fetch.sv : tile buffer word with forwarding
// ============================================================================

// Sources are in priority order, lowest index first. A stage holds at most
// one access per bank, so only the order between stages matters.
module hy_depth_stencil_fetch
  import hy_pkg::*;
#(
    parameter int FWD_N = 4
) (
    // Clock and reset are used by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hy_tm_addr_t             i_addr,
    input  hy_tm_data_t             i_word,
    input  logic        [FWD_N-1:0] i_fwd_valid,
    input  hy_tm_addr_t [FWD_N-1:0] i_fwd_addr,
    input  hy_tm_data_t [FWD_N-1:0] i_fwd_data,
    output hy_tm_data_t             o_word
);

  always_comb begin
    o_word = i_word;
    for (int i = FWD_N - 1; i >= 0; i--) begin
      if (i_fwd_valid[i] && (i_fwd_addr[i] == i_addr)) begin
        o_word = i_fwd_data[i];
      end
    end
  end

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [FWD_N-1:0] hit;
  logic [FWD_N-1:0] first_hit;

  always_comb begin
    for (int i = 0; i < FWD_N; i++) begin
      hit[i] = i_fwd_valid[i] && (i_fwd_addr[i] == i_addr);
    end
    first_hit = hit & ~(hit - 1'b1);
  end

  for (genvar i = 0; i < FWD_N; i++) begin : g_fwd_check
    property p_first_source_wins;
      @(posedge i_clk) disable iff (!i_rst_n) first_hit[i] |-> (o_word == i_fwd_data[i]);
    endproperty
    assert property (p_first_source_wins);
  end

  property p_read_word_without_hit;
    @(posedge i_clk) disable iff (!i_rst_n) (hit == '0) |-> (o_word == i_word);
  endproperty
  assert property (p_read_word_without_hit);
`endif

endmodule
