// ============================================================================
// hy_depth_stencil_mem.sv : depth-stencil tile buffers, clear flags and reads
// ============================================================================

module hy_depth_stencil_mem
  import hy_pkg::*;
  import hy_depth_stencil_pkg::*;
#(
    parameter int WR_N       = 3,
    parameter bit SHARED     = 1'b0,
    parameter int BUFFERS    = TILE_BUFS,
    parameter int LANE_COUNT = LANES,
    parameter int RAM_BUFS   = (BUFFERS < TILE_RAMS) ? BUFFERS : TILE_RAMS
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [31:0] i_clear_word,

    // Bank reads
    input logic [BUFFERS-1:0][BANKS-1:0]            i_rd_en,
    input logic [BUFFERS-1:0][BANKS-1:0][ROW_W-1:0] i_rd_row,

    // Words of the pipeline lanes
    input  logic        [PIPELINES-1:0]                 i_lane_issue,
    input  hy_tm_addr_t [PIPELINES-1:0][LANE_COUNT-1:0] i_lane_addr,
    output hy_tm_data_t [PIPELINES-1:0][LANE_COUNT-1:0] o_lane_word,

    // Quad writes
    input logic        [WR_N-1:0] i_wr_valid,
    input hy_tm_addr_t [WR_N-1:0] i_wr_addr,
    input hy_tm_data_t [WR_N-1:0] i_wr_data,

    // Fast clear
    input logic             i_clear_valid,
    input logic [BUF_W-1:0] i_clear_buf,

    // Side read return
    input  logic        i_side_rd,
    input  hy_tm_addr_t i_side_addr,
    output logic        o_side_valid,
    output hy_tm_data_t o_side_data
);

  // ==========================================================================
  // RAM map
  // ==========================================================================

  // Buffer b keeps its words in RAM buffer b mod RAM_BUFS. A shared RAM holds
  // one bank of every RAM buffer, at that buffer's rows. The caller keeps two
  // buffers from reading or writing one RAM in one clock.
  localparam int RAMS = SHARED ? BANKS : RAM_BUFS * BANKS;
  localparam int RAM_W = $clog2(RAMS);
  localparam int RAM_DEPTH = SHARED ? RAM_BUFS * BANK_ROWS : BANK_ROWS;
  localparam int RAM_AW = SHARED ? $clog2(RAM_BUFS) + ROW_W : ROW_W;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RAM_W-1:0] ram_of(int buf_id, int bank);
    return RAM_W'(bank_ram(SHARED, ram_buffer(buf_id, RAM_BUFS), bank));
  endfunction

  function automatic logic [RAM_AW-1:0] word_of(logic [BUF_W-1:0] buf_id, logic [ROW_W-1:0] row);
    return RAM_AW'(bank_word(SHARED, BUF_W'(ram_buffer(int'(buf_id), RAM_BUFS)), row));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Read and write select
  // ==========================================================================

  logic        [RAMS-1:0]             rd_en;
  logic        [RAMS-1:0][RAM_AW-1:0] rd_addr;
  hy_tm_data_t [RAMS-1:0]             rd_data;
  logic        [RAMS-1:0]             wr_en;
  logic        [RAMS-1:0][RAM_AW-1:0] wr_addr;
  hy_tm_data_t [RAMS-1:0]             wr_data;

  always_comb begin
    rd_en   = '0;
    rd_addr = '0;
    for (int k = 0; k < BUFFERS; k++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (i_rd_en[k][b]) begin
          rd_en[ram_of(k, b)]   = 1'b1;
          rd_addr[ram_of(k, b)] = rd_addr[ram_of(k, b)] | word_of(BUF_W'(k), i_rd_row[k][b]);
        end
      end
    end
  end

  // A buffer index past the last buffer writes nothing, which keeps the
  // shared RAMs' addresses in range before the reset reaches the pipelines
  logic [WR_N-1:0]            wr_live;
  logic [WR_N-1:0][RAM_W-1:0] wr_ram;

  always_comb begin
    for (int i = 0; i < WR_N; i++) begin
      wr_live[i] = i_wr_valid[i] && (int'(i_wr_addr[i].buf_id) < BUFFERS);
      wr_ram[i]  = ram_of(int'(i_wr_addr[i].buf_id), int'(addr_bank(i_wr_addr[i])));
    end
  end

  always_comb begin
    wr_en   = '0;
    wr_addr = '0;
    wr_data = '0;
    for (int r = 0; r < RAMS; r++) begin
      for (int i = 0; i < WR_N; i++) begin
        if (wr_live[i] && (wr_ram[i] == RAM_W'(r))) begin
          wr_en[r]   = 1'b1;
          wr_addr[r] = wr_addr[r] | word_of(i_wr_addr[i].buf_id, addr_row(i_wr_addr[i]));
          wr_data[r] = wr_data[r] | i_wr_data[i];
        end
      end
    end
  end

  // ==========================================================================
  // Bank RAMs
  // ==========================================================================

  for (genvar r = 0; r < RAMS; r++) begin : g_ram
    hy_ram_1r1w #(
        .WIDTH($bits(hy_tm_data_t)),
        .DEPTH(RAM_DEPTH)
    ) u_ram (
        .i_clk    (i_clk),
        .i_rd_en  (rd_en[r]),
        .i_rd_addr(rd_addr[r]),
        .o_rd_data(rd_data[r]),
        .i_wr_en  (wr_en[r]),
        .i_wr_addr(wr_addr[r]),
        .i_wr_data(wr_data[r])
    );
  end

  // ==========================================================================
  // Clear flags
  // ==========================================================================

  logic [BUFFERS-1:0][QUADS_PER_TILE-1:0] flags_r;
  logic [BUFFERS-1:0][QUADS_PER_TILE-1:0] flags_nxt;

  // A write in the clock of the fast clear wins, so a flag is never left set
  // over a word that holds reloaded data.
  always_comb begin
    flags_nxt = flags_r;
    if (i_clear_valid) begin
      flags_nxt[i_clear_buf] = '1;
    end
    for (int i = 0; i < WR_N; i++) begin
      if (i_wr_valid[i]) begin
        flags_nxt[i_wr_addr[i].buf_id][i_wr_addr[i].quad] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flags_r <= '1;
    end else begin
      flags_r <= flags_nxt;
    end
  end

  // ==========================================================================
  // Word select
  // ==========================================================================

  // Each reader registers its RAM and clear flag with the read and selects
  // its word from the RAM outputs in the next clock. A lane that reads
  // nothing gets an arbitrary word, which its pipeline does not use.
  localparam int READERS = PIPELINES * LANE_COUNT + 1;
  localparam int SIDE = READERS - 1;

  logic        [READERS-1:0]            read_load;
  hy_tm_addr_t [READERS-1:0]            read_addr;
  logic        [READERS-1:0][RAM_W-1:0] read_ram_r;
  logic        [READERS-1:0]            read_flag_r;
  hy_tm_data_t [READERS-1:0]            read_word;

  always_comb begin
    for (int p = 0; p < PIPELINES; p++) begin
      for (int l = 0; l < LANE_COUNT; l++) begin
        read_load[p*LANE_COUNT+l] = i_lane_issue[p];
        read_addr[p*LANE_COUNT+l] = i_lane_addr[p][l];
      end
    end
    read_load[SIDE] = i_side_rd;
    read_addr[SIDE] = i_side_addr;
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < READERS; i++) begin
      if (read_load[i]) begin
        read_ram_r[i]  <= ram_of(int'(read_addr[i].buf_id), int'(addr_bank(read_addr[i])));
        read_flag_r[i] <= flags_r[read_addr[i].buf_id][read_addr[i].quad];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < READERS; i++) begin
      read_word[i] = read_flag_r[i] ? {QUAD_SAMPLES{i_clear_word}} : rd_data[read_ram_r[i]];
    end
  end

  always_comb begin
    for (int p = 0; p < PIPELINES; p++) begin
      for (int l = 0; l < LANE_COUNT; l++) begin
        o_lane_word[p][l] = read_word[p*LANE_COUNT+l];
      end
    end
  end

  // ==========================================================================
  // Side read return
  // ==========================================================================

  logic        side_valid_r;
  logic        out_valid_r;
  hy_tm_data_t out_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      side_valid_r <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      side_valid_r <= i_side_rd;
      out_valid_r  <= side_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (side_valid_r) begin
      out_data_r <= read_word[SIDE];
    end
  end

  assign o_side_valid = out_valid_r;
  assign o_side_data  = out_data_r;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int i = 0; i < WR_N; i++) begin
        if (i_wr_valid[i]) begin
          assert (int'(i_wr_addr[i].buf_id) < BUFFERS)
          else $error("hy_depth_stencil_mem: write to buffer %0d", i_wr_addr[i].buf_id);
        end
      end
      if (i_side_rd) begin
        assert (int'(i_side_addr.buf_id) < BUFFERS)
        else $error("hy_depth_stencil_mem: side read of buffer %0d", i_side_addr.buf_id);
      end
    end
  end

  // Side reads return two clocks later, in order
  property p_side_return;
    @(posedge i_clk) disable iff (!i_rst_n) i_side_rd |-> ##2 o_side_valid;
  endproperty
  assert property (p_side_return);

  property p_side_requested;
    @(posedge i_clk) disable iff (!i_rst_n) o_side_valid |-> $past(
        i_side_rd, 2
    );
  endproperty
  assert property (p_side_requested);

  // A side read holds its RAM's read port at its row
  property p_side_ram_read;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_side_rd && (int'(i_side_addr.buf_id) < BUFFERS)) |->
        i_rd_en[i_side_addr.buf_id][addr_bank(
        i_side_addr
    )] && (i_rd_row[i_side_addr.buf_id][addr_bank(
        i_side_addr
    )] == addr_row(
        i_side_addr
    ));
  endproperty
  assert property (p_side_ram_read);

  // A read whose RAM port was held at its row returns the word last written
  // there, or the clear word while its flag is set. The copy takes every RAM
  // write, in reset too, and a flag set by the reset covers what it missed.
  hy_tm_data_t               shadow       [BUFFERS][QUADS_PER_TILE];
  logic        [READERS-1:0] check_r;
  logic        [READERS-1:0] check_flag_r;
  hy_tm_data_t [READERS-1:0] check_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_r <= '0;
    end else begin
      for (int i = 0; i < READERS; i++) begin
        check_r[i] <= read_load[i] && (int'(read_addr[i].buf_id) < BUFFERS)
            && i_rd_en[read_addr[i].buf_id][addr_bank(read_addr[i])] &&
            (i_rd_row[read_addr[i].buf_id][addr_bank(read_addr[i])] == addr_row(read_addr[i]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < READERS; i++) begin
      check_flag_r[i] <= flags_r[read_addr[i].buf_id][read_addr[i].quad];
      check_word_r[i] <= shadow[read_addr[i].buf_id][read_addr[i].quad];
    end
    for (int i = 0; i < WR_N; i++) begin
      if (wr_live[i]) begin
        shadow[i_wr_addr[i].buf_id][i_wr_addr[i].quad] <= i_wr_data[i];
      end
    end
  end

  for (genvar i = 0; i < READERS; i++) begin : g_read_check
    property p_read_word;
      @(posedge i_clk) disable iff (!i_rst_n)
        check_r[i] |-> (read_word[i] == (check_flag_r[i] ? {QUAD_SAMPLES{i_clear_word}}
                                                         : check_word_r[i]));
    endproperty
    assert property (p_read_word);
  end

  // A fast clear sets every flag of its buffer, and a write clears its own
  property p_clear_sets_flags;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_clear_valid && (i_wr_valid == '0)) |=> (flags_r[$past(
        i_clear_buf
    )] == '1);
  endproperty
  assert property (p_clear_sets_flags);

  for (genvar i = 0; i < WR_N; i++) begin : g_wr_check
    property p_write_clears_flag;
      @(posedge i_clk) disable iff (!i_rst_n) i_wr_valid[i] |=> !flags_r[$past(
          i_wr_addr[i].buf_id
      )][$past(
          i_wr_addr[i].quad
      )];
    endproperty
    assert property (p_write_clears_flag);
  end

  // Flags change only by a clear or a write
  property p_flags_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (!i_clear_valid && (i_wr_valid == '0)) |=> $stable(
        flags_r
    );
  endproperty
  assert property (p_flags_stable);

  // Every RAM has one read and one write port
  for (genvar r = 0; r < RAMS; r++) begin : g_ram_check
    logic [BUFFERS*BANKS-1:0] readers;
    logic [         WR_N-1:0] writers;

    always_comb begin
      for (int k = 0; k < BUFFERS; k++) begin
        for (int b = 0; b < BANKS; b++) begin
          readers[k*BANKS+b] = i_rd_en[k][b] && (ram_of(k, b) == RAM_W'(r));
        end
      end
      for (int i = 0; i < WR_N; i++) begin
        writers[i] = wr_live[i] && (wr_ram[i] == RAM_W'(r));
      end
    end

    property p_one_reader;
      @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
          readers
      );
    endproperty
    assert property (p_one_reader);

    property p_one_writer;
      @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
          writers
      );
    endproperty
    assert property (p_one_writer);

    property p_write_enable;
      @(posedge i_clk) disable iff (!i_rst_n) wr_en[r] == (writers != '0);
    endproperty
    assert property (p_write_enable);
  end

`endif

endmodule
