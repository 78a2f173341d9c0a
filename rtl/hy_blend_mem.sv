// ============================================================================
// hy_blend_mem.sv : color tile buffers and their arbitration
// ============================================================================

// Each tile buffer is split into four quad banks, and each bank into one RAM
// per pixel. A quad writes only the pixels it covers, so two quads at one
// position with disjoint pixels never write the same RAM word, and a later
// quad that read a pixel before an earlier quad wrote another pixel needs no
// forwarding. Quads that share a pixel are kept apart by the ordering unit.
module hy_blend_mem
  import hy_pkg::*;
  import hy_blend_pkg::*;
#(
    parameter int LANE_COUNT = LANES,
    parameter int BUFFERS    = TILE_RAMS
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input hy_desc_t             i_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input hy_blend_need_table_t i_need_table,

    input  logic         [LANE_COUNT-1:0] i_blend_valid,
    output logic                          o_blend_ready,
    input  hy_blend_in_t [LANE_COUNT-1:0] i_blend,

    // Lanes, the quad in cycle 0, the destination in cycle 1 and the write
    // in cycle 3
    output logic        [LANE_COUNT-1:0]                 o_lane_valid,
    output hy_tm_data_t [LANE_COUNT-1:0]                 o_lane_dst,
    input  logic        [LANE_COUNT-1:0]                 i_lane_wr_valid,
    input  logic        [LANE_COUNT-1:0][     BUF_W-1:0] i_lane_wr_buf,
    input  logic        [LANE_COUNT-1:0][QUAD_IDX_W-1:0] i_lane_wr_quad,
    input  logic        [LANE_COUNT-1:0][           3:0] i_lane_wr_pixels,
    input  hy_tm_data_t [LANE_COUNT-1:0]                 i_lane_wr_data,

    // Clear flags, read in cycle 0
    output hy_tm_addr_t [LANE_COUNT-1:0]      o_lane_clear_addr,
    input  logic        [LANE_COUNT-1:0][3:0] i_lane_clear,
    output hy_tm_addr_t [           3:0]      o_side_clear_addr,
    input  logic        [           3:0][3:0] i_side_clear,
    output logic                              o_side_wr_fire,

    input  logic                i_col_rd_valid,
    input  hy_tm_addr_t         i_col_rd_addr,
    input  logic                i_col_rd_square,
    input  logic          [3:0] i_col_rd_members,
    output logic          [3:0] o_col_rd_grant,
    output logic          [3:0] o_col_rd_data_valid,
    output hy_tm_square_t       o_col_rd_data,
    input  logic                i_col_wr_valid,
    output logic                o_col_wr_ready,
    input  hy_tm_addr_t         i_col_wr_addr,
    input  hy_tm_data_t         i_col_wr_data
);

  localparam int BANKS = 4;
  localparam int MEMBERS = 4;
  localparam int PIXELS = 4;
  localparam int BANK_DEPTH = QUADS_PER_TILE / BANKS;
  localparam int BANK_AW = QUAD_IDX_W - 2;
  localparam int PIXEL_W = SAMPLES * 32;

  // BUFFERS counts RAM buffers. The small build keeps a bank and pixel of every
  // RAM buffer in one RAM, at word {buffer, row}, since one bank is below a macro
  localparam int MACRO_MIN_WORDS = 32;
  localparam bit SHARED = (BANK_DEPTH < MACRO_MIN_WORDS);
  localparam int GROUPS = SHARED ? BANKS : BUFFERS * BANKS;
  localparam int GROUP_W = $clog2(GROUPS);
  localparam int RAM_DEPTH = SHARED ? BUFFERS * BANK_DEPTH : BANK_DEPTH;
  localparam int RAM_AW = SHARED ? $clog2(BUFFERS) + BANK_AW : BANK_AW;

  typedef logic [PIXELS-1:0][PIXEL_W-1:0] quad_word_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [BUF_W-1:0] buf_of(logic [BUF_W-1:0] buf_id);
    return buffer_index(buf_id, BUFFERS);
  endfunction

  // Quad index {qy, qx} to bank {qy[0], qx[0]} and the row inside the bank
  function automatic logic [1:0] bank_of(logic [QUAD_IDX_W-1:0] quad);
    return {quad[QUAD_W], quad[0]};
  endfunction

  function automatic logic [BANK_AW-1:0] row_of(logic [QUAD_IDX_W-1:0] quad);
    return {quad[QUAD_IDX_W-1:QUAD_W+1], quad[QUAD_W-1:1]};
  endfunction

  // Member j of a side read, in a 2x2 square or along the quad row
  function automatic logic [QUAD_IDX_W-1:0] member_of(logic [QUAD_IDX_W-1:0] quad, logic square,
                                                      int j);
    logic [QUAD_W-1:0] qx;
    logic [QUAD_W-1:0] qy;
    qx = quad[QUAD_W-1:0];
    qy = quad[QUAD_IDX_W-1:QUAD_W];
    if (square) begin
      return {qy | QUAD_W'(j >> 1), qx | QUAD_W'(j & 1)};
    end
    return {qy, qx + QUAD_W'(j)};
  endfunction

  // RAM group of a buffer bank and the word of a row in it
  function automatic logic [GROUP_W-1:0] group_of(logic [BUF_W-1:0] buf_id, logic [1:0] bank);
    return GROUP_W'(bank_ram(SHARED, int'(buf_of(buf_id)), int'(bank)));
  endfunction

  function automatic logic [RAM_AW-1:0] word_of(logic [BUF_W-1:0] buf_id, logic [BANK_AW-1:0] row);
    return RAM_AW'(bank_word(SHARED, buf_of(buf_id), row));
  endfunction

  // Two accesses meet when they use one RAM group
  function automatic logic same_group(logic [BUF_W-1:0] buf_a, logic [1:0] bank_a,
                                      logic [BUF_W-1:0] buf_b, logic [1:0] bank_b);
    return (bank_a == bank_b) && (SHARED || buf_of(buf_a) == buf_of(buf_b));
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  // Each member of a side read is granted on its own when the pipeline entry
  // does not read its bank, so a square read progresses by at least two
  // members per clock. A side read refused on every member SIDE_WAIT_MAX
  // clocks in a row holds the pipeline for one clock. Holding the pipeline on
  // every refusal slowed the drain of the tile ahead, so the wait is bounded
  // instead of minimal. The blend ready stays a plain register.
  localparam int SIDE_WAIT_MAX = 8;
  localparam int SIDE_WAIT_W = $clog2(SIDE_WAIT_MAX + 1);

  logic                                          force_side_r;
  logic        [SIDE_WAIT_W-1:0]                 side_wait_r;
  logic                                          blend_fire;
  logic        [ LANE_COUNT-1:0]                 lane_fire;
  logic        [ LANE_COUNT-1:0]                 lane_rd;
  logic        [    MEMBERS-1:0][           1:0] side_rd_bank;
  logic        [    MEMBERS-1:0]                 side_rd_conflict;
  logic        [    MEMBERS-1:0]                 side_rd_fire;
  logic                                          side_wr_conflict;
  logic                                          side_wr_fire;

  logic        [ LANE_COUNT-1:0]                 lane_wr_valid;
  logic        [ LANE_COUNT-1:0][     BUF_W-1:0] lane_wr_buf;
  logic        [ LANE_COUNT-1:0][QUAD_IDX_W-1:0] lane_wr_quad;
  logic        [ LANE_COUNT-1:0][           3:0] lane_wr_pixels;
  hy_tm_data_t [ LANE_COUNT-1:0]                 lane_wr_data;

  assign o_blend_ready = !force_side_r;
  assign blend_fire    = i_blend_valid[0] && o_blend_ready;
  assign lane_fire     = blend_fire ? i_blend_valid : '0;

  // Destination need
  hy_blend_need_t [LANE_COUNT-1:0] lane_need;
  logic           [LANE_COUNT-1:0] lane_needs_dst;

  always_comb begin
    for (int l = 0; l < LANE_COUNT; l++) begin
      o_lane_clear_addr[l].buf_id = i_blend[l].buf_id;
      o_lane_clear_addr[l].quad   = quad_index(i_blend[l].qx, i_blend[l].qy);
      lane_need[l]                = i_need_table[i_blend[l].state];
    end
  end

  always_comb begin
    for (int l = 0; l < LANE_COUNT; l++) begin
      logic [SAMPLES-1:0] cov;
      lane_needs_dst[l] = 1'b0;
      for (int p = 0; p < PIXELS; p++) begin
        cov = i_blend[l].cov[SAMPLES*p+:SAMPLES];
        if (cov != '0 && !i_lane_clear[l][p]
            && (lane_need[l].blend_en || lane_need[l].color_mask != 4'hF || cov != '1)) begin
          lane_needs_dst[l] = 1'b1;
        end
      end
    end
  end

  // With shared RAMs the lane reads only for a quad that needs its
  // destination, which leaves the read port to the resolve on most clocks.
  // A quad that does not read takes no data from the RAM.
  assign lane_rd = SHARED ? (lane_fire & lane_needs_dst) : lane_fire;

  always_comb begin
    for (int j = 0; j < MEMBERS; j++) begin
      side_rd_bank[j] = bank_of(member_of(i_col_rd_addr.quad, i_col_rd_square, j));
    end
  end

  always_comb begin
    side_rd_conflict = '0;
    side_wr_conflict = 1'b0;
    for (int l = 0; l < LANE_COUNT; l++) begin
      for (int j = 0; j < MEMBERS; j++) begin
        if (lane_rd[l] && same_group(
                i_blend[l].buf_id,
                quad_bank(
                    i_blend[l].qx, i_blend[l].qy
                ),
                i_col_rd_addr.buf_id,
                side_rd_bank[j]
            )) begin
          side_rd_conflict[j] = 1'b1;
        end
      end
      if (lane_wr_valid[l] && same_group(
              lane_wr_buf[l],
              bank_of(
                  lane_wr_quad[l]
              ),
              i_col_wr_addr.buf_id,
              bank_of(
                  i_col_wr_addr.quad)
          )) begin
        side_wr_conflict = 1'b1;
      end
    end
  end

  assign side_rd_fire   = i_col_rd_valid ? (i_col_rd_members & ~side_rd_conflict) : '0;
  assign o_col_rd_grant = side_rd_fire;
  assign o_col_wr_ready = !side_wr_conflict;
  assign side_wr_fire   = i_col_wr_valid && o_col_wr_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      force_side_r <= 1'b0;
      side_wait_r  <= '0;
    end else if (i_col_rd_valid && side_rd_fire == '0) begin
      force_side_r <= (side_wait_r == SIDE_WAIT_W'(SIDE_WAIT_MAX - 1));
      side_wait_r  <= (side_wait_r == SIDE_WAIT_W'(SIDE_WAIT_MAX - 1)) ? '0 : side_wait_r + 1'b1;
    end else begin
      force_side_r <= 1'b0;
      side_wait_r  <= '0;
    end
  end

  // ==========================================================================
  // Tile buffer RAMs
  // ==========================================================================

  logic       [GROUPS-1:0]             rd_en;
  logic       [GROUPS-1:0][RAM_AW-1:0] rd_addr;
  quad_word_t [GROUPS-1:0]             rd_data;
  logic       [GROUPS-1:0][PIXELS-1:0] wr_en;
  logic       [GROUPS-1:0][RAM_AW-1:0] wr_addr;
  quad_word_t [GROUPS-1:0]             wr_data;

  always_comb begin
    rd_en   = '0;
    rd_addr = '0;
    wr_en   = '0;
    wr_addr = '0;
    wr_data = '0;

    // Reads
    for (int j = 0; j < MEMBERS; j++) begin
      if (side_rd_fire[j]) begin
        rd_en[group_of(i_col_rd_addr.buf_id, side_rd_bank[j])] = 1'b1;
        rd_addr[group_of(i_col_rd_addr.buf_id, side_rd_bank[j])] = word_of(
            i_col_rd_addr.buf_id, row_of(member_of(i_col_rd_addr.quad, i_col_rd_square, j)));
      end
    end
    for (int l = 0; l < LANE_COUNT; l++) begin
      if (lane_rd[l]) begin
        rd_en[group_of(i_blend[l].buf_id, quad_bank(i_blend[l].qx, i_blend[l].qy))] = 1'b1;
        rd_addr[group_of(i_blend[l].buf_id, quad_bank(i_blend[l].qx, i_blend[l].qy))] =
            word_of(i_blend[l].buf_id, row_of(quad_index(i_blend[l].qx, i_blend[l].qy)));
      end
    end

    // Writes
    if (side_wr_fire) begin
      wr_en[group_of(i_col_wr_addr.buf_id, bank_of(i_col_wr_addr.quad))] = '1;
      wr_addr[group_of(i_col_wr_addr.buf_id, bank_of(i_col_wr_addr.quad))] =
          word_of(i_col_wr_addr.buf_id, row_of(i_col_wr_addr.quad));
      wr_data[group_of(i_col_wr_addr.buf_id, bank_of(i_col_wr_addr.quad))] = i_col_wr_data;
    end
    for (int l = 0; l < LANE_COUNT; l++) begin
      if (lane_wr_valid[l]) begin
        wr_en[group_of(lane_wr_buf[l], bank_of(lane_wr_quad[l]))] = lane_wr_pixels[l];
        wr_addr[group_of(lane_wr_buf[l], bank_of(lane_wr_quad[l]))] =
            word_of(lane_wr_buf[l], row_of(lane_wr_quad[l]));
        wr_data[group_of(lane_wr_buf[l], bank_of(lane_wr_quad[l]))] = lane_wr_data[l];
      end
    end
  end

  for (genvar gg = 0; gg < GROUPS; gg++) begin : g_group
    for (genvar gp = 0; gp < PIXELS; gp++) begin : g_pixel
      hy_ram_1r1w #(
          .WIDTH(PIXEL_W),
          .DEPTH(RAM_DEPTH)
      ) u_ram (
          .i_clk    (i_clk),
          .i_rd_en  (rd_en[gg]),
          .i_rd_addr(rd_addr[gg]),
          .o_rd_data(rd_data[gg][gp]),
          .i_wr_en  (wr_en[gg][gp]),
          .i_wr_addr(wr_addr[gg]),
          .i_wr_data(wr_data[gg][gp])
      );
    end
  end

  // ==========================================================================
  // Read data return
  // ==========================================================================

  function automatic hy_tm_data_t fill_clear(quad_word_t data, logic [PIXELS-1:0] clear,
                                             logic [31:0] color);
    hy_tm_data_t words;
    for (int p = 0; p < PIXELS; p++) begin
      for (int s = 0; s < SAMPLES; s++) begin
        words[SAMPLES*p+s] = clear[p] ? color : data[p][32*s+:32];
      end
    end
    return words;
  endfunction

  logic        [LANE_COUNT-1:0][ BUF_W-1:0] lane_sel_buf_r;
  logic        [LANE_COUNT-1:0][       1:0] lane_sel_bank_r;
  logic        [LANE_COUNT-1:0][PIXELS-1:0] lane_clear_r;
  hy_tm_data_t [LANE_COUNT-1:0]             lane_dst;

  logic        [   MEMBERS-1:0]             side_rd_pend_r;
  logic        [     BUF_W-1:0]             side_sel_buf_r;
  logic        [   MEMBERS-1:0][       1:0] side_sel_bank_r;
  logic        [   MEMBERS-1:0][PIXELS-1:0] side_clear_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANE_COUNT; l++) begin
      lane_sel_buf_r[l] <= i_blend[l].buf_id;
      lane_sel_bank_r[l] <= quad_bank(i_blend[l].qx, i_blend[l].qy);
      lane_clear_r[l]    <= i_lane_clear[l];
    end
    side_sel_buf_r <= i_col_rd_addr.buf_id;
    for (int j = 0; j < MEMBERS; j++) begin
      side_sel_bank_r[j] <= bank_of(member_of(i_col_rd_addr.quad, i_col_rd_square, j));
      side_clear_r[j]    <= i_side_clear[j];
    end
  end

  always_comb begin
    for (int j = 0; j < MEMBERS; j++) begin
      o_side_clear_addr[j].buf_id = i_col_rd_addr.buf_id;
      o_side_clear_addr[j].quad   = member_of(i_col_rd_addr.quad, i_col_rd_square, j);
    end
  end

  always_comb begin
    for (int l = 0; l < LANE_COUNT; l++) begin
      lane_dst[l] = fill_clear(
        rd_data[group_of(
          lane_sel_buf_r[l], lane_sel_bank_r[l]
        )],
        lane_clear_r[l],
        i_desc.clear_color
      );
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_rd_pend_r      <= '0;
      o_col_rd_data_valid <= '0;
    end else begin
      side_rd_pend_r      <= side_rd_fire;
      o_col_rd_data_valid <= side_rd_pend_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < MEMBERS; j++) begin
      if (side_rd_pend_r[j]) begin
        o_col_rd_data[j] <= fill_clear(
            rd_data[group_of(
                side_sel_buf_r, side_sel_bank_r[j]
            )],
            side_clear_r[j],
            i_desc.clear_color
        );
      end
    end
  end

  // ==========================================================================
  // Lane ports
  // ==========================================================================

  assign o_lane_valid   = lane_fire;
  assign o_lane_dst     = lane_dst;
  assign o_side_wr_fire = side_wr_fire;
  assign lane_wr_valid  = i_lane_wr_valid;
  assign lane_wr_buf    = i_lane_wr_buf;
  assign lane_wr_quad   = i_lane_wr_quad;
  assign lane_wr_pixels = i_lane_wr_pixels;
  assign lane_wr_data   = i_lane_wr_data;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  if ((BUFFERS & (BUFFERS - 1)) != 0 || BUFFERS > TILE_RAMS) begin : g_bufs_check
    $error("hy_blend_mem: BUFFERS must be a power of two no larger than the build's");
  end

  // In-flight quads, for the pixel overlap check
  logic [3:1][LANE_COUNT-1:0]                 fly_valid_r;
  logic [3:1][LANE_COUNT-1:0][     BUF_W-1:0] fly_buf_r;
  logic [3:1][LANE_COUNT-1:0][QUAD_IDX_W-1:0] fly_quad_r;
  logic [3:1][LANE_COUNT-1:0][           3:0] fly_pixels_r;

  function automatic logic [3:0] pixels_of(hy_cov_t cov);
    logic [3:0] pixels;
    for (int p = 0; p < 4; p++) begin
      pixels[p] = (cov[SAMPLES*p+:SAMPLES] != '0);
    end
    return pixels;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fly_valid_r <= '0;
    end else begin
      fly_valid_r <= {fly_valid_r[2:1], lane_fire};
    end
    for (int l = 0; l < LANE_COUNT; l++) begin
      fly_buf_r[1][l]    <= i_blend[l].buf_id;
      fly_quad_r[1][l]   <= quad_index(i_blend[l].qx, i_blend[l].qy);
      fly_pixels_r[1][l] <= pixels_of(i_blend[l].cov);
    end
    for (int s = 2; s <= 3; s++) begin
      fly_buf_r[s]    <= fly_buf_r[s-1];
      fly_quad_r[s]   <= fly_quad_r[s-1];
      fly_pixels_r[s] <= fly_pixels_r[s-1];
    end
  end

  logic pixel_overlap;

  // A quad entering must share no covered pixel with a quad not yet written
  always_comb begin
    pixel_overlap = 1'b0;
    for (int l = 0; l < LANE_COUNT; l++) begin
      for (int s = 1; s <= 3; s++) begin
        for (int m = 0; m < LANE_COUNT; m++) begin
          if (lane_fire[l] && fly_valid_r[s][m] && fly_buf_r[s][m] == i_blend[l].buf_id
              && fly_quad_r[s][m] == quad_index(
                  i_blend[l].qx, i_blend[l].qy
              ) && (fly_pixels_r[s][m] & pixels_of(
                  i_blend[l].cov
              )) != '0) begin
            pixel_overlap = 1'b1;
          end
        end
      end
    end
  end

  logic [GROUPS-1:0][2:0] rd_users;
  logic [GROUPS-1:0][2:0] wr_users;

  always_comb begin
    rd_users = '0;
    wr_users = '0;
    for (int j = 0; j < MEMBERS; j++) begin
      rd_users[group_of(i_col_rd_addr.buf_id, side_rd_bank[j])] += 3'(side_rd_fire[j]);
    end
    wr_users[group_of(i_col_wr_addr.buf_id, bank_of(i_col_wr_addr.quad))] += 3'(side_wr_fire);
    for (int l = 0; l < LANE_COUNT; l++) begin
      rd_users[group_of(
          i_blend[l].buf_id, quad_bank(i_blend[l].qx, i_blend[l].qy)
      )] += 3'(lane_rd[l]);
      wr_users[group_of(lane_wr_buf[l], bank_of(lane_wr_quad[l]))] += 3'(lane_wr_valid[l]);
    end
  end

  logic one_reader_per_bank;
  logic one_writer_per_bank;

  always_comb begin
    one_reader_per_bank = 1'b1;
    one_writer_per_bank = 1'b1;
    for (int g = 0; g < GROUPS; g++) begin
      if (rd_users[g] > 3'd1) one_reader_per_bank = 1'b0;
      if (wr_users[g] > 3'd1) one_writer_per_bank = 1'b0;
    end
  end

  property p_lane0_first;
    @(posedge i_clk) disable iff (!i_rst_n) (i_blend_valid != '0) |-> i_blend_valid[0];
  endproperty
  assert property (p_lane0_first);

  property p_blend_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_blend_valid[0] && !o_blend_ready) |=> (i_blend_valid == $past(
        i_blend_valid
    )) && (i_blend == $past(
        i_blend
    ));
  endproperty
  assert property (p_blend_hold);

  // A side read keeps its address and drops only its granted members
  property p_rd_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_col_rd_valid && (i_col_rd_members & ~o_col_rd_grant) != '0)
      |=> i_col_rd_valid && (i_col_rd_addr == $past(
        i_col_rd_addr
    )) && (i_col_rd_square == $past(
        i_col_rd_square
    )) && (i_col_rd_members == $past(
        i_col_rd_members & ~o_col_rd_grant
    ));
  endproperty
  assert property (p_rd_hold);

  property p_rd_members;
    @(posedge i_clk) disable iff (!i_rst_n) i_col_rd_valid |-> i_col_rd_members != '0;
  endproperty
  assert property (p_rd_members);

  // The forced clock grants every member of the held side read
  property p_rd_wait_bound;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_col_rd_valid && force_side_r) |-> o_col_rd_grant == i_col_rd_members;
  endproperty
  assert property (p_rd_wait_bound);

  // A held side read gets a member within SIDE_WAIT_MAX + 1 clocks
  property p_rd_wait_max;
    @(posedge i_clk) disable iff (!i_rst_n)
      not ((i_col_rd_valid && o_col_rd_grant == '0) [* SIDE_WAIT_MAX + 1]);
  endproperty
  assert property (p_rd_wait_max);

  // A square starts at even quad x and y, a row access at a multiple of the
  // build's lanes
  logic [QUAD_W-1:0] rd_align_mask;

  assign rd_align_mask = i_col_rd_square ? QUAD_W'(1) : QUAD_W'(LANES - 1);

  property p_rd_aligned;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_col_rd_valid |-> (i_col_rd_addr.quad[QUAD_W-1:0] & rd_align_mask) == '0
                         && !(i_col_rd_square && i_col_rd_addr.quad[QUAD_W]);
  endproperty
  assert property (p_rd_aligned);

  property p_wr_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_col_wr_valid && !o_col_wr_ready) |=> i_col_wr_valid
                                            && (i_col_wr_addr == $past(
        i_col_wr_addr
    )) && (i_col_wr_data == $past(
        i_col_wr_data
    ));
  endproperty
  assert property (p_wr_hold);

  property p_one_reader;
    @(posedge i_clk) disable iff (!i_rst_n) one_reader_per_bank;
  endproperty
  assert property (p_one_reader);

  property p_one_writer;
    @(posedge i_clk) disable iff (!i_rst_n) one_writer_per_bank;
  endproperty
  assert property (p_one_writer);

  property p_no_pixel_overlap;
    @(posedge i_clk) disable iff (!i_rst_n) !pixel_overlap;
  endproperty
  assert property (p_no_pixel_overlap);
`endif

endmodule
