// ============================================================================
// hy_depth_stencil_early.sv : early test pipeline in raster order
// ============================================================================

// Nothing stalls after issue. A group is issued only when the output queue
// has room for it and for every group already in flight.
module hy_depth_stencil_early
  import hy_pkg::*;
  import hy_depth_stencil_pkg::*;
#(
    parameter int LANE_COUNT  = LANES,
    parameter int QUEUE_DEPTH = OUT_DEPTH
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input hy_tm_data_t [LANE_COUNT-1:0] i_rd_word,

    // Issue
    input  logic                        i_issue,
    input  logic       [LANE_COUNT-1:0] i_lane_valid,
    input  hy_tquad_t  [LANE_COUNT-1:0] i_quad,
    input  hy_ds_ctl_t [LANE_COUNT-1:0] i_ctl,
    output logic                        o_credit,

    // Forwarding and hazards
    input  logic        [LANE_COUNT-1:0] i_late_wr_valid,
    input  hy_tm_addr_t [LANE_COUNT-1:0] i_late_wr_addr,
    input  hy_tm_data_t [LANE_COUNT-1:0] i_late_wr_data,
    input  logic        [LANE_COUNT-1:0] i_late_done_valid,
    input  hy_tm_addr_t [LANE_COUNT-1:0] i_late_done_addr,
    input  hy_tm_data_t [LANE_COUNT-1:0] i_late_done_data,
    output logic        [LANE_COUNT-1:0] o_busy_valid,
    output hy_tm_addr_t [LANE_COUNT-1:0] o_busy_addr,
    output logic        [LANE_COUNT-1:0] o_wr_valid,
    output hy_tm_addr_t [LANE_COUNT-1:0] o_wr_addr,
    output hy_tm_data_t [LANE_COUNT-1:0] o_wr_data,
    output logic        [LANE_COUNT-1:0] o_done_valid,
    output hy_tm_addr_t [LANE_COUNT-1:0] o_done_addr,
    output hy_tm_data_t [LANE_COUNT-1:0] o_done_data,

    // Bounds events
    output logic            [LANE_COUNT-1:0] o_ev_valid,
    output hy_ds_bound_ev_t [LANE_COUNT-1:0] o_ev,

    // Output
    output logic      [LANE_COUNT-1:0] o_early_valid,
    input  logic                       i_early_ready,
    output hy_tquad_t [LANE_COUNT-1:0] o_early
);

  typedef struct packed {
    logic       valid;
    logic       tested;
    hy_tquad_t  tq;
    hy_ds_ctl_t ctl;
  } lane_t;

  typedef logic [3:0][DEPTH_W-1:0] partial_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hy_tm_addr_t lane_addr(hy_tquad_t tq);
    return make_addr(tq.q.info.buf_id, tq.q.qx, tq.q.qy);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Issue into R
  // ==========================================================================

  logic                   r_valid_r;
  lane_t [LANE_COUNT-1:0] r_lane_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      for (int l = 0; l < LANE_COUNT; l++) begin
        r_lane_r[l].valid <= i_lane_valid[l];
        r_lane_r[l].tested <= i_lane_valid[l] && !i_quad[l].q.kind_end && !i_quad[l].late;
        r_lane_r[l].tq <= i_quad[l];
        r_lane_r[l].ctl <= i_ctl[l];
      end
    end
  end

  for (genvar l = 0; l < LANE_COUNT; l++) begin : g_busy
    assign o_busy_valid[l] = r_valid_r && r_lane_r[l].tested;
    assign o_busy_addr[l]  = lane_addr(r_lane_r[l].tq);
  end

  // ==========================================================================
  // R: word fetch and depth range
  // ==========================================================================

  hy_tm_data_t [LANE_COUNT-1:0] r_word;
  logic        [LANE_COUNT-1:0] r_widen;
  logic        [LANE_COUNT-1:0] r_full;
  partial_t    [LANE_COUNT-1:0] r_zmin;
  partial_t    [LANE_COUNT-1:0] r_zmax;

  // Forwarding sources, assembled after the done registers
  localparam int FWD_N = 4 * LANE_COUNT;

  logic        [FWD_N-1:0] fwd_valid;
  hy_tm_addr_t [FWD_N-1:0] fwd_addr;
  hy_tm_data_t [FWD_N-1:0] fwd_data;

  for (genvar l = 0; l < LANE_COUNT; l++) begin : g_fetch
    hy_depth_stencil_fetch #(
        .FWD_N(FWD_N)
    ) u_fetch (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_addr     (lane_addr(r_lane_r[l].tq)),
        .i_word     (i_rd_word[l]),
        .i_fwd_valid(fwd_valid),
        .i_fwd_addr (fwd_addr),
        .i_fwd_data (fwd_data),
        .o_word     (r_word[l])
    );
  end

  // Every depth a quad may write, so late quads that take the shader's depth
  // widen to the full range
  always_comb begin
    for (int l = 0; l < LANE_COUNT; l++) begin
      hy_cov_t    cov;
      hy_qdepth_t z;
      cov = r_lane_r[l].tq.q.cov;
      z = r_lane_r[l].tq.q.z;
      r_widen[l] = r_lane_r[l].valid && !r_lane_r[l].tq.q.kind_end
          && r_lane_r[l].ctl.depth_test && r_lane_r[l].ctl.depth_write;
      r_full[l] = r_lane_r[l].tq.late && r_lane_r[l].ctl.shader_depth;
      for (int g = 0; g < 4; g++) begin
        r_zmin[l][g] = DEPTH_MAX;
        r_zmax[l][g] = '0;
        for (int s = 4 * g; s < 4 * g + 4; s++) begin
          if (cov[s] && (z[s] < r_zmin[l][g])) begin
            r_zmin[l][g] = z[s];
          end
          if (cov[s] && (z[s] > r_zmax[l][g])) begin
            r_zmax[l][g] = z[s];
          end
        end
      end
    end
  end

  // ==========================================================================
  // T: test
  // ==========================================================================

  logic                         t_valid_r;
  lane_t       [LANE_COUNT-1:0] t_lane_r;
  hy_tm_data_t [LANE_COUNT-1:0] t_word_r;
  logic        [LANE_COUNT-1:0] t_widen_r;
  logic        [LANE_COUNT-1:0] t_full_r;
  partial_t    [LANE_COUNT-1:0] t_zmin_r;
  partial_t    [LANE_COUNT-1:0] t_zmax_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t_valid_r <= 1'b0;
    end else begin
      t_valid_r <= r_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_valid_r) begin
      t_lane_r  <= r_lane_r;
      t_word_r  <= r_word;
      t_widen_r <= r_widen;
      t_full_r  <= r_full;
      t_zmin_r  <= r_zmin;
      t_zmax_r  <= r_zmax;
    end
  end

  hy_tm_data_t [LANE_COUNT-1:0]              t_new;
  hy_cov_t     [LANE_COUNT-1:0]              t_pass;
  logic        [LANE_COUNT-1:0][DEPTH_W-1:0] t_zmin;
  logic        [LANE_COUNT-1:0][DEPTH_W-1:0] t_zmax;

  for (genvar l = 0; l < LANE_COUNT; l++) begin : g_test
    hy_depth_stencil_test u_test (
        .i_ctl (t_lane_r[l].ctl),
        .i_cov (t_lane_r[l].tq.q.cov),
        .i_z   (t_lane_r[l].tq.q.z),
        .i_word(t_word_r[l]),
        .o_word(t_new[l]),
        .o_pass(t_pass[l])
    );
  end

  always_comb begin
    for (int l = 0; l < LANE_COUNT; l++) begin
      t_zmin[l] = DEPTH_MAX;
      t_zmax[l] = '0;
      for (int g = 0; g < 4; g++) begin
        if (t_zmin_r[l][g] < t_zmin[l]) begin
          t_zmin[l] = t_zmin_r[l][g];
        end
        if (t_zmax_r[l][g] > t_zmax[l]) begin
          t_zmax[l] = t_zmax_r[l][g];
        end
      end
      if (t_full_r[l]) begin
        t_zmin[l] = '0;
        t_zmax[l] = DEPTH_MAX;
      end
    end
  end

  // ==========================================================================
  // W: bank write and output push
  // ==========================================================================

  logic                                      w_valid_r;
  lane_t       [LANE_COUNT-1:0]              w_lane_r;
  hy_tm_data_t [LANE_COUNT-1:0]              w_word_r;
  logic        [LANE_COUNT-1:0]              w_widen_r;
  logic        [LANE_COUNT-1:0]              w_tight_r;
  logic        [LANE_COUNT-1:0][DEPTH_W-1:0] w_zmin_r;
  logic        [LANE_COUNT-1:0][DEPTH_W-1:0] w_zmax_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
    end else begin
      w_valid_r <= t_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (t_valid_r) begin
      for (int l = 0; l < LANE_COUNT; l++) begin
        w_lane_r[l] <= t_lane_r[l];
        if (t_lane_r[l].tested) begin
          w_lane_r[l].tq.q.cov <= t_pass[l];
        end
        w_word_r[l] <= t_new[l];
        w_widen_r[l] <= t_widen_r[l];
        w_tight_r[l] <= t_lane_r[l].tested && (t_pass[l] == '1)
            && t_lane_r[l].ctl.depth_test && t_lane_r[l].ctl.depth_write;
        w_zmin_r[l] <= t_zmin[l];
        w_zmax_r[l] <= t_zmax[l];
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANE_COUNT; l++) begin
      o_wr_valid[l]     = w_valid_r && w_lane_r[l].tested;
      o_wr_addr[l]      = lane_addr(w_lane_r[l].tq);
      o_wr_data[l]      = w_word_r[l];
      o_ev_valid[l]     = w_valid_r && w_lane_r[l].valid && !w_lane_r[l].tq.q.kind_end;
      o_ev[l].buf_id    = w_lane_r[l].tq.q.info.buf_id;
      o_ev[l].blk       = block_index(w_lane_r[l].tq.q.qx, w_lane_r[l].tq.q.qy);
      o_ev[l].blk_first = w_lane_r[l].tq.q.blk_first;
      o_ev[l].blk_last  = w_lane_r[l].tq.q.blk_last;
      o_ev[l].widen     = w_widen_r[l];
      o_ev[l].tight     = w_tight_r[l];
      o_ev[l].zmin      = w_zmin_r[l];
      o_ev[l].zmax      = w_zmax_r[l];
    end
  end

  // ==========================================================================
  // Written words kept one more clock
  // ==========================================================================

  // A read issued in the clock of the bank write returns the old word, so
  // the written word is forwarded for one clock after W as well.
  logic        [LANE_COUNT-1:0] done_valid_r;
  hy_tm_addr_t [LANE_COUNT-1:0] done_addr_r;
  hy_tm_data_t [LANE_COUNT-1:0] done_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= '0;
    end else begin
      done_valid_r <= o_wr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    done_addr_r <= o_wr_addr;
    done_data_r <= o_wr_data;
  end

  assign o_done_valid = done_valid_r;
  assign o_done_addr  = done_addr_r;
  assign o_done_data  = done_data_r;

  // ==========================================================================
  // Forwarding sources
  // ==========================================================================

  // Priority runs from the lowest index: early W, late W, early done, late
  // done. Only the late pipeline's words come in through ports.
  assign fwd_valid    = {i_late_done_valid, done_valid_r, i_late_wr_valid, o_wr_valid};
  assign fwd_addr     = {i_late_done_addr, done_addr_r, i_late_wr_addr, o_wr_addr};
  assign fwd_data     = {i_late_done_data, done_data_r, i_late_wr_data, o_wr_data};

  // ==========================================================================
  // Output queue and credit
  // ==========================================================================

  localparam int QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);

  localparam int ENTRY_W = LANE_COUNT * (1 + $bits(hy_tquad_t));

  logic      [ LANE_COUNT-1:0] push_valid;
  hy_tquad_t [ LANE_COUNT-1:0] push_quad;
  logic                        out_valid;
  logic      [ LANE_COUNT-1:0] out_lane;
  logic                        out_push_ready;
  logic      [QUEUE_CNT_W-1:0] out_count;
  logic      [  QUEUE_CNT_W:0] occupancy;

  always_comb begin
    for (int l = 0; l < LANE_COUNT; l++) begin
      push_valid[l] = w_lane_r[l].valid;
      push_quad[l]  = w_lane_r[l].tq;
    end
  end

  hy_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_valid_r),
      .o_ready(out_push_ready),
      .i_data ({push_valid, push_quad}),
      .o_valid(out_valid),
      .i_ready(i_early_ready),
      .o_data ({out_lane, o_early}),
      .o_count(out_count)
  );

  assign o_early_valid = out_valid ? out_lane : '0;

  assign occupancy = (QUEUE_CNT_W + 1)'(out_count) + (QUEUE_CNT_W + 1)'(r_valid_r)
      + (QUEUE_CNT_W + 1)'(t_valid_r) + (QUEUE_CNT_W + 1)'(w_valid_r);
  assign o_credit = occupancy < (QUEUE_CNT_W + 1)'(QUEUE_DEPTH);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The occupancy count holds the queue and three stages only from two entries
  if (QUEUE_DEPTH < 2) begin : g_depth_check
    $error("hy_depth_stencil_early: QUEUE_DEPTH must be at least 2");
  end

  property p_push_room;
    @(posedge i_clk) disable iff (!i_rst_n) w_valid_r |-> out_push_ready;
  endproperty
  assert property (p_push_room);

  property p_issue_credit;
    @(posedge i_clk) disable iff (!i_rst_n) i_issue |-> o_credit;
  endproperty
  assert property (p_issue_credit);

  property p_lane0_valid;
    @(posedge i_clk) disable iff (!i_rst_n) (o_early_valid != '0) |-> o_early_valid[0];
  endproperty
  assert property (p_lane0_valid);

  property p_hold_output;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_early_valid != '0 && !i_early_ready) |=> (o_early_valid == $past(
        o_early_valid
    )) && (o_early == $past(
        o_early
    ));
  endproperty
  assert property (p_hold_output);

  property p_cov_subset;
    @(posedge i_clk) disable iff (!i_rst_n)
      t_valid_r |-> ((t_pass[0] & ~t_lane_r[0].tq.q.cov) == '0);
  endproperty
  assert property (p_cov_subset);
`endif

endmodule
