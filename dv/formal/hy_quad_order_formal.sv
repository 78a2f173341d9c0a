// ============================================================================
// hy_quad_order_formal.sv : quad ordering, tag ownership and progress
// ============================================================================

module hy_quad_order_formal
  import hy_pkg::*;
(
    input logic i_clk,

    input logic                    i_quad_valid,
    input hy_quad_t                i_quad,
    input logic                    i_shd_req_ready,
    input logic                    i_shd_rsp_valid,
    input logic        [TAG_W-1:0] i_rsp_tag,
    input hy_shd_rsp_t             i_shd_rsp,
    input logic        [      3:0] i_kill,
    input logic        [      3:0] i_kill_sample,
    input logic                    i_retire_go
);

  // Quads in flight at once, quad positions per side, age counter width
  localparam int LIVE_MAX  = 4;
  localparam int SIDE      = 2;
  localparam int AGE_W     = 5;

  // Clocks from return to pick of a quad with no older quad at its pixels,
  // and from registration to shader request
  localparam int PICK_BOUND    = 6;
  localparam int REQUEST_BOUND = 4;

  // ==========================================================================
  // Reset and state table
  // ==========================================================================

  logic init_r = 1'b1;
  logic i_rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign i_rst_n = !init_r;

  (* anyconst *) hy_state_table_t state_table;

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic            o_quad_ready;
  logic            o_tquad_valid;
  logic            i_tquad_ready;
  hy_tquad_t       o_tquad;
  logic            o_tile_start_valid;
  hy_tile_info_t   o_tile_start;
  logic            i_early_valid;
  logic            o_early_ready;
  hy_tquad_t       i_early;
  logic            o_shd_req_valid;
  hy_shd_req_t     o_shd_req;
  logic            o_shd_rsp_ready;
  hy_shd_rsp_t     shd_rsp;
  logic            o_ready_valid;
  logic            i_ready_ready;
  hy_ready_t       o_ready;
  logic            i_retire_valid;
  logic [TAG_W-1:0] i_retire_tag;
  hy_block_flags_t o_late_busy;
  hy_block_flags_t o_blk_busy;
  logic            o_tile_end_valid;
  hy_tile_info_t   o_tile_end;
  logic            o_rsp_err;

  hy_quad_order u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_state_table     (state_table),
      .i_quad_valid      (i_quad_valid),
      .o_quad_ready      (o_quad_ready),
      .i_quad            (i_quad),
      .o_tquad_valid     (o_tquad_valid),
      .i_tquad_ready     (i_tquad_ready),
      .o_tquad           (o_tquad),
      .o_tile_start_valid(o_tile_start_valid),
      .o_tile_start      (o_tile_start),
      .i_reload_done     (1'b0),
      .i_early_valid     (i_early_valid),
      .o_early_ready     (o_early_ready),
      .i_early           (i_early),
      .o_shd_req_valid   (o_shd_req_valid),
      .i_shd_req_ready   (i_shd_req_ready),
      .o_shd_req         (o_shd_req),
      .i_shd_rsp_valid   (i_shd_rsp_valid),
      .o_shd_rsp_ready   (o_shd_rsp_ready),
      .i_shd_rsp         (shd_rsp),
      .o_ready_valid     (o_ready_valid),
      .i_ready_ready     (i_ready_ready),
      .o_ready           (o_ready),
      .i_retire_valid    (i_retire_valid),
      .i_retire_tag      (i_retire_tag),
      .o_late_busy       (o_late_busy),
      .o_blk_busy        (o_blk_busy),
      .o_tile_end_valid  (o_tile_end_valid),
      .o_tile_end        (o_tile_end),
      .i_buf_free_valid  (1'b0),
      .i_buf_free_id     ('0),
      .o_rsp_err         (o_rsp_err)
  );

  // ==========================================================================
  // Rasterizer rules
  // ==========================================================================

  // One tile in tile buffer 0 without reload and without its end token,
  // quads on the first two quad positions of each side, and at most
  // LIVE_MAX quads between acceptance and retirement or early kill
  logic [2:0] live_count_r = '0;
  logic       quad_take;
  logic       quad_done;

  assign quad_take = i_quad_valid && o_quad_ready;

  always_comb begin
    if (i_rst_n) begin
      assume (!i_quad.kind_end);
      assume (!i_quad.tile_last);
      assume (i_quad.tile_first);
      assume (i_quad.info.buf_id == '0);
      assume (!i_quad.info.op.reload);
      assume (i_quad.qx < QUAD_W'(SIDE));
      assume (i_quad.qy < QUAD_W'(SIDE));
      if (i_quad_valid) begin
        assume (live_count_r < 3'(LIVE_MAX));
      end
    end
  end

  // ==========================================================================
  // Early test
  // ==========================================================================

  // An in-order stage of one beat that may clear any samples
  logic      early_valid_r = 1'b0;
  hy_tquad_t early_r;
  logic      early_take;

  assign i_tquad_ready = !early_valid_r || o_early_ready;
  assign early_take    = o_tquad_valid && i_tquad_ready;
  assign i_early_valid = early_valid_r;

  always_comb begin
    i_early = early_r;
    for (int p = 0; p < 4; p++) begin
      if (i_kill[p]) begin
        i_early.q.cov[4*p+:4] = early_r.q.cov[4*p+:4] & i_kill_sample;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      early_valid_r <= 1'b0;
    end else if (early_take) begin
      early_valid_r <= 1'b1;
    end else if (o_early_ready) begin
      early_valid_r <= 1'b0;
    end
    if (early_take) begin
      early_r <= o_tquad;
    end
  end

  // ==========================================================================
  // Shadow of the quads in flight
  // ==========================================================================

  // One slot per quad from its tag handout to its kill or retirement.
  // older_r[i][j] is set when slot i registered before slot j.
  logic [LIVE_MAX-1:0]                owned_r = '0;
  logic [LIVE_MAX-1:0][TAG_W-1:0]     tag_r;
  logic [LIVE_MAX-1:0]                registered_r = '0;
  logic [LIVE_MAX-1:0]                requested_r = '0;
  logic [LIVE_MAX-1:0]                returned_r = '0;
  logic [LIVE_MAX-1:0]                picked_r = '0;
  logic [LIVE_MAX-1:0][1:0]           position_r;
  logic [LIVE_MAX-1:0][3:0]           pixels_r;
  logic [LIVE_MAX-1:0][LIVE_MAX-1:0]  older_r = '0;

  logic             request;
  logic             response;
  logic             tag_out;
  logic             early_accept;
  logic [3:0]       early_pixels;
  logic [1:0]       early_position;

  assign request        = o_shd_req_valid && i_shd_req_ready;
  assign response       = i_shd_rsp_valid && o_shd_rsp_ready;
  assign tag_out        = o_tquad_valid && i_tquad_ready;
  assign early_accept   = i_early_valid && o_early_ready;
  assign early_position = {i_early.q.qy[0], i_early.q.qx[0]};

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      early_pixels[p] = (i_early.q.cov[4*p+:4] != '0);
    end
  end

  // Slot of a tag, and the first free slot
  function automatic logic [LIVE_MAX-1:0] slot_of(logic [TAG_W-1:0] tag,
                                                   logic [LIVE_MAX-1:0] owned,
                                                   logic [LIVE_MAX-1:0][TAG_W-1:0] tags);
    logic [LIVE_MAX-1:0] hit;
    for (int i = 0; i < LIVE_MAX; i++) begin
      hit[i] = owned[i] && (tags[i] == tag);
    end
    return hit;
  endfunction

  logic [LIVE_MAX-1:0] out_hit;
  logic [LIVE_MAX-1:0] early_hit;
  logic [LIVE_MAX-1:0] request_hit;
  logic [LIVE_MAX-1:0] response_hit;
  logic [LIVE_MAX-1:0] pick_hit;
  logic [LIVE_MAX-1:0] retire_hit;
  logic [LIVE_MAX-1:0] free_slot;

  // Shader and blender models
  logic             blend_valid_r = 1'b0;
  logic [TAG_W-1:0] blend_tag_r;
  logic             pick;
  logic             retire_go;

  always_comb begin
    out_hit      = slot_of(o_tquad.tag, owned_r, tag_r);
    early_hit    = slot_of(i_early.tag, owned_r, tag_r);
    request_hit  = slot_of(TAG_W'(o_shd_req.tag), owned_r, tag_r);
    response_hit = slot_of(i_rsp_tag, owned_r, tag_r);
    pick_hit     = slot_of(o_ready.tag, owned_r, tag_r);
    retire_hit   = slot_of(i_retire_tag, owned_r, tag_r);
    free_slot    = '0;
    for (int i = LIVE_MAX - 1; i >= 0; i--) begin
      if (!owned_r[i]) begin
        free_slot = LIVE_MAX'(1) << i;
      end
    end
  end

  // A quad is first at its pixels when no older quad at its position
  // shares a pixel with it
  logic [LIVE_MAX-1:0] first;

  always_comb begin
    for (int j = 0; j < LIVE_MAX; j++) begin
      first[j] = registered_r[j];
      for (int i = 0; i < LIVE_MAX; i++) begin
        if (registered_r[i] && older_r[i][j] && (position_r[i] == position_r[j])
            && ((pixels_r[i] & pixels_r[j]) != '0)) begin
          first[j] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owned_r      <= '0;
      registered_r <= '0;
      requested_r  <= '0;
      returned_r   <= '0;
      picked_r     <= '0;
      older_r      <= '0;
    end else begin
      for (int i = 0; i < LIVE_MAX; i++) begin
        if (tag_out && free_slot[i]) begin
          owned_r[i] <= 1'b1;
          tag_r[i]   <= o_tquad.tag;
        end
        if (early_accept && early_hit[i]) begin
          if (early_pixels == '0) begin
            owned_r[i] <= 1'b0;
          end else begin
            registered_r[i] <= 1'b1;
            position_r[i]   <= early_position;
            pixels_r[i]     <= early_pixels;
            for (int k = 0; k < LIVE_MAX; k++) begin
              older_r[k][i] <= registered_r[k];
              older_r[i][k] <= 1'b0;
            end
          end
        end
        if (request && request_hit[i]) begin
          requested_r[i] <= 1'b1;
        end
        if (response && response_hit[i]) begin
          returned_r[i] <= 1'b1;
        end
        if (pick && pick_hit[i]) begin
          picked_r[i] <= 1'b1;
        end
        if (i_retire_valid && retire_hit[i]) begin
          owned_r[i]      <= 1'b0;
          registered_r[i] <= 1'b0;
          requested_r[i]  <= 1'b0;
          returned_r[i]   <= 1'b0;
          picked_r[i]     <= 1'b0;
        end
      end
    end
  end

  assign quad_done = (early_accept && (early_pixels == '0)) || i_retire_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_count_r <= '0;
    end else begin
      live_count_r <= live_count_r + 3'(quad_take) - 3'(quad_done);
    end
  end

  // ==========================================================================
  // Shader
  // ==========================================================================

  // Returns any requested quad, in any order
  always_comb begin
    shd_rsp     = i_shd_rsp;
    shd_rsp.tag = 8'(i_rsp_tag);
    if (i_rst_n && i_shd_rsp_valid) begin
      assume ((response_hit & requested_r & ~returned_r) != '0);
    end
`ifdef FAIR
    assume (i_shd_req_ready);
`endif
  end

  // ==========================================================================
  // Late test and blend
  // ==========================================================================

  // Takes one ready quad and retires it in a later clock
`ifdef FAIR
  assign retire_go = 1'b1;
`else
  assign retire_go = i_retire_go;
`endif

  assign i_retire_valid = blend_valid_r && retire_go;
  assign i_retire_tag   = blend_tag_r;
  assign i_ready_ready  = !blend_valid_r || retire_go;
  assign pick           = o_ready_valid && i_ready_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      blend_valid_r <= 1'b0;
    end else if (pick) begin
      blend_valid_r <= 1'b1;
    end else if (i_retire_valid) begin
      blend_valid_r <= 1'b0;
    end
    if (pick) begin
      blend_tag_r <= o_ready.tag;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      // A tag is handed out only when no quad owns it
      if (tag_out) begin
        assert (out_hit == '0);
      end

      // The early beat carries a handed-out tag not yet registered
      if (early_accept) begin
        assert ((early_hit & ~registered_r) != '0);
      end

      // One request per registered quad
      if (request) begin
        assert ((request_hit & registered_r & ~requested_r) != '0);
      end

      // Picked once, after its return, and only when first at every one of
      // its pixels, so late tests and blends run in registration order
      if (pick) begin
        assert ((pick_hit & returned_r & ~picked_r & first) != '0);
      end

      // No response error for a response the shader owed
      assert (!o_rsp_err);
    end
  end

  // Reach of the depth: a pick, two quads sharing a pixel, and a pick of
  // the younger one after the older retired
  logic [LIVE_MAX-1:0] behind;

  always_comb begin
    for (int j = 0; j < LIVE_MAX; j++) begin
      behind[j] = 1'b0;
      for (int i = 0; i < LIVE_MAX; i++) begin
        if (registered_r[i] && registered_r[j] && older_r[i][j]
            && (position_r[i] == position_r[j]) && ((pixels_r[i] & pixels_r[j]) != '0)) begin
          behind[j] = 1'b1;
        end
      end
    end
  end

  logic behind_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      behind_seen_r <= 1'b0;
    end else if (behind != '0) begin
      behind_seen_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (pick);
      cover (behind != '0);
      cover (pick && behind_seen_r);
    end
  end

  // ==========================================================================
  // Progress
  // ==========================================================================

  // With the shader always accepting and the blender retiring in the next
  // clock, a registered quad is requested within REQUEST_BOUND clocks and a
  // returned quad first at its pixels is picked within PICK_BOUND clocks
  logic [LIVE_MAX-1:0][AGE_W-1:0] request_age_r = '0;
  logic [LIVE_MAX-1:0][AGE_W-1:0] pick_age_r = '0;

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < LIVE_MAX; i++) begin
      if (!i_rst_n || !registered_r[i] || requested_r[i] || (request && request_hit[i])) begin
        request_age_r[i] <= '0;
      end else if (request_age_r[i] != '1) begin
        request_age_r[i] <= request_age_r[i] + 1'b1;
      end
      if (!i_rst_n || !returned_r[i] || !first[i] || picked_r[i] || (pick && pick_hit[i])) begin
        pick_age_r[i] <= '0;
      end else if (pick_age_r[i] != '1) begin
        pick_age_r[i] <= pick_age_r[i] + 1'b1;
      end
    end
  end

`ifdef FAIR
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int i = 0; i < LIVE_MAX; i++) begin
        assert (request_age_r[i] <= AGE_W'(REQUEST_BOUND));
        assert (pick_age_r[i] <= AGE_W'(PICK_BOUND));
      end
    end
  end
`endif

endmodule
