// ============================================================================
// hy_quad_order_link.sv : registration, scoreboard, links and retirement
// ============================================================================

module hy_quad_order_link
  import hy_pkg::*;
#(
    parameter  int TAG_COUNT = TAGS,
    localparam int TAG_BITS  = $clog2(TAG_COUNT),
    localparam int REQ_DEPTH = 4,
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

    // Shader requests
    output logic        [LANES-1:0] o_shd_req_valid,
    input  logic        [LANES-1:0] i_shd_req_ready,
    output hy_shd_req_t [LANES-1:0] o_shd_req,

    // Retirement from the blender
    input logic [LANES-1:0]               i_retire_valid,
    input logic [LANES-1:0][TAG_BITS-1:0] i_retire_tag,

    // Registered quads, for the quad table
    output logic      [LANES-1:0] o_register_valid,
    output hy_tquad_t [LANES-1:0] o_register,

    // Tile end
    output logic          o_tile_end_valid,
    output hy_tile_info_t o_tile_end,

    // Tags released, kills first
    output logic [2*LANES-1:0]               o_release_valid,
    output logic [2*LANES-1:0][TAG_BITS-1:0] o_release_tag,

    // Count events, kills first. A retirement lowers its block count in the
    // clock it arrives, one before its tag is freed, because the color write
    // is then complete and the resolve may start on the block.
    output logic [2*LANES-1:0]                  o_done_valid,
    output logic [2*LANES-1:0][      BUF_W-1:0] o_done_buf,
    output logic [2*LANES-1:0][BLOCK_IDX_W-1:0] o_done_block,
    output logic [2*LANES-1:0]                  o_done_late,

    // Any wait bit set, per tag
    output logic [TAG_COUNT-1:0] o_waiting,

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
  // Helpers
  // ==========================================================================

  // Helpers take whole fields and read part of them
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [3:0] pixel_mask(hy_cov_t cov);
    logic [3:0] mask;
    for (int p = 0; p < 4; p++) begin
      mask[p] = (cov[4*p+:4] != '0);
    end
    return mask;
  endfunction

  // The scoreboard is kept per RAM buffer, so a quad of a tile that claimed
  // ahead of its RAM buffer links behind the owner's quads at its pixels.
  // Those retire before the new quad can be picked, so the link costs no time.
  function automatic logic [RAM_BUF_W-1:0] ram_of(logic [BUF_W-1:0] buf_id);
    return RAM_BUF_W'(ram_buffer(int'(buf_id), TILE_RAMS));
  endfunction

  function automatic logic [BANK_AW-1:0] bank_addr(hy_quad_t q);
    return {ram_of(q.info.buf_id), q.qy[QUAD_W-1:1], q.qx[QUAD_W-1:1]};
  endfunction

  function automatic int tag_lane(logic [TAG_BITS-1:0] tag);
    if (LANES > 1) begin
      return int'(tag[LANE_W-1:0]);
    end
    return 0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Tables
  // ==========================================================================

  // Successor per predecessor pixel, wait bit per pixel
  logic [          3:0][  TAG_COUNT-1:0]               succ_valid_r;
  logic [          3:0][  TAG_COUNT-1:0][TAG_BITS-1:0] succ_tag_r;
  logic [TAG_COUNT-1:0][            3:0]               wait_r;

  // Registered quad per tag, read at retirement
  logic [TAG_COUNT-1:0]                                live_r;
  logic [TAG_COUNT-1:0][      BUF_W-1:0]               info_buf_r;
  logic [TAG_COUNT-1:0][ QUAD_IDX_W-1:0]               info_quad_r;
  logic [TAG_COUNT-1:0][BLOCK_IDX_W-1:0]               info_block_r;
  logic [TAG_COUNT-1:0][            3:0]               info_pixels_r;
  logic [TAG_COUNT-1:0]                                info_late_r;

  // ==========================================================================
  // Input and scoreboard read
  // ==========================================================================

  // The scoreboard tag RAMs are read in the clock the beat is taken, and
  // the data is used one clock later in the link stage, which never stalls.
  logic                                                accept;
  logic [    BANKS-1:0]                                rd_en;
  logic [    BANKS-1:0][    BANK_AW-1:0]               rd_addr;
  logic [    BANKS-1:0][     WORD_W-1:0]               rd_data;

  always_comb begin
    rd_en   = '0;
    rd_addr = '0;
    for (int l = 0; l < LANES; l++) begin
      logic [1:0] bank;
      bank = quad_bank(i_early[l].q.qx, i_early[l].q.qy);
      if (accept && i_early_valid[l] && !i_early[0].q.kind_end) begin
        rd_en[bank]   = 1'b1;
        rd_addr[bank] = bank_addr(i_early[l].q);
      end
    end
  end

  logic                  reg_valid_r;
  logic      [LANES-1:0] reg_lane_r;
  hy_tquad_t [LANES-1:0] reg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_valid_r <= 1'b0;
      reg_lane_r  <= '0;
    end else begin
      reg_valid_r <= accept;
      reg_lane_r  <= accept ? i_early_valid : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      reg_r <= i_early;
    end
  end

  // ==========================================================================
  // Link stage
  // ==========================================================================

  logic                                           reg_end;
  logic                                           reg_token;
  logic [LANES-1:0]                               reg_quad;
  logic [LANES-1:0]                               reg_kill;
  logic [LANES-1:0][           3:0]               reg_pixels;
  logic [LANES-1:0][           1:0]               reg_bank;
  logic [LANES-1:0][   BANK_AW-1:0]               reg_addr;
  logic [LANES-1:0][QUAD_IDX_W-1:0]               reg_index;
  logic [LANES-1:0][  TAG_BITS-1:0]               reg_tag;
  logic [LANES-1:0][    WORD_W-1:0]               reg_word;
  logic [LANES-1:0][           3:0]               reg_link;
  logic [LANES-1:0][           3:0][TAG_BITS-1:0] reg_pred;

  // Previous clock's scoreboard writes, per bank
  logic [BANKS-1:0]                               fwd_valid_r;
  logic [BANKS-1:0][   BANK_AW-1:0]               fwd_addr_r;
  logic [BANKS-1:0][    WORD_W-1:0]               fwd_word_r;

  // Retirement stage inputs
  logic [LANES-1:0]                               ret_valid_r;
  logic [LANES-1:0][  TAG_BITS-1:0]               ret_tag_r;

  logic [BANKS-1:0]                               wr_en;
  logic [BANKS-1:0][   BANK_AW-1:0]               wr_addr;
  logic [BANKS-1:0][    WORD_W-1:0]               wr_data;

  // A beat may carry its tile's last quads and the tile's end together
  assign reg_end   = reg_valid_r && reg_r[0].q.tile_last;
  assign reg_token = reg_valid_r && reg_r[0].q.kind_end;

  // Lane decode
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      reg_pixels[l] = pixel_mask(reg_r[l].q.cov);
      reg_quad[l]   = reg_lane_r[l] && !reg_token && (reg_pixels[l] != '0);
      reg_kill[l]   = reg_lane_r[l] && !reg_token && (reg_pixels[l] == '0);
      reg_bank[l]   = quad_bank(reg_r[l].q.qx, reg_r[l].q.qy);
      reg_addr[l]   = bank_addr(reg_r[l].q);
      reg_index[l]  = quad_index(reg_r[l].q.qx, reg_r[l].q.qy);
      reg_tag[l]    = TAG_BITS'(reg_r[l].tag);
    end
  end

  // Keep the decode out of this process. The scoreboard valid bits are read
  // at the decoded quad index and come back as i_valid_read, so one process
  // would form a false loop in simulation.
  always_comb begin
    wr_en   = '0;
    wr_addr = '0;
    wr_data = '0;
    for (int l = 0; l < LANES; l++) begin
      // The word written one clock earlier was not visible to this read
      if (fwd_valid_r[reg_bank[l]] && (fwd_addr_r[reg_bank[l]] == reg_addr[l])) begin
        reg_word[l] = fwd_word_r[reg_bank[l]];
      end else begin
        reg_word[l] = rd_data[reg_bank[l]];
      end

      // A predecessor that retires in this clock is not linked
      for (int p = 0; p < 4; p++) begin
        reg_pred[l][p] = reg_word[l][p*TAG_BITS+:TAG_BITS];
        reg_link[l][p] = reg_quad[l] && reg_pixels[l][p] && i_valid_read[l][p];
        for (int r = 0; r < LANES; r++) begin
          if (ret_valid_r[r] && (ret_tag_r[r] == reg_pred[l][p])) begin
            reg_link[l][p] = 1'b0;
          end
        end
      end

      if (reg_quad[l]) begin
        wr_en[reg_bank[l]]   = 1'b1;
        wr_addr[reg_bank[l]] = reg_addr[l];
        wr_data[reg_bank[l]] = reg_word[l];
        for (int p = 0; p < 4; p++) begin
          if (reg_pixels[l][p]) begin
            wr_data[reg_bank[l]][p*TAG_BITS+:TAG_BITS] = reg_tag[l];
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_valid_r <= '0;
    end else begin
      fwd_valid_r <= wr_en;
    end
  end

  always_ff @(posedge i_clk) begin
    fwd_addr_r <= wr_addr;
    fwd_word_r <= wr_data;
  end

  assign o_board_rd_en   = rd_en;
  assign o_board_rd_addr = rd_addr;
  assign rd_data         = i_board_rd_data;
  assign o_board_wr_en   = wr_en;
  assign o_board_wr_addr = wr_addr;
  assign o_board_wr_data = wr_data;

  // ==========================================================================
  // Retirement stage
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ret_valid_r <= '0;
    end else begin
      ret_valid_r <= i_retire_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    ret_tag_r <= i_retire_tag;
  end

  // ==========================================================================
  // Table updates
  // ==========================================================================

  // A retiring quad releases its successor's wait bit at each pixel, or
  // clears the scoreboard where it has none
  logic [          3:0][TAG_COUNT-1:0] succ_valid_nxt;
  logic [TAG_COUNT-1:0][          3:0] wait_nxt;
  logic [TAG_COUNT-1:0]                live_nxt;

  always_comb begin
    succ_valid_nxt = succ_valid_r;
    wait_nxt       = wait_r;
    live_nxt       = live_r;

    for (int r = 0; r < LANES; r++) begin
      if (ret_valid_r[r]) begin
        live_nxt[ret_tag_r[r]] = 1'b0;
        for (int p = 0; p < 4; p++) begin
          if (info_pixels_r[ret_tag_r[r]][p] && succ_valid_r[p][ret_tag_r[r]]) begin
            wait_nxt[succ_tag_r[p][ret_tag_r[r]]][p] = 1'b0;
          end
        end
      end
    end

    for (int l = 0; l < LANES; l++) begin
      if (reg_quad[l]) begin
        live_nxt[reg_tag[l]] = 1'b1;
        wait_nxt[reg_tag[l]] = reg_link[l];
        for (int p = 0; p < 4; p++) begin
          succ_valid_nxt[p][reg_tag[l]] = 1'b0;
          if (reg_link[l][p]) begin
            succ_valid_nxt[p][reg_pred[l][p]] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      succ_valid_r <= '0;
      wait_r       <= '0;
      live_r       <= '0;
    end else begin
      succ_valid_r <= succ_valid_nxt;
      wait_r       <= wait_nxt;
      live_r       <= live_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (reg_quad[l]) begin
        info_buf_r[reg_tag[l]]    <= reg_r[l].q.info.buf_id;
        info_quad_r[reg_tag[l]]   <= reg_index[l];
        info_block_r[reg_tag[l]]  <= block_index(reg_r[l].q.qx, reg_r[l].q.qy);
        info_pixels_r[reg_tag[l]] <= reg_pixels[l];
        info_late_r[reg_tag[l]]   <= reg_r[l].late;
        for (int p = 0; p < 4; p++) begin
          if (reg_link[l][p]) begin
            succ_tag_r[p][reg_pred[l][p]] <= reg_tag[l];
          end
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < TAG_COUNT; t++) begin
      o_waiting[t] = (wait_r[t] != '0);
    end
  end

  // Scoreboard valid bit updates
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      o_valid_set[l]    = reg_quad[l];
      o_valid_ram[l]    = ram_of(reg_r[l].q.info.buf_id);
      o_valid_quad[l]   = reg_index[l];
      o_valid_pixels[l] = reg_pixels[l];
    end
    for (int r = 0; r < LANES; r++) begin
      o_valid_clear[r]      = ret_valid_r[r];
      o_valid_clear_ram[r]  = ram_of(info_buf_r[ret_tag_r[r]]);
      o_valid_clear_quad[r] = info_quad_r[ret_tag_r[r]];
      for (int p = 0; p < 4; p++) begin
        o_valid_clear_pixels[r][p] = info_pixels_r[ret_tag_r[r]][p] &&
            !succ_valid_r[p][ret_tag_r[r]];
      end
    end
  end

  // ==========================================================================
  // Shader requests
  // ==========================================================================

  logic        [LANES-1:0]                          req_push;
  hy_shd_req_t [LANES-1:0]                          req_data;
  logic        [LANES-1:0]                          req_space;
  logic        [LANES-1:0]                          req_ready;
  logic        [LANES-1:0][$clog2(REQ_DEPTH+1)-1:0] req_count;
  logic        [LANES-1:0]                          req_pending;

  always_comb begin
    req_push    = '0;
    req_data    = '0;
    req_pending = '0;
    for (int l = 0; l < LANES; l++) begin
      if (reg_quad[l]) begin
        req_push[tag_lane(reg_tag[l])] = 1'b1;
        req_pending[tag_lane(reg_tag[l])] = 1'b1;
        req_data[tag_lane(reg_tag[l])].tag = 8'(reg_tag[l]);
        req_data[tag_lane(reg_tag[l])].state_id = STATE_ID_W'(reg_r[l].q.state);
        req_data[tag_lane(reg_tag[l])].x = 13'({reg_r[l].q.info.tile.x, reg_r[l].q.qx, 1'b0});
        req_data[tag_lane(reg_tag[l])].y = 13'({reg_r[l].q.info.tile.y, reg_r[l].q.qy, 1'b0});
        req_data[tag_lane(reg_tag[l])].cov = reg_r[l].q.cov;
        req_data[tag_lane(reg_tag[l])].rec_off = reg_r[l].q.rec_off;
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_request
    hy_fifo #(
        .WIDTH($bits(hy_shd_req_t)),
        .DEPTH(REQ_DEPTH)
    ) u_request (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(req_push[l]),
        .o_ready(req_ready[l]),
        .i_data (req_data[l]),
        .o_valid(o_shd_req_valid[l]),
        .i_ready(i_shd_req_ready[l]),
        .o_data (o_shd_req[l]),
        .o_count(req_count[l])
    );

    // Room for the beat in the link stage and one more
    assign req_space[l] = (int'(req_count[l]) + int'(req_pending[l])) <= REQ_DEPTH - 1;
  end

  assign o_early_ready    = &req_space;
  assign accept           = i_early_valid[0] && o_early_ready;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_register_valid = reg_quad;
  assign o_register       = reg_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tile_end_valid <= 1'b0;
    end else begin
      o_tile_end_valid <= reg_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (reg_end) begin
      o_tile_end <= reg_r[0].q.info;
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      o_release_valid[l]       = reg_kill[l];
      o_release_tag[l]         = reg_tag[l];
      o_done_valid[l]          = reg_kill[l];
      o_done_buf[l]            = reg_r[l].q.info.buf_id;
      o_done_block[l]          = block_index(reg_r[l].q.qx, reg_r[l].q.qy);
      o_done_late[l]           = reg_r[l].late;
      o_release_valid[LANES+l] = ret_valid_r[l];
      o_release_tag[LANES+l]   = ret_tag_r[l];
      o_done_valid[LANES+l]    = i_retire_valid[l];
      o_done_buf[LANES+l]      = info_buf_r[i_retire_tag[l]];
      o_done_block[LANES+l]    = info_block_r[i_retire_tag[l]];
      o_done_late[LANES+l]     = info_late_r[i_retire_tag[l]];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  property p_early_beat_on_lane0;
    @(posedge i_clk) disable iff (!i_rst_n) (i_early_valid != '0) |-> i_early_valid[0];
  endproperty
  assert property (p_early_beat_on_lane0);

  property p_early_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_early_valid[0] && !o_early_ready) |=> (i_early_valid == $past(
        i_early_valid
    )) && (i_early == $past(
        i_early
    ));
  endproperty
  assert property (p_early_hold);

  property p_request_room;
    @(posedge i_clk) disable iff (!i_rst_n) (req_push & ~req_ready) == '0;
  endproperty
  assert property (p_request_room);

  for (genvar l = 0; l < LANES; l++) begin : g_request_check
    property p_request_hold;
      @(posedge i_clk) disable iff (!i_rst_n)
        (o_shd_req_valid[l] && !i_shd_req_ready[l]) |=> o_shd_req_valid[l] &&
        (o_shd_req[l] == $past(
          o_shd_req[l]
      ));
    endproperty
    assert property (p_request_hold);
  end

  // Links, wait bits and the scoreboard agree
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      int links;
      int waits;
      links = 0;
      waits = 0;
      for (int t = 0; t < TAG_COUNT; t++) begin
        for (int p = 0; p < 4; p++) begin
          if (live_r[t] && succ_valid_r[p][t]) begin
            links++;
            assert (live_r[succ_tag_r[p][t]] && wait_r[succ_tag_r[p][t]][p])
            else $error("hy_quad_order_link: link to tag %0d pixel %0d not waiting", t, p);
          end
          if (wait_r[t][p]) begin
            waits++;
            assert (live_r[t])
            else $error("hy_quad_order_link: wait bit on a free tag %0d", t);
          end
        end
      end
      assert (links == waits)
      else $error("hy_quad_order_link: %0d links but %0d wait bits", links, waits);
      for (int r = 0; r < LANES; r++) begin
        if (ret_valid_r[r]) begin
          assert (live_r[ret_tag_r[r]] && (wait_r[ret_tag_r[r]] == '0))
          else $error("hy_quad_order_link: retirement of tag %0d not ready", ret_tag_r[r]);
        end
      end
      for (int l = 0; l < LANES; l++) begin
        if (reg_quad[l]) begin
          assert (!live_r[reg_tag[l]])
          else $error("hy_quad_order_link: registration of live tag %0d", reg_tag[l]);
        end
      end
    end
  end
`endif

endmodule
