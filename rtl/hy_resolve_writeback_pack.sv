// ============================================================================
// hy_resolve_writeback_pack.sv : tile memory quads to AXI write beats
// ============================================================================

// A read is reserved (its meta pushed) before it is issued, so the landing
// FIFO always has room for the returning group. A group holds GROUP
// horizontally adjacent quads. Resolve groups fill one quad row of a block
// and leave as the row's two pixel rows.
module hy_resolve_writeback_pack
  import hy_pkg::*;
  import hy_resolve_writeback_pkg::*;
#(
    parameter int  LAND    = 8,
    parameter bit  RESOLVE = 1'b1,
    parameter int  GROUP   = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_wide,

    input  logic     i_reserve,
    input  wb_meta_t i_meta,
    output logic     o_room,
    output logic     o_none_in_flight,

    input logic                    i_data_valid,
    input hy_tm_data_t [GROUP-1:0] i_data,

    output logic     o_beat_valid,
    input  logic     i_beat_ready,
    output wb_beat_t o_beat
);

  localparam int CNT_W = $clog2(LAND + 1);
  localparam int EMIT_WORDS = GROUP * QUAD_SAMPLES;
  localparam int EMIT_BEATS = EMIT_WORDS / AXI_WORDS;
  localparam int ROW_WORDS = BLOCK_PX;
  localparam int PAIR_WORDS = 2 * ROW_WORDS;
  localparam int HOLD_WORDS = (EMIT_WORDS > 2 * PAIR_WORDS) ? EMIT_WORDS : 2 * PAIR_WORDS;
  localparam int HOLD_BEATS = HOLD_WORDS / AXI_WORDS;
  localparam int EMIT_W = $clog2(HOLD_BEATS + 1);
  localparam int PX_W = $clog2(PAIR_WORDS);

  // ==========================================================================
  // Meta and landing FIFOs
  // ==========================================================================

  logic                    meta_valid;
  wb_meta_t                meta;
  logic        [CNT_W-1:0] meta_count;
  logic                    land_valid;
  logic                    land_ready;
  hy_tm_data_t [GROUP-1:0] land_data;
  logic        [CNT_W-1:0] land_count;
  logic                    pop;

  hy_fifo #(
      .WIDTH($bits(wb_meta_t)),
      .DEPTH(LAND)
  ) u_meta_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_reserve),
      .o_ready(o_room),
      .i_data (i_meta),
      .o_valid(meta_valid),
      .i_ready(pop),
      .o_data (meta),
      .o_count(meta_count)
  );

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

  assign o_none_in_flight = (meta_count == land_count);

  // ==========================================================================
  // Box filter
  // ==========================================================================

  function automatic logic [31:0] box(logic wide, logic [3:0][31:0] sample);
    logic [3:0][11:0] sum;
    logic [3:0][ 9:0] chan;
    sum = '0;
    for (int s = 0; s < 4; s++) begin
      if (wide) begin
        sum[0] += 12'(sample[s][9:0]);
        sum[1] += 12'(sample[s][19:10]);
        sum[2] += 12'(sample[s][29:20]);
        sum[3] += 12'(sample[s][31:30]);
      end else begin
        sum[0] += 12'(sample[s][7:0]);
        sum[1] += 12'(sample[s][15:8]);
        sum[2] += 12'(sample[s][23:16]);
        sum[3] += 12'(sample[s][31:24]);
      end
    end
    for (int c = 0; c < 4; c++) begin
      chan[c] = 10'((sum[c] + 12'd2) >> 2);
    end
    if (wide) begin
      return {chan[3][1:0], chan[2], chan[1], chan[0]};
    end
    return {chan[3][7:0], chan[2][7:0], chan[1][7:0], chan[0][7:0]};
  endfunction

  // ==========================================================================
  // Row assembly and emit
  // ==========================================================================

  logic [2*PAIR_WORDS-1:0][31:0]       acc_r;
  logic [  HOLD_WORDS-1:0][31:0]       emit_data_r;
  logic [  HOLD_WORDS-1:0][31:0]       row_data;
  logic                                emit_resolve_r;
  logic                                emit_pair_r;
  logic [  PAIR_WORDS-1:0]             emit_px_valid_r;
  logic [      EMIT_W-1:0]             emit_left_r;
  logic [      EMIT_W-1:0]             emit_index_r;
  logic                                emit_last;
  logic                                emit_free;
  logic                                beat_push;
  logic                                beat_ready;
  logic [       GROUP-1:0][ 3:0][31:0] resolved;
  logic                                quad_ends_row;
  logic [2*PAIR_WORDS-1:0][31:0]       acc_next;

  assign beat_push = (emit_left_r != '0) && beat_ready;
  assign emit_last = beat_push && (emit_left_r == EMIT_W'(1));
  assign emit_free = (emit_left_r == '0) || emit_last;

  always_comb begin
    for (int j = 0; j < GROUP; j++) begin
      for (int p = 0; p < 4; p++) begin
        resolved[j][p] = box(i_wide, land_data[j][SAMPLES*p+:SAMPLES]);
      end
    end
  end

  // Pixels p0 p1 go to the top row and p2 p3 to the bottom row
  always_comb begin
    logic [2:0] column;
    acc_next = acc_r;
    for (int j = 0; j < GROUP; j++) begin
      column                          = meta.column + 3'(j);
      acc_next[2*column]              = resolved[j][0];
      acc_next[2*column+1]            = resolved[j][1];
      acc_next[PAIR_WORDS+2*column]   = resolved[j][2];
      acc_next[PAIR_WORDS+2*column+1] = resolved[j][3];
    end
  end

  // A single block row sends its top and bottom rows back to back
  always_comb begin
    row_data = '0;
    if (meta.pair) begin
      row_data[2*PAIR_WORDS-1:0] = acc_next;
    end else begin
      row_data[ROW_WORDS-1:0]           = acc_next[ROW_WORDS-1:0];
      row_data[2*ROW_WORDS-1:ROW_WORDS] = acc_next[PAIR_WORDS+ROW_WORDS-1:PAIR_WORDS];
    end
  end

  assign quad_ends_row = !RESOLVE || !meta.resolve
                         || (4'(meta.column) + 4'(GROUP) == (meta.pair ? 4'd8 : 4'd4));
  assign pop = land_valid && (!quad_ends_row || emit_free);

  always_ff @(posedge i_clk) begin
    if (pop && RESOLVE && meta.resolve) begin
      acc_r <= acc_next;
    end
    if (pop && quad_ends_row) begin
      emit_data_r     <= (RESOLVE && meta.resolve) ? row_data : (32 * HOLD_WORDS)'(land_data);
      emit_resolve_r  <= RESOLVE && meta.resolve;
      emit_pair_r     <= meta.pair;
      emit_px_valid_r <= meta.px_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emit_left_r  <= '0;
      emit_index_r <= '0;
    end else if (pop && quad_ends_row) begin
      emit_index_r <= '0;
      if (RESOLVE && meta.resolve) begin
        emit_left_r <= EMIT_W'(ROW_BEATS) << (2'(meta.keep_bottom) + 2'(meta.pair));
      end else begin
        emit_left_r <= EMIT_W'(EMIT_BEATS);
      end
    end else if (beat_push) begin
      emit_left_r  <= emit_left_r - 1'b1;
      emit_index_r <= emit_index_r + 1'b1;
    end
  end

  // ==========================================================================
  // Output FIFO
  // ==========================================================================

  wb_beat_t beat;

  // Pixel of a beat word, counted from the start of its pixel row
  function automatic logic [PX_W-1:0] px_index(logic pair, logic [PX_W-1:0] word);
    return pair ? word : (word & PX_W'(ROW_WORDS - 1));
  endfunction

  always_comb begin
    beat.data = emit_data_r[AXI_WORDS*emit_index_r+:AXI_WORDS];
    for (int w = 0; w < AXI_WORDS; w++) begin
      if (emit_resolve_r && !emit_px_valid_r[px_index(
              emit_pair_r, PX_W'(AXI_WORDS*emit_index_r+w)
          )]) begin
        beat.strb[4*w+:4] = 4'h0;
      end else begin
        beat.strb[4*w+:4] = 4'hF;
      end
    end
  end

  hy_fifo #(
      .WIDTH($bits(wb_beat_t)),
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
    @(posedge i_clk) disable iff (!i_rst_n) land_count <= meta_count;
  endproperty
  assert property (p_data_reserved);

  property p_meta_with_data;
    @(posedge i_clk) disable iff (!i_rst_n) land_valid |-> meta_valid;
  endproperty
  assert property (p_meta_with_data);

  property p_reserve_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_reserve |-> o_room;
  endproperty
  assert property (p_reserve_room);
`endif

endmodule
