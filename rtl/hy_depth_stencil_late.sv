// ============================================================================
// hy_depth_stencil_late.sv : late test pipeline and untested bypass
// ============================================================================

// Stages and credit match the early pipeline. Quads tested early keep their
// coverage minus the discarded pixels and never touch the tile buffer, so a
// beat without a late test goes straight into the output queue when W does
// not push in that clock. It may then pass tested quads, which never share a
// pixel with it, because a quad is picked only after every quad before it at
// its pixels has retired.
module hy_depth_stencil_late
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
    input  hy_ready_t  [LANE_COUNT-1:0] i_quad,
    input  hy_ds_ctl_t [LANE_COUNT-1:0] i_ctl,
    output logic                        o_credit,

    // Forwarding and hazards
    input  logic        [LANE_COUNT-1:0] i_early_wr_valid,
    input  hy_tm_addr_t [LANE_COUNT-1:0] i_early_wr_addr,
    input  hy_tm_data_t [LANE_COUNT-1:0] i_early_wr_data,
    input  logic        [LANE_COUNT-1:0] i_early_done_valid,
    input  hy_tm_addr_t [LANE_COUNT-1:0] i_early_done_addr,
    input  hy_tm_data_t [LANE_COUNT-1:0] i_early_done_data,
    output logic        [LANE_COUNT-1:0] o_busy_valid,
    output hy_tm_addr_t [LANE_COUNT-1:0] o_busy_addr,
    output logic        [LANE_COUNT-1:0] o_wr_valid,
    output hy_tm_addr_t [LANE_COUNT-1:0] o_wr_addr,
    output hy_tm_data_t [LANE_COUNT-1:0] o_wr_data,
    output logic        [LANE_COUNT-1:0] o_done_valid,
    output hy_tm_addr_t [LANE_COUNT-1:0] o_done_addr,
    output hy_tm_data_t [LANE_COUNT-1:0] o_done_data,

    // Output
    output logic         [LANE_COUNT-1:0] o_blend_valid,
    input  logic                          i_blend_ready,
    output hy_blend_in_t [LANE_COUNT-1:0] o_blend
);

  typedef struct packed {
    logic       valid;
    logic       tested;
    hy_ready_t  rq;
    hy_ds_ctl_t ctl;
  } lane_t;

  typedef struct packed {
    logic         valid;
    logic         tested;
    hy_blend_in_t out;
    hy_ds_ctl_t   ctl;
    hy_cov_t      test_cov;
    hy_qdepth_t   test_z;
  } test_lane_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic hy_tm_addr_t lane_addr(hy_ready_t rq);
    return make_addr(rq.buf_id, rq.qx, rq.qy);
  endfunction

  // Discard bits count only for states that allow discard
  function automatic hy_blend_in_t blend_input(hy_ready_t rq, hy_ds_ctl_t ctl);
    hy_blend_in_t result;
    logic [3:0] discard;
    discard       = ctl.discard_en ? rq.discard : 4'b0000;
    result.tag    = rq.tag;
    result.buf_id = rq.buf_id;
    result.qx     = rq.qx;
    result.qy     = rq.qy;
    result.state  = rq.state;
    result.cov    = rq.cov & ~pixel_to_samples(discard);
    result.color  = rq.color;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Bypass of untested beats
  // ==========================================================================

  logic                          w_valid_r;
  logic                          bypass;
  hy_blend_in_t [LANE_COUNT-1:0] bypass_out;

  always_comb begin
    bypass = i_issue && !w_valid_r;
    for (int l = 0; l < LANE_COUNT; l++) begin
      if (i_lane_valid[l] && i_quad[l].late) begin
        bypass = 1'b0;
      end
      bypass_out[l] = blend_input(i_quad[l], i_ctl[l]);
    end
  end

  // ==========================================================================
  // Issue into R
  // ==========================================================================

  logic                   r_valid_r;
  lane_t [LANE_COUNT-1:0] r_lane_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_valid_r <= 1'b0;
    end else begin
      r_valid_r <= i_issue && !bypass;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      for (int l = 0; l < LANE_COUNT; l++) begin
        r_lane_r[l].valid  <= i_lane_valid[l];
        r_lane_r[l].tested <= i_lane_valid[l] && i_quad[l].late;
        r_lane_r[l].rq     <= i_quad[l];
        r_lane_r[l].ctl    <= i_ctl[l];
      end
    end
  end

  for (genvar l = 0; l < LANE_COUNT; l++) begin : g_busy
    assign o_busy_valid[l] = r_valid_r && r_lane_r[l].tested;
    assign o_busy_addr[l]  = lane_addr(r_lane_r[l].rq);
  end

  // ==========================================================================
  // R: word fetch and test operands
  // ==========================================================================

  hy_tm_data_t [LANE_COUNT-1:0] r_word;
  test_lane_t  [LANE_COUNT-1:0] r_test;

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
        .i_addr     (lane_addr(r_lane_r[l].rq)),
        .i_word     (i_rd_word[l]),
        .i_fwd_valid(fwd_valid),
        .i_fwd_addr (fwd_addr),
        .i_fwd_data (fwd_data),
        .o_word     (r_word[l])
    );
  end

  // The shader's depth replaces all four samples of its pixel
  always_comb begin
    for (int l = 0; l < LANE_COUNT; l++) begin
      r_test[l].valid    = r_lane_r[l].valid;
      r_test[l].tested   = r_lane_r[l].tested;
      r_test[l].ctl      = r_lane_r[l].ctl;
      r_test[l].out      = blend_input(r_lane_r[l].rq, r_lane_r[l].ctl);
      r_test[l].test_cov = r_test[l].out.cov;
      for (int s = 0; s < QUAD_SAMPLES; s++) begin
        r_test[l].test_z[s] = r_lane_r[l].ctl.shader_depth ? r_lane_r[l].rq.shader_z[s/4]
                                                            : r_lane_r[l].rq.z[s];
      end
    end
  end

  // ==========================================================================
  // T: test
  // ==========================================================================

  logic                         t_valid_r;
  test_lane_t  [LANE_COUNT-1:0] t_lane_r;
  hy_tm_data_t [LANE_COUNT-1:0] t_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t_valid_r <= 1'b0;
    end else begin
      t_valid_r <= r_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_valid_r) begin
      t_lane_r <= r_test;
      t_word_r <= r_word;
    end
  end

  hy_tm_data_t [LANE_COUNT-1:0] t_new;
  hy_cov_t     [LANE_COUNT-1:0] t_pass;

  for (genvar l = 0; l < LANE_COUNT; l++) begin : g_test
    hy_depth_stencil_test u_test (
        .i_ctl (t_lane_r[l].ctl),
        .i_cov (t_lane_r[l].test_cov),
        .i_z   (t_lane_r[l].test_z),
        .i_word(t_word_r[l]),
        .o_word(t_new[l]),
        .o_pass(t_pass[l])
    );
  end

  // ==========================================================================
  // W: bank write and output push
  // ==========================================================================

  logic         [LANE_COUNT-1:0] w_lane_valid_r;
  logic         [LANE_COUNT-1:0] w_tested_r;
  hy_blend_in_t [LANE_COUNT-1:0] w_out_r;
  hy_tm_data_t  [LANE_COUNT-1:0] w_word_r;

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
        w_lane_valid_r[l] <= t_lane_r[l].valid;
        w_tested_r[l]     <= t_lane_r[l].tested;
        w_out_r[l]        <= t_lane_r[l].out;
        if (t_lane_r[l].tested) begin
          w_out_r[l].cov <= t_pass[l];
        end
        w_word_r[l] <= t_new[l];
      end
    end
  end

  always_comb begin
    for (int l = 0; l < LANE_COUNT; l++) begin
      o_wr_valid[l] = w_valid_r && w_tested_r[l];
      o_wr_addr[l]  = make_addr(w_out_r[l].buf_id, w_out_r[l].qx, w_out_r[l].qy);
      o_wr_data[l]  = w_word_r[l];
    end
  end

  // ==========================================================================
  // Written words kept one more clock
  // ==========================================================================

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
  // done. Only the early pipeline's words come in through ports.
  assign fwd_valid    = {done_valid_r, i_early_done_valid, o_wr_valid, i_early_wr_valid};
  assign fwd_addr     = {done_addr_r, i_early_done_addr, o_wr_addr, i_early_wr_addr};
  assign fwd_data     = {done_data_r, i_early_done_data, o_wr_data, i_early_wr_data};

  // ==========================================================================
  // Output queue and credit
  // ==========================================================================

  localparam int QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);

  localparam int ENTRY_W = LANE_COUNT * (1 + $bits(hy_blend_in_t));

  logic                   out_valid;
  logic [ LANE_COUNT-1:0] out_lane;
  logic                   out_push_ready;
  logic [QUEUE_CNT_W-1:0] out_count;
  logic [  QUEUE_CNT_W:0] occupancy;

  hy_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(w_valid_r || bypass),
      .o_ready(out_push_ready),
      .i_data (w_valid_r ? {w_lane_valid_r, w_out_r} : {i_lane_valid, bypass_out}),
      .o_valid(out_valid),
      .i_ready(i_blend_ready),
      .o_data ({out_lane, o_blend}),
      .o_count(out_count)
  );

  assign o_blend_valid = out_valid ? out_lane : '0;

  assign occupancy = (QUEUE_CNT_W + 1)'(out_count) + (QUEUE_CNT_W + 1)'(r_valid_r)
      + (QUEUE_CNT_W + 1)'(t_valid_r) + (QUEUE_CNT_W + 1)'(w_valid_r);
  assign o_credit = occupancy < (QUEUE_CNT_W + 1)'(QUEUE_DEPTH);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The occupancy count holds the queue and three stages only from two entries
  if (QUEUE_DEPTH < 2) begin : g_depth_check
    $error("hy_depth_stencil_late: QUEUE_DEPTH must be at least 2");
  end

  property p_push_room;
    @(posedge i_clk) disable iff (!i_rst_n) (w_valid_r || bypass) |-> out_push_ready;
  endproperty
  assert property (p_push_room);

  property p_issue_credit;
    @(posedge i_clk) disable iff (!i_rst_n) i_issue |-> o_credit;
  endproperty
  assert property (p_issue_credit);

  property p_lane0_valid;
    @(posedge i_clk) disable iff (!i_rst_n) (o_blend_valid != '0) |-> o_blend_valid[0];
  endproperty
  assert property (p_lane0_valid);

  property p_hold_output;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_blend_valid != '0 && !i_blend_ready) |=> (o_blend_valid == $past(
        o_blend_valid
    )) && (o_blend == $past(
        o_blend
    ));
  endproperty
  assert property (p_hold_output);
`endif

endmodule
