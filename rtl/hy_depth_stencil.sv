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

  localparam int WR_N = 2 * LANES + 1;

  // Banks shallower than the smallest macro share one RAM across buffers
  localparam int MACRO_MIN_WORDS = 32;
  localparam bit SHARED = (BANK_ROWS < MACRO_MIN_WORDS);

  logic [31:0] clear_word;

  assign clear_word = {i_desc.clear_stencil, i_desc.clear_depth};

  // ==========================================================================
  // Depth and stencil fields of the render states
  // ==========================================================================

  hy_ds_table_t ds_table;

  always_comb begin
    for (int s = 0; s < STATES; s++) begin
      ds_table[s] = ds_state(i_state_table[s]);
    end
  end

  // ==========================================================================
  // Input queues and issue
  // ==========================================================================

  logic                                              early_issue;
  logic        [    LANES-1:0]                       early_head_lane;
  hy_tquad_t   [    LANES-1:0]                       early_head;
  hy_ds_ctl_t  [    LANES-1:0]                       early_ctl;
  logic                                              early_credit;
  logic                                              late_issue;
  logic        [    LANES-1:0]                       late_head_lane;
  hy_ready_t   [    LANES-1:0]                       late_head;
  hy_ds_ctl_t  [    LANES-1:0]                       late_ctl;
  logic                                              late_credit;
  logic        [  2*LANES-1:0]                       busy_valid;
  hy_tm_addr_t [  2*LANES-1:0]                       busy_addr;
  logic        [TILE_BUFS-1:0][BANKS-1:0]            rd_en;
  logic        [TILE_BUFS-1:0][BANKS-1:0][ROW_W-1:0] rd_row;
  logic        [    LANES-1:0]                       early_wr_valid;
  hy_tm_addr_t [    LANES-1:0]                       early_wr_addr;
  hy_tm_data_t [    LANES-1:0]                       early_wr_data;
  logic        [    LANES-1:0]                       late_wr_valid;
  hy_tm_addr_t [    LANES-1:0]                       late_wr_addr;
  hy_tm_data_t [    LANES-1:0]                       late_wr_data;
  logic                                              side_wr;

  hy_depth_stencil_issue #(
      .SHARED(SHARED)
  ) u_issue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ds_table      (ds_table),
      .i_tquad_valid   (i_tquad_valid),
      .o_tquad_ready   (o_tquad_ready),
      .i_tquad         (i_tquad),
      .i_ready_valid   (i_ready_valid),
      .o_ready_ready   (o_ready_ready),
      .i_ready         (i_ready),
      .o_early_issue   (early_issue),
      .o_early_lane    (early_head_lane),
      .o_early_quad    (early_head),
      .o_early_ctl     (early_ctl),
      .i_early_credit  (early_credit),
      .o_late_issue    (late_issue),
      .o_late_lane     (late_head_lane),
      .o_late_quad     (late_head),
      .o_late_ctl      (late_ctl),
      .i_late_credit   (late_credit),
      .i_busy_valid    (busy_valid),
      .i_busy_addr     (busy_addr),
      .i_early_wr_valid(early_wr_valid),
      .i_early_wr_addr (early_wr_addr),
      .i_late_wr_valid (late_wr_valid),
      .i_late_wr_addr  (late_wr_addr),
      .o_rd_en         (rd_en),
      .o_rd_row        (rd_row),
      .i_ds_rd_valid   (i_ds_rd_valid),
      .o_ds_rd_ready   (o_ds_rd_ready),
      .i_ds_rd_addr    (i_ds_rd_addr),
      .i_ds_wr_valid   (i_ds_wr_valid),
      .o_ds_wr_ready   (o_ds_wr_ready),
      .i_ds_wr_addr    (i_ds_wr_addr),
      .o_side_wr       (side_wr)
  );

  // ==========================================================================
  // Tile buffers
  // ==========================================================================

  logic        [PIPELINES-1:0]            lane_issue;
  hy_tm_addr_t [PIPELINES-1:0][LANES-1:0] lane_addr;
  hy_tm_data_t [PIPELINES-1:0][LANES-1:0] lane_word;
  logic        [     WR_N-1:0]            wr_valid;
  hy_tm_addr_t [     WR_N-1:0]            wr_addr;
  hy_tm_data_t [     WR_N-1:0]            wr_data;

  assign lane_issue[PIPE_EARLY] = early_issue;
  assign lane_issue[PIPE_LATE]  = late_issue;

  for (genvar l = 0; l < LANES; l++) begin : g_lane_addr
    assign lane_addr[PIPE_EARLY][l] = make_addr(
        early_head[l].q.info.buf_id, early_head[l].q.qx, early_head[l].q.qy
    );
    assign lane_addr[PIPE_LATE][l] = make_addr(
        late_head[l].buf_id, late_head[l].qx, late_head[l].qy
    );
  end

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
      .i_lane_issue (lane_issue),
      .i_lane_addr  (lane_addr),
      .o_lane_word  (lane_word),
      .i_wr_valid   (wr_valid),
      .i_wr_addr    (wr_addr),
      .i_wr_data    (wr_data),
      .i_clear_valid(i_tile_start_valid),
      .i_clear_buf  (i_tile_start.buf_id),
      .i_side_rd    (i_ds_rd_valid),
      .i_side_addr  (i_ds_rd_addr),
      .o_side_valid (o_ds_rd_data_valid),
      .o_side_data  (o_ds_rd_data)
  );

  // ==========================================================================
  // Pipelines
  // ==========================================================================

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

  assign busy_valid = {late_busy_valid, early_busy_valid};
  assign busy_addr  = {late_busy_addr, early_busy_addr};

  logic            [LANES-1:0] ev_valid;
  hy_ds_bound_ev_t [LANES-1:0] ev;

  hy_depth_stencil_early u_early (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rd_word        (lane_word[PIPE_EARLY]),
      .i_issue          (early_issue),
      .i_lane_valid     (early_head_lane),
      .i_quad           (early_head),
      .i_ctl            (early_ctl),
      .o_credit         (early_credit),
      .i_late_wr_valid  (late_wr_valid),
      .i_late_wr_addr   (late_wr_addr),
      .i_late_wr_data   (late_wr_data),
      .i_late_done_valid(late_done_valid),
      .i_late_done_addr (late_done_addr),
      .i_late_done_data (late_done_data),
      .o_busy_valid     (early_busy_valid),
      .o_busy_addr      (early_busy_addr),
      .o_wr_valid       (early_wr_valid),
      .o_wr_addr        (early_wr_addr),
      .o_wr_data        (early_wr_data),
      .o_done_valid     (early_done_valid),
      .o_done_addr      (early_done_addr),
      .o_done_data      (early_done_data),
      .o_ev_valid       (ev_valid),
      .o_ev             (ev),
      .o_early_valid    (o_early_valid),
      .i_early_ready    (i_early_ready),
      .o_early          (o_early)
  );

  hy_depth_stencil_late u_late (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rd_word         (lane_word[PIPE_LATE]),
      .i_issue           (late_issue),
      .i_lane_valid      (late_head_lane),
      .i_quad            (late_head),
      .i_ctl             (late_ctl),
      .o_credit          (late_credit),
      .i_early_wr_valid  (early_wr_valid),
      .i_early_wr_addr   (early_wr_addr),
      .i_early_wr_data   (early_wr_data),
      .i_early_done_valid(early_done_valid),
      .i_early_done_addr (early_done_addr),
      .i_early_done_data (early_done_data),
      .o_busy_valid      (late_busy_valid),
      .o_busy_addr       (late_busy_addr),
      .o_wr_valid        (late_wr_valid),
      .o_wr_addr         (late_wr_addr),
      .o_wr_data         (late_wr_data),
      .o_done_valid      (late_done_valid),
      .o_done_addr       (late_done_addr),
      .o_done_data       (late_done_data),
      .o_blend_valid     (o_blend_valid),
      .i_blend_ready     (i_blend_ready),
      .o_blend           (o_blend)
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
  // A lane under test holds its bank's read port at its row in the issue clock
  logic [PIPELINES-1:0][LANES-1:0] lane_test;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      lane_test[PIPE_EARLY][l] = early_issue && early_head_lane[l] && !early_head[l].q.kind_end
          && !early_head[l].late;
      lane_test[PIPE_LATE][l] = late_issue && late_head_lane[l] && late_head[l].late;
    end
  end

  for (genvar p = 0; p < PIPELINES; p++) begin : g_pipe_check
    for (genvar l = 0; l < LANES; l++) begin : g_lane_check
      property p_lane_read;
        @(posedge i_clk) disable iff (!i_rst_n) lane_test[p][l] |->
          rd_en[lane_addr[p][l].buf_id][addr_bank(
            lane_addr[p][l]
        )] && (rd_row[lane_addr[p][l].buf_id][addr_bank(
            lane_addr[p][l]
        )] == addr_row(
            lane_addr[p][l]
        ));
      endproperty
      assert property (p_lane_read);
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
