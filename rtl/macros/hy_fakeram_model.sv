// ============================================================================
// hy_fakeram_model.sv : behavioral model of a one-port fakeram macro
// ============================================================================

module hy_fakeram_model #(
    parameter  int WORDS  = 64,
    parameter  int BITS   = 32,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [  BITS-1:0] wd_in,
    output logic [  BITS-1:0] rd_out
);

  logic [BITS-1:0] mem[WORDS];

  // The output is unknown after a write and holds while the macro is not
  // enabled, so a wrapper that needs read data to survive a write must keep
  // its own copy.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

`ifndef SYNTHESIS
  always_ff @(posedge clk) begin
    assert (!$isunknown(ce_in))
    else $error("%m: unknown ce_in");
    if (ce_in) begin
      assert (!$isunknown({we_in, addr_in}))
      else $error("%m: unknown we_in or addr_in");
    end
  end
`endif

endmodule
