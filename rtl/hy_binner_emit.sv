// ============================================================================
// hy_binner_emit.sv : window hits packed into list manager beats
// ============================================================================

module hy_binner_emit
  import hy_pkg::*;
  import hy_binner_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_valid,
    output logic        o_ready,
    input  hy_bin_win_t i_win,

    output logic    o_push,
    input  logic    i_room,
    output hy_bin_t o_beat,

    output logic o_busy
);

  // The newest beat is kept back until it is known whether another beat of
  // its triangle follows, because tri_last must ride on the last beat and a
  // trailing window may have no hits.
  logic               pend_valid_r;
  logic               pend_final_r;
  hy_bin_t            pend_r;
  logic               half_r;
  logic               sent_r;

  // ==========================================================================
  // Hit positions
  // ==========================================================================

  logic    [2:0]      count;
  logic    [3:0][1:0] order;

  always_comb begin
    count = '0;
    order = '0;
    for (int p = 0; p < 4; p++) begin
      if (i_win.hit[p]) begin
        order[count[1:0]] = 2'(p);
        count             = count + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Beat formation
  // ==========================================================================

  logic    beat_forms;
  logic    needs_second;
  logic    beat_final;
  logic    take_beat;
  logic    push_pend;
  hy_bin_t beat;

  assign beat_forms   = i_valid && (half_r || count != '0);
  assign needs_second = !half_r && (count > 3'd2);
  assign beat_final   = i_win.tri_last && !needs_second;
  assign push_pend    = pend_valid_r && (pend_final_r || beat_forms);
  assign o_push       = push_pend && i_room;
  assign take_beat    = beat_forms && (!pend_valid_r || i_room);
  assign o_ready      = i_valid && (beat_forms ? (take_beat && !needs_second) : 1'b1);

  always_comb begin
    logic [1:0] first;
    logic [1:0] second;
    logic       pair;
    first             = half_r ? order[2] : order[0];
    second            = half_r ? order[3] : order[1];
    pair              = half_r ? (count == 3'd4) : (count >= 3'd2);

    beat.rec_valid    = !(i_win.tri_first ? half_r : sent_r);
    beat.rec          = i_win.rec;
    beat.ent_valid    = {pair, 1'b1};
    beat.ent_group    = {pair && i_win.group, i_win.group};
    beat.ent_index[0] = i_win.index[first];
    beat.ent_index[1] = pair ? i_win.index[second] : '0;
    beat.tri_last     = 1'b0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= 1'b0;
      pend_final_r <= 1'b0;
      half_r       <= 1'b0;
      sent_r       <= 1'b0;
    end else begin
      if (take_beat) begin
        pend_valid_r <= 1'b1;
        pend_final_r <= beat_final;
        half_r       <= needs_second;
        sent_r       <= 1'b1;
      end else begin
        if (o_push) begin
          pend_valid_r <= 1'b0;
        end
        if (i_valid && !beat_forms) begin
          sent_r <= i_win.tri_first ? 1'b0 : sent_r;
          if (i_win.tri_last) begin
            pend_final_r <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_beat) begin
      pend_r <= beat;
    end
  end

  always_comb begin
    o_beat          = pend_r;
    o_beat.tri_last = pend_final_r;
  end

  assign o_busy = pend_valid_r || half_r;

`ifndef SYNTHESIS
  // Two entries of one beat never share a bank
  property p_banks_differ;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_push && o_beat.ent_valid[1]
        |-> (o_beat.ent_index[0][0] != o_beat.ent_index[1][0])
            || (o_beat.ent_index[0][TILE_COORD_W] != o_beat.ent_index[1][TILE_COORD_W])
            || o_beat.ent_group[0];
  endproperty
  assert property (p_banks_differ);

  property p_group_banks_differ;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_push && o_beat.ent_valid[1] && o_beat.ent_group[0]
        |-> (o_beat.ent_index[0][0] != o_beat.ent_index[1][0])
            || (o_beat.ent_index[0][GROUP_COORD_W] != o_beat.ent_index[1][GROUP_COORD_W]);
  endproperty
  assert property (p_group_banks_differ);

  property p_entry_present;
    @(posedge i_clk) disable iff (!i_rst_n) o_push |-> o_beat.ent_valid[0];
  endproperty
  assert property (p_entry_present);

  property p_half_holds_window;
    @(posedge i_clk) disable iff (!i_rst_n) half_r |-> i_valid;
  endproperty
  assert property (p_half_holds_window);
`endif

endmodule
