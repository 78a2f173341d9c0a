// ============================================================================
// hy_resolve_writeback_wr.sv : AXI write address, data and response
// ============================================================================

// A segment holds at most 16 beats, so it crosses at most one 4 KiB boundary
// and is sent as one or two bursts. A burst's data may be presented only
// after its address was accepted, so the burst enters the pending FIFO at
// the AW handshake. Markers ride the same queues and pulse o_tile_done when
// every earlier beat has been sent.
module hy_resolve_writeback_wr
  import hy_pkg::*;
  import hy_resolve_writeback_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input hy_desc_t i_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic    i_seg_valid,
    output logic    o_seg_ready,
    input  wb_seg_t i_seg,

    input  logic     i_color_valid,
    output logic     o_color_ready,
    input  wb_beat_t i_color,
    input  logic     i_depth_valid,
    output logic     o_depth_ready,
    input  wb_beat_t i_depth,
    input  logic     i_buffer_valid,
    output logic     o_buffer_ready,
    input  wb_beat_t i_buffer,

    output logic      o_aw_valid,
    input  logic      i_aw_ready,
    output hy_axi_a_t o_aw,
    output logic      o_w_valid,
    input  logic      i_w_ready,
    output hy_axi_w_t o_w,
    input  logic      i_b_valid,
    input  hy_axi_b_t i_b,

    output logic o_tile_done,
    output logic o_err,
    output logic o_idle
);

  localparam int PEND = 8;
  localparam int PEND_W = $clog2(PEND + 1);
  localparam int OUT_W = $clog2(AXI_MAX_WR + 1);

  // ==========================================================================
  // Segment FIFO
  // ==========================================================================

  logic    seg_valid;
  logic    seg_pop;
  wb_seg_t seg;
  logic [2:0] seg_count;

  hy_fifo #(
      .WIDTH($bits(wb_seg_t)),
      .DEPTH(4)
  ) u_seg_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_seg_valid),
      .o_ready(o_seg_ready),
      .i_data (i_seg),
      .o_valid(seg_valid),
      .i_ready(seg_pop),
      .o_data (seg),
      .o_count(seg_count)
  );

  // ==========================================================================
  // Address split
  // ==========================================================================

  logic                   rest_valid_r;
  wb_seg_t                rest_r;
  wb_seg_t                cand;
  logic                   cand_valid;
  logic      [      12:0] cand_room;
  logic                   cand_split;
  logic                   aw_valid_r;
  hy_axi_a_t              aw_r;
  wb_burst_t              aw_burst_r;
  logic                   aw_fire;
  logic                   aw_load;
  logic                   marker_push;
  logic                   pend_push;
  wb_burst_t              pend_in;
  logic      [PEND_W-1:0] pend_count;
  logic                   pend_space;

  assign cand        = rest_valid_r ? rest_r : seg;
  assign cand_valid  = rest_valid_r || seg_valid;
  assign cand_room   = beats_to_4k(cand.addr);
  assign cand_split  = (cand_room < 13'(cand.burst.beats));
  assign aw_fire     = aw_valid_r && i_aw_ready;
  assign pend_space  = (pend_count <= PEND_W'(PEND - 2));

  assign marker_push = cand_valid && cand.burst.marker && !aw_valid_r && pend_space;
  assign aw_load     = cand_valid && !cand.burst.marker && (!aw_valid_r || aw_fire) && pend_space;
  assign seg_pop     = !rest_valid_r && (marker_push || aw_load);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rest_valid_r <= 1'b0;
      aw_valid_r   <= 1'b0;
    end else begin
      if (aw_load) begin
        aw_valid_r   <= 1'b1;
        rest_valid_r <= cand_split;
      end else if (aw_fire) begin
        aw_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      aw_r.addr  <= cand.addr;
      aw_burst_r <= cand.burst;
      if (cand_split) begin
        aw_r.len           <= 8'(cand_room - 13'd1);
        aw_burst_r.beats   <= BEATS_W'(cand_room);
        rest_r             <= cand;
        rest_r.addr        <= {cand.addr[AXI_AW-1:12] + 1'b1, 12'd0};
        rest_r.burst.beats <= cand.burst.beats - BEATS_W'(cand_room);
        rest_r.burst.x0    <= cand.burst.x0 + RT_DIM_W'(cand_room * AXI_WORDS);
      end else begin
        aw_r.len <= 8'(cand.burst.beats - 1'b1);
      end
    end
  end

  assign o_aw_valid = aw_valid_r;
  assign o_aw       = aw_r;

  // ==========================================================================
  // Pending bursts
  // ==========================================================================

  logic      pend_valid;
  logic      pend_pop;
  wb_burst_t pend;

  assign pend_push = aw_fire || marker_push;
  assign pend_in   = marker_push ? cand.burst : aw_burst_r;

  hy_fifo #(
      .WIDTH($bits(wb_burst_t)),
      .DEPTH(PEND)
  ) u_pend_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pend_push),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_data (pend_in),
      .o_valid(pend_valid),
      .i_ready(pend_pop),
      .o_data (pend),
      .o_count(pend_count)
  );

  // ==========================================================================
  // Write data
  // ==========================================================================

  logic     [ BEATS_W-1:0] beat_r;
  logic                    src_valid;
  wb_beat_t                src_beat;
  logic                    w_fire;
  logic                    w_last;
  logic     [RT_DIM_W-1:0] beat_x0;

  assign beat_x0 = pend.x0 + RT_DIM_W'(beat_r * AXI_WORDS);

  always_comb begin
    src_valid = 1'b0;
    src_beat  = '0;
    case (pend.src)
      SRC_COLOR: begin
        src_valid = i_color_valid;
        src_beat  = i_color;
      end
      SRC_DEPTH: begin
        src_valid = i_depth_valid;
        src_beat  = i_depth;
      end
      SRC_BUFFER: begin
        src_valid = i_buffer_valid;
        src_beat  = i_buffer;
      end
      SRC_FILL_COLOR: begin
        src_valid = 1'b1;
        src_beat.data = {AXI_WORDS{i_desc.clear_color}};
        for (int w = 0; w < AXI_WORDS; w++) begin
          src_beat.strb[4*w+:4] = (beat_x0 + RT_DIM_W'(w) < i_desc.width) ? 4'hF : 4'h0;
        end
      end
      SRC_FILL_DS: begin
        src_valid     = 1'b1;
        src_beat.data = {AXI_WORDS{i_desc.clear_stencil, i_desc.clear_depth}};
        src_beat.strb = '1;
      end
      default: begin
      end
    endcase
  end

  assign o_w_valid      = pend_valid && !pend.marker && src_valid;
  assign o_w.data       = src_beat.data;
  assign o_w.strb       = src_beat.strb;
  assign w_last         = (beat_r == pend.beats - 1'b1);
  assign o_w.last       = w_last;
  assign w_fire         = o_w_valid && i_w_ready;
  assign o_color_ready  = w_fire && pend.src == SRC_COLOR;
  assign o_depth_ready  = w_fire && pend.src == SRC_DEPTH;
  assign o_buffer_ready = w_fire && pend.src == SRC_BUFFER;
  assign o_tile_done    = pend_valid && pend.marker;
  assign pend_pop       = o_tile_done || (w_fire && w_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
    end else if (w_fire) begin
      beat_r <= w_last ? '0 : beat_r + 1'b1;
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  logic [OUT_W-1:0] outstanding_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      o_err         <= 1'b0;
    end else begin
      outstanding_r <= outstanding_r + OUT_W'(aw_fire) - OUT_W'(i_b_valid);
      o_err         <= i_b_valid && (i_b == AXI_RESP_SLVERR || i_b == AXI_RESP_DECERR);
    end
  end

  assign o_idle = (seg_count == '0) && !rest_valid_r && !aw_valid_r && (pend_count == '0)
                  && (outstanding_r == '0);

`ifndef SYNTHESIS
  property p_aw_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_aw_valid && !i_aw_ready) |=> o_aw_valid && (o_aw == $past(
        o_aw
    ));
  endproperty
  assert property (p_aw_hold);

  property p_w_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_w_valid && !i_w_ready) |=> o_w_valid && (o_w == $past(
        o_w
    ));
  endproperty
  assert property (p_w_hold);

  property p_burst_len;
    @(posedge i_clk) disable iff (!i_rst_n) o_aw_valid |-> o_aw.len < 8'(MAX_BEATS);
  endproperty
  assert property (p_burst_len);

  property p_no_4k_cross;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_aw_valid |-> ({1'b0, o_aw.addr[11:0]} + ((13'(o_aw.len) + 13'd1) << AXI_SIZE)) <= 13'd4096;
  endproperty
  assert property (p_no_4k_cross);

  property p_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) o_aw_valid |-> o_aw.addr[AXI_SIZE-1:0] == '0;
  endproperty
  assert property (p_aligned);

  property p_b_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> outstanding_r != '0 || aw_fire;
  endproperty
  assert property (p_b_expected);

  // Every strobed word of a color surface beat lies inside the render target
  logic inside_target;

  always_comb begin
    inside_target = 1'b1;
    if (o_w_valid && pend.to_color) begin
      for (int w = 0; w < AXI_WORDS; w++) begin
        if (o_w.strb[4*w+:4] != 4'h0
            && (beat_x0 + RT_DIM_W'(w) >= i_desc.width || pend.y >= i_desc.height)) begin
          inside_target = 1'b0;
        end
      end
    end
  end

  property p_inside_target;
    @(posedge i_clk) disable iff (!i_rst_n) inside_target;
  endproperty
  assert property (p_inside_target);

  property p_pend_room;
    @(posedge i_clk) disable iff (!i_rst_n) pend_push |-> pend_count < PEND_W'(PEND);
  endproperty
  assert property (p_pend_room);
`endif

endmodule
