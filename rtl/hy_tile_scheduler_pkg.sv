// ============================================================================
// hy_tile_scheduler_pkg.sv : tile scheduler internal types
// ============================================================================

package hy_tile_scheduler_pkg;

  import hy_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int SLOTS = 8;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int LISTS = 2;
  localparam int LIST_TILE = 0;
  localparam int LIST_GROUP = 1;
  localparam int CHUNK_BUFS = 2;
  localparam int CHUNK_BEATS = CHUNK_BYTES / AXI_STRBW;
  localparam int BEAT_W = (CHUNK_BEATS > 1) ? $clog2(CHUNK_BEATS) : 1;
  localparam int REC_BEATS = RECORD_BYTES / AXI_STRBW;
  localparam int HDR_LANES = AXI_DW / 64;
  localparam int HDR_LANE_W = (HDR_LANES > 1) ? $clog2(HDR_LANES) : 1;
  localparam int CHUNK_W = 32;
  localparam int TAIL_W = 28;
  localparam int FILL_W = 4;

  // ==========================================================================
  // Types
  // ==========================================================================

  typedef enum logic [1:0] {
    READ_HEADER = 2'd0,
    READ_CHUNK  = 2'd1,
    READ_RECORD = 2'd2
  } hy_read_kind_e;

  // Destination of a read, kept in issue order until its data returns
  typedef struct packed {
    hy_read_kind_e     kind;
    logic [SLOT_W-1:0] slot;
    logic              list;
    logic              buffer;
  } hy_read_tag_t;

  typedef enum logic [2:0] {
    CHAIN_END        = 3'd0,
    CHAIN_HDR_REQ    = 3'd1,
    CHAIN_HDR_WAIT   = 3'd2,
    CHAIN_CHUNK_REQ  = 3'd3,
    CHAIN_CHUNK_WAIT = 3'd4
  } hy_chain_e;

  // One list of a tile in flight: the chain position and two chunk buffers
  typedef struct packed {
    hy_chain_e                         state;
    logic [AXI_AW-1:0]                 addr;
    logic [HDR_LANE_W-1:0]             lane;
    logic [CHUNK_W-1:0]                chunk;
    logic [TAIL_W-1:0]                 tail;
    logic [FILL_W-1:0]                 fill;
    logic                              wr_buffer;
    logic                              rd_buffer;
    logic [CHUNK_BUFS-1:0]             full;
    logic [CHUNK_BUFS-1:0][FILL_W-1:0] count;
  } hy_list_state_t;

  typedef struct packed {
    hy_tile_info_t info;
    logic          tile_listed;
    logic          group_listed;
  } hy_sched_tile_t;

  // Merged entry, or the end of a tile
  typedef struct packed {
    logic                 kind_end;
    hy_tile_info_t        info;
    logic [REC_OFF_W-1:0] rec_off;
  } hy_sched_item_t;

endpackage
