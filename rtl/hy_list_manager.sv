// ============================================================================
// hy_list_manager.sv : heap allocator and per-tile list builder
// ============================================================================

module hy_list_manager
  import hy_pkg::*;
  import hy_list_manager_pkg::*;
#(
    parameter int SETS = 16,
    parameter int WAYS = 2,
    // Entries per list chunk before its link. Only 15 meets the memory
    // format, and the formal proof takes fewer to reach a link sooner.
    parameter int CHUNK_FILL = 15
) (
    input logic i_clk,
    input logic i_rst_n,

    input hy_desc_t i_desc,
    input logic     i_frame_start,

    input  logic    i_bin_valid,
    output logic    o_bin_ready,
    input  hy_bin_t i_bin,

    input  logic i_pass_reset,
    output logic o_pass_reset_done,
    input  logic i_flush_req,
    output logic o_flush_done,
    output logic o_exhausted,

    input  logic        i_map_rd,
    input  logic        i_map_group,
    input  logic [ 9:0] i_map_addr,
    output logic [63:0] o_map_data,

    output logic      o_ar_valid,
    input  logic      i_ar_ready,
    output hy_axi_a_t o_ar,
    input  logic      i_r_valid,
    // Every read is a single beat, so RLAST carries nothing new
    /* verilator lint_off UNUSEDSIGNAL */
    input  hy_axi_r_t i_r,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      o_aw_valid,
    input  logic      i_aw_ready,
    output hy_axi_a_t o_aw,
    output logic      o_w_valid,
    input  logic      i_w_ready,
    output hy_axi_w_t o_w,
    input  logic      i_b_valid,
    input  hy_axi_b_t i_b,
    output logic      o_axi_err,

    output hy_lm_events_t o_events
);

  localparam int LINES = SETS * WAYS;
  localparam int FLUSH_W = 2 + $clog2(LINES);

  // ==========================================================================
  // Heap reservation, lookup and flush control
  // ==========================================================================

  logic        [CHUNK_W-1:0] heap_chunks;
  logic                      accept;
  logic                      chunk_skip;
  logic        [CHUNK_W-1:0] chunks_used;
  hy_lm_key_t  [        1:0] in_key;
  hy_lm_key_t  [        1:0] lk_key;
  logic        [        1:0] lk_valid;
  hy_lm_lane_t [        1:0] lk_lane;
  logic                      can_commit;
  logic                      lk_commit;
  logic                      map_rd_en;
  logic        [        1:0] map_rd_valid;
  hy_lm_key_t  [        1:0] map_rd_key;
  logic        [        1:0] map_lk_valid;
  hy_lm_key_t  [        1:0] map_lk_key;
  logic        [        1:0] map_set;
  logic                      map_drop;
  logic                      map_clear;
  logic                      map_clear_busy;
  logic        [        1:0] listed;
  logic                      drop_valid;
  logic        [ SLOT_W-1:0] drop_slot;
  hy_lm_key_t                drop_key;
  logic                      drop_live;
  logic                      drop_done;
  logic        [ SLOT_W-1:0] drop_done_slot;
  logic        [FLUSH_W-1:0] flush_index;
  logic                      flush_line_valid;
  hy_lm_key_t                flush_key;
  logic                      flush_invalidate;
  logic                      tags_clear;
  hy_lm_item_t               lk_item;
  logic                      queue_full;
  logic                      q_empty;
  logic                      q_head_ready;
  hy_lm_item_t               q_head_item;
  logic                      q_pop;
  logic                      app_valid;
  hy_lm_item_t               app_item;
  logic                      take;
  logic        [        1:0] take_alloc;
  logic        [        1:0] take_entries;
  logic                      app_idle;
  logic                      rec_valid;
  logic        [ AXI_AW-1:0] rec_addr;
  logic                      rec_ready;
  logic                      wr_idle;

  assign heap_chunks = i_desc.heap_size[31:6];

  hy_list_manager_control #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_control (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_heap_base       (i_desc.heap_base),
      .i_heap_chunks     (heap_chunks),
      .i_frame_start     (i_frame_start),
      .i_bin_valid       (i_bin_valid),
      .o_bin_ready       (o_bin_ready),
      .i_bin             (i_bin),
      .i_pass_reset      (i_pass_reset),
      .o_pass_reset_done (o_pass_reset_done),
      .i_flush_req       (i_flush_req),
      .o_flush_done      (o_flush_done),
      .o_exhausted       (o_exhausted),
      .o_accept          (accept),
      .o_chunk_skip      (chunk_skip),
      .o_chunks_used     (chunks_used),
      .o_key             (in_key),
      .i_lk_key          (lk_key),
      .o_lk_valid        (lk_valid),
      .i_lk_lane         (lk_lane),
      .i_can_commit      (can_commit),
      .o_commit          (lk_commit),
      .o_map_rd_en       (map_rd_en),
      .o_map_rd_valid    (map_rd_valid),
      .o_map_rd_key      (map_rd_key),
      .o_map_lk_valid    (map_lk_valid),
      .o_map_lk_key      (map_lk_key),
      .o_map_set         (map_set),
      .o_map_drop        (map_drop),
      .o_map_clear       (map_clear),
      .i_map_clear_busy  (map_clear_busy),
      .i_drop_valid      (drop_valid),
      .i_drop_slot       (drop_slot),
      .i_drop_key        (drop_key),
      .i_drop_live       (drop_live),
      .o_drop_done       (drop_done),
      .o_drop_done_slot  (drop_done_slot),
      .o_flush_index     (flush_index),
      .i_flush_valid     (flush_line_valid),
      .i_flush_key       (flush_key),
      .o_flush_invalidate(flush_invalidate),
      .o_tags_clear      (tags_clear),
      .o_push_item       (lk_item),
      .i_queue_full      (queue_full),
      .i_queue_empty     (q_empty),
      .i_head_valid      (q_head_ready),
      .i_head_item       (q_head_item),
      .o_pop             (q_pop),
      .o_app_valid       (app_valid),
      .o_app_item        (app_item),
      .i_take            (take),
      .i_take_alloc      (take_alloc),
      .i_take_entries    (take_entries),
      .i_app_idle        (app_idle),
      .o_rec_valid       (rec_valid),
      .o_rec_addr        (rec_addr),
      .i_rec_ready       (rec_ready),
      .i_wr_idle         (wr_idle),
      .o_events          (o_events)
  );

  // ==========================================================================
  // Listed map and tag cache
  // ==========================================================================

  hy_list_manager_map u_map (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_rd_en     (map_rd_en),
      .i_rd_valid  (map_rd_valid),
      .i_rd_key    (map_rd_key),
      .i_lk_valid  (map_lk_valid),
      .i_lk_key    (map_lk_key),
      .o_listed    (listed),
      .i_set       (map_set),
      .i_drop      (map_drop),
      .i_clear     (map_clear),
      .o_clear_busy(map_clear_busy),
      .i_map_rd    (i_map_rd),
      .i_map_group (i_map_group),
      .i_map_addr  (i_map_addr),
      .o_map_data  (o_map_data)
  );

  logic              b_slot_valid;
  logic [SLOT_W-1:0] b_slot;
  logic              wr_err;
  logic              unpin_valid;
  logic [SLOT_W-1:0] unpin_slot;
  logic [ SLOTS-1:0] slot_done;
  logic [ SLOTS-1:0] slot_err;

  hy_list_manager_tags #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_tags (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_key_load        (accept),
      .i_key             (in_key),
      .o_lk_key          (lk_key),
      .i_lk_valid        (lk_valid),
      .i_listed          (listed),
      .o_lane            (lk_lane),
      .o_can_commit      (can_commit),
      .i_commit          (lk_commit),
      .i_b_done_valid    (b_slot_valid),
      .i_b_done_slot     (b_slot),
      .i_b_done_err      (wr_err),
      .i_unpin_valid     (unpin_valid),
      .i_unpin_slot      (unpin_slot),
      .o_slot_done       (slot_done),
      .o_slot_err        (slot_err),
      .o_drop_valid      (drop_valid),
      .o_drop_slot       (drop_slot),
      .o_drop_key        (drop_key),
      .o_drop_live       (drop_live),
      .i_drop_done       (drop_done),
      .i_drop_done_slot  (drop_done_slot),
      .i_flush_bank      (flush_index[FLUSH_W-1:FLUSH_W-2]),
      .i_flush_line      (flush_index[FLUSH_W-3:0]),
      .o_flush_valid     (flush_line_valid),
      .o_flush_key       (flush_key),
      .i_flush_invalidate(flush_invalidate),
      .i_clear           (tags_clear)
  );

  // ==========================================================================
  // Entry queue and header refills
  // ==========================================================================

  hy_lm_hdr_t [       1:0] q_head_refill;
  logic       [       1:0] q_head_err;
  logic       [AXI_AW-1:0] ar_header;

  hy_list_manager_queue u_queue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tile_hdr_base (i_desc.tile_hdr_base),
      .i_group_hdr_base(i_desc.group_hdr_base),
      .i_chunks_used   (chunks_used),
      .i_push          (lk_commit),
      .i_push_item     (lk_item),
      .o_full          (queue_full),
      .o_empty         (q_empty),
      .o_head_valid    (q_head_ready),
      .o_head_item     (q_head_item),
      .o_head_refill   (q_head_refill),
      .o_head_err      (q_head_err),
      .i_pop           (q_pop),
      .i_slot_done     (slot_done),
      .i_slot_err      (slot_err),
      .o_unpin_valid   (unpin_valid),
      .o_unpin_slot    (unpin_slot),
      .o_ar_valid      (o_ar_valid),
      .i_ar_ready      (i_ar_ready),
      .o_ar_header     (ar_header),
      .i_r_valid       (i_r_valid),
      .i_r             (i_r)
  );

  assign o_ar.addr = {ar_header[AXI_AW-1:BEAT_OFF_W], {BEAT_OFF_W{1'b0}}};
  assign o_ar.len  = 8'd0;

  // ==========================================================================
  // Append
  // ==========================================================================

  logic      [1:0] lane_wr_valid;
  hy_lm_wr_t [1:0] lane_wr;
  logic      [1:0] lane_wr_ready;

  hy_list_manager_append #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .CHUNK_FILL(CHUNK_FILL)
  ) u_append (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_desc      (i_desc),
      .i_valid     (app_valid),
      .i_item      (app_item),
      .i_refill    (q_head_refill),
      .i_refill_err(q_head_err),
      .o_take      (take),
      .i_chunk_base(chunks_used),
      .i_chunk_skip(chunk_skip),
      .o_alloc     (take_alloc),
      .o_entries   (take_entries),
      .o_wr_valid  (lane_wr_valid),
      .o_wr        (lane_wr),
      .i_wr_ready  (lane_wr_ready),
      .o_idle      (app_idle)
  );

  // ==========================================================================
  // Write port
  // ==========================================================================

  hy_list_manager_wr u_wr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rec_valid      (rec_valid),
      .o_rec_ready      (rec_ready),
      .i_rec_addr       (rec_addr),
      .i_rec_data       (i_bin.rec),
      .i_lane_valid     (lane_wr_valid),
      .o_lane_ready     (lane_wr_ready),
      .i_lane_wr        (lane_wr),
      .o_aw_valid       (o_aw_valid),
      .i_aw_ready       (i_aw_ready),
      .o_aw             (o_aw),
      .o_w_valid        (o_w_valid),
      .i_w_ready        (i_w_ready),
      .o_w              (o_w),
      .i_b_valid        (i_b_valid),
      .i_b              (i_b),
      .o_slot_done_valid(b_slot_valid),
      .o_slot_done      (b_slot),
      .o_err            (wr_err),
      .o_idle           (wr_idle)
  );

  assign o_axi_err = wr_err || (i_r_valid && i_r.resp[1]);

`ifndef SYNTHESIS
  // ==========================================================================
  // Memory checks
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Header refills against outstanding writes
  // --------------------------------------------------------------------------

  // A refill reads the whole beat, and other headers of that beat may have
  // writes in flight. The word it keeps must have none, from the read
  // address until the data returns. Every write from its address to its
  // response is shadowed with the words of its first data beat. Only
  // records are bursts, and they write whole beats.
  localparam int SHADOW = 64;
  localparam int SHADOW_W = $clog2(SHADOW);
  localparam int HDR_WORDS = AXI_STRBW / 8;
  localparam int READS = 32;
  localparam int READS_W = $clog2(READS);

  typedef logic [AXI_AW-BEAT_OFF_W-1:0] beat_t;

  logic  [   SHADOW-1:0]                shadow_valid_r;
  logic  [   SHADOW-1:0]                shadow_data_r;
  beat_t [   SHADOW-1:0]                shadow_beat_r;
  logic  [   SHADOW-1:0][          7:0] shadow_len_r;
  logic  [   SHADOW-1:0][HDR_WORDS-1:0] shadow_words_r;
  logic  [   SHADOW-1:0][AXI_STRBW-1:0] shadow_strb_r;
  logic  [ SHADOW_W-1:0]                shadow_aw_r;
  logic  [ SHADOW_W-1:0]                shadow_w_r;
  logic  [ SHADOW_W-1:0]                shadow_b_r;
  logic  [    READS-1:0][   AXI_AW-1:0] read_header_r;
  logic  [  READS_W-1:0]                read_ar_r;
  logic  [  READS_W-1:0]                read_r_r;
  logic  [HDR_WORDS-1:0]                w_words;
  logic                                 ar_word_busy;
  logic                                 r_word_busy;

  // Only the header's beat and word are compared
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic word_busy(logic [AXI_AW-1:0] header);
    beat_t target;
    target = header[AXI_AW-1:BEAT_OFF_W];
    word_busy = 1'b0;
    for (int i = 0; i < SHADOW; i++) begin
      if (shadow_valid_r[i] && shadow_data_r[i] && target >= shadow_beat_r[i]
          && target <= shadow_beat_r[i] + beat_t'(shadow_len_r[i])
          && shadow_words_r[i][header[BEAT_OFF_W-1:3]]) begin
        word_busy = 1'b1;
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int k = 0; k < HDR_WORDS; k++) begin
      w_words[k] = |o_w.strb[8*k+:8];
    end
    ar_word_busy = word_busy(ar_header);
    r_word_busy  = word_busy(read_header_r[read_r_r]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_valid_r <= '0;
      shadow_data_r  <= '0;
      shadow_aw_r    <= '0;
      shadow_w_r     <= '0;
      shadow_b_r     <= '0;
      read_ar_r      <= '0;
      read_r_r       <= '0;
    end else begin
      if (o_aw_valid && i_aw_ready) begin
        shadow_valid_r[shadow_aw_r] <= 1'b1;
        shadow_data_r[shadow_aw_r]  <= 1'b0;
        shadow_beat_r[shadow_aw_r]  <= o_aw.addr[AXI_AW-1:BEAT_OFF_W];
        shadow_len_r[shadow_aw_r]   <= o_aw.len;
        shadow_aw_r                 <= shadow_aw_r + 1'b1;
      end
      if (o_w_valid && i_w_ready) begin
        if (!shadow_data_r[shadow_w_r] || !shadow_valid_r[shadow_w_r]) begin
          shadow_words_r[shadow_w_r] <= w_words;
          shadow_strb_r[shadow_w_r]  <= o_w.strb;
        end
        shadow_data_r[shadow_w_r] <= 1'b1;
        if (o_w.last) begin
          shadow_w_r <= shadow_w_r + 1'b1;
        end
      end
      if (i_b_valid) begin
        shadow_valid_r[shadow_b_r] <= 1'b0;
        shadow_b_r                 <= shadow_b_r + 1'b1;
      end
      if (o_ar_valid && i_ar_ready) begin
        read_header_r[read_ar_r] <= ar_header;
        read_ar_r                <= read_ar_r + 1'b1;
      end
      if (i_r_valid) begin
        read_r_r <= read_r_r + 1'b1;
      end
    end
  end

  property p_refill_read_quiet;
    @(posedge i_clk) disable iff (!i_rst_n) o_ar_valid && i_ar_ready |-> !ar_word_busy;
  endproperty
  assert property (p_refill_read_quiet);

  property p_refill_data_quiet;
    @(posedge i_clk) disable iff (!i_rst_n) i_r_valid |-> !r_word_busy;
  endproperty
  assert property (p_refill_data_quiet);

  property p_shadow_room;
    @(posedge i_clk) disable iff (!i_rst_n)
      !(o_aw_valid && i_aw_ready && shadow_valid_r[shadow_aw_r]);
  endproperty
  assert property (p_shadow_room);

  // --------------------------------------------------------------------------
  // Two writes to one byte
  // --------------------------------------------------------------------------

  // Checked at the first data beat of each write against every earlier
  // write still waiting for its response. Records write whole beats, so
  // the first beat's strobes stand for all of them.
  logic w_first;
  logic w_byte_busy;

  assign w_first = o_w_valid && i_w_ready && !shadow_data_r[shadow_w_r];

  always_comb begin
    beat_t first;
    beat_t last;
    first       = shadow_beat_r[shadow_w_r];
    last        = first + beat_t'(shadow_len_r[shadow_w_r]);
    w_byte_busy = 1'b0;
    for (int i = 0; i < SHADOW; i++) begin
      if (SHADOW_W'(i) != shadow_w_r && shadow_valid_r[i] && shadow_data_r[i]
          && first <= shadow_beat_r[i] + beat_t'(shadow_len_r[i]) && shadow_beat_r[i] <= last
          && (shadow_strb_r[i] & o_w.strb) != '0) begin
        w_byte_busy = 1'b1;
      end
    end
  end

  property p_no_byte_written_twice;
    @(posedge i_clk) disable iff (!i_rst_n) w_first |-> !w_byte_busy;
  endproperty
  assert property (p_no_byte_written_twice);

  // --------------------------------------------------------------------------
  // Write regions
  // --------------------------------------------------------------------------

  localparam logic [AXI_AW:0] TILE_TABLE_BYTES = (AXI_AW + 1)'(8) << TILE_IDX_W;
  localparam logic [AXI_AW:0] GROUP_TABLE_BYTES = (AXI_AW + 1)'(8) << GROUP_IDX_W;

  logic [AXI_AW:0] aw_start;
  logic [AXI_AW:0] aw_end;
  logic            aw_in_heap;
  logic            aw_in_tiles;
  logic            aw_in_groups;

  function automatic logic aw_inside(logic [AXI_AW-1:0] base, logic [AXI_AW:0] size);
    return aw_start >= {1'b0, base} && aw_end <= {1'b0, base} + size;
  endfunction

  assign aw_start     = {1'b0, o_aw.addr};
  assign aw_end       = aw_start + ((AXI_AW + 1)'(o_aw.len) + 1'b1) * (AXI_AW + 1)'(BEAT_BYTES);
  assign aw_in_heap   = aw_inside(i_desc.heap_base, (AXI_AW + 1)'(i_desc.heap_size));
  assign aw_in_tiles  = aw_inside(i_desc.tile_hdr_base, TILE_TABLE_BYTES);
  assign aw_in_groups = aw_inside(i_desc.group_hdr_base, GROUP_TABLE_BYTES);

  property p_write_in_regions;
    @(posedge i_clk) disable iff (!i_rst_n) o_aw_valid |-> aw_in_heap || aw_in_tiles || aw_in_groups;
  endproperty
  assert property (p_write_in_regions);
`endif

`ifndef SYNTHESIS
  // ==========================================================================
  // Formal properties, simulation form
  // ==========================================================================

  // A link names a chunk handed out with it
  for (genvar l = 0; l < 2; l++) begin : g_formal_link
    property p_formal_link_new;
      @(posedge i_clk) disable iff (!i_rst_n)
        take && u_append.lane_link[l] |-> u_append.lane_chunk[l] >= chunks_used;
    endproperty
    assert property (p_formal_link_new);
  end
`endif

endmodule
