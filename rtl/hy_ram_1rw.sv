// ============================================================================
// hy_ram_1rw.sv : single-port RAM wrapper
// ============================================================================

// One access per clock. Read data appears one clock after the address and
// holds until the next read.
module hy_ram_1rw #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 64,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              i_clk,
  input  logic              i_en,
  input  logic              i_we,
  input  logic [ADDR_W-1:0] i_addr,
  input  logic [WIDTH-1:0]  i_wr_data,
  output logic [WIDTH-1:0]  o_rd_data
);

  // --------------------------------------------------------------------------
  // Behavioral array
  // --------------------------------------------------------------------------

  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wr_data;
      end else begin
        o_rd_data <= mem_r[i_addr];
      end
    end
  end

`ifndef SYNTHESIS
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      assert (!$isunknown(i_addr))
      else $error("hy_ram_1rw: unknown address");
      assert (int'(i_addr) < DEPTH)
      else $error("hy_ram_1rw: address out of range");
    end
  end
`endif

endmodule
