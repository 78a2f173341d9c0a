// ============================================================================
// hy_arb_rr.sv : round-robin arbiter
// ============================================================================

// Priority moves past the winner only when the grant is taken, so a
// requester that holds its request is served within N grants.
module hy_arb_rr #(
    parameter int N = 2
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic [N-1:0] i_req,
    input  logic         i_take,
    output logic [N-1:0] o_grant
);

  logic [  N-1:0] prio_r;
  logic [2*N-1:0] req_double;
  logic [2*N-1:0] grant_double;

  // --------------------------------------------------------------------------
  // Grant from the rotating priority
  // --------------------------------------------------------------------------

  // Positions 0 to i
  function automatic logic [N-1:0] low_mask(int i);
    logic [N-1:0] mask;
    for (int b = 0; b < N; b++) begin
      mask[b] = (b <= i);
    end
    return mask;
  endfunction

  always_comb begin
    logic found;
    req_double   = {i_req, i_req};
    grant_double = '0;
    found        = 1'b0;
    for (int i = 0; i < 2 * N; i++) begin
      if (!found && req_double[i] && (i >= N || (prio_r & low_mask(i)) != '0)) begin
        grant_double[i] = 1'b1;
        found           = 1'b1;
      end
    end
  end

  assign o_grant = grant_double[N-1:0] | grant_double[2*N-1:N];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prio_r <= N'(1);
    end else if (i_take && (o_grant != '0)) begin
      prio_r <= (N > 1) ? ((o_grant << 1) | (o_grant >> (N - 1))) : o_grant;
    end
  end

`ifndef SYNTHESIS
  logic one_grant;

  assign one_grant = (o_grant & (o_grant - 1'b1)) == '0;

  property p_onehot_grant;
    @(posedge i_clk) disable iff (!i_rst_n) one_grant;
  endproperty
  assert property (p_onehot_grant);

  property p_grant_requested;
    @(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0;
  endproperty
  assert property (p_grant_requested);
`endif

endmodule
