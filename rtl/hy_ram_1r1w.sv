// ============================================================================
// hy_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

// Read data appears one clock after the read address. A read of the word
// being written in the same clock returns the old contents.
module hy_ram_1r1w #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 64,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_rd_en,
  input  logic [ADDR_W-1:0] i_rd_addr,
  output logic [WIDTH-1:0]  o_rd_data,
  input  logic              i_wr_en,
  input  logic [ADDR_W-1:0] i_wr_addr,
  input  logic [WIDTH-1:0]  i_wr_data
);

  // --------------------------------------------------------------------------
  // Behavioral array
  // --------------------------------------------------------------------------

  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      o_rd_data <= mem_r[i_rd_addr];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem_r[i_wr_addr] <= i_wr_data;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "hy_ram_1r1w: DEPTH below 2");
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      assert (!$isunknown(i_rd_addr))
      else $error("hy_ram_1r1w: unknown read address");
      assert (int'(i_rd_addr) < DEPTH)
      else $error("hy_ram_1r1w: read address out of range");
    end
    if (i_wr_en) begin
      assert (!$isunknown(i_wr_addr))
      else $error("hy_ram_1r1w: unknown write address");
      assert (int'(i_wr_addr) < DEPTH)
      else $error("hy_ram_1r1w: write address out of range");
    end
  end
`endif

endmodule
