// ============================================================================
// hy_depth_stencil.sv : depth and stencil unit
// ============================================================================

module hy_depth_stencil
  import hy_pkg::*;
  import hy_depth_stencil_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the clear values are taken from the descriptor
    input hy_desc_t        i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input hy_state_table_t i_state_table,

    // Tile start
    input logic          i_tile_start_valid,
    input hy_tile_info_t i_tile_start,

    // Early test
    input  logic      [LANES-1:0] i_tquad_valid,
    output logic                  o_tquad_ready,
    input  hy_tquad_t [LANES-1:0] i_tquad,
    output logic      [LANES-1:0] o_early_valid,
    input  logic                  i_early_ready,
    output hy_tquad_t [LANES-1:0] o_early,

    // Late test
    input  logic         [LANES-1:0] i_ready_valid,
    output logic                     o_ready_ready,
    input  hy_ready_t    [LANES-1:0] i_ready,
    output logic         [LANES-1:0] o_blend_valid,
    input  logic                     i_blend_ready,
    output hy_blend_in_t [LANES-1:0] o_blend,

    // Coarse bounds
    output hy_bounds_array_t                                  o_bounds,
    output logic             [TILE_BUFS-1:0][            7:0] o_bounds_seq,
    output logic             [TILE_BUFS-1:0]                  o_bounds_live,
    output logic             [    LANES-1:0]                  o_pend_dec_valid,
    output logic             [    LANES-1:0][      BUF_W-1:0] o_pend_dec_buf,
    output logic             [    LANES-1:0][BLOCK_IDX_W-1:0] o_pend_dec_blk,

    // Writeback side ports
    input  logic        i_ds_rd_valid,
    output logic        o_ds_rd_ready,
    input  hy_tm_addr_t i_ds_rd_addr,
    output logic        o_ds_rd_data_valid,
    output hy_tm_data_t o_ds_rd_data,
    input  logic        i_ds_wr_valid,
    output logic        o_ds_wr_ready,
    input  hy_tm_addr_t i_ds_wr_addr,
    input  hy_tm_data_t i_ds_wr_data
);

  localparam int FWD_N = 4 * LANES;
  localparam int WR_N = 2 * LANES + 1;

  // Banks shallower than the smallest macro share one RAM across buffers
  localparam int MACRO_MIN_WORDS = 32;
  localparam bit SHARED = (BANK_ROWS < MACRO_MIN_WORDS);

  logic [31:0] clear_word;

  assign clear_word = {i_desc.clear_stencil, i_desc.clear_depth};

  // ==========================================================================
  // Input queues
  // ==========================================================================

  // Two-entry queues keep o_tquad_ready and o_ready_ready off the issue logic
  logic                  early_head_valid;
  logic      [LANES-1:0] early_head_lane;
  hy_tquad_t [LANES-1:0] early_head;
  logic                  early_issue;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [      1:0] early_in_count;
  logic      [      1:0] late_in_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hy_fifo #(
      .WIDTH(LANES * (1 + $bits(hy_tquad_t))),
      .DEPTH(2)
  ) u_early_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_tquad_valid[0]),
      .o_ready(o_tquad_ready),
      .i_data ({i_tquad_valid, i_tquad}),
      .o_valid(early_head_valid),
      .i_ready(early_issue),
      .o_data ({early_head_lane, early_head}),
      .o_count(early_in_count)
  );

  logic                  late_head_valid;
  logic      [LANES-1:0] late_head_lane;
  hy_ready_t [LANES-1:0] late_head;
  logic                  late_issue;

  hy_fifo #(
      .WIDTH(LANES * (1 + $bits(hy_ready_t))),
      .DEPTH(2)
  ) u_late_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_ready_valid[0]),
      .o_ready(o_ready_ready),
      .i_data ({i_ready_valid, i_ready}),
      .o_valid(late_head_valid),
      .i_ready(late_issue),
      .o_data ({late_head_lane, late_head}),
      .o_count(late_in_count)
  );

  // ==========================================================================
  // Issue
  // ==========================================================================

  // Reads are granted per bank in the order side port, late, early. Late
  // quads never wait for the early output, so a stalled early port cannot
  // hold back the retirement it may be waiting for. A quad whose word was
  // read in the previous clock waits one clock, because that word is only
  // available for forwarding from W onwards.
  logic        [    LANES-1:0]                       early_use;
  hy_tm_addr_t [    LANES-1:0]                       early_addr;
  logic        [    LANES-1:0]                       late_use;
  hy_tm_addr_t [    LANES-1:0]                       late_addr;
  logic        [  2*LANES-1:0]                       busy_valid;
  hy_tm_addr_t [  2*LANES-1:0]                       busy_addr;
  logic        [TILE_BUFS-1:0][BANKS-1:0]            side_claim;
  logic        [TILE_BUFS-1:0][BANKS-1:0]            late_claim;
  logic        [TILE_BUFS-1:0][BANKS-1:0]            early_claim;
  logic                                              early_credit;
  logic                                              late_credit;
  logic                                              late_block;
  logic                                              early_block;
  logic        [TILE_BUFS-1:0][BANKS-1:0]            rd_en;
  logic        [TILE_BUFS-1:0][BANKS-1:0][ROW_W-1:0] rd_row;

  function automatic logic [TILE_BUFS-1:0][BANKS-1:0] bank_hit(logic valid, hy_tm_addr_t addr);
    logic [TILE_BUFS-1:0][BANKS-1:0] hit;
    hit = '0;
    if (valid && (int'(addr.buf_id) < TILE_BUFS)) begin
      hit[addr.buf_id][addr_bank(addr)] = 1'b1;
    end
    return hit;
  endfunction

  // Every buffer and bank whose RAM holds one of the claimed banks
  function automatic logic [TILE_BUFS-1:0][BANKS-1:0] ram_hit(
      logic [TILE_BUFS-1:0][BANKS-1:0] claim);
    logic [TILE_BUFS-1:0][BANKS-1:0] hit;
    hit = claim;
    if (SHARED) begin
      for (int k = 0; k < TILE_BUFS; k++) begin
        for (int b = 0; b < BANKS; b++) begin
          for (int m = 0; m < TILE_BUFS; m++) begin
            hit[k][b] = hit[k][b] | claim[m][b];
          end
        end
      end
    end
    return hit;
  endfunction

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      early_use[l] = early_head_lane[l] && !early_head[l].q.kind_end && !early_head[l].late;
      early_addr[l] =
          make_addr(early_head[l].q.info.buf_id, early_head[l].q.qx, early_head[l].q.qy);
      late_use[l] = late_head_lane[l] && late_head[l].late;
      late_addr[l] = make_addr(late_head[l].buf_id, late_head[l].qx, late_head[l].qy);
    end
  end

  assign o_ds_rd_ready = 1'b1;
  assign side_claim    = bank_hit(i_ds_rd_valid, i_ds_rd_addr);

  always_comb begin
    late_block = !late_credit;
    for (int l = 0; l < LANES; l++) begin
      if (late_use[l]) begin
        if ((bank_hit(1'b1, late_addr[l]) & ram_hit(side_claim)) != '0) begin
          late_block = 1'b1;
        end
        for (int i = 0; i < 2 * LANES; i++) begin
          if (busy_valid[i] && (busy_addr[i] == late_addr[l])) begin
            late_block = 1'b1;
          end
        end
      end
    end
    late_issue = late_head_valid && !late_block;

    late_claim = '0;
    for (int l = 0; l < LANES; l++) begin
      late_claim = late_claim | bank_hit(late_issue && late_use[l], late_addr[l]);
    end

    early_block = !early_credit;
    for (int l = 0; l < LANES; l++) begin
      if (early_use[l]) begin
        if ((bank_hit(1'b1, early_addr[l]) & ram_hit(side_claim | late_claim)) != '0) begin
          early_block = 1'b1;
        end
        for (int i = 0; i < 2 * LANES; i++) begin
          if (busy_valid[i] && (busy_addr[i] == early_addr[l])) begin
            early_block = 1'b1;
          end
        end
      end
    end
    early_issue = early_head_valid && !early_block;

    early_claim = '0;
    for (int l = 0; l < LANES; l++) begin
      early_claim = early_claim | bank_hit(early_issue && early_use[l], early_addr[l]);
    end
  end

  // Bank read ports
  always_comb begin
    rd_en  = side_claim | late_claim | early_claim;
    rd_row = '0;
    for (int k = 0; k < TILE_BUFS; k++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (side_claim[k][b]) begin
          rd_row[k][b] = addr_row(i_ds_rd_addr);
        end else begin
          for (int l = 0; l < LANES; l++) begin
            if (late_claim[k][b] && late_use[l] && (int'(late_addr[l].buf_id) == k)
                && (int'(addr_bank(
                    late_addr[l]
                )) == b)) begin
              rd_row[k][b] = addr_row(late_addr[l]);
            end
            if (early_claim[k][b] && early_use[l] && (int'(early_addr[l].buf_id) == k)
                && (int'(addr_bank(
                    early_addr[l]
                )) == b)) begin
              rd_row[k][b] = addr_row(early_addr[l]);
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Tile buffers
  // ==========================================================================

  hy_ds_bank_data_t             rd_data;
  hy_ds_flags_t                 flags;
  logic             [ WR_N-1:0] wr_valid;
  hy_tm_addr_t      [ WR_N-1:0] wr_addr;
  hy_tm_data_t      [ WR_N-1:0] wr_data;
  logic             [LANES-1:0] early_wr_valid;
  hy_tm_addr_t      [LANES-1:0] early_wr_addr;
  hy_tm_data_t      [LANES-1:0] early_wr_data;
  logic             [LANES-1:0] late_wr_valid;
  hy_tm_addr_t      [LANES-1:0] late_wr_addr;
  hy_tm_data_t      [LANES-1:0] late_wr_data;
  logic                         side_wr;

  // Reload writes take a RAM only in clocks where no pipeline writes it
  always_comb begin
    o_ds_wr_ready = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      if (((bank_hit(
              early_wr_valid[l], early_wr_addr[l]
          ) | bank_hit(
              late_wr_valid[l], late_wr_addr[l]
          )) & ram_hit(
              bank_hit(1'b1, i_ds_wr_addr)
          )) != '0) begin
        o_ds_wr_ready = 1'b0;
      end
    end
  end

  assign side_wr  = i_ds_wr_valid && o_ds_wr_ready;
  assign wr_valid = {side_wr, late_wr_valid, early_wr_valid};
  assign wr_addr  = {i_ds_wr_addr, late_wr_addr, early_wr_addr};
  assign wr_data  = {i_ds_wr_data, late_wr_data, early_wr_data};

  hy_depth_stencil_mem #(
      .WR_N  (WR_N),
      .SHARED(SHARED)
  ) u_mem (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_clear_word (clear_word),
      .i_rd_en      (rd_en),
      .i_rd_row     (rd_row),
      .o_rd_data    (rd_data),
      .i_wr_valid   (wr_valid),
      .i_wr_addr    (wr_addr),
      .i_wr_data    (wr_data),
      .i_clear_valid(i_tile_start_valid),
      .i_clear_buf  (i_tile_start.buf_id),
      .o_flags      (flags),
      .i_side_rd    (i_ds_rd_valid),
      .i_side_addr  (i_ds_rd_addr),
      .o_side_valid (o_ds_rd_data_valid),
      .o_side_data  (o_ds_rd_data)
  );

  // ==========================================================================
  // Pipelines
  // ==========================================================================

  // Forwarding sources, W stages ahead of the clock after W
  logic        [FWD_N-1:0] fwd_valid;
  hy_tm_addr_t [FWD_N-1:0] fwd_addr;
  hy_tm_data_t [FWD_N-1:0] fwd_data;
  logic        [LANES-1:0] early_busy_valid;
  hy_tm_addr_t [LANES-1:0] early_busy_addr;
  logic        [LANES-1:0] late_busy_valid;
  hy_tm_addr_t [LANES-1:0] late_busy_addr;
  logic        [LANES-1:0] early_done_valid;
  hy_tm_addr_t [LANES-1:0] early_done_addr;
  hy_tm_data_t [LANES-1:0] early_done_data;
  logic        [LANES-1:0] late_done_valid;
  hy_tm_addr_t [LANES-1:0] late_done_addr;
  hy_tm_data_t [LANES-1:0] late_done_data;

  assign fwd_valid  = {late_done_valid, early_done_valid, late_wr_valid, early_wr_valid};
  assign fwd_addr   = {late_done_addr, early_done_addr, late_wr_addr, early_wr_addr};
  assign fwd_data   = {late_done_data, early_done_data, late_wr_data, early_wr_data};
  assign busy_valid = {late_busy_valid, early_busy_valid};
  assign busy_addr  = {late_busy_addr, early_busy_addr};

  logic            [LANES-1:0] ev_valid;
  hy_ds_bound_ev_t [LANES-1:0] ev;

  hy_depth_stencil_early #(
      .FWD_N(FWD_N)
  ) u_early (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_state_table(i_state_table),
      .i_clear_word (clear_word),
      .i_flags      (flags),
      .i_rd_data    (rd_data),
      .i_issue      (early_issue),
      .i_lane_valid (early_head_lane),
      .i_quad       (early_head),
      .o_credit     (early_credit),
      .i_fwd_valid  (fwd_valid),
      .i_fwd_addr   (fwd_addr),
      .i_fwd_data   (fwd_data),
      .o_busy_valid (early_busy_valid),
      .o_busy_addr  (early_busy_addr),
      .o_wr_valid   (early_wr_valid),
      .o_wr_addr    (early_wr_addr),
      .o_wr_data    (early_wr_data),
      .o_done_valid (early_done_valid),
      .o_done_addr  (early_done_addr),
      .o_done_data  (early_done_data),
      .o_ev_valid   (ev_valid),
      .o_ev         (ev),
      .o_early_valid(o_early_valid),
      .i_early_ready(i_early_ready),
      .o_early      (o_early)
  );

  hy_depth_stencil_late #(
      .FWD_N(FWD_N)
  ) u_late (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_state_table(i_state_table),
      .i_clear_word (clear_word),
      .i_flags      (flags),
      .i_rd_data    (rd_data),
      .i_issue      (late_issue),
      .i_lane_valid (late_head_lane),
      .i_quad       (late_head),
      .o_credit     (late_credit),
      .i_fwd_valid  (fwd_valid),
      .i_fwd_addr   (fwd_addr),
      .i_fwd_data   (fwd_data),
      .o_busy_valid (late_busy_valid),
      .o_busy_addr  (late_busy_addr),
      .o_wr_valid   (late_wr_valid),
      .o_wr_addr    (late_wr_addr),
      .o_wr_data    (late_wr_data),
      .o_done_valid (late_done_valid),
      .o_done_addr  (late_done_addr),
      .o_done_data  (late_done_data),
      .o_blend_valid(o_blend_valid),
      .i_blend_ready(i_blend_ready),
      .o_blend      (o_blend)
  );

  // ==========================================================================
  // Coarse bounds
  // ==========================================================================

  hy_depth_stencil_bounds u_bounds (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear_depth     (i_desc.clear_depth),
      .i_tile_start_valid(i_tile_start_valid),
      .i_tile_start      (i_tile_start),
      .i_ev_valid        (ev_valid),
      .i_ev              (ev),
      .o_bounds          (o_bounds),
      .o_bounds_seq      (o_bounds_seq),
      .o_bounds_live     (o_bounds_live),
      .o_pend_dec_valid  (o_pend_dec_valid),
      .o_pend_dec_buf    (o_pend_dec_buf),
      .o_pend_dec_blk    (o_pend_dec_blk)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Input handshakes
  property p_tquad_lane0;
    @(posedge i_clk) disable iff (!i_rst_n) (i_tquad_valid != '0) |-> i_tquad_valid[0];
  endproperty
  assert property (p_tquad_lane0);

  property p_tquad_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_tquad_valid[0] && !o_tquad_ready) |=> (i_tquad_valid == $past(
        i_tquad_valid
    )) && (i_tquad == $past(
        i_tquad
    ));
  endproperty
  assert property (p_tquad_hold);

  property p_ready_lane0;
    @(posedge i_clk) disable iff (!i_rst_n) (i_ready_valid != '0) |-> i_ready_valid[0];
  endproperty
  assert property (p_ready_lane0);

  property p_ready_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_ready_valid[0] && !o_ready_ready) |=> (i_ready_valid == $past(
        i_ready_valid
    )) && (i_ready == $past(
        i_ready
    ));
  endproperty
  assert property (p_ready_hold);

  property p_ds_wr_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_ds_wr_valid && !o_ds_wr_ready) |=> i_ds_wr_valid && (i_ds_wr_addr == $past(
        i_ds_wr_addr
    ));
  endproperty
  assert property (p_ds_wr_hold);

  // Lanes of one group never share a bank
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int a = 0; a < LANES; a++) begin
        for (int b = a + 1; b < LANES; b++) begin
          if (early_head_valid && early_use[a] && early_use[b]) begin
            assert ((bank_hit(1'b1, early_addr[a]) & bank_hit(1'b1, early_addr[b])) == '0)
            else $error("hy_depth_stencil: early lanes %0d and %0d share a bank", a, b);
          end
          if (late_head_valid && late_use[a] && late_use[b]) begin
            assert ((bank_hit(1'b1, late_addr[a]) & bank_hit(1'b1, late_addr[b])) == '0)
            else $error("hy_depth_stencil: late lanes %0d and %0d share a bank", a, b);
          end
        end
      end
      assert ((ram_hit(
          side_claim
      ) & late_claim) == '0 && (ram_hit(
          side_claim
      ) & early_claim) == '0 && (ram_hit(
          late_claim
      ) & early_claim) == '0)
      else $error("hy_depth_stencil: two reads of one bank RAM");
    end
  end

  // Reload writes only reach a buffer that the pipelines have left
  always_ff @(posedge i_clk) begin
    if (i_rst_n && side_wr) begin
      for (int i = 0; i < 2 * LANES; i++) begin
        assert (!(busy_valid[i] && (busy_addr[i].buf_id == i_ds_wr_addr.buf_id)))
        else $error("hy_depth_stencil: reload write into a buffer under test");
      end
    end
  end

  // Early output in input order
  logic [TAG_W:0] early_expect[$];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_expect.delete();
    end else begin
      if (i_tquad_valid[0] && o_tquad_ready) begin
        early_expect.push_back({i_tquad[0].q.kind_end, i_tquad[0].tag});
      end
      if (o_early_valid[0] && i_early_ready) begin
        assert (early_expect.size() != 0 && early_expect[0] == {o_early[0].q.kind_end,
                                                               o_early[0].tag})
        else $error("hy_depth_stencil: early output out of order");
        if (early_expect.size() != 0) begin
          void'(early_expect.pop_front());
        end
      end
    end
  end

  // Every depth written lies inside its block's bounds one clock later
  logic        [WR_N-1:0] wr_valid_d;
  hy_tm_addr_t [WR_N-1:0] wr_addr_d;
  hy_tm_data_t [WR_N-1:0] wr_data_d;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_d <= '0;
    end else begin
      wr_valid_d <= wr_valid;
    end
    wr_addr_d <= wr_addr;
    wr_data_d <= wr_data;
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int i = 0; i < WR_N; i++) begin
        if (wr_valid_d[i] && o_bounds_live[wr_addr_d[i].buf_id]) begin
          for (int s = 0; s < QUAD_SAMPLES; s++) begin
            assert (wr_data_d[i][s][DEPTH_W-1:0] >= o_bounds[wr_addr_d[i].buf_id][addr_block(
                wr_addr_d[i]
            )].zmin && wr_data_d[i][s][DEPTH_W-1:0] <= o_bounds[wr_addr_d[i].buf_id][addr_block(
                wr_addr_d[i]
            )].zmax)
            else
              $error(
                  "hy_depth_stencil: depth %0h outside bounds of buffer %0d block %0d",
                  wr_data_d[i][s][DEPTH_W-1:0],
                  wr_addr_d[i].buf_id,
                  addr_block(
                      wr_addr_d[i]
                  )
              );
          end
        end
      end
    end
  end
`endif

endmodule
