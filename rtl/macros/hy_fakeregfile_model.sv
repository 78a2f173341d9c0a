// ============================================================================
// hy_fakeregfile_model.sv : behavioral model of a fakeregfile macro
// ============================================================================

module hy_fakeregfile_model #(
    parameter  int WORDS  = 64,
    parameter  int BITS   = 64,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [  BITS-1:0] rdata_out,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [  BITS-1:0] wdata_in,
    input  logic [  BITS-1:0] wmask_in
);

  logic [BITS-1:0] mem[WORDS];

  // Read port
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  // Write port, masked per bit
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

`ifndef SYNTHESIS
  always_ff @(posedge rclk) begin
    assert (!$isunknown(ren_in))
    else $error("%m: unknown ren_in");
    if (ren_in) begin
      assert (!$isunknown(raddr_in))
      else $error("%m: unknown raddr_in");
    end
  end

  always_ff @(posedge wclk) begin
    assert (!$isunknown(wen_in))
    else $error("%m: unknown wen_in");
    if (wen_in) begin
      assert (!$isunknown(waddr_in))
      else $error("%m: unknown waddr_in");
    end
  end
`endif

endmodule
