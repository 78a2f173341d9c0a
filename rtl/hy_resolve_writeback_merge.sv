// ============================================================================
// hy_resolve_writeback_merge.sv : writeback segment merge
// ============================================================================

module hy_resolve_writeback_merge
  import hy_resolve_writeback_pkg::*;
#(
    parameter int SOURCES = 3
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic    [SOURCES-1:0] i_seg_valid,
    output logic    [SOURCES-1:0] o_seg_ready,
    input  wb_seg_t [SOURCES-1:0] i_seg,
    output logic                  o_merge_valid,
    input  logic                  i_merge_ready,
    output wb_seg_t               o_merge_seg
);

  // Each source's marker follows its own segments, so o_tile_done still
  // means that every write of that tile has been issued
  logic [SOURCES-1:0] grant;

  hy_arb_rr #(
      .N(SOURCES)
  ) u_merge_arb (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_req  (i_seg_valid),
      .i_take (i_merge_ready),
      .o_grant(grant)
  );

  always_comb begin
    o_merge_seg = '0;
    for (int s = 0; s < SOURCES; s++) begin
      if (grant[s]) begin
        o_merge_seg = i_seg[s];
      end
    end
  end

  assign o_merge_valid = (i_seg_valid != '0);
  assign o_seg_ready   = i_merge_ready ? grant : '0;

`ifndef SYNTHESIS
  property p_one_segment;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        i_seg_valid & o_seg_ready
    );
  endproperty
  assert property (p_one_segment);
`endif

endmodule
