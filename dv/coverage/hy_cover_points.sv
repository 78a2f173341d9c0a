// ============================================================================
// hy_cover_points.sv : test plan cover points, bound into the design
// ============================================================================

/* verilator coverage_off */

// ============================================================================
// Top level: partial renders, borders, resets
// ============================================================================

module hy_cover_top
  import hy_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input hy_desc_t  i_desc,
    input logic      i_work_valid,
    input logic      i_work_ready,
    input hy_work_t  i_work,
    input hy_phase_e i_phase,
    input logic      i_shading,
    input logic      i_writing
);

  import "DPI-C" function void hy_cover_write();

  // Write the counts when the harness finalizes the model
  final hy_cover_write();

  logic work;
  logic border_right;
  logic border_bottom;

  assign work = i_work_valid && i_work_ready;
  assign border_right = (i_desc.width[TILE_LOG2-1:0] != '0)
                     && (i_work.info.tile.x == TILE_COORD_W'(i_desc.width >> TILE_LOG2));
  assign border_bottom = (i_desc.height[TILE_LOG2-1:0] != '0)
                      && (i_work.info.tile.y == TILE_COORD_W'(i_desc.height >> TILE_LOG2));

  // Tile operations of the partial render
  cover_spill_tile: cover property (@(posedge i_clk) work && i_work.info.op.spill);
  cover_reload_tile: cover property (@(posedge i_clk) work && i_work.info.op.reload);
  cover_reload_tile_no_triangle: cover property (@(posedge i_clk)
      work && i_work.info.op.reload && i_work.kind_end && i_work.tile_first);

  // Border tiles
  cover_border_right: cover property (@(posedge i_clk) work && border_right);
  cover_border_bottom: cover property (@(posedge i_clk) work && border_bottom);
  cover_border_corner: cover property (@(posedge i_clk) work && border_right && border_bottom);

  // Reset while each phase has work in flight
  logic binning_r;
  logic shading_r;
  logic writing_r;
  logic reset_r;

  always_ff @(posedge i_clk) begin
    reset_r   <= i_rst_n;
    binning_r <= i_rst_n && (i_phase == PHASE_BIN);
    shading_r <= i_rst_n && i_shading;
    writing_r <= i_rst_n && i_writing;
  end

  cover_reset_binning: cover property (@(posedge i_clk) !i_rst_n && reset_r && binning_r);
  cover_reset_shading: cover property (@(posedge i_clk) !i_rst_n && reset_r && shading_r);
  cover_reset_writeback: cover property (@(posedge i_clk) !i_rst_n && reset_r && writing_r);

endmodule

// ============================================================================
// List exhaustion and resume
// ============================================================================

module hy_cover_list_manager
  import hy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_frame_start,
    input logic i_exhausted,
    input logic i_accept,
    input logic i_bin_valid,
    input logic i_rec_valid
);

  // Exhaustion on a beat that does not start a triangle, so the triangle's
  // earlier tiles are listed and its later tiles wait for the next pass
  logic exhausted_r;
  logic mid_triangle_r;
  logic resumed_r;
  logic mid_triangle;

  assign mid_triangle = i_exhausted && !exhausted_r && i_bin_valid && !i_rec_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_frame_start) begin
      exhausted_r    <= 1'b0;
      mid_triangle_r <= 1'b0;
      resumed_r      <= 1'b0;
    end else begin
      exhausted_r <= i_exhausted;
      if (mid_triangle) begin
        mid_triangle_r <= 1'b1;
      end
      resumed_r <= mid_triangle_r && !i_exhausted && i_accept;
    end
  end

  cover_exhaust_mid_triangle: cover property (@(posedge i_clk) mid_triangle);
  cover_resume_after_exhaust: cover property (@(posedge i_clk) resumed_r);

endmodule

// ============================================================================
// Tile and group list merge
// ============================================================================

module hy_cover_lists (
    input logic i_clk,
    input logic i_take_tile,
    input logic i_take_group,
    input logic i_tile_row,
    input logic i_group_row
);

  cover_merge_group_before_tile: cover property (@(posedge i_clk) i_take_group && i_tile_row);
  cover_merge_tile_before_group: cover property (@(posedge i_clk) i_take_tile && i_group_row);

endmodule

// ============================================================================
// Quad ordering
// ============================================================================

module hy_cover_quad_order
  import hy_pkg::*;
(
    input logic                            i_clk,
    input hy_state_table_t                 i_state_table,
    input logic [LANES-1:0][TAGS/LANES-1:0] i_free,
    input logic [LANES-1:0]                i_next_valid,
    input logic [LANES-1:0]                i_reg_quad,
    input hy_tquad_t [LANES-1:0]           i_reg,
    input logic [LANES-1:0][3:0]           i_reg_link,
    input logic [LANES-1:0][3:0][TAG_W-1:0] i_reg_pred,
    input logic [TAGS-1:0][3:0]            i_wait,
    input logic [TAGS-1:0]                 i_info_late,
    input logic [3:0][TAGS-1:0]            i_succ_valid,
    input logic [3:0][TAGS-1:0][TAG_W-1:0] i_succ_tag,
    input logic [TAGS-1:0]                 i_returned,
    input logic [LANES-1:0]                i_rsp_ok,
    input hy_shd_rsp_t [LANES-1:0]         i_rsp,
    input logic                            i_claim,
    input logic [TILE_BUFS-1:0]            i_claim_owned,
    input logic [BUF_W-1:0]                i_claim_buf,
    input logic [TAGS-1:0]                 i_waiting,
    input logic [TAGS-1:0]                 i_owned_tags
);

  logic [LANES-1:0] pool_empty;
  logic             chain_three;
  logic             writer_behind_early;
  logic             return_before_discard;

  always_comb begin
    chain_three           = 1'b0;
    writer_behind_early   = 1'b0;
    return_before_discard = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      pool_empty[l] = (i_free[l] == '0) && !i_next_valid[l];
      for (int p = 0; p < 4; p++) begin
        if (i_reg_quad[l] && i_reg_link[l][p]) begin
          // The predecessor still waits on its own predecessor here
          if (i_wait[i_reg_pred[l][p]][p]) begin
            chain_three = 1'b1;
          end
          if (i_state_table[i_reg[l].q.state].shader_writes_depth
              && !i_info_late[i_reg_pred[l][p]]) begin
            writer_behind_early = 1'b1;
          end
        end
        // A discarding return whose successor at that pixel came back first
        if (i_rsp_ok[l] && i_rsp[l].discard[p]
            && i_succ_valid[p][TAG_W'(i_rsp[l].tag)]
            && i_returned[i_succ_tag[p][TAG_W'(i_rsp[l].tag)]]) begin
          return_before_discard = 1'b1;
        end
      end
    end
  end

  cover_tag_pool_empty_lane0: cover property (@(posedge i_clk) pool_empty[0]);
  if (LANES > 1) begin : g_lane1
    cover_tag_pool_empty_lane1: cover property (@(posedge i_clk) pool_empty[LANES-1]);
  end
  cover_chain_three_at_pixel: cover property (@(posedge i_clk) chain_three);
  cover_depth_writer_behind_early: cover property (@(posedge i_clk) writer_behind_early);
  cover_later_return_earlier_discard: cover property (@(posedge i_clk) return_before_discard);

  // RAM buffer turns, where two tile buffers share one
  if (TILE_BUFS > TILE_RAMS) begin : g_turns
    cover_claim_ahead_of_owner: cover property (@(posedge i_clk)
        i_claim && !i_claim_owned[i_claim_buf]);
    cover_return_held_for_ram: cover property (@(posedge i_clk)
        (i_returned & ~i_waiting & ~i_owned_tags) != '0);
  end

endmodule

// ============================================================================
// Depth and stencil state at the early test
// ============================================================================

module hy_cover_depth_stencil
  import hy_pkg::*;
  import hy_depth_stencil_pkg::*;
(
    input logic       i_clk,
    input logic       i_valid,
    input logic       i_back,
    input hy_ds_ctl_t i_ctl
);

  covergroup cg_depth_stencil @(posedge i_clk);
    cp_depth_func: coverpoint i_ctl.depth_func iff (i_valid && i_ctl.depth_test) {
      bins func[] = {[FUNC_NEVER:FUNC_ALWAYS]};
    }
    cp_face: coverpoint i_back iff (i_valid && i_ctl.stencil_en) {
      bins front = {1'b0};
      bins back  = {1'b1};
    }
    cp_stencil_func: coverpoint i_ctl.face.func iff (i_valid && i_ctl.stencil_en) {
      bins func[] = {[FUNC_NEVER:FUNC_ALWAYS]};
    }
    cp_op_fail: coverpoint i_ctl.face.op_fail iff (i_valid && i_ctl.stencil_en) {
      bins op[] = {[SOP_KEEP:SOP_DECR_WRAP]};
    }
    cp_op_depth_fail: coverpoint i_ctl.face.op_depth_fail iff (i_valid && i_ctl.stencil_en) {
      bins op[] = {[SOP_KEEP:SOP_DECR_WRAP]};
    }
    cp_op_pass: coverpoint i_ctl.face.op_pass iff (i_valid && i_ctl.stencil_en) {
      bins op[] = {[SOP_KEEP:SOP_DECR_WRAP]};
    }
    x_fail_face: cross cp_op_fail, cp_face;
    x_depth_fail_face: cross cp_op_depth_fail, cp_face;
    x_pass_face: cross cp_op_pass, cp_face;
    x_func_face: cross cp_stencil_func, cp_face;
  endgroup

  cg_depth_stencil u_cg_depth_stencil = new;

endmodule

// ============================================================================
// Blend state per format
// ============================================================================

module hy_cover_blend
  import hy_pkg::*;
(
    input logic      i_clk,
    input logic      i_valid,
    input logic      i_rgb10a2,
    input hy_state_t i_state
);

  logic blend_fire;

  assign blend_fire = i_valid && i_state.blend_en;

  covergroup cg_blend @(posedge i_clk);
    cp_format: coverpoint i_rgb10a2 iff (blend_fire) {
      bins rgba8   = {1'b0};
      bins rgb10a2 = {1'b1};
    }
    cp_eq_rgb: coverpoint i_state.eq_rgb iff (blend_fire) {
      bins eq[] = {[EQ_ADD:EQ_MAX]};
    }
    cp_eq_alpha: coverpoint i_state.eq_alpha iff (blend_fire) {
      bins eq[] = {[EQ_ADD:EQ_MAX]};
    }
    cp_src_rgb: coverpoint i_state.src_rgb iff (blend_fire) {
      bins factor[] = {[BF_ZERO:BF_SRC_ALPHA_SATURATE]};
    }
    cp_dst_rgb: coverpoint i_state.dst_rgb iff (blend_fire) {
      bins factor[] = {[BF_ZERO:BF_SRC_ALPHA_SATURATE]};
    }
    cp_src_alpha: coverpoint i_state.src_alpha iff (blend_fire) {
      bins factor[] = {[BF_ZERO:BF_SRC_ALPHA_SATURATE]};
    }
    cp_dst_alpha: coverpoint i_state.dst_alpha iff (blend_fire) {
      bins factor[] = {[BF_ZERO:BF_SRC_ALPHA_SATURATE]};
    }
    x_eq_rgb_format: cross cp_eq_rgb, cp_format;
    x_eq_alpha_format: cross cp_eq_alpha, cp_format;
    x_src_rgb_format: cross cp_src_rgb, cp_format;
    x_dst_rgb_format: cross cp_dst_rgb, cp_format;
    x_src_alpha_format: cross cp_src_alpha, cp_format;
    x_dst_alpha_format: cross cp_dst_alpha, cp_format;
  endgroup

  cg_blend u_cg_blend = new;

endmodule

// ============================================================================
// AXI error responses per client
// ============================================================================

module hy_cover_axi
  import hy_pkg::*;
(
    input logic                   i_clk,
    input logic [AXI_CLIENTS-1:0] i_r_hit,
    input logic [AXI_CLIENTS-1:0] i_b_hit,
    input logic [            1:0] i_rresp,
    input logic [            1:0] i_bresp
);

  cover_read_error_list: cover property (@(posedge i_clk) i_r_hit[0] && i_rresp[1]);
  cover_read_error_scheduler: cover property (@(posedge i_clk) i_r_hit[1] && i_rresp[1]);
  cover_read_error_writeback: cover property (@(posedge i_clk) i_r_hit[2] && i_rresp[1]);
  cover_write_error_list: cover property (@(posedge i_clk) i_b_hit[0] && i_bresp[1]);
  cover_write_error_writeback: cover property (@(posedge i_clk) i_b_hit[2] && i_bresp[1]);

endmodule

// ============================================================================
// Performance counters
// ============================================================================

module hy_cover_counters #(
    parameter int COUNTERS = 18,
    parameter int INC_W    = 3
) (
    input logic                           i_clk,
    input logic [COUNTERS-1:0][INC_W-1:0] i_inc
);

  cover_counter_active: cover property (@(posedge i_clk) i_inc[0] != '0);
  cover_counter_tri_received: cover property (@(posedge i_clk) i_inc[1] != '0);
  cover_counter_tri_culled: cover property (@(posedge i_clk) i_inc[2] != '0);
  cover_counter_tri_malformed: cover property (@(posedge i_clk) i_inc[3] != '0);
  cover_counter_tile_entries: cover property (@(posedge i_clk) i_inc[4] != '0);
  cover_counter_group_entries: cover property (@(posedge i_clk) i_inc[5] != '0);
  cover_counter_empty_entries: cover property (@(posedge i_clk) i_inc[6] != '0);
  cover_counter_coarse_reject: cover property (@(posedge i_clk) i_inc[7] != '0);
  cover_counter_quads_raster: cover property (@(posedge i_clk) i_inc[8] != '0);
  cover_counter_quads_killed: cover property (@(posedge i_clk) i_inc[9] != '0);
  cover_counter_quads_shaded: cover property (@(posedge i_clk) i_inc[10] != '0);
  cover_counter_quads_discard: cover property (@(posedge i_clk) i_inc[11] != '0);
  cover_counter_quads_retired: cover property (@(posedge i_clk) i_inc[12] != '0);
  cover_counter_tiles: cover property (@(posedge i_clk) i_inc[13] != '0);
  cover_counter_partial: cover property (@(posedge i_clk) i_inc[14] != '0);
  cover_counter_axi_rd_beats: cover property (@(posedge i_clk) i_inc[15] != '0);
  cover_counter_axi_wr_beats: cover property (@(posedge i_clk) i_inc[16] != '0);
  cover_counter_shader_stall: cover property (@(posedge i_clk) i_inc[17] != '0);

endmodule

// ============================================================================
// Binds
// ============================================================================

bind hy_tbr_top hy_cover_top u_cover_top (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_desc      (desc),
    .i_work_valid(work_valid),
    .i_work_ready(work_ready),
    .i_work      (work),
    .i_phase     (u_control.u_seq.phase_r),
    .i_shading   (u_quad_order.u_core.at_shader_r != '0),
    .i_writing   (u_axi_arbiter.wr_count_r[2] != '0)
);

bind hy_list_manager hy_cover_list_manager u_cover_list_manager (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_frame_start(i_frame_start),
    .i_exhausted  (o_exhausted),
    .i_accept     (accept),
    .i_bin_valid  (i_bin_valid),
    .i_rec_valid  (i_bin.rec_valid)
);

bind hy_tile_scheduler_lists hy_cover_lists u_cover_lists (
    .i_clk       (i_clk),
    .i_take_tile (take_tile && item_load),
    .i_take_group(take_group && item_load),
    .i_tile_row  (row_valid[0]),
    .i_group_row (row_valid[1])
);

bind hy_quad_order hy_cover_quad_order u_cover_quad_order (
    .i_clk        (i_clk),
    .i_state_table(i_state_table),
    .i_free       (u_reserve.free_r),
    .i_next_valid (u_reserve.next_valid_r),
    .i_reg_quad   (u_core.u_link.reg_quad),
    .i_reg        (u_core.u_link.reg_r),
    .i_reg_link   (u_core.u_link.reg_link),
    .i_reg_pred   (u_core.u_link.reg_pred),
    .i_wait       (u_core.u_link.wait_r),
    .i_info_late  (u_core.u_link.info_late_r),
    .i_succ_valid (u_core.u_link.succ_valid_r),
    .i_succ_tag   (u_core.u_link.succ_tag_r),
    .i_returned   (u_core.returned_r),
    .i_rsp_ok     (u_core.rsp_ok),
    .i_rsp        (i_shd_rsp),
    .i_claim      (u_reserve.claim),
    .i_claim_owned(u_reserve.claim_owned),
    .i_claim_buf  (u_reserve.beat_buf),
    .i_waiting    (u_core.waiting),
    .i_owned_tags (u_core.owned_tags)
);

bind hy_depth_stencil_early hy_cover_depth_stencil u_cover_depth_stencil (
    .i_clk  (i_clk),
    .i_valid(t_valid_r && t_lane_r[0].valid && t_lane_r[0].tested),
    .i_back (t_lane_r[0].tq.q.back),
    .i_ctl  (t_lane_r[0].ctl)
);

bind hy_blend hy_cover_blend u_cover_blend (
    .i_clk    (i_clk),
    .i_valid  (i_blend_valid[0] && o_blend_ready),
    .i_rgb10a2(i_desc.fmt_rgb10a2),
    .i_state  (i_state_table[i_blend[0].state])
);

bind hy_axi_arbiter hy_cover_axi u_cover_axi (
    .i_clk  (i_clk),
    .i_r_hit(r_hit),
    .i_b_hit(b_hit),
    .i_rresp(i_axi_rresp),
    .i_bresp(i_axi_bresp)
);

bind hy_control_counters hy_cover_counters #(
    .COUNTERS(COUNTERS),
    .INC_W   (INC_W)
) u_cover_counters (
    .i_clk(i_clk),
    .i_inc(inc_r)
);
