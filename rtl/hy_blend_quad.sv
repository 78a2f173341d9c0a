// ============================================================================
// hy_blend_quad.sv : per-quad stages of a blend lane
// ============================================================================

module hy_blend_quad
  import hy_pkg::*;
  import hy_blend_pkg::*;
#(
    parameter  int RENDER_STATES = STATES,
    localparam int STATE_ROW_W   = $clog2(RENDER_STATES)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_wide,

    // Cycle 0
    input logic                                i_valid,
    input hy_blend_in_t                        i_quad,
    input hy_blend_state_t [RENDER_STATES-1:0] i_state_table,

    // Cycle 1, to the pixels
    output logic                             o_wide,
    output hy_blend_color_t [3:0]            o_src,
    output logic            [3:0][RGB_W-1:0] o_src_alpha_rgb,
    output hy_blend_color_t [3:0]            o_pixel_fs,
    output hy_blend_color_t [3:0]            o_pixel_fd,
    output hy_blend_fsel_t                   o_sel_src_rgb,
    output hy_blend_fsel_t                   o_sel_dst_rgb,
    output hy_blend_fsel_t                   o_sel_src_alpha,
    output hy_blend_fsel_t                   o_sel_dst_alpha,

    // Cycle 2, to the pixels
    output logic               o_blend_en,
    output hy_blend_eq_e       o_eq_rgb,
    output hy_blend_eq_e       o_eq_alpha,
    output logic         [3:0] o_mask,
    output hy_cov_t            o_cov,

    // Cycle 3
    output logic                  o_wr_valid,
    output logic [     BUF_W-1:0] o_wr_buf,
    output logic [QUAD_IDX_W-1:0] o_wr_quad,
    output logic [           3:0] o_wr_pixels,

    // Cycle 4
    output logic             o_retire_valid,
    output logic [TAG_W-1:0] o_retire_tag
);

  localparam int LAST = 4;

  // ==========================================================================
  // Control pipeline
  // ==========================================================================

  typedef struct packed {
    logic [TAG_W-1:0]      tag;
    logic [BUF_W-1:0]      buf_id;
    logic [QUAD_IDX_W-1:0] quad;
    hy_cov_t               cov;
  } ctl_t;

  typedef struct packed {
    logic         blend_en;
    hy_blend_eq_e eq_rgb;
    hy_blend_eq_e eq_alpha;
    logic [3:0]   mask;
  } eq_ctl_t;

  logic            [LAST:1] valid_r;
  ctl_t                     ctl_r   [LAST:1];
  eq_ctl_t                  eq_r    [   2:1];
  hy_blend_state_t          state;

  // A block laid out with fewer render states takes the state ID modulo its
  // own count, which changes nothing at full size
  assign state = i_state_table[i_quad.state[STATE_ROW_W-1:0]];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAST-1:1], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    ctl_r[1].tag     <= i_quad.tag;
    ctl_r[1].buf_id  <= i_quad.buf_id;
    ctl_r[1].quad    <= quad_index(i_quad.qx, i_quad.qy);
    ctl_r[1].cov     <= i_quad.cov;
    eq_r[1].blend_en <= state.blend_en;
    eq_r[1].eq_rgb   <= state.eq_rgb;
    eq_r[1].eq_alpha <= state.eq_alpha;
    eq_r[1].mask     <= state.color_mask;
    eq_r[2]          <= eq_r[1];
    for (int s = 2; s <= LAST; s++) begin
      ctl_r[s] <= ctl_r[s-1];
    end
  end

  // ==========================================================================
  // Cycle 1: source and constant conversion, factors
  // ==========================================================================

  // The format is registered with the quad, so that no path runs from the
  // descriptor through the conversion
  logic                                wide_r;
  hy_qcolor_t                          s1_color;
  logic             [3:0][COLOR_W-1:0] s1_const;
  hy_blend_factor_e                    s1_src_rgb;
  hy_blend_factor_e                    s1_dst_rgb;
  hy_blend_factor_e                    s1_src_alpha;
  hy_blend_factor_e                    s1_dst_alpha;

  always_ff @(posedge i_clk) begin
    wide_r       <= i_wide;
    s1_color     <= i_quad.color;
    s1_const     <= state.const_color;
    s1_src_rgb   <= state.src_rgb;
    s1_dst_rgb   <= state.dst_rgb;
    s1_src_alpha <= state.src_alpha;
    s1_dst_alpha <= state.dst_alpha;
  end

  // (c * max + 2^15) >> 16, with the multiply by 2^n - 1 as a shift and subtract
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [RGB_W-1:0] convert(logic [COLOR_W-1:0] c, logic [3:0] n);
    logic [27:0] scaled;
    scaled = ({12'd0, c} << n) - {12'd0, c} + 28'h0008000;
    return RGB_W'(scaled >> 16);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A 2-bit alpha counts the thresholds ceil((2^16 k - 2^15) / 3), k = 1 to 3,
  // that c reaches. An 8-bit alpha equals the RGBA8 conversion at RGB width.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [ALPHA_W-1:0] convert_alpha(logic wide, logic [COLOR_W-1:0] c,
                                                       logic [RGB_W-1:0] at_rgb_width);
    if (wide) begin
      return ALPHA_W'(c >= COLOR_W'(10923)) + ALPHA_W'(c >= COLOR_W'(32768)) +
          ALPHA_W'(c >= COLOR_W'(54614));
    end
    return at_rgb_width[ALPHA_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic            [      3:0]            bits_rgb;
  logic            [      3:0][RGB_W-1:0] src_alpha_rgb;
  hy_blend_color_t [      3:0]            src;
  logic            [RGB_W-1:0]            const_alpha_rgb;
  hy_blend_color_t                        const_color;

  assign bits_rgb = wide_r ? 4'd10 : 4'd8;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      src_alpha_rgb[p] = convert(s1_color[p][3], bits_rgb);
      for (int c = 0; c < 3; c++) begin
        src[p].rgb[c] = convert(s1_color[p][c], bits_rgb);
      end
      src[p].alpha = convert_alpha(wide_r, s1_color[p][3], src_alpha_rgb[p]);
    end
    const_alpha_rgb = convert(s1_const[3], bits_rgb);
    for (int c = 0; c < 3; c++) begin
      const_color.rgb[c] = convert(s1_const[c], bits_rgb);
    end
    const_color.alpha = convert_alpha(wide_r, s1_const[3], const_alpha_rgb);
  end

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      o_pixel_fs[p] = pixel_color_factor(s1_src_rgb, s1_src_alpha, wide_r, src[p], src_alpha_rgb[p],
                                         const_color, const_alpha_rgb);
      o_pixel_fd[p] = pixel_color_factor(s1_dst_rgb, s1_dst_alpha, wide_r, src[p], src_alpha_rgb[p],
                                         const_color, const_alpha_rgb);
    end
  end

  assign o_wide          = wide_r;
  assign o_src           = src;
  assign o_src_alpha_rgb = src_alpha_rgb;
  assign o_sel_src_rgb   = factor_select(s1_src_rgb, 1'b0);
  assign o_sel_dst_rgb   = factor_select(s1_dst_rgb, 1'b0);
  assign o_sel_src_alpha = factor_select(s1_src_alpha, 1'b1);
  assign o_sel_dst_alpha = factor_select(s1_dst_alpha, 1'b1);

  // ==========================================================================
  // Cycle 2: equation controls
  // ==========================================================================

  assign o_blend_en      = eq_r[2].blend_en;
  assign o_eq_rgb        = eq_r[2].eq_rgb;
  assign o_eq_alpha      = eq_r[2].eq_alpha;
  assign o_mask          = eq_r[2].mask;
  assign o_cov           = ctl_r[2].cov;

  // ==========================================================================
  // Cycle 3: write, cycle 4: retire
  // ==========================================================================

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      o_wr_pixels[p] = (ctl_r[3].cov[SAMPLES*p+:SAMPLES] != '0);
    end
  end

  assign o_wr_valid     = valid_r[3];
  assign o_wr_buf       = ctl_r[3].buf_id;
  assign o_wr_quad      = ctl_r[3].quad;
  assign o_retire_valid = valid_r[LAST];
  assign o_retire_tag   = ctl_r[LAST].tag;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  if (RENDER_STATES < 2 || RENDER_STATES > STATES || RENDER_STATES != (1 << STATE_ROW_W))
  begin : g_size_check
    $error("hy_blend_quad: RENDER_STATES must be a power of two from 2 to STATES");
  end
`endif

endmodule
