// ============================================================================
// hy_pkg.sv : build parameters, types and field layouts
// ============================================================================

package hy_pkg;

  // ==========================================================================
  // Build parameters
  // ==========================================================================

`ifdef HY_SMALL
  localparam bit SMALL_BUILD = 1'b1;
  localparam int TILE_PX = 16;
  localparam int LANES = 1;
  localparam int TAGS = 128;
  localparam int TILE_BUFS = 8;
  localparam int TILE_RAMS = 4;
  localparam int AXI_DW = 128;
  localparam int MAX_RT_PX = 4096;
`else
  localparam bit SMALL_BUILD = 1'b0;
  localparam int TILE_PX = 32;
  localparam int LANES = 2;
  localparam int TAGS = 256;
  localparam int TILE_BUFS = 4;
  localparam int TILE_RAMS = 2;
  localparam int AXI_DW = 256;
  localparam int MAX_RT_PX = 8192;
`endif

  localparam int VERSION_MAJOR = 1;
  localparam int VERSION_MINOR = 0;

  // ==========================================================================
  // Derived geometry
  // ==========================================================================

  localparam int TILE_LOG2 = $clog2(TILE_PX);
  localparam int QUADS_SIDE = TILE_PX / 2;
  localparam int QUAD_W = $clog2(QUADS_SIDE);
  localparam int QUADS_PER_TILE = QUADS_SIDE * QUADS_SIDE;
  localparam int QUAD_IDX_W = 2 * QUAD_W;
  localparam int BLOCK_PX = 8;
  localparam int BLOCKS_SIDE = TILE_PX / BLOCK_PX;
  localparam int BLOCK_W = $clog2(BLOCKS_SIDE);
  localparam int BLOCKS = BLOCKS_SIDE * BLOCKS_SIDE;
  localparam int BLOCK_IDX_W = 2 * BLOCK_W;
  localparam int SAMPLES = 4;
  localparam int QUAD_SAMPLES = 4 * SAMPLES;
  localparam int TILE_SAMPLES = TILE_PX * TILE_PX * SAMPLES;
  localparam int TILE_BYTES = TILE_SAMPLES * 4;
  localparam int TAG_W = $clog2(TAGS);
  localparam int LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int BUF_W = (TILE_BUFS > 1) ? $clog2(TILE_BUFS) : 1;
  localparam int RAM_BUF_W = (TILE_RAMS > 1) ? $clog2(TILE_RAMS) : 1;

  // Tiles and groups, both builds address 256x256 tiles
  localparam int TILE_COORD_W = 8;
  localparam int TILE_IDX_W = 2 * TILE_COORD_W;
  localparam int TILES_MAX_SIDE = 1 << TILE_COORD_W;
  localparam int GROUP_TILES = 4;
  localparam int GROUP_COORD_W = TILE_COORD_W - 2;
  localparam int GROUP_IDX_W = 2 * GROUP_COORD_W;
  localparam int RT_DIM_W = 14;

  // ==========================================================================
  // Numeric formats
  // ==========================================================================

  localparam int COORD_W = 24;
  localparam int COORD_FRAC = 8;
  localparam int COORD_LIMIT = 1 << 21;
  localparam int DEPTH_W = 24;
  localparam int STENCIL_W = 8;
  localparam int STATE_ID_W = 8;
  localparam int STATES = 64;
  localparam int STATE_IDX_W = 6;
  localparam int EDGE_W = 45;
  localparam int COLOR_W = 16;
  localparam int REC_OFF_W = 32;

  // Sample offsets from the pixel corner, sixteenths of a pixel
  localparam logic [3:0] SAMPLE_X[SAMPLES] = '{4'd5, 4'd13, 4'd3, 4'd11};
  localparam logic [3:0] SAMPLE_Y[SAMPLES] = '{4'd3, 4'd5, 4'd11, 4'd13};

  // ==========================================================================
  // Memory formats
  // ==========================================================================

  localparam int CHUNK_BYTES = 64;
  localparam int RECORD_BYTES = 32;
  localparam int HEADER_BYTES = 8;
  localparam int ENTRIES_PER_CHUNK = 15;
  localparam int HEAP_MIN_BYTES = 3 * CHUNK_BYTES;

  // ==========================================================================
  // AXI4 master
  // ==========================================================================

  localparam int AXI_AW = 40;
  localparam int AXI_IDW = 4;
  localparam int AXI_STRBW = AXI_DW / 8;
  localparam int AXI_SIZE = $clog2(AXI_STRBW);
  localparam int AXI_WORDS = AXI_DW / 32;
  localparam int AXI_MAX_RD = 64;
  localparam int AXI_MAX_WR = 32;
  localparam int AXI_CLIENTS = 3;

  localparam logic [AXI_IDW-1:0] AXI_ID_LIST = 4'd0;
  localparam logic [AXI_IDW-1:0] AXI_ID_SCHED = 4'd1;
  localparam logic [AXI_IDW-1:0] AXI_ID_WB = 4'd2;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  typedef struct packed {
    logic [AXI_AW-1:0] addr;
    logic [7:0]        len;
  } hy_axi_a_t;

  typedef struct packed {
    logic [AXI_DW-1:0]    data;
    logic [AXI_STRBW-1:0] strb;
    logic                 last;
  } hy_axi_w_t;

  typedef struct packed {
    logic [AXI_DW-1:0] data;
    logic [1:0]        resp;
    logic              last;
  } hy_axi_r_t;

  typedef logic [1:0] hy_axi_b_t;

  // ==========================================================================
  // Triangle stream and heap records
  // ==========================================================================

  typedef struct packed {
    logic [DEPTH_W-1:0] z;
    logic [COORD_W-1:0] y;
    logic [COORD_W-1:0] x;
  } hy_vertex_t;

  typedef struct packed {
    logic [STATE_ID_W-1:0] state_id;
    hy_vertex_t [2:0]      v;
  } hy_tri_t;

  // Record word 7 holds the triangle's sequence number in its frame
  typedef struct packed {
    logic [31:0] seq;
    hy_tri_t     triangle;
  } hy_record_t;

  typedef struct packed {
    logic [TILE_COORD_W-1:0] y;
    logic [TILE_COORD_W-1:0] x;
  } hy_tile_t;

  // ==========================================================================
  // Render state
  // ==========================================================================

  typedef enum logic [2:0] {
    FUNC_NEVER    = 3'd0,
    FUNC_LESS     = 3'd1,
    FUNC_EQUAL    = 3'd2,
    FUNC_LEQUAL   = 3'd3,
    FUNC_GREATER  = 3'd4,
    FUNC_NOTEQUAL = 3'd5,
    FUNC_GEQUAL   = 3'd6,
    FUNC_ALWAYS   = 3'd7
  } hy_func_e;

  typedef enum logic [2:0] {
    SOP_KEEP      = 3'd0,
    SOP_ZERO      = 3'd1,
    SOP_REPLACE   = 3'd2,
    SOP_INCR      = 3'd3,
    SOP_DECR      = 3'd4,
    SOP_INVERT    = 3'd5,
    SOP_INCR_WRAP = 3'd6,
    SOP_DECR_WRAP = 3'd7
  } hy_sop_e;

  typedef enum logic [2:0] {
    EQ_ADD     = 3'd0,
    EQ_SUB     = 3'd1,
    EQ_REV_SUB = 3'd2,
    EQ_MIN     = 3'd3,
    EQ_MAX     = 3'd4
  } hy_blend_eq_e;

  typedef enum logic [3:0] {
    BF_ZERO                  = 4'd0,
    BF_ONE                   = 4'd1,
    BF_SRC_COLOR             = 4'd2,
    BF_ONE_MINUS_SRC_COLOR   = 4'd3,
    BF_DST_COLOR             = 4'd4,
    BF_ONE_MINUS_DST_COLOR   = 4'd5,
    BF_SRC_ALPHA             = 4'd6,
    BF_ONE_MINUS_SRC_ALPHA   = 4'd7,
    BF_DST_ALPHA             = 4'd8,
    BF_ONE_MINUS_DST_ALPHA   = 4'd9,
    BF_CONST_COLOR           = 4'd10,
    BF_ONE_MINUS_CONST_COLOR = 4'd11,
    BF_CONST_ALPHA           = 4'd12,
    BF_ONE_MINUS_CONST_ALPHA = 4'd13,
    BF_SRC_ALPHA_SATURATE    = 4'd14
  } hy_blend_factor_e;

  typedef struct packed {
    logic [STENCIL_W-1:0] write_mask;
    logic [STENCIL_W-1:0] compare_mask;
    logic [STENCIL_W-1:0] ref_value;
    hy_sop_e              op_pass;
    hy_sop_e              op_depth_fail;
    hy_sop_e              op_fail;
    hy_func_e             func;
  } hy_stencil_face_t;

  // Cull mode bits
  localparam int CULL_FRONT = 0;
  localparam int CULL_BACK = 1;

  typedef struct packed {
    logic [3:0][COLOR_W-1:0] const_color;
    hy_stencil_face_t        back;
    hy_stencil_face_t        front;
    hy_blend_factor_e        dst_alpha;
    hy_blend_factor_e        src_alpha;
    hy_blend_factor_e        dst_rgb;
    hy_blend_factor_e        src_rgb;
    hy_blend_eq_e            eq_alpha;
    hy_blend_eq_e            eq_rgb;
    logic                    blend_en;
    logic [3:0]              color_mask;
    logic                    shader_may_discard;
    logic                    shader_writes_depth;
    logic [1:0]              cull;
    logic                    stencil_en;
    logic                    depth_write;
    hy_func_e                depth_func;
    logic                    depth_test;
  } hy_state_t;

  typedef hy_state_t [STATES-1:0] hy_state_table_t;

  // Render state fields of the late test choice
  typedef struct packed {
    logic shader_may_discard;
    logic shader_writes_depth;
    logic stencil_en;
    logic depth_write;
    logic depth_test;
  } hy_late_fields_t;

  // Helpers take whole fields and read part of them
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hy_late_fields_t late_fields(hy_state_t st);
    hy_late_fields_t fields;
    fields.shader_may_discard  = st.shader_may_discard;
    fields.shader_writes_depth = st.shader_writes_depth;
    fields.stencil_en          = st.stencil_en;
    fields.depth_write         = st.depth_write;
    fields.depth_test          = st.depth_test;
    return fields;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Late test is needed when the shader can change the depth outcome
  function automatic logic state_needs_late(hy_late_fields_t st);
    logic ds_writes;
    ds_writes = (st.depth_test && st.depth_write) || st.stencil_en;
    return st.shader_writes_depth || (st.shader_may_discard && ds_writes);
  endfunction

  // ==========================================================================
  // Frame descriptor
  // ==========================================================================

  typedef struct packed {
    logic [RT_DIM_W-1:0]  width;
    logic [RT_DIM_W-1:0]  height;
    logic                 fmt_rgb10a2;
    logic                 store_ds;
    logic [AXI_AW-1:0]    color_base;
    logic [31:0]          color_stride;
    logic [AXI_AW-1:0]    ds_base;
    logic [AXI_AW-1:0]    spill_base;
    logic [AXI_AW-1:0]    heap_base;
    logic [31:0]          heap_size;
    logic [AXI_AW-1:0]    tile_hdr_base;
    logic [AXI_AW-1:0]    group_hdr_base;
    logic [31:0]          clear_color;
    logic [DEPTH_W-1:0]   clear_depth;
    logic [STENCIL_W-1:0] clear_stencil;
  } hy_desc_t;

  typedef enum logic [2:0] {
    PHASE_IDLE   = 3'd0,
    PHASE_LOAD   = 3'd1,
    PHASE_BIN    = 3'd2,
    PHASE_FLUSH  = 3'd3,
    PHASE_RENDER = 3'd4,
    PHASE_RESET  = 3'd5
  } hy_phase_e;

  // ==========================================================================
  // Binner to list manager
  // ==========================================================================

  // One beat per clock, accepted whole. The record rides on the first
  // beat of a triangle (and again on the held beat after a partial render).
  typedef struct packed {
    logic                       rec_valid;
    hy_record_t                 rec;
    logic [1:0]                 ent_valid;
    logic [1:0]                 ent_group;
    logic [1:0][TILE_IDX_W-1:0] ent_index;
    logic                       tri_last;
  } hy_bin_t;

  // ==========================================================================
  // Tile work, scheduler to setup
  // ==========================================================================

  typedef struct packed {
    logic reload;
    logic spill;
    logic store_ds;
  } hy_tile_op_t;

  typedef struct packed {
    hy_tile_t         tile;
    logic [BUF_W-1:0] buf_id;
    logic [7:0]       seq;
    hy_tile_op_t      op;
  } hy_tile_info_t;

  typedef struct packed {
    logic                 kind_end;
    logic                 tile_first;
    hy_tile_info_t        info;
    hy_record_t           rec;
    logic [REC_OFF_W-1:0] rec_off;
  } hy_work_t;

  typedef struct packed {
    hy_tile_t tile;
    logic     store_ds;
  } hy_clear_tile_t;

  // ==========================================================================
  // Quads
  // ==========================================================================

  typedef logic [QUAD_SAMPLES-1:0] hy_cov_t;
  typedef logic [QUAD_SAMPLES-1:0][DEPTH_W-1:0] hy_qdepth_t;

  // Rasterizer output, one per lane. The tile ends with the beat whose lane 0
  // has tile_last set, an end token (kind_end) or the tile's last quads.
  typedef struct packed {
    logic                   kind_end;
    logic                   tile_first;
    logic                   tile_last;
    hy_tile_info_t          info;
    logic [QUAD_W-1:0]      qx;
    logic [QUAD_W-1:0]      qy;
    hy_cov_t                cov;
    hy_qdepth_t             z;
    logic [STATE_IDX_W-1:0] state;
    logic                   back;
    logic [REC_OFF_W-1:0]   rec_off;
    logic                   blk_first;
    logic                   blk_last;
  } hy_quad_t;

  // After tag reservation
  typedef struct packed {
    hy_quad_t         q;
    logic [TAG_W-1:0] tag;
    logic             late;
  } hy_tquad_t;

  typedef logic [3:0][3:0][COLOR_W-1:0] hy_qcolor_t;

  // Ready quad from the ordering unit into the late depth port
  typedef struct packed {
    logic [TAG_W-1:0]        tag;
    logic                    late;
    logic [BUF_W-1:0]        buf_id;
    logic [QUAD_W-1:0]       qx;
    logic [QUAD_W-1:0]       qy;
    logic [STATE_IDX_W-1:0]  state;
    logic                    back;
    hy_cov_t                 cov;
    hy_qdepth_t              z;
    logic [3:0][DEPTH_W-1:0] shader_z;
    logic [3:0]              discard;
    hy_qcolor_t              color;
  } hy_ready_t;

  // Tested quad into the blender
  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic [BUF_W-1:0]       buf_id;
    logic [QUAD_W-1:0]      qx;
    logic [QUAD_W-1:0]      qy;
    logic [STATE_IDX_W-1:0] state;
    hy_cov_t                cov;
    hy_qcolor_t             color;
  } hy_blend_in_t;

  // ==========================================================================
  // Shader interface
  // ==========================================================================

  typedef struct packed {
    logic [REC_OFF_W-1:0]  rec_off;
    hy_cov_t               cov;
    logic [12:0]           y;
    logic [12:0]           x;
    logic [STATE_ID_W-1:0] state_id;
    logic [7:0]            tag;
  } hy_shd_req_t;

  typedef struct packed {
    logic [3:0]              discard;
    logic [3:0][DEPTH_W-1:0] depth;
    hy_qcolor_t              color;
    logic [7:0]              tag;
  } hy_shd_rsp_t;

  // ==========================================================================
  // Tile memory side ports
  // ==========================================================================

  typedef struct packed {
    logic [BUF_W-1:0]      buf_id;
    logic [QUAD_IDX_W-1:0] quad;
  } hy_tm_addr_t;

  typedef logic [QUAD_SAMPLES-1:0][31:0] hy_tm_data_t;

  // Color readout moves up to four quads per access, each from its own quad
  // bank. A square access returns the aligned 2x2 quads, member j at
  // (qx + j[0], qy + j[1]). A row access returns LANES quads, member j at
  // (qx + j, qy).
  typedef hy_tm_data_t [3:0] hy_tm_square_t;

  typedef struct packed {
    logic [DEPTH_W-1:0] zmin;
    logic [DEPTH_W-1:0] zmax;
  } hy_bounds_t;

  typedef hy_bounds_t [TILE_BUFS-1:0][BLOCKS-1:0] hy_bounds_array_t;
  typedef logic [TILE_BUFS-1:0][BLOCKS-1:0] hy_block_flags_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [QUAD_IDX_W-1:0] quad_index(logic [QUAD_W-1:0] qx,
                                                       logic [QUAD_W-1:0] qy);
    return {qy, qx};
  endfunction

  function automatic logic [BLOCK_IDX_W-1:0] block_index(logic [QUAD_W-1:0] qx,
                                                         logic [QUAD_W-1:0] qy);
    return {qy[QUAD_W-1-:BLOCK_W], qx[QUAD_W-1-:BLOCK_W]};
  endfunction

  // Quad bank, by quad x and y parity
  function automatic logic [1:0] quad_bank(logic [QUAD_W-1:0] qx, logic [QUAD_W-1:0] qy);
    return {qy[0], qx[0]};
  endfunction

  // RAM buffer of a tile buffer. Buffers b and b + TILE_RAMS keep their
  // samples in the same RAMs and take turns in them.
  function automatic int ram_buffer(int buf_id, int rams);
    return buf_id & (rams - 1);
  endfunction

  // Tile buffer RAM of a quad bank, and the word of a bank row in it, both of
  // a RAM buffer. A shared RAM holds that bank of every RAM buffer, at word
  // {RAM buffer, row}.
  function automatic int bank_ram(bit shared, int ram_id, int bank);
    return shared ? bank : ram_id * 4 + bank;
  endfunction

  function automatic logic [BUF_W+QUAD_IDX_W-3:0] bank_word(bit shared, logic [BUF_W-1:0] ram_id,
                                                            logic [QUAD_IDX_W-3:0] row);
    return shared ? {ram_id, row} : {BUF_W'(0), row};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Counter and error events
  // ==========================================================================

  // One clock wide, counts per clock
  typedef struct packed {
    logic tri_received;
    logic tri_culled;
    logic tri_malformed;
  } hy_bin_events_t;

  typedef struct packed {
    logic [1:0] tile_entries;
    logic [1:0] group_entries;
  } hy_lm_events_t;

  typedef struct packed {
    logic                         empty_entry;
    logic                         coarse_reject;
    logic [$clog2(2*LANES+1)-1:0] quads;
  } hy_raster_events_t;

  typedef struct packed {
    logic rd_err;
    logic wr_err;
    logic rd_beat;
    logic wr_beat;
  } hy_axi_events_t;

  // Quad fields the performance counters read, one per lane
  typedef struct packed {
    logic    kind_end;
    hy_cov_t cov;
  } hy_early_tap_t;

  typedef struct packed {
    logic [STATE_IDX_W-1:0] state;
    logic [3:0]             discard;
  } hy_late_tap_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hy_early_tap_t early_tap(hy_tquad_t tquad);
    hy_early_tap_t tap;
    tap.kind_end = tquad.q.kind_end;
    tap.cov      = tquad.q.cov;
    return tap;
  endfunction

  function automatic hy_late_tap_t late_tap(hy_ready_t ready);
    hy_late_tap_t tap;
    tap.state   = ready.state;
    tap.discard = ready.discard;
    return tap;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
