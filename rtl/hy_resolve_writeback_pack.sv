// ============================================================================
// hy_resolve_writeback_pack.sv : tile memory quads to AXI write beats
// ============================================================================

// A read is reserved before it is issued, so the landing FIFO always has room
// for the returning group. A group holds GROUP horizontally adjacent quads,
// sent whole in quad order.
module hy_resolve_writeback_pack
  import hy_pkg::*;
  import hy_resolve_writeback_pkg::*;
#(
    parameter int LAND  = 8,
    parameter int GROUP = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_reserve,
    output logic o_room,
    output logic o_none_in_flight,

    input logic                    i_data_valid,
    input hy_tm_data_t [GROUP-1:0] i_data,

    output logic              o_beat_valid,
    input  logic              i_beat_ready,
    output logic [AXI_DW-1:0] o_beat
);

  localparam int CNT_W = $clog2(LAND + 1);
  localparam int EMIT_WORDS = GROUP * QUAD_SAMPLES;
  localparam int EMIT_BEATS = EMIT_WORDS / AXI_WORDS;
  localparam int EMIT_W = $clog2(EMIT_BEATS + 1);

  // ==========================================================================
  // Reservations and landing FIFO
  // ==========================================================================

  logic                    land_valid;
  logic                    land_ready;
  hy_tm_data_t [GROUP-1:0] land_data;
  logic        [CNT_W-1:0] land_count;
  logic        [CNT_W-1:0] reserved_r;
  logic                    pop;

  assign o_room           = (reserved_r != CNT_W'(LAND));
  assign o_none_in_flight = (reserved_r == land_count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
    end else begin
      reserved_r <= reserved_r + CNT_W'(i_reserve) - CNT_W'(pop);
    end
  end

  hy_fifo #(
      .WIDTH(GROUP * $bits(hy_tm_data_t)),
      .DEPTH(LAND)
  ) u_land_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_data_valid),
      .o_ready(land_ready),
      .i_data (i_data),
      .o_valid(land_valid),
      .i_ready(pop),
      .o_data (land_data),
      .o_count(land_count)
  );

  // ==========================================================================
  // Emit
  // ==========================================================================

  logic [EMIT_WORDS-1:0][31:0] emit_data_r;
  logic [    EMIT_W-1:0]       emit_left_r;
  logic [    EMIT_W-1:0]       emit_index_r;
  logic                        emit_free;
  logic                        beat_push;
  logic                        beat_ready;
  logic [    AXI_DW-1:0]       beat;

  assign beat_push = (emit_left_r != '0) && beat_ready;
  assign emit_free = (emit_left_r == '0) || (beat_push && emit_left_r == EMIT_W'(1));
  assign pop       = land_valid && emit_free;

  always_ff @(posedge i_clk) begin
    if (pop) begin
      emit_data_r <= land_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_left_r  <= '0;
      emit_index_r <= '0;
    end else if (pop) begin
      emit_left_r  <= EMIT_W'(EMIT_BEATS);
      emit_index_r <= '0;
    end else if (beat_push) begin
      emit_left_r  <= emit_left_r - 1'b1;
      emit_index_r <= emit_index_r + 1'b1;
    end
  end

  assign beat = emit_data_r[AXI_WORDS*emit_index_r+:AXI_WORDS];

  hy_fifo #(
      .WIDTH(AXI_DW),
      .DEPTH(2)
  ) u_beat_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(emit_left_r != '0),
      .o_ready(beat_ready),
      .i_data (beat),
      .o_valid(o_beat_valid),
      .i_ready(i_beat_ready),
      .o_data (o_beat),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

`ifndef SYNTHESIS
  property p_land_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_data_valid |-> land_ready;
  endproperty
  assert property (p_land_room);

  property p_data_reserved;
    @(posedge i_clk) disable iff (!i_rst_n) land_count <= reserved_r;
  endproperty
  assert property (p_data_reserved);

  property p_reserve_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_reserve |-> o_room;
  endproperty
  assert property (p_reserve_room);
`endif

endmodule
