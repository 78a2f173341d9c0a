// ============================================================================
// hy_list_manager_pkg.sv : list manager internal types
// ============================================================================

package hy_list_manager_pkg;

  import hy_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int CHUNK_W = 26;
  localparam int KEY_W = 1 + TILE_IDX_W;
  localparam int BANKS = 4;
  localparam int LINE_W = 8;
  localparam int SLOTS = 8;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int BEAT_BYTES = AXI_DW / 8;
  localparam int BEAT_OFF_W = $clog2(BEAT_BYTES);
  localparam int WORD_W = $clog2(AXI_WORDS);
  localparam int LAST_WORD = AXI_WORDS - 1;

  // ==========================================================================
  // Types
  // ==========================================================================

  // Key of a list: group flag above the tile or group index
  typedef logic [KEY_W-1:0] hy_lm_key_t;

  typedef struct packed {
    logic [CHUNK_W-1:0] head;
    logic [CHUNK_W-1:0] tail;
    logic [3:0]         fill;
  } hy_lm_hdr_t;

  typedef enum logic [1:0] {
    KIND_HIT    = 2'd0,
    KIND_FRESH  = 2'd1,
    KIND_REFILL = 2'd2,
    KIND_FLUSH  = 2'd3
  } hy_lm_kind_e;

  // One lane of a queued beat. A lane that misses names its line, the
  // tile it evicts from there and the eviction slot that guards that tile.
  typedef struct packed {
    logic              valid;
    logic              entry;
    hy_lm_kind_e       kind;
    logic [1:0]        bank;
    logic [LINE_W-1:0] line;
    hy_lm_key_t        key;
    logic              evict;
    hy_lm_key_t        victim;
    logic              evict_slot_valid;
    logic [SLOT_W-1:0] evict_slot;
    logic              wait_valid;
    logic [SLOT_W-1:0] wait_slot;
  } hy_lm_lane_t;

  typedef struct packed {
    hy_lm_lane_t [1:0] lane;
    logic [31:0]       value;
  } hy_lm_item_t;

  // One single-beat list write
  typedef struct packed {
    logic [AXI_AW-1:0]    addr;
    logic [AXI_DW-1:0]    data;
    logic [AXI_STRBW-1:0] strb;
    logic                 slot_valid;
    logic [SLOT_W-1:0]    slot;
  } hy_lm_wr_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] key_bank(hy_lm_key_t key);
    return key[KEY_W-1] ? {key[GROUP_COORD_W], key[0]} : {key[TILE_COORD_W], key[0]};
  endfunction

  // Key with the bank bits removed
  function automatic logic [TILE_IDX_W-3:0] key_local(hy_lm_key_t key);
    if (key[KEY_W-1]) begin
      return (TILE_IDX_W - 2)'({key[2*GROUP_COORD_W-1:GROUP_COORD_W+1], key[GROUP_COORD_W-1:1]});
    end
    return {key[TILE_IDX_W-1:TILE_COORD_W+1], key[TILE_COORD_W-1:1]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [AXI_AW-1:0] header_addr(logic [AXI_AW-1:0] tile_base,
                                                    logic [AXI_AW-1:0] group_base, hy_lm_key_t key);
    return (key[KEY_W-1] ? group_base : tile_base) + (AXI_AW'(key[TILE_IDX_W-1:0]) << 3);
  endfunction

endpackage
