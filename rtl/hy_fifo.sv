// ============================================================================
// hy_fifo.sv : synchronous valid-ready FIFO
// ============================================================================

// Output is taken from flops, so a write is visible one clock later. A queue
// of more than FLOP_BITS keeps its body in a hy_ram_1r1w and reads ahead into
// a two-entry output buffer, with the same latency and rate.
module hy_fifo #(
    parameter  int WIDTH = 32,
    parameter  int DEPTH = 4,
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

  localparam int FLOP_BITS = 4096;
  localparam bit USE_RAM = (WIDTH * DEPTH > FLOP_BITS) && (DEPTH >= 4);

  // --------------------------------------------------------------------------
  // Count and pointer step
  // --------------------------------------------------------------------------

  function automatic logic [PTR_W-1:0] ptr_inc(logic [PTR_W-1:0] ptr, int words);
    return (ptr == PTR_W'(words - 1)) ? '0 : ptr + 1'b1;
  endfunction

  logic [CNT_W-1:0] count_r;
  logic             push;
  logic             pop;

  assign o_ready = (count_r != CNT_W'(DEPTH));
  assign push    = i_valid && o_ready;
  assign pop     = o_valid && i_ready;
  assign o_count = count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_r + CNT_W'(push) - CNT_W'(pop);
    end
  end

  if (!USE_RAM) begin : g_flops

    // ------------------------------------------------------------------------
    // Flop storage
    // ------------------------------------------------------------------------

    logic [PTR_W-1:0] wr_ptr_r;
    logic [PTR_W-1:0] rd_ptr_r;
    logic [WIDTH-1:0] mem_r    [DEPTH];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
      end else begin
        if (push) begin
          wr_ptr_r <= ptr_inc(wr_ptr_r, DEPTH);
        end
        if (pop) begin
          rd_ptr_r <= ptr_inc(rd_ptr_r, DEPTH);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (push) begin
        mem_r[wr_ptr_r] <= i_data;
      end
    end

    assign o_valid = (count_r != '0);
    assign o_data  = mem_r[rd_ptr_r];

  end else begin : g_ram

    // ------------------------------------------------------------------------
    // RAM body and output buffer
    // ------------------------------------------------------------------------

    // While the RAM holds entries the output buffer plus the read in flight
    // hold exactly two, so the RAM never needs more than DEPTH - 2 words and
    // its read and write addresses differ whenever both are used.
    localparam int RAM_DEPTH = DEPTH - 2;
    localparam int RAM_PTR_W = $clog2(RAM_DEPTH);
    localparam int RAM_CNT_W = $clog2(RAM_DEPTH + 1);

    logic [RAM_PTR_W-1:0] ram_wr_ptr_r;
    logic [RAM_PTR_W-1:0] ram_rd_ptr_r;
    logic [RAM_CNT_W-1:0] ram_count_r;
    logic                 ram_wr;
    logic                 ram_rd;
    logic                 rd_pending_r;
    logic [    WIDTH-1:0] ram_rd_data;

    logic [    WIDTH-1:0] out_r        [2];
    logic                 out_head_r;
    logic [          1:0] out_count_r;
    logic [          1:0] out_used;
    logic                 bypass;

    // Buffer words still taken after this clock, counting the read in flight
    assign out_used = out_count_r + 2'(rd_pending_r) - 2'(pop);
    assign bypass   = push && (ram_count_r == '0) && (out_used != 2'd2);

    // Both enables wait for reset to end, because the pointers are unknown
    // until then and the RAM checks its addresses on every enabled clock
    assign ram_wr   = i_rst_n && push && !bypass;
    assign ram_rd   = i_rst_n && (ram_count_r != '0) && (out_used != 2'd2);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ram_wr_ptr_r <= '0;
        ram_rd_ptr_r <= '0;
        ram_count_r  <= '0;
        rd_pending_r <= 1'b0;
      end else begin
        if (ram_wr) begin
          ram_wr_ptr_r <= RAM_PTR_W'(ptr_inc(PTR_W'(ram_wr_ptr_r), RAM_DEPTH));
        end
        if (ram_rd) begin
          ram_rd_ptr_r <= RAM_PTR_W'(ptr_inc(PTR_W'(ram_rd_ptr_r), RAM_DEPTH));
        end
        ram_count_r  <= ram_count_r + RAM_CNT_W'(ram_wr) - RAM_CNT_W'(ram_rd);
        rd_pending_r <= ram_rd;
      end
    end

    hy_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(RAM_DEPTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rd_en  (ram_rd),
        .i_rd_addr(ram_rd_ptr_r),
        .o_rd_data(ram_rd_data),
        .i_wr_en  (ram_wr),
        .i_wr_addr(ram_wr_ptr_r),
        .i_wr_data(i_data)
    );

    // Returning read data is older than a bypassed word that arrives in the
    // same clock, so it takes the tail and the bypassed word the slot after
    logic out_tail;
    logic bypass_slot;

    assign out_tail    = out_head_r ^ out_count_r[0];
    assign bypass_slot = out_tail ^ rd_pending_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_head_r  <= 1'b0;
        out_count_r <= '0;
      end else begin
        out_head_r  <= out_head_r ^ pop;
        out_count_r <= out_count_r + 2'(rd_pending_r) + 2'(bypass) - 2'(pop);
      end
    end

    always_ff @(posedge i_clk) begin
      if (rd_pending_r) begin
        out_r[out_tail] <= ram_rd_data;
      end
      if (bypass) begin
        out_r[bypass_slot] <= i_data;
      end
    end

    assign o_valid = (out_count_r != '0);
    assign o_data  = out_r[out_head_r];

`ifndef SYNTHESIS
    property p_buffer_range;
      @(posedge i_clk) disable iff (!i_rst_n) out_count_r <= 2'd2;
    endproperty
    assert property (p_buffer_range);

    property p_ram_backed_by_buffer;
      @(posedge i_clk) disable iff (!i_rst_n)
        (ram_count_r != '0) |-> (out_count_r + 2'(rd_pending_r) == 2'd2);
    endproperty
    assert property (p_ram_backed_by_buffer);

    property p_ram_count_range;
      @(posedge i_clk) disable iff (!i_rst_n) ram_count_r <= RAM_CNT_W'(RAM_DEPTH);
    endproperty
    assert property (p_ram_count_range);

    property p_count_split;
      @(posedge i_clk) disable iff (!i_rst_n)
        count_r == CNT_W'(ram_count_r) + CNT_W'(out_count_r) + CNT_W'(rd_pending_r);
    endproperty
    assert property (p_count_split);
`endif

  end

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  property p_hold_valid;
    @(posedge i_clk) disable iff (!i_rst_n) (o_valid && !i_ready) |=> o_valid;
  endproperty
  assert property (p_hold_valid);

  property p_hold_data;
    @(posedge i_clk) disable iff (!i_rst_n) (o_valid && !i_ready) |=> $stable(
        o_data
    );
  endproperty
  assert property (p_hold_data);

  property p_valid_when_filled;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid == (count_r != '0);
  endproperty
  assert property (p_valid_when_filled);

  property p_count_range;
    @(posedge i_clk) disable iff (!i_rst_n) count_r <= CNT_W'(DEPTH);
  endproperty
  assert property (p_count_range);
`endif

endmodule
