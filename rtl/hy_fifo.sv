// ============================================================================
// hy_fifo.sv : synchronous valid-ready FIFO
// ============================================================================

// Output is taken straight from the flop storage, so a write is visible
// one clock later. Deep or wide queues belong in a hy_ram_1r1w instead.
module hy_fifo #(
  parameter int WIDTH = 32,
  parameter int DEPTH = 4,
  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int CNT_W = $clog2(DEPTH + 1)
) (
  input  logic             i_clk,
  input  logic             i_rst_n,
  input  logic             i_valid,
  output logic             o_ready,
  input  logic [WIDTH-1:0] i_data,
  output logic             o_valid,
  input  logic             i_ready,
  output logic [WIDTH-1:0] o_data,
  output logic [CNT_W-1:0] o_count
);

  // --------------------------------------------------------------------------
  // Pointers and count
  // --------------------------------------------------------------------------

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [CNT_W-1:0] count_r;
  logic             push;
  logic             pop;

  assign o_ready = (count_r != CNT_W'(DEPTH));
  assign o_valid = (count_r != '0);
  assign push    = i_valid && o_ready;
  assign pop     = o_valid && i_ready;
  assign o_count = count_r;

  function automatic logic [PTR_W-1:0] ptr_inc(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (push) begin
        wr_ptr_r <= ptr_inc(wr_ptr_r);
      end
      if (pop) begin
        rd_ptr_r <= ptr_inc(rd_ptr_r);
      end
      count_r <= count_r + CNT_W'(push) - CNT_W'(pop);
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  assign o_data = mem_r[rd_ptr_r];

`ifndef SYNTHESIS
  property p_hold_valid;
    @(posedge i_clk) disable iff (!i_rst_n) (o_valid && !i_ready) |=> o_valid;
  endproperty
  assert property (p_hold_valid);

  property p_count_range;
    @(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH);
  endproperty
  assert property (p_count_range);
`endif

endmodule
