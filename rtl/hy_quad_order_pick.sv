// ============================================================================
// hy_quad_order_pick.sv : quad and payload tables, ready pickers
// ============================================================================

module hy_quad_order_pick
  import hy_pkg::*;
#(
    parameter  int TAG_COUNT = TAGS,
    localparam int TAG_BITS  = $clog2(TAG_COUNT),
    localparam int LANE_TAGS = TAG_COUNT / LANES,
    localparam int INDEX_W   = $clog2(LANE_TAGS),
    localparam int BANKS     = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Registered quads
    input logic      [LANES-1:0] i_register_valid,
    input hy_tquad_t [LANES-1:0] i_register,

    // Accepted shader responses, one per lane
    input logic        [LANES-1:0] i_rsp_valid,
    input hy_shd_rsp_t [LANES-1:0] i_rsp,

    // Ready tags and picks
    input  logic [TAG_COUNT-1:0]               i_ready_tags,
    input  logic [TAG_COUNT-1:0]               i_first_tags,
    output logic [    LANES-1:0]               o_pick_valid,
    output logic [    LANES-1:0][TAG_BITS-1:0] o_pick_tag,
    output logic [TAG_COUNT-1:0]               o_pick_tags,

    // Late depth port
    output logic      [LANES-1:0] o_ready_valid,
    input  logic                  i_ready_ready,
    output hy_ready_t [LANES-1:0] o_ready
);

  typedef struct packed {
    logic                   late;
    logic [BUF_W-1:0]       buf_id;
    logic [QUAD_W-1:0]      qx;
    logic [QUAD_W-1:0]      qy;
    logic [STATE_IDX_W-1:0] state;
    logic                   back;
    hy_cov_t                cov;
    hy_qdepth_t             z;
  } quad_entry_t;

  typedef struct packed {
    logic [3:0]              discard;
    logic [3:0][DEPTH_W-1:0] depth;
    hy_qcolor_t              color;
  } payload_t;

  // Helpers take whole fields and read part of them
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [TAG_BITS-1:0] make_tag(int lane, logic [INDEX_W-1:0] index);
    if (LANES > 1) begin
      return TAG_BITS'({index, LANE_W'(lane)});
    end
    return TAG_BITS'(index);
  endfunction

  function automatic logic [INDEX_W-1:0] tag_index(logic [TAG_BITS-1:0] tag);
    if (LANES > 1) begin
      return INDEX_W'(tag >> LANE_W);
    end
    return INDEX_W'(tag);
  endfunction

  function automatic int tag_lane(logic [TAG_BITS-1:0] tag);
    if (LANES > 1) begin
      return int'(tag[LANE_W-1:0]);
    end
    return 0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lowest set bit
  function automatic logic [LANE_TAGS-1:0] lowest(logic [LANE_TAGS-1:0] request);
    return request & (~request + 1'b1);
  endfunction

  // Lowest set bit at or above the pointer, else the lowest set bit. Both
  // are formed side by side and chosen at the end, so that the test for a
  // bit above the pointer runs beside the search, not before it.
  function automatic logic [LANE_TAGS-1:0] rotate_first(logic [LANE_TAGS-1:0] request,
                                                        logic [LANE_TAGS-1:0] upper_mask);
    logic [LANE_TAGS-1:0] upper;
    upper = request & upper_mask;
    return (upper != '0) ? lowest(upper) : lowest(request);
  endfunction

  function automatic logic [INDEX_W-1:0] encode(logic [LANE_TAGS-1:0] onehot);
    logic [INDEX_W-1:0] index;
    index = '0;
    for (int i = 0; i < LANE_TAGS; i++) begin
      if (onehot[i]) begin
        index = index | INDEX_W'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [1:0] bank_choice(logic [BANKS-1:0] request, logic [1:0] pointer);
    logic [1:0] bank;
    bank = pointer;
    for (int j = BANKS - 1; j >= 0; j--) begin
      if (request[2'(pointer+2'(j))]) begin
        bank = 2'(pointer + 2'(j));
      end
    end
    return bank;
  endfunction

  // ==========================================================================
  // Quad bank per tag
  // ==========================================================================

  logic [TAG_COUNT-1:0][1:0] tag_bank_r;

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (i_register_valid[l]) begin
        tag_bank_r[TAG_BITS'(i_register[l].tag)] <=
            quad_bank(i_register[l].q.qx, i_register[l].q.qy);
      end
    end
  end

  // ==========================================================================
  // Pickers
  // ==========================================================================

  // Per lane and quad bank a rotating picker over the lane's tags, which
  // takes first tags ahead of the others. The first choice of bank alternates
  // between lanes every clock, and the second lane takes a bank other than
  // the first lane's.
  logic                                         out_valid_r;
  logic                                         can_pick;
  logic                                         first_r;
  logic [LANES-1:0][  BANKS-1:0][  INDEX_W-1:0] pointer_r;
  logic [LANES-1:0][        1:0]                bank_pointer_r;
  logic [LANES-1:0][  BANKS-1:0][LANE_TAGS-1:0] grant;
  logic [LANES-1:0][  BANKS-1:0]                bank_any;
  logic [LANES-1:0][        1:0]                pick_bank;
  logic [LANES-1:0][INDEX_W-1:0]                pick_index;

  assign can_pick = !out_valid_r || i_ready_ready;

  // Mask of the indices at or above each picker's pointer
  logic [LANES-1:0][BANKS-1:0][LANE_TAGS-1:0] upper_mask;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int k = 0; k < BANKS; k++) begin
        upper_mask[l][k] = {LANE_TAGS{1'b1}} << pointer_r[l][k];
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      for (int k = 0; k < BANKS; k++) begin
        logic [LANE_TAGS-1:0] request;
        logic [LANE_TAGS-1:0] first;
        for (int i = 0; i < LANE_TAGS; i++) begin
          request[i] = i_ready_tags[make_tag(l, INDEX_W'(i))] &&
              (tag_bank_r[make_tag(l, INDEX_W'(i))] == 2'(k));
          first[i] = request[i] && i_first_tags[make_tag(l, INDEX_W'(i))];
        end
        // The two searches run side by side and the choice between them
        // comes last, as in rotate_first
        bank_any[l][k] = (request != '0);
        grant[l][k] = (first != '0) ? rotate_first(first, upper_mask[l][k]) :
            rotate_first(request, upper_mask[l][k]);
      end
    end
  end

  // The picks are formed as if the output were free, and the late port's
  // ready only gates them at the end, because it arrives late in the clock.
  logic [LANES-1:0] pick_any;

  always_comb begin
    pick_any   = '0;
    pick_bank  = '0;
    pick_index = '0;
    for (int n = 0; n < LANES; n++) begin
      int               l;
      logic [BANKS-1:0] allowed;
      l       = (LANES > 1) ? (n ^ int'(first_r)) : 0;
      allowed = '1;
      if (n > 0 && pick_any[l^1]) begin
        allowed[pick_bank[l^1]] = 1'b0;
      end
      if ((bank_any[l] & allowed) != '0) begin
        pick_any[l]   = 1'b1;
        pick_bank[l]  = bank_choice(bank_any[l] & allowed, bank_pointer_r[l]);
        pick_index[l] = encode(grant[l][pick_bank[l]]);
      end
    end
    for (int l = 0; l < LANES; l++) begin
      o_pick_tag[l] = make_tag(l, pick_index[l]);
    end
  end

  assign o_pick_valid = can_pick ? pick_any : '0;

  // The picked tags as one bit per tag, taken from the one-hot grants, so
  // that a tag's flags are cleared without encoding the pick and decoding it
  // again
  always_comb begin
    o_pick_tags = '0;
    for (int l = 0; l < LANES; l++) begin
      logic [LANE_TAGS-1:0] chosen;
      chosen = '0;
      for (int k = 0; k < BANKS; k++) begin
        chosen = chosen | (grant[l][k] & {LANE_TAGS{pick_bank[l] == 2'(k)}});
      end
      for (int i = 0; i < LANE_TAGS; i++) begin
        o_pick_tags[make_tag(l, INDEX_W'(i))] = o_pick_valid[l] && chosen[i];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r        <= 1'b0;
      pointer_r      <= '0;
      bank_pointer_r <= '0;
    end else begin
      first_r <= (LANES > 1) ? !first_r : 1'b0;
      for (int l = 0; l < LANES; l++) begin
        if (o_pick_valid[l]) begin
          pointer_r[l][pick_bank[l]] <= pick_index[l] + 1'b1;
          bank_pointer_r[l]          <= pick_bank[l] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Tables, banked by lane
  // ==========================================================================

  logic        [LANES-1:0]              quad_wr_en;
  logic        [LANES-1:0][INDEX_W-1:0] quad_wr_addr;
  quad_entry_t [LANES-1:0]              quad_wr_data;
  quad_entry_t [LANES-1:0]              quad_rd_data;
  payload_t    [LANES-1:0]              payload_wr_data;
  payload_t    [LANES-1:0]              payload_rd_data;

  always_comb begin
    quad_wr_en   = '0;
    quad_wr_addr = '0;
    quad_wr_data = '0;
    for (int l = 0; l < LANES; l++) begin
      int lane;
      lane = tag_lane(TAG_BITS'(i_register[l].tag));
      if (i_register_valid[l]) begin
        quad_wr_en[lane]          = 1'b1;
        quad_wr_addr[lane]        = tag_index(TAG_BITS'(i_register[l].tag));
        quad_wr_data[lane].late   = i_register[l].late;
        quad_wr_data[lane].buf_id = i_register[l].q.info.buf_id;
        quad_wr_data[lane].qx     = i_register[l].q.qx;
        quad_wr_data[lane].qy     = i_register[l].q.qy;
        quad_wr_data[lane].state  = i_register[l].q.state;
        quad_wr_data[lane].back   = i_register[l].q.back;
        quad_wr_data[lane].cov    = i_register[l].q.cov;
        quad_wr_data[lane].z      = i_register[l].q.z;
      end
    end
    for (int l = 0; l < LANES; l++) begin
      payload_wr_data[l].discard = i_rsp[l].discard;
      payload_wr_data[l].depth   = i_rsp[l].depth;
      payload_wr_data[l].color   = i_rsp[l].color;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    hy_ram_1r1w #(
        .WIDTH($bits(quad_entry_t)),
        .DEPTH(LANE_TAGS)
    ) u_quad (
        .i_clk    (i_clk),
        .i_rd_en  (o_pick_valid[l]),
        .i_rd_addr(pick_index[l]),
        .o_rd_data(quad_rd_data[l]),
        .i_wr_en  (quad_wr_en[l]),
        .i_wr_addr(quad_wr_addr[l]),
        .i_wr_data(quad_wr_data[l])
    );

    hy_ram_1r1w #(
        .WIDTH($bits(payload_t)),
        .DEPTH(LANE_TAGS)
    ) u_payload (
        .i_clk    (i_clk),
        .i_rd_en  (o_pick_valid[l]),
        .i_rd_addr(pick_index[l]),
        .o_rd_data(payload_rd_data[l]),
        .i_wr_en  (i_rsp_valid[l]),
        .i_wr_addr(tag_index(TAG_BITS'(i_rsp[l].tag))),
        .i_wr_data(payload_wr_data[l])
    );
  end

  // ==========================================================================
  // Output stage
  // ==========================================================================

  // The RAM outputs hold while no pick is made, so they serve as the data
  // register of this stage. A lone pick of lane 1 leaves on position 0.
  logic [LANES-1:0]               out_lane_r;
  logic [LANES-1:0][TAG_BITS-1:0] out_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_lane_r  <= '0;
    end else if (can_pick) begin
      out_valid_r <= (o_pick_valid != '0);
      out_lane_r  <= o_pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (can_pick) begin
      out_tag_r <= o_pick_tag;
    end
  end

  always_comb begin
    for (int n = 0; n < LANES; n++) begin
      int l;
      l = n;
      if (n == 0 && !out_lane_r[0]) begin
        l = LANES - 1;
      end
      o_ready_valid[n]    = (n == 0) ? out_valid_r : (out_valid_r && (out_lane_r == '1));
      o_ready[n].tag      = TAG_W'(out_tag_r[l]);
      o_ready[n].late     = quad_rd_data[l].late;
      o_ready[n].buf_id   = quad_rd_data[l].buf_id;
      o_ready[n].qx       = quad_rd_data[l].qx;
      o_ready[n].qy       = quad_rd_data[l].qy;
      o_ready[n].state    = quad_rd_data[l].state;
      o_ready[n].back     = quad_rd_data[l].back;
      o_ready[n].cov      = quad_rd_data[l].cov;
      o_ready[n].z        = quad_rd_data[l].z;
      o_ready[n].shader_z = payload_rd_data[l].depth;
      o_ready[n].discard  = payload_rd_data[l].discard;
      o_ready[n].color    = payload_rd_data[l].color;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  property p_ready_beat_on_lane0;
    @(posedge i_clk) disable iff (!i_rst_n) (o_ready_valid != '0) |-> o_ready_valid[0];
  endproperty
  assert property (p_ready_beat_on_lane0);

  property p_ready_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_ready_valid[0] && !i_ready_ready) |=> (o_ready_valid == $past(
        o_ready_valid
    )) && (o_ready == $past(
        o_ready
    ));
  endproperty
  assert property (p_ready_hold);

  // Two picks of one clock never share a quad bank
  if (LANES > 1) begin : g_bank_check
    property p_pick_banks;
      @(posedge i_clk) disable iff (!i_rst_n)
        (o_pick_valid == '1) |-> (tag_bank_r[o_pick_tag[0]] != tag_bank_r[o_pick_tag[LANES-1]]);
    endproperty
    assert property (p_pick_banks);
  end

  for (genvar l = 0; l < LANES; l++) begin : g_pick_check
    property p_pick_ready;
      @(posedge i_clk) disable iff (!i_rst_n) o_pick_valid[l] |-> i_ready_tags[o_pick_tag[l]];
    endproperty
    assert property (p_pick_ready);
  end

  // The one-hot picks are the encoded picks
  always_ff @(posedge i_clk) begin
    logic [TAG_COUNT-1:0] encoded;
    encoded = '0;
    for (int l = 0; l < LANES; l++) begin
      if (o_pick_valid[l]) begin
        encoded[o_pick_tag[l]] = 1'b1;
      end
    end
    if (i_rst_n) begin
      assert (o_pick_tags == encoded)
      else $error("hy_quad_order_pick: one-hot picks differ from the encoded picks");
    end
  end
`endif

endmodule
