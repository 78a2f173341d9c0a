// ============================================================================
// hy_list_manager_formal.sv : chunk allocation, links and flush
// ============================================================================

module hy_list_manager_formal
  import hy_pkg::*;
  import hy_list_manager_pkg::*;
(
    input logic i_clk,

    input logic        i_frame_start,
    input logic        i_pass_reset,
    input logic        i_flush_req,
    input logic        i_bin_valid,
    input logic        i_rec_valid,
    input logic [ 1:0] i_ent_valid,
    input logic [ 1:0] i_ent_group,
    input logic [ 1:0] i_ent_x,
    input logic [ 1:0] i_ent_y,
    input logic        i_ar_ready,
    input logic        i_r_valid,
    input logic [ 1:0] i_r_resp,
    input logic        i_aw_ready,
    input logic        i_w_ready,
    input logic        i_b_valid
);

  // Heap of eight chunks, tiles and groups at x 0 to 1 and y 0 to 1, two
  // sets of one way and three entries to a list chunk
  localparam int HEAP_MAX   = 8;
  localparam int HEAP_W     = $clog2(HEAP_MAX);
  localparam int BURSTS     = 4;
  localparam int CNT_W      = 6;
  localparam int HDR_BEATS  = 4;
  localparam int SETS       = 2;
  localparam int WAYS       = 1;
  localparam int CHUNK_FILL = 3;

  localparam logic [AXI_AW-1:0] TILE_HDR_BASE  = AXI_AW'(32'h0001_0000);
  localparam logic [AXI_AW-1:0] GROUP_HDR_BASE = AXI_AW'(32'h0002_0000);
  localparam int LINK_BEAT = 4 * CHUNK_FILL / BEAT_BYTES;

  // ==========================================================================
  // Reset and descriptor
  // ==========================================================================

  logic init_r = 1'b1;
  logic i_rst_n;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  assign i_rst_n = !init_r;

  hy_desc_t desc;

  always_comb begin
    desc                = '0;
    desc.heap_base      = '0;
    desc.heap_size      = 32'(HEAP_MAX * CHUNK_BYTES);
    desc.tile_hdr_base  = TILE_HDR_BASE;
    desc.group_hdr_base = GROUP_HDR_BASE;
  end

  // ==========================================================================
  // Binner beat
  // ==========================================================================

  // Record contents are not checked, so they are left at zero
  hy_bin_t bin_beat;

  always_comb begin
    bin_beat           = '0;
    bin_beat.rec_valid = i_rec_valid;
    bin_beat.ent_valid = i_ent_valid;
    bin_beat.ent_group = i_ent_group;
    for (int e = 0; e < 2; e++) begin
      bin_beat.ent_index[e][0]            = i_ent_x[e];
      bin_beat.ent_index[e][TILE_COORD_W] = i_ent_y[e];
    end
  end

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic          o_bin_ready;
  logic          o_pass_reset_done;
  logic          o_flush_done;
  logic          o_exhausted;
  logic [63:0]   o_map_data;
  logic          o_ar_valid;
  hy_axi_a_t     o_ar;
  hy_axi_r_t     r_beat;
  logic          o_aw_valid;
  hy_axi_a_t     o_aw;
  logic          o_w_valid;
  hy_axi_w_t     o_w;
  logic          o_axi_err;
  hy_lm_events_t o_events;

  hy_list_manager #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .CHUNK_FILL(CHUNK_FILL)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_desc           (desc),
      .i_frame_start    (i_frame_start),
      .i_bin_valid      (i_bin_valid),
      .o_bin_ready      (o_bin_ready),
      .i_bin            (bin_beat),
      .i_pass_reset     (i_pass_reset),
      .o_pass_reset_done(o_pass_reset_done),
      .i_flush_req      (i_flush_req),
      .o_flush_done     (o_flush_done),
      .o_exhausted      (o_exhausted),
      .i_map_rd         (1'b0),
      .i_map_group      (1'b0),
      .i_map_addr       ('0),
      .o_map_data       (o_map_data),
      .o_ar_valid       (o_ar_valid),
      .i_ar_ready       (i_ar_ready),
      .o_ar             (o_ar),
      .i_r_valid        (i_r_valid),
      .i_r              (r_beat),
      .o_aw_valid       (o_aw_valid),
      .i_aw_ready       (i_aw_ready),
      .o_aw             (o_aw),
      .o_w_valid        (o_w_valid),
      .i_w_ready        (i_w_ready),
      .o_w              (o_w),
      .i_b_valid        (i_b_valid),
      .i_b              (AXI_RESP_OKAY),
      .o_axi_err        (o_axi_err),
      .o_events         (o_events)
  );

  // ==========================================================================
  // Control and binner rules
  // ==========================================================================

  // Frame start comes with a pass reset, a pass reset only while stopped,
  // a flush only while binning. A refused beat is held.
  logic    bin_wait_r = 1'b0;
  hy_bin_t bin_held_r;
  logic    binning;
  logic    stopped;

  // Lanes of one beat fall in different banks
  hy_lm_key_t [1:0] in_key;

  assign in_key[0] = {bin_beat.ent_group[0], bin_beat.ent_index[0]};
  assign in_key[1] = {bin_beat.ent_group[1], bin_beat.ent_index[1]};

  // Unit states by code: stopped 0, binning 1, pass reset 5
  assign binning = (u_dut.u_control.state_r == 3'd1);
  assign stopped = (u_dut.u_control.state_r == 3'd0);

  // The narrow tasks run one pass, which the first pass reset starts, and
  // the flush tasks take one beat in it
  logic       pass_seen_r = 1'b0;
  logic [1:0] beats_r = '0;

  always_ff @(posedge i_clk) begin
    if (i_rst_n && i_pass_reset) begin
      pass_seen_r <= 1'b1;
    end
    if (i_rst_n && i_bin_valid && o_bin_ready && (beats_r != 2'd3)) begin
      beats_r <= beats_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    bin_wait_r <= i_rst_n && i_bin_valid && !o_bin_ready && binning && !o_exhausted
                  && !i_flush_req;
    bin_held_r <= bin_beat;
  end

  always_comb begin
    if (i_rst_n) begin
      if (i_frame_start) begin
        assume (i_pass_reset);
      end
      if (i_pass_reset) begin
        assume (stopped);
      end
      if (i_flush_req) begin
        assume (binning);
      end
      if (bin_beat.ent_valid == 2'b11) begin
        assume (key_bank(in_key[0]) != key_bank(in_key[1]));
      end
`ifdef HY_NARROW
      assume (!i_ent_valid[1]);
      if (pass_seen_r) begin
        assume (!i_pass_reset);
      end
`endif
`ifdef HY_SHORT
      if (beats_r != '0) begin
        assume (!i_bin_valid);
      end
`endif
      if (bin_wait_r) begin
        assume (i_bin_valid);
        assume (bin_beat.ent_valid == bin_held_r.ent_valid);
        assume (bin_beat.ent_group == bin_held_r.ent_group);
        assume (bin_beat.ent_index == bin_held_r.ent_index);
        assume (bin_beat.rec_valid || !bin_held_r.rec_valid);
      end
    end
  end

  // ==========================================================================
  // List map
  // ==========================================================================

  // The map clears 512 words one per clock on every pass reset, far past
  // any depth the solver reaches, so the proof cuts its outputs free and
  // gives them the map's rule instead: a key is listed once a beat has
  // started its list in this pass, and the clear ends at once.
  logic [7:0] listed_r = '0;

  function automatic logic [2:0] key_slot(hy_lm_key_t key);
    return {key[KEY_W-1], key[TILE_COORD_W], key[0]};
  endfunction

  always_comb begin
    if (i_rst_n) begin
      assume (!u_dut.map_clear_busy);
      for (int l = 0; l < 2; l++) begin
        assume (u_dut.listed[l] == listed_r[key_slot(u_dut.lk_key[l])]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (u_dut.u_control.state_r == 3'd5)) begin
      listed_r <= '0;
    end else begin
      for (int l = 0; l < 2; l++) begin
        if (u_dut.map_set[l]) begin
          listed_r[key_slot(u_dut.lk_key[l])] <= 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Header memory and reads
  // ==========================================================================

  // Header beat of an address: group flag and y bit
  function automatic logic [1:0] header_beat(logic [AXI_AW-1:0] addr);
    return {addr >= GROUP_HDR_BASE, addr[11]};
  endfunction

  function automatic logic header_space(logic [AXI_AW-1:0] addr);
    logic [AXI_AW-1:0] offset;
    offset = addr - ((addr >= GROUP_HDR_BASE) ? GROUP_HDR_BASE : TILE_HDR_BASE);
    return (addr >= TILE_HDR_BASE) && (offset[AXI_AW-1:12] == '0) && (offset[10:4] == '0);
  endfunction

  logic [HDR_BEATS-1:0][AXI_DW-1:0] header_r;
  logic [BURSTS-1:0][1:0]           read_beat_r;
  logic [$clog2(BURSTS+1)-1:0]      read_count_r = '0;
  logic                             ar_take;

  assign ar_take = o_ar_valid && i_ar_ready;

  always_comb begin
    r_beat      = '0;
    r_beat.data = header_r[read_beat_r[0]];
    r_beat.resp = i_r_resp;
    r_beat.last = 1'b1;
    if (i_rst_n) begin
      if (ar_take) begin
        assume (read_count_r < BURSTS);
      end
      if (i_r_valid) begin
        assume (read_count_r != '0);
      end
      assume (i_r_resp == AXI_RESP_OKAY);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_count_r <= '0;
    end else begin
      if (i_r_valid) begin
        for (int e = 0; e < BURSTS - 1; e++) begin
          read_beat_r[e] <= read_beat_r[e+1];
        end
      end
      if (ar_take) begin
        read_beat_r[read_count_r-(i_r_valid ? 1 : 0)] <= header_beat(o_ar.addr);
      end
      read_count_r <= read_count_r + ar_take - i_r_valid;
    end
  end

  // ==========================================================================
  // Writes
  // ==========================================================================

  // Bursts in address order, W beats after their address, responses after
  // the last beat
  logic [BURSTS-1:0][AXI_AW-1:0]   burst_addr_r;
  logic [$clog2(BURSTS+1)-1:0]     burst_count_r = '0;
  logic [7:0]                      beat_r = '0;
  logic [CNT_W-1:0]                unanswered_r = '0;
  logic                            aw_take;
  logic                            w_take;
  logic [AXI_AW-1:0]               w_addr;

  assign aw_take = o_aw_valid && i_aw_ready;
  assign w_take  = o_w_valid && i_w_ready;
  assign w_addr  = burst_addr_r[0] + (AXI_AW'(beat_r) << BEAT_OFF_W);

  always_comb begin
    if (i_rst_n) begin
      if (aw_take) begin
        assume (burst_count_r < BURSTS);
      end
      if (i_w_ready) begin
        assume (burst_count_r != '0);
      end
      if (i_b_valid) begin
        assume (unanswered_r != '0);
      end
`ifdef HY_NARROW
      assume (i_ar_ready == (read_count_r < BURSTS));
      assume (i_aw_ready == (burst_count_r < BURSTS));
      assume (i_w_ready == (burst_count_r != '0));
      assume (i_b_valid == (unanswered_r != '0));
      assume (i_r_valid == (read_count_r != '0));
`endif
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_count_r <= '0;
      beat_r        <= '0;
      unanswered_r  <= '0;
    end else begin
      if (w_take && o_w.last) begin
        for (int e = 0; e < BURSTS - 1; e++) begin
          burst_addr_r[e] <= burst_addr_r[e+1];
        end
        beat_r <= '0;
      end else if (w_take) begin
        beat_r <= beat_r + 1'b1;
      end
      if (aw_take) begin
        burst_addr_r[burst_count_r-((w_take && o_w.last) ? 1 : 0)] <= o_aw.addr;
      end
      burst_count_r <= burst_count_r + aw_take - (w_take && o_w.last);
      unanswered_r  <= unanswered_r + CNT_W'(w_take && o_w.last) - CNT_W'(i_b_valid);
      if (w_take && header_space(w_addr)) begin
        for (int b = 0; b < AXI_STRBW; b++) begin
          if (o_w.strb[b]) begin
            header_r[header_beat(w_addr)][8*b+:8] <= o_w.data[8*b+:8];
          end
        end
      end
    end
  end

  // ==========================================================================
  // Allocation
  // ==========================================================================

  // Chunks handed out in this pass, and which of them hold records
  logic [HEAP_MAX-1:0] allocated_r = '0;
  logic [HEAP_MAX-1:0] record_r = '0;
  logic [HEAP_MAX-1:0] allocate;
  logic                rec_take;
  logic                pass_start;
  logic [CHUNK_W-1:0]  list_base;

  assign pass_start = (u_dut.u_control.state_r == 3'd5) || i_frame_start;
  assign rec_take   = u_dut.accept && u_dut.u_control.rec_alloc;
  assign list_base  = u_dut.u_control.ptr_r + CHUNK_W'(rec_take);

  always_comb begin
    allocate = '0;
    if (rec_take) begin
      allocate[HEAP_W'(u_dut.u_control.ptr_r)] = 1'b1;
    end
    if (u_dut.take) begin
      for (int k = 0; k < 2; k++) begin
        if (2'(k) < u_dut.take_alloc) begin
          allocate[HEAP_W'(list_base+CHUNK_W'(k))] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pass_start) begin
      allocated_r <= '0;
      record_r    <= '0;
    end else begin
      allocated_r <= allocated_r | allocate;
      if (rec_take) begin
        record_r[HEAP_W'(u_dut.u_control.ptr_r)] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Entry counts
  // ==========================================================================

  logic [CNT_W-1:0] accepted_r = '0;
  logic [CNT_W-1:0] appended_r = '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pass_start) begin
      accepted_r <= '0;
      appended_r <= '0;
    end else begin
      accepted_r <= accepted_r + CNT_W'(u_dut.accept ? u_dut.u_control.beat_entries : 2'd0);
      appended_r <= appended_r + CNT_W'(u_dut.take ? u_dut.take_entries : 2'd0);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [CHUNK_W-1:0] w_chunk;
  logic [31:0]        link;

  assign w_chunk = CHUNK_W'(w_addr >> 6);
  assign link    = o_w.data[AXI_DW-1-:32];

  // The word after a list chunk's last entry carries its link
  logic link_write;

  assign link_write = w_take && !header_space(w_addr) && !record_r[HEAP_W'(w_chunk)]
                   && (w_addr[5:BEAT_OFF_W] == 2'(LINK_BEAT)) && o_w.strb[AXI_STRBW-1];

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      // No chunk is handed out twice in a pass, and none past the heap
      assert ((allocate & allocated_r) == '0);
      if (rec_take) begin
        assert (u_dut.u_control.ptr_r < u_dut.heap_chunks);
      end
      if (u_dut.take && (u_dut.take_alloc != '0)) begin
        assert ((list_base + CHUNK_W'(u_dut.take_alloc)) <= u_dut.heap_chunks);
      end

      // Reads only of header space
      if (ar_take) begin
        assert (header_space(o_ar.addr));
      end

      // A write lands in a header or in a chunk of this pass. A link word
      // written into a list chunk names a later list chunk of this pass.
      if (w_take && !header_space(w_addr)) begin
        assert (w_chunk < CHUNK_W'(HEAP_MAX));
        assert (allocated_r[HEAP_W'(w_chunk)] || allocate[HEAP_W'(w_chunk)]);
        if (link_write) begin
          assert (link > 32'(w_chunk));
          assert (link < 32'(HEAP_MAX));
          assert (allocated_r[HEAP_W'(link)] && !record_r[HEAP_W'(link)]);
        end
      end

      // At the end of a flush every accepted entry has been appended and
      // every write has its response
      if (o_flush_done) begin
        assert (accepted_r == appended_r);
        assert (burst_count_r == '0);
        assert (unanswered_r == '0);
        assert (!o_aw_valid && !o_w_valid);
      end
    end
  end

  // Reach of the depth: a record, a list chunk, exhaustion, a refill, a
  // link write and a flush of appended entries. An unreached cover fails.
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
`ifdef HY_REACH_LINK
      cover (ar_take);
      cover (link_write);
`elsif HY_REACH_FLUSH
      cover (o_flush_done && (appended_r != '0));
`else
      cover (rec_take);
      cover (u_dut.take && (u_dut.take_alloc != '0));
      cover (o_exhausted);
`endif
    end
  end

endmodule
