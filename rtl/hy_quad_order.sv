// ============================================================================
// hy_quad_order.sv : quad ordering unit
// ============================================================================

module hy_quad_order
  import hy_pkg::*;
#(
    parameter  int TAG_COUNT = TAGS,
    localparam int TAG_BITS  = $clog2(TAG_COUNT)
) (
    input logic            i_clk,
    input logic            i_rst_n,
    input hy_state_table_t i_state_table,

    // Rasterizer
    input  logic     [LANES-1:0] i_quad_valid,
    output logic                 o_quad_ready,
    input  hy_quad_t [LANES-1:0] i_quad,

    // Depth pipeline, early test
    output logic          [LANES-1:0] o_tquad_valid,
    input  logic                      i_tquad_ready,
    output hy_tquad_t     [LANES-1:0] o_tquad,
    output logic                      o_tile_start_valid,
    output hy_tile_info_t             o_tile_start,
    input  logic                      i_reload_done,
    input  logic          [LANES-1:0] i_early_valid,
    output logic                      o_early_ready,
    input  hy_tquad_t     [LANES-1:0] i_early,

    // Shader
    output logic        [LANES-1:0] o_shd_req_valid,
    input  logic        [LANES-1:0] i_shd_req_ready,
    output hy_shd_req_t [LANES-1:0] o_shd_req,
    input  logic        [LANES-1:0] i_shd_rsp_valid,
    output logic        [LANES-1:0] o_shd_rsp_ready,
    input  hy_shd_rsp_t [LANES-1:0] i_shd_rsp,

    // Late depth and blend
    output logic      [LANES-1:0]               o_ready_valid,
    input  logic                                i_ready_ready,
    output hy_ready_t [LANES-1:0]               o_ready,
    input  logic      [LANES-1:0]               i_retire_valid,
    input  logic      [LANES-1:0][TAG_BITS-1:0] i_retire_tag,

    // Block and tile state
    output hy_block_flags_t             o_late_busy,
    output hy_block_flags_t             o_blk_busy,
    output logic                        o_tile_end_valid,
    output hy_tile_info_t               o_tile_end,
    input  logic                        i_buf_free_valid,
    input  logic            [BUF_W-1:0] i_buf_free_id,
    output logic                        o_rsp_err
);

  localparam int RELEASES = 2 * LANES;
  localparam int BANKS = 4;
  localparam int BANK_AW = RAM_BUF_W + QUAD_IDX_W - 2;
  localparam int WORD_W = 4 * TAG_BITS;

  // ==========================================================================
  // Reservation
  // ==========================================================================

  logic            [ RELEASES-1:0]                  release_valid;
  logic            [ RELEASES-1:0][   TAG_BITS-1:0] release_tag;
  logic            [    LANES-1:0]                  up_valid;
  logic            [    LANES-1:0][      BUF_W-1:0] up_buf;
  logic            [    LANES-1:0][BLOCK_IDX_W-1:0] up_block;
  logic            [    LANES-1:0]                  up_late;
  logic            [TILE_BUFS-1:0]                  ram_owned;

  // The reservation reads five fields of each render state, so only those
  // cross into it
  hy_late_fields_t [   STATES-1:0]                  state_late;

  for (genvar s = 0; s < STATES; s++) begin : g_state_late
    assign state_late[s] = late_fields(i_state_table[s]);
  end

  hy_quad_order_reserve #(
      .TAG_COUNT(TAG_COUNT)
  ) u_reserve (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_state_late      (state_late),
      .i_quad_valid      (i_quad_valid),
      .o_quad_ready      (o_quad_ready),
      .i_quad            (i_quad),
      .o_tquad_valid     (o_tquad_valid),
      .i_tquad_ready     (i_tquad_ready),
      .o_tquad           (o_tquad),
      .o_tile_start_valid(o_tile_start_valid),
      .o_tile_start      (o_tile_start),
      .i_reload_done     (i_reload_done),
      .i_buf_free_valid  (i_buf_free_valid),
      .i_buf_free_id     (i_buf_free_id),
      .i_late_busy       (o_late_busy),
      .o_ram_owned       (ram_owned),
      .i_release_valid   (release_valid),
      .i_release_tag     (release_tag),
      .o_count_valid     (up_valid),
      .o_count_buf       (up_buf),
      .o_count_block     (up_block),
      .o_count_late      (up_late)
  );

  // ==========================================================================
  // Registration, tag state and ready pick
  // ==========================================================================

  logic [RELEASES-1:0]                  down_valid;
  logic [RELEASES-1:0][      BUF_W-1:0] down_buf;
  logic [RELEASES-1:0][BLOCK_IDX_W-1:0] down_block;
  logic [RELEASES-1:0]                  down_late;

  logic [   BANKS-1:0]                  board_rd_en;
  logic [   BANKS-1:0][    BANK_AW-1:0] board_rd_addr;
  logic [   BANKS-1:0][     WORD_W-1:0] board_rd_data;
  logic [   BANKS-1:0]                  board_wr_en;
  logic [   BANKS-1:0][    BANK_AW-1:0] board_wr_addr;
  logic [   BANKS-1:0][     WORD_W-1:0] board_wr_data;

  logic [   LANES-1:0]                  valid_set;
  logic [   LANES-1:0][  RAM_BUF_W-1:0] valid_ram;
  logic [   LANES-1:0][ QUAD_IDX_W-1:0] valid_quad;
  logic [   LANES-1:0][            3:0] valid_pixels;
  logic [   LANES-1:0][            3:0] valid_read;
  logic [   LANES-1:0]                  valid_clear;
  logic [   LANES-1:0][  RAM_BUF_W-1:0] valid_clear_ram;
  logic [   LANES-1:0][ QUAD_IDX_W-1:0] valid_clear_quad;
  logic [   LANES-1:0][            3:0] valid_clear_pixels;

  assign o_shd_rsp_ready = {LANES{i_rst_n}};

  hy_quad_order_core #(
      .TAG_COUNT(TAG_COUNT)
  ) u_core (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_early_valid       (i_early_valid),
      .o_early_ready       (o_early_ready),
      .i_early             (i_early),
      .o_shd_req_valid     (o_shd_req_valid),
      .i_shd_req_ready     (i_shd_req_ready),
      .o_shd_req           (o_shd_req),
      .i_shd_rsp_valid     (i_shd_rsp_valid),
      .i_shd_rsp           (i_shd_rsp),
      .o_rsp_err           (o_rsp_err),
      .o_ready_valid       (o_ready_valid),
      .i_ready_ready       (i_ready_ready),
      .o_ready             (o_ready),
      .i_retire_valid      (i_retire_valid),
      .i_retire_tag        (i_retire_tag),
      .i_tile_start_valid  (o_tile_start_valid),
      .i_tile_start_buf    (o_tile_start.buf_id),
      .i_ram_owned         (ram_owned),
      .o_tile_end_valid    (o_tile_end_valid),
      .o_tile_end          (o_tile_end),
      .o_release_valid     (release_valid),
      .o_release_tag       (release_tag),
      .o_done_valid        (down_valid),
      .o_done_buf          (down_buf),
      .o_done_block        (down_block),
      .o_done_late         (down_late),
      .o_board_rd_en       (board_rd_en),
      .o_board_rd_addr     (board_rd_addr),
      .i_board_rd_data     (board_rd_data),
      .o_board_wr_en       (board_wr_en),
      .o_board_wr_addr     (board_wr_addr),
      .o_board_wr_data     (board_wr_data),
      .o_valid_set         (valid_set),
      .o_valid_ram         (valid_ram),
      .o_valid_quad        (valid_quad),
      .o_valid_pixels      (valid_pixels),
      .i_valid_read        (valid_read),
      .o_valid_clear       (valid_clear),
      .o_valid_clear_ram   (valid_clear_ram),
      .o_valid_clear_quad  (valid_clear_quad),
      .o_valid_clear_pixels(valid_clear_pixels)
  );

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  // The youngest live quad's tag per pixel, one RAM per quad bank, and a
  // valid bit per pixel
  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    hy_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(1 << BANK_AW)
    ) u_scoreboard (
        .i_clk    (i_clk),
        .i_rd_en  (board_rd_en[k]),
        .i_rd_addr(board_rd_addr[k]),
        .o_rd_data(board_rd_data[k]),
        .i_wr_en  (board_wr_en[k]),
        .i_wr_addr(board_wr_addr[k]),
        .i_wr_data(board_wr_data[k])
    );
  end

  hy_quad_order_valid u_valid (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_set_valid   (valid_set),
      .i_reg_ram     (valid_ram),
      .i_reg_quad    (valid_quad),
      .i_set_pixels  (valid_pixels),
      .o_read_pixels (valid_read),
      .i_clear_valid (valid_clear),
      .i_clear_ram   (valid_clear_ram),
      .i_clear_quad  (valid_clear_quad),
      .i_clear_pixels(valid_clear_pixels)
  );

  // ==========================================================================
  // Block counts
  // ==========================================================================

  hy_quad_order_count #(
      .TAG_COUNT(TAG_COUNT)
  ) u_count (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_up_valid  (up_valid),
      .i_up_buf    (up_buf),
      .i_up_block  (up_block),
      .i_up_late   (up_late),
      .i_down_valid(down_valid),
      .i_down_buf  (down_buf),
      .i_down_block(down_block),
      .i_down_late (down_late),
      .o_blk_busy  (o_blk_busy),
      .o_late_busy (o_late_busy)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Outputs and the buffer claim
  // --------------------------------------------------------------------------

  logic      [LANES-1:0] tquad_wait_r;
  logic      [LANES-1:0] ready_wait_r;
  hy_tquad_t [LANES-1:0] tquad_last_r;
  hy_ready_t [LANES-1:0] ready_last_r;

  always_ff @(posedge i_clk) begin
    tquad_wait_r <= {LANES{i_rst_n}} & o_tquad_valid & ~{LANES{i_tquad_ready}};
    ready_wait_r <= {LANES{i_rst_n}} & o_ready_valid & ~{LANES{i_ready_ready}};
    tquad_last_r <= o_tquad;
    ready_last_r <= o_ready;
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_check
    property p_tquad_hold;
      @(posedge i_clk) disable iff (!i_rst_n)
        tquad_wait_r[l] |-> o_tquad_valid[l] && o_tquad[l] == tquad_last_r[l];
    endproperty
    assert property (p_tquad_hold);

    property p_ready_hold;
      @(posedge i_clk) disable iff (!i_rst_n)
        ready_wait_r[l] |-> o_ready_valid[l] && o_ready[l] == ready_last_r[l];
    endproperty
    assert property (p_ready_hold);

    // A request leaves on the lane its tag belongs to
    if (LANES > 1) begin : g_tag_lane
      property p_request_lane;
        @(posedge i_clk) disable iff (!i_rst_n) o_shd_req_valid[l] |-> o_shd_req[l].tag[0] == l[0];
      endproperty
      assert property (p_request_lane);
    end
  end

  property p_rsp_ready_high;
    @(posedge i_clk) disable iff (!i_rst_n) o_shd_rsp_ready == {LANES{1'b1}};
  endproperty
  assert property (p_rsp_ready_high);

  // A buffer is claimed again only when every quad of its previous tile has
  // retired or been killed. The counts are taken from the claim clock, one
  // before the start pulse, because the tile's first beat may enter with the
  // claim.
  hy_block_flags_t busy_r;
  logic [BLOCKS-1:0] claim_busy;

  always_ff @(posedge i_clk) begin
    busy_r <= o_blk_busy | o_late_busy;
  end

  assign claim_busy = busy_r[o_tile_start.buf_id];

  property p_claim_counts_zero;
    @(posedge i_clk) disable iff (!i_rst_n) o_tile_start_valid |-> claim_busy == '0;
  endproperty
  assert property (p_claim_counts_zero);
`endif

`ifndef SYNTHESIS
  // ==========================================================================
  // Formal properties, simulation form
  // ==========================================================================

  // A tag goes out only when free and a retirement is only of a live quad.
  // End tokens carry no tag.
  for (genvar l = 0; l < LANES; l++) begin : g_formal_lane
    property p_formal_tag_free;
      @(posedge i_clk) disable iff (!i_rst_n)
        o_tquad_valid[l] && i_tquad_ready && !o_tquad[0].q.kind_end
          |-> !u_core.u_link.live_r[TAG_BITS'(o_tquad[l].tag)]
              && !u_core.at_shader_r[TAG_BITS'(o_tquad[l].tag)]
              && !u_core.returned_r[TAG_BITS'(o_tquad[l].tag)];
    endproperty
    assert property (p_formal_tag_free);

    property p_formal_retire_live;
      @(posedge i_clk) disable iff (!i_rst_n)
        i_retire_valid[l] |-> u_core.u_link.live_r[i_retire_tag[l]];
    endproperty
    assert property (p_formal_retire_live);
  end
`endif

endmodule
