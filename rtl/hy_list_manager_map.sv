// ============================================================================
// hy_list_manager_map.sv : tile and group listed bitmaps
// ============================================================================

module hy_list_manager_map
  import hy_pkg::*;
  import hy_list_manager_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Lookup read, issued when a beat is accepted
    input logic             i_rd_en,
    input logic       [1:0] i_rd_valid,
    input hy_lm_key_t [1:0] i_rd_key,

    // Result and first-touch set, at the lookup stage. A drop clears the
    // bit of lane 0 instead.
    input  logic       [1:0] i_lk_valid,
    input  hy_lm_key_t [1:0] i_lk_key,
    output logic       [1:0] o_listed,
    input  logic       [1:0] i_set,
    input  logic             i_drop,

    input  logic i_clear,
    output logic o_clear_busy,

    input  logic        i_map_rd,
    input  logic        i_map_group,
    input  logic [ 9:0] i_map_addr,
    output logic [63:0] o_map_data
);

  localparam int TILE_WORDS = 512;
  localparam int GROUP_WORDS = 32;
  localparam int TILE_A_W = $clog2(TILE_WORDS);
  localparam int GROUP_A_W = $clog2(GROUP_WORDS);

  // Tile (ty, tx) sits in bank {ty[0], tx[0]}, word {ty[7:1], tx[7:6]},
  // bit tx[5:1]. Group (gy, gx) sits in bank {gy[0], gx[0]}, word gy[5:1],
  // bit gx[5:1].
  function automatic logic [TILE_A_W-1:0] word_addr(hy_lm_key_t key);
    if (key[KEY_W-1]) begin
      return TILE_A_W'(key[2*GROUP_COORD_W-1:GROUP_COORD_W+1]);
    end
    return {key[TILE_IDX_W-1:TILE_COORD_W+1], key[TILE_COORD_W-1:TILE_COORD_W-2]};
  endfunction

  function automatic logic [4:0] bit_index(hy_lm_key_t key);
    return key[KEY_W-1] ? key[GROUP_COORD_W-1:1] : key[TILE_COORD_W-3:1];
  endfunction

  // ==========================================================================
  // Clear sequencer
  // ==========================================================================

  logic                clear_busy_r;
  logic [TILE_A_W-1:0] clear_addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_busy_r <= 1'b0;
      clear_addr_r <= '0;
    end else if (i_clear && !clear_busy_r) begin
      clear_busy_r <= 1'b1;
      clear_addr_r <= '0;
    end else if (clear_busy_r) begin
      clear_addr_r <= clear_addr_r + 1'b1;
      if (clear_addr_r == TILE_A_W'(TILE_WORDS - 1)) begin
        clear_busy_r <= 1'b0;
      end
    end
  end

  assign o_clear_busy = clear_busy_r;

  // ==========================================================================
  // Banks
  // ==========================================================================

  logic [BANKS-1:0][        31:0] tile_rd_data;
  logic [BANKS-1:0][        31:0] group_rd_data;
  logic [BANKS-1:0][        31:0] word_now;
  logic [BANKS-1:0]               fwd_valid_r;
  logic [BANKS-1:0]               fwd_group_r;
  logic [BANKS-1:0][TILE_A_W-1:0] fwd_addr_r;
  logic [BANKS-1:0][        31:0] fwd_data_r;
  logic [BANKS-1:0]               wr_en;
  logic [BANKS-1:0]               wr_group;
  logic [BANKS-1:0][TILE_A_W-1:0] wr_addr;
  logic [BANKS-1:0][        31:0] wr_data;
  logic                           map_group_r;
  logic                           map_row_r;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic                rd_en;
    logic [TILE_A_W-1:0] rd_addr;
    logic                lk_hit;
    logic                lk_lane;
    logic                rd_hit;
    logic                rd_lane;

    // Lanes of one beat always fall in different banks
    assign rd_hit = (i_rd_valid[0] && key_bank(
        i_rd_key[0]
    ) == 2'(b)) || (i_rd_valid[1] && key_bank(
        i_rd_key[1]
    ) == 2'(b));
    assign rd_lane = !(i_rd_valid[0] && key_bank(i_rd_key[0]) == 2'(b));
    assign lk_hit = (i_lk_valid[0] && key_bank(
        i_lk_key[0]
    ) == 2'(b)) || (i_lk_valid[1] && key_bank(
        i_lk_key[1]
    ) == 2'(b));
    assign lk_lane = !(i_lk_valid[0] && key_bank(i_lk_key[0]) == 2'(b));

    // Scheduler reads come only while binning is stopped
    always_comb begin
      rd_en   = i_map_rd || (i_rd_en && rd_hit);
      rd_addr = word_addr(i_rd_key[rd_lane]);
      if (i_map_rd) begin
        rd_addr = i_map_group ? TILE_A_W'(i_map_addr[5:1]) : {i_map_addr[9:3], i_map_addr[1:0]};
      end
    end

    logic [TILE_A_W-1:0] lk_addr;
    logic                lk_group;

    assign lk_addr  = word_addr(i_lk_key[lk_lane]);
    assign lk_group = i_lk_key[lk_lane][KEY_W-1];

    // The word written last may be newer than the word read
    always_comb begin
      word_now[b] = lk_group ? group_rd_data[b] : tile_rd_data[b];
      if (fwd_valid_r[b] && fwd_group_r[b] == lk_group && fwd_addr_r[b] == lk_addr) begin
        word_now[b] = fwd_data_r[b];
      end
    end

    always_comb begin
      wr_en[b]    = clear_busy_r || (lk_hit && (i_set[lk_lane] || i_drop));
      wr_group[b] = lk_group;
      wr_addr[b]  = lk_addr;
      wr_data[b]  = word_now[b] | (32'd1 << bit_index(i_lk_key[lk_lane]));
      if (i_drop) begin
        wr_data[b] = word_now[b] & ~(32'd1 << bit_index(i_lk_key[lk_lane]));
      end
      if (clear_busy_r) begin
        wr_addr[b] = clear_addr_r;
        wr_data[b] = '0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fwd_valid_r[b] <= 1'b0;
      end else if (clear_busy_r) begin
        fwd_valid_r[b] <= 1'b0;
      end else if (wr_en[b]) begin
        fwd_valid_r[b] <= 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (wr_en[b]) begin
        fwd_group_r[b] <= wr_group[b];
        fwd_addr_r[b]  <= wr_addr[b];
        fwd_data_r[b]  <= wr_data[b];
      end
    end

    hy_ram_1r1w #(
        .WIDTH(32),
        .DEPTH(TILE_WORDS)
    ) u_tile_ram (
        .i_clk    (i_clk),
        .i_rd_en  (rd_en && !(i_map_rd ? i_map_group : i_rd_key[rd_lane][KEY_W-1])),
        .i_rd_addr(rd_addr),
        .o_rd_data(tile_rd_data[b]),
        .i_wr_en  (wr_en[b] && (clear_busy_r || !wr_group[b])),
        .i_wr_addr(wr_addr[b]),
        .i_wr_data(wr_data[b])
    );

    hy_ram_1r1w #(
        .WIDTH(32),
        .DEPTH(GROUP_WORDS)
    ) u_group_ram (
        .i_clk(i_clk),
        .i_rd_en(rd_en && (i_map_rd ? i_map_group : i_rd_key[rd_lane][KEY_W-1])),
        .i_rd_addr(rd_addr[GROUP_A_W-1:0]),
        .o_rd_data(group_rd_data[b]),
        .i_wr_en   (wr_en[b] && (clear_busy_r ? (clear_addr_r < TILE_A_W'(GROUP_WORDS)) : wr_group[b])),
        .i_wr_addr(wr_addr[b][GROUP_A_W-1:0]),
        .i_wr_data(wr_data[b])
    );
  end

  // ==========================================================================
  // Lookup result and scheduler port
  // ==========================================================================

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      o_listed[l] = word_now[key_bank(i_lk_key[l])][bit_index(i_lk_key[l])];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_map_rd) begin
      map_group_r <= i_map_group;
      map_row_r   <= i_map_group ? i_map_addr[0] : i_map_addr[2];
    end
  end

  // Even columns come from bank {row, 0} and odd columns from bank {row, 1}
  always_comb begin
    logic [31:0] even;
    logic [31:0] odd;
    even = map_group_r ? group_rd_data[{map_row_r, 1'b0}] : tile_rd_data[{map_row_r, 1'b0}];
    odd  = map_group_r ? group_rd_data[{map_row_r, 1'b1}] : tile_rd_data[{map_row_r, 1'b1}];
    for (int j = 0; j < 32; j++) begin
      o_map_data[2*j]   = even[j];
      o_map_data[2*j+1] = odd[j];
    end
  end

`ifndef SYNTHESIS
  property p_lanes_split_banks;
    @(posedge i_clk) disable iff (!i_rst_n) (i_lk_valid == 2'b11) |-> key_bank(
        i_lk_key[0]
    ) != key_bank(
        i_lk_key[1]
    );
  endproperty
  assert property (p_lanes_split_banks);

  property p_no_lookup_while_clearing;
    @(posedge i_clk) disable iff (!i_rst_n) clear_busy_r |-> !i_rd_en && (i_set == '0) && !i_drop;
  endproperty
  assert property (p_no_lookup_while_clearing);

  property p_map_read_stopped;
    @(posedge i_clk) disable iff (!i_rst_n) i_map_rd |-> !i_rd_en && (i_set == '0) && !i_drop;
  endproperty
  assert property (p_map_read_stopped);

  property p_drop_alone;
    @(posedge i_clk) disable iff (!i_rst_n) i_drop |-> (i_lk_valid == 2'b01) && (i_set == '0);
  endproperty
  assert property (p_drop_alone);
`endif

endmodule
