// ============================================================================
// hy_depth_stencil_issue.sv : depth-stencil input queues and bank read issue
// ============================================================================

module hy_depth_stencil_issue
  import hy_pkg::*;
  import hy_depth_stencil_pkg::*;
#(
    parameter  int LANE_COUNT    = LANES,
    parameter  int BUFFERS       = TILE_BUFS,
    parameter  bit SHARED        = 1'b0,
    parameter  int RENDER_STATES = STATES,
    parameter  int RAM_BUFS      = (BUFFERS < TILE_RAMS) ? BUFFERS : TILE_RAMS,
    localparam int STATE_ROW_W   = $clog2(RENDER_STATES)
) (
    input logic                             i_clk,
    input logic                             i_rst_n,
    input hy_ds_state_t [RENDER_STATES-1:0] i_ds_table,

    // Early and late inputs
    input  logic      [LANE_COUNT-1:0] i_tquad_valid,
    output logic                       o_tquad_ready,
    input  hy_tquad_t [LANE_COUNT-1:0] i_tquad,
    input  logic      [LANE_COUNT-1:0] i_ready_valid,
    output logic                       o_ready_ready,
    input  hy_ready_t [LANE_COUNT-1:0] i_ready,

    // Issue into the pipelines
    output logic                        o_early_issue,
    output logic       [LANE_COUNT-1:0] o_early_lane,
    output hy_tquad_t  [LANE_COUNT-1:0] o_early_quad,
    output hy_ds_ctl_t [LANE_COUNT-1:0] o_early_ctl,
    input  logic                        i_early_credit,
    output logic                        o_late_issue,
    output logic       [LANE_COUNT-1:0] o_late_lane,
    output hy_ready_t  [LANE_COUNT-1:0] o_late_quad,
    output hy_ds_ctl_t [LANE_COUNT-1:0] o_late_ctl,
    input  logic                        i_late_credit,

    // Words under test and bank writes of the pipelines
    input logic        [2*LANE_COUNT-1:0] i_busy_valid,
    input hy_tm_addr_t [2*LANE_COUNT-1:0] i_busy_addr,
    input logic        [  LANE_COUNT-1:0] i_early_wr_valid,
    input hy_tm_addr_t [  LANE_COUNT-1:0] i_early_wr_addr,
    input logic        [  LANE_COUNT-1:0] i_late_wr_valid,
    input hy_tm_addr_t [  LANE_COUNT-1:0] i_late_wr_addr,

    // Bank reads
    output logic [BUFFERS-1:0][BANKS-1:0]            o_rd_en,
    output logic [BUFFERS-1:0][BANKS-1:0][ROW_W-1:0] o_rd_row,

    // Writeback side ports
    input  logic        i_ds_rd_valid,
    output logic        o_ds_rd_ready,
    input  hy_tm_addr_t i_ds_rd_addr,
    input  logic        i_ds_wr_valid,
    output logic        o_ds_wr_ready,
    input  hy_tm_addr_t i_ds_wr_addr,
    output logic        o_side_wr
);

  // ==========================================================================
  // Input queues
  // ==========================================================================

  // Two-entry queues keep o_tquad_ready and o_ready_ready off the issue logic
  logic                       early_head_valid;
  logic      [LANE_COUNT-1:0] early_head_lane;
  hy_tquad_t [LANE_COUNT-1:0] early_head;
  logic                       early_issue;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [           1:0] early_in_count;
  logic      [           1:0] late_in_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hy_fifo #(
      .WIDTH(LANE_COUNT * (1 + $bits(hy_tquad_t))),
      .DEPTH(2)
  ) u_early_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_tquad_valid[0]),
      .o_ready(o_tquad_ready),
      .i_data ({i_tquad_valid, i_tquad}),
      .o_valid(early_head_valid),
      .i_ready(early_issue),
      .o_data ({early_head_lane, early_head}),
      .o_count(early_in_count)
  );

  logic                       late_head_valid;
  logic      [LANE_COUNT-1:0] late_head_lane;
  hy_ready_t [LANE_COUNT-1:0] late_head;
  logic                       late_issue;

  hy_fifo #(
      .WIDTH(LANE_COUNT * (1 + $bits(hy_ready_t))),
      .DEPTH(2)
  ) u_late_in (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_ready_valid[0]),
      .o_ready(o_ready_ready),
      .i_data ({i_ready_valid, i_ready}),
      .o_valid(late_head_valid),
      .i_ready(late_issue),
      .o_data ({late_head_lane, late_head}),
      .o_count(late_in_count)
  );

  // ==========================================================================
  // Issue
  // ==========================================================================

  // Reads are granted per bank in the order side port, late, early. Late
  // quads never wait for the early output, so a stalled early port cannot
  // hold back the retirement it may be waiting for. A quad whose word was
  // read in the previous clock waits one clock, because that word is only
  // available for forwarding from W onwards.
  logic        [LANE_COUNT-1:0]                       early_use;
  hy_tm_addr_t [LANE_COUNT-1:0]                       early_addr;
  logic        [LANE_COUNT-1:0]                       late_use;
  hy_tm_addr_t [LANE_COUNT-1:0]                       late_addr;
  logic        [   BUFFERS-1:0][BANKS-1:0]            side_claim;
  logic        [   BUFFERS-1:0][BANKS-1:0]            late_claim;
  logic        [   BUFFERS-1:0][BANKS-1:0]            early_claim;
  logic                                               late_block;
  logic                                               early_block;
  logic        [   BUFFERS-1:0][BANKS-1:0]            rd_en;
  logic        [   BUFFERS-1:0][BANKS-1:0][ROW_W-1:0] rd_row;

  function automatic logic [BUFFERS-1:0][BANKS-1:0] bank_hit(logic valid, hy_tm_addr_t addr);
    logic [BUFFERS-1:0][BANKS-1:0] hit;
    hit = '0;
    if (valid && (int'(addr.buf_id) < BUFFERS)) begin
      hit[addr.buf_id][addr_bank(addr)] = 1'b1;
    end
    return hit;
  endfunction

  // Every buffer and bank whose RAM holds one of the claimed banks, so that
  // buffers on one RAM buffer are arbitrated as one
  function automatic logic [BUFFERS-1:0][BANKS-1:0] ram_hit(logic [BUFFERS-1:0][BANKS-1:0] claim);
    logic [BUFFERS-1:0][BANKS-1:0] hit;
    hit = claim;
    for (int k = 0; k < BUFFERS; k++) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int m = 0; m < BUFFERS; m++) begin
          if (SHARED || (ram_buffer(k, RAM_BUFS) == ram_buffer(m, RAM_BUFS))) begin
            hit[k][b] = hit[k][b] | claim[m][b];
          end
        end
      end
    end
    return hit;
  endfunction

  always_comb begin
    for (int l = 0; l < LANE_COUNT; l++) begin
      early_use[l] = early_head_lane[l] && !early_head[l].q.kind_end && !early_head[l].late;
      early_addr[l] =
          make_addr(early_head[l].q.info.buf_id, early_head[l].q.qx, early_head[l].q.qy);
      late_use[l] = late_head_lane[l] && late_head[l].late;
      late_addr[l] = make_addr(late_head[l].buf_id, late_head[l].qx, late_head[l].qy);
    end
  end

  assign o_ds_rd_ready = 1'b1;
  assign side_claim    = bank_hit(i_ds_rd_valid, i_ds_rd_addr);

  always_comb begin
    late_block = !i_late_credit;
    for (int l = 0; l < LANE_COUNT; l++) begin
      if (late_use[l]) begin
        if ((bank_hit(1'b1, late_addr[l]) & ram_hit(side_claim)) != '0) begin
          late_block = 1'b1;
        end
        for (int i = 0; i < 2 * LANE_COUNT; i++) begin
          if (i_busy_valid[i] && (i_busy_addr[i] == late_addr[l])) begin
            late_block = 1'b1;
          end
        end
      end
    end
    late_issue = late_head_valid && !late_block;

    late_claim = '0;
    for (int l = 0; l < LANE_COUNT; l++) begin
      late_claim = late_claim | bank_hit(late_issue && late_use[l], late_addr[l]);
    end

    early_block = !i_early_credit;
    for (int l = 0; l < LANE_COUNT; l++) begin
      if (early_use[l]) begin
        if ((bank_hit(1'b1, early_addr[l]) & ram_hit(side_claim | late_claim)) != '0) begin
          early_block = 1'b1;
        end
        for (int i = 0; i < 2 * LANE_COUNT; i++) begin
          if (i_busy_valid[i] && (i_busy_addr[i] == early_addr[l])) begin
            early_block = 1'b1;
          end
        end
      end
    end
    early_issue = early_head_valid && !early_block;

    early_claim = '0;
    for (int l = 0; l < LANE_COUNT; l++) begin
      early_claim = early_claim | bank_hit(early_issue && early_use[l], early_addr[l]);
    end
  end

  // Bank read ports
  always_comb begin
    rd_en  = side_claim | late_claim | early_claim;
    rd_row = '0;
    for (int k = 0; k < BUFFERS; k++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (side_claim[k][b]) begin
          rd_row[k][b] = addr_row(i_ds_rd_addr);
        end else begin
          for (int l = 0; l < LANE_COUNT; l++) begin
            if (late_claim[k][b] && late_use[l] && (int'(late_addr[l].buf_id) == k)
                && (int'(addr_bank(
                    late_addr[l]
                )) == b)) begin
              rd_row[k][b] = addr_row(late_addr[l]);
            end
            if (early_claim[k][b] && early_use[l] && (int'(early_addr[l].buf_id) == k)
                && (int'(addr_bank(
                    early_addr[l]
                )) == b)) begin
              rd_row[k][b] = addr_row(early_addr[l]);
            end
          end
        end
      end
    end
  end

  // Reload writes take a RAM only in clocks where no pipeline writes it
  always_comb begin
    o_ds_wr_ready = 1'b1;
    for (int l = 0; l < LANE_COUNT; l++) begin
      if (((bank_hit(
              i_early_wr_valid[l], i_early_wr_addr[l]
          ) | bank_hit(
              i_late_wr_valid[l], i_late_wr_addr[l]
          )) & ram_hit(
              bank_hit(1'b1, i_ds_wr_addr)
          )) != '0) begin
        o_ds_wr_ready = 1'b0;
      end
    end
  end


  // ==========================================================================
  // Render state of the queue heads
  // ==========================================================================

  // A block laid out with fewer render states takes the state ID modulo its
  // own count, which changes nothing at full size
  always_comb begin
    for (int l = 0; l < LANE_COUNT; l++) begin
      o_early_ctl[l] =
          ds_ctl(i_ds_table[early_head[l].q.state[STATE_ROW_W-1:0]], early_head[l].q.back);
      o_late_ctl[l] = ds_ctl(i_ds_table[late_head[l].state[STATE_ROW_W-1:0]], late_head[l].back);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign o_early_issue = early_issue;
  assign o_early_lane  = early_head_lane;
  assign o_early_quad  = early_head;
  assign o_late_issue  = late_issue;
  assign o_late_lane   = late_head_lane;
  assign o_late_quad   = late_head;
  assign o_rd_en       = rd_en;
  assign o_rd_row      = rd_row;
  assign o_side_wr     = i_ds_wr_valid && o_ds_wr_ready;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if (RENDER_STATES < 2 || RENDER_STATES > STATES || RENDER_STATES != (1 << STATE_ROW_W))
  begin : g_size_check
    $error("hy_depth_stencil_issue: RENDER_STATES must be a power of two from 2 to STATES");
  end

  // Input handshakes
  property p_tquad_lane0;
    @(posedge i_clk) disable iff (!i_rst_n) (i_tquad_valid != '0) |-> i_tquad_valid[0];
  endproperty
  assert property (p_tquad_lane0);

  property p_tquad_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_tquad_valid[0] && !o_tquad_ready) |=> (i_tquad_valid == $past(
        i_tquad_valid
    )) && (i_tquad == $past(
        i_tquad
    ));
  endproperty
  assert property (p_tquad_hold);

  property p_ready_lane0;
    @(posedge i_clk) disable iff (!i_rst_n) (i_ready_valid != '0) |-> i_ready_valid[0];
  endproperty
  assert property (p_ready_lane0);

  property p_ready_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_ready_valid[0] && !o_ready_ready) |=> (i_ready_valid == $past(
        i_ready_valid
    )) && (i_ready == $past(
        i_ready
    ));
  endproperty
  assert property (p_ready_hold);

  property p_ds_wr_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_ds_wr_valid && !o_ds_wr_ready) |=> i_ds_wr_valid && (i_ds_wr_addr == $past(
        i_ds_wr_addr
    ));
  endproperty
  assert property (p_ds_wr_hold);

  // Lanes of one group never share a bank
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int a = 0; a < LANE_COUNT; a++) begin
        for (int b = a + 1; b < LANE_COUNT; b++) begin
          if (early_head_valid && early_use[a] && early_use[b]) begin
            assert ((bank_hit(1'b1, early_addr[a]) & bank_hit(1'b1, early_addr[b])) == '0)
            else $error("hy_depth_stencil_issue: early lanes %0d and %0d share a bank", a, b);
          end
          if (late_head_valid && late_use[a] && late_use[b]) begin
            assert ((bank_hit(1'b1, late_addr[a]) & bank_hit(1'b1, late_addr[b])) == '0)
            else $error("hy_depth_stencil_issue: late lanes %0d and %0d share a bank", a, b);
          end
        end
      end
      assert ((ram_hit(
          side_claim
      ) & late_claim) == '0 && (ram_hit(
          side_claim
      ) & early_claim) == '0 && (ram_hit(
          late_claim
      ) & early_claim) == '0)
      else $error("hy_depth_stencil_issue: two reads of one bank RAM");
    end
  end

  // Reload writes only reach a buffer that the pipelines have left
  always_ff @(posedge i_clk) begin
    if (i_rst_n && o_side_wr) begin
      for (int i = 0; i < 2 * LANE_COUNT; i++) begin
        assert (!(i_busy_valid[i] && (i_busy_addr[i].buf_id == i_ds_wr_addr.buf_id)))
        else $error("hy_depth_stencil_issue: reload write into a buffer under test");
      end
    end
  end

`endif

endmodule
