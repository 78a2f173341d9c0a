// ============================================================================
// hy_quad_order_core.sv : registration, tag state and ready pick
// ============================================================================

module hy_quad_order_core
  import hy_pkg::*;
#(
    parameter  int TAG_COUNT = TAGS,
    localparam int TAG_BITS  = $clog2(TAG_COUNT),
    localparam int RELEASES  = 2 * LANES,
    localparam int BANKS     = 4,
    localparam int BANK_AW   = RAM_BUF_W + QUAD_IDX_W - 2,
    localparam int WORD_W    = 4 * TAG_BITS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Early test output
    input  logic      [LANES-1:0] i_early_valid,
    output logic                  o_early_ready,
    input  hy_tquad_t [LANES-1:0] i_early,

    // Shader
    output logic        [LANES-1:0] o_shd_req_valid,
    input  logic        [LANES-1:0] i_shd_req_ready,
    output hy_shd_req_t [LANES-1:0] o_shd_req,
    input  logic        [LANES-1:0] i_shd_rsp_valid,
    input  hy_shd_rsp_t [LANES-1:0] i_shd_rsp,
    output logic                    o_rsp_err,

    // Late depth and blend
    output logic      [LANES-1:0]               o_ready_valid,
    input  logic                                i_ready_ready,
    output hy_ready_t [LANES-1:0]               o_ready,
    input  logic      [LANES-1:0]               i_retire_valid,
    input  logic      [LANES-1:0][TAG_BITS-1:0] i_retire_tag,

    // Tile start and end
    input  logic                          i_tile_start_valid,
    input  logic          [    BUF_W-1:0] i_tile_start_buf,
    input  logic          [TILE_BUFS-1:0] i_ram_owned,
    output logic                          o_tile_end_valid,
    output hy_tile_info_t                 o_tile_end,

    // Tags released and count events, kills first
    output logic [RELEASES-1:0]                  o_release_valid,
    output logic [RELEASES-1:0][   TAG_BITS-1:0] o_release_tag,
    output logic [RELEASES-1:0]                  o_done_valid,
    output logic [RELEASES-1:0][      BUF_W-1:0] o_done_buf,
    output logic [RELEASES-1:0][BLOCK_IDX_W-1:0] o_done_block,
    output logic [RELEASES-1:0]                  o_done_late,

    // Scoreboard tag RAMs, one per quad bank
    output logic [BANKS-1:0]              o_board_rd_en,
    output logic [BANKS-1:0][BANK_AW-1:0] o_board_rd_addr,
    input  logic [BANKS-1:0][ WORD_W-1:0] i_board_rd_data,
    output logic [BANKS-1:0]              o_board_wr_en,
    output logic [BANKS-1:0][BANK_AW-1:0] o_board_wr_addr,
    output logic [BANKS-1:0][ WORD_W-1:0] o_board_wr_data,

    // Scoreboard valid bits
    output logic [LANES-1:0]                 o_valid_set,
    output logic [LANES-1:0][ RAM_BUF_W-1:0] o_valid_ram,
    output logic [LANES-1:0][QUAD_IDX_W-1:0] o_valid_quad,
    output logic [LANES-1:0][           3:0] o_valid_pixels,
    input  logic [LANES-1:0][           3:0] i_valid_read,
    output logic [LANES-1:0]                 o_valid_clear,
    output logic [LANES-1:0][ RAM_BUF_W-1:0] o_valid_clear_ram,
    output logic [LANES-1:0][QUAD_IDX_W-1:0] o_valid_clear_quad,
    output logic [LANES-1:0][           3:0] o_valid_clear_pixels
);

  // ==========================================================================
  // Registration and retirement
  // ==========================================================================

  logic      [    LANES-1:0] register_valid;
  hy_tquad_t [    LANES-1:0] register;
  logic      [TAG_COUNT-1:0] waiting;

  hy_quad_order_link #(
      .TAG_COUNT(TAG_COUNT)
  ) u_link (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_early_valid       (i_early_valid),
      .o_early_ready       (o_early_ready),
      .i_early             (i_early),
      .o_shd_req_valid     (o_shd_req_valid),
      .i_shd_req_ready     (i_shd_req_ready),
      .o_shd_req           (o_shd_req),
      .i_retire_valid      (i_retire_valid),
      .i_retire_tag        (i_retire_tag),
      .o_register_valid    (register_valid),
      .o_register          (register),
      .o_tile_end_valid    (o_tile_end_valid),
      .o_tile_end          (o_tile_end),
      .o_release_valid     (o_release_valid),
      .o_release_tag       (o_release_tag),
      .o_done_valid        (o_done_valid),
      .o_done_buf          (o_done_buf),
      .o_done_block        (o_done_block),
      .o_done_late         (o_done_late),
      .o_waiting           (waiting),
      .o_board_rd_en       (o_board_rd_en),
      .o_board_rd_addr     (o_board_rd_addr),
      .i_board_rd_data     (i_board_rd_data),
      .o_board_wr_en       (o_board_wr_en),
      .o_board_wr_addr     (o_board_wr_addr),
      .o_board_wr_data     (o_board_wr_data),
      .o_valid_set         (o_valid_set),
      .o_valid_ram         (o_valid_ram),
      .o_valid_quad        (o_valid_quad),
      .o_valid_pixels      (o_valid_pixels),
      .i_valid_read        (i_valid_read),
      .o_valid_clear       (o_valid_clear),
      .o_valid_clear_ram   (o_valid_clear_ram),
      .o_valid_clear_quad  (o_valid_clear_quad),
      .o_valid_clear_pixels(o_valid_clear_pixels)
  );

  // ==========================================================================
  // Shader responses
  // ==========================================================================

  // A tag is at the shader from its request handshake to its response
  logic [TAG_COUNT-1:0] at_shader_r;
  logic [TAG_COUNT-1:0] returned_r;
  logic [LANES-1:0] rsp_ok;
  logic [LANES-1:0] pick_valid;
  logic [LANES-1:0][TAG_BITS-1:0] pick_tag;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [TAG_BITS-1:0] tag;
      tag = TAG_BITS'(i_shd_rsp[l].tag);
      rsp_ok[l] = i_shd_rsp_valid[l] && at_shader_r[tag] && (TAG_BITS >= 8 ||
                  (i_shd_rsp[l].tag >> TAG_BITS) == '0);
      if (LANES > 1 && (int'(tag[0]) != l)) begin
        rsp_ok[l] = 1'b0;
      end
    end
  end

  // A returned tag is set by its response and cleared by its pick, whose
  // one bit per tag comes straight from the pickers' grants
  logic [TAG_COUNT-1:0] returned_nxt;
  logic [TAG_COUNT-1:0] pick_tags;

  always_comb begin
    returned_nxt = returned_r & ~pick_tags;
    for (int l = 0; l < LANES; l++) begin
      if (rsp_ok[l]) begin
        returned_nxt[TAG_BITS'(i_shd_rsp[l].tag)] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      at_shader_r <= '0;
      returned_r  <= '0;
      o_rsp_err   <= 1'b0;
    end else begin
      o_rsp_err <= ((i_shd_rsp_valid & ~rsp_ok) != '0);
      for (int l = 0; l < LANES; l++) begin
        if (o_shd_req_valid[l] && i_shd_req_ready[l]) begin
          at_shader_r[TAG_BITS'(o_shd_req[l].tag)] <= 1'b1;
        end
        if (rsp_ok[l]) begin
          at_shader_r[TAG_BITS'(i_shd_rsp[l].tag)] <= 1'b0;
        end
      end
      returned_r <= returned_nxt;
    end
  end

  // ==========================================================================
  // Ready pick
  // ==========================================================================

  // Quads of a tile whose end token has registered go first, because the
  // next tile on that buffer waits for the last of them to retire
  logic [TAG_COUNT-1:0][BUF_W-1:0] tag_buf_r;
  logic [TILE_BUFS-1:0]            ended_r;
  logic [TAG_COUNT-1:0]            ended_tags_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (register_valid[l]) begin
        tag_buf_r[TAG_BITS'(register[l].tag)] <= register[l].q.info.buf_id;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ended_r <= '0;
    end else begin
      if (i_tile_start_valid) begin
        ended_r[i_tile_start_buf] <= 1'b0;
      end
      if (o_tile_end_valid) begin
        ended_r[o_tile_end.buf_id] <= 1'b1;
      end
    end
  end

  // The flag per tag is registered, one clock after its tile's end, so that
  // the wide buffer-flag fanout stays out of the picker's path. It orders
  // ready quads only and never makes a quad ready.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ended_tags_r <= '0;
    end else begin
      for (int t = 0; t < TAG_COUNT; t++) begin
        ended_tags_r[t] <= ended_r[tag_buf_r[t]];
      end
    end
  end

  // A quad is picked only while its buffer owns its RAM buffer. The flag per
  // tag is registered like the ended flag. It can only be late in setting,
  // because a buffer loses its RAM buffer only at its release, with no quad
  // left, and a tag registered for another buffer returns from the shader
  // two clocks after registration at the earliest.
  logic [TAG_COUNT-1:0] owned_tags;
  logic [TAG_COUNT-1:0] ready_tags;

  if (TILE_BUFS > TILE_RAMS) begin : g_owned
    logic [TAG_COUNT-1:0] owned_tags_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        owned_tags_r <= '0;
      end else begin
        for (int t = 0; t < TAG_COUNT; t++) begin
          owned_tags_r[t] <= i_ram_owned[tag_buf_r[t]];
        end
      end
    end

    assign owned_tags = owned_tags_r;
  end else begin : g_owned_all
    assign owned_tags = '1;
  end

  assign ready_tags = returned_r & ~waiting & owned_tags;

  hy_quad_order_pick #(
      .TAG_COUNT(TAG_COUNT)
  ) u_pick (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_register_valid(register_valid),
      .i_register      (register),
      .i_rsp_valid     (rsp_ok),
      .i_rsp           (i_shd_rsp),
      .i_ready_tags    (ready_tags),
      .i_first_tags    (ready_tags & ended_tags_r),
      .o_pick_valid    (pick_valid),
      .o_pick_tag      (pick_tag),
      .o_pick_tags     (pick_tags),
      .o_ready_valid   (o_ready_valid),
      .i_ready_ready   (i_ready_ready),
      .o_ready         (o_ready)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int t = 0; t < TAG_COUNT; t++) begin
        assert (!(at_shader_r[t] && returned_r[t]))
        else $error("hy_quad_order_core: tag %0d both at the shader and returned", t);
      end
      for (int l = 0; l < LANES; l++) begin
        if (o_shd_req_valid[l] && i_shd_req_ready[l]) begin
          assert (!at_shader_r[TAG_BITS'(o_shd_req[l].tag)] && !returned_r[TAG_BITS'(o_shd_req[l].tag)])
          else $error("hy_quad_order_core: request of a tag in flight");
        end
      end
    end
  end

  // ==========================================================================
  // Formal properties, simulation form
  // ==========================================================================

  // A pick is only of a returned quad with no wait bit, and a ready quad
  // waits at most PICK_WAIT clocks in which the late port is ready
  localparam int PICK_WAIT = 4;

  logic [3:0] pick_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (pick_valid != '0) || !i_ready_ready || (ready_tags == '0)) begin
      pick_wait_r <= '0;
    end else if (pick_wait_r != '1) begin
      pick_wait_r <= pick_wait_r + 1'b1;
    end
  end

  property p_formal_pick_wait;
    @(posedge i_clk) disable iff (!i_rst_n) pick_wait_r <= 4'(PICK_WAIT);
  endproperty
  assert property (p_formal_pick_wait);

  for (genvar l = 0; l < LANES; l++) begin : g_formal_lane
    property p_formal_pick_ready;
      @(posedge i_clk) disable iff (!i_rst_n)
        pick_valid[l] |-> returned_r[pick_tag[l]] && !waiting[pick_tag[l]];
    endproperty
    assert property (p_formal_pick_ready);

    property p_pick_owns_ram;
      @(posedge i_clk) disable iff (!i_rst_n) pick_valid[l] |-> i_ram_owned[tag_buf_r[pick_tag[l]]];
    endproperty
    assert property (p_pick_owns_ram);
  end
`endif

endmodule
