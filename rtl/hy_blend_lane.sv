// ============================================================================
// hy_blend_lane.sv : one lane of the blend pipeline
// ============================================================================

// The pipeline never stalls. A quad accepted in cycle 0 has its destination
// quad in cycle 1, writes the tile buffer in cycle 3 and retires in cycle 4.
module hy_blend_lane
  import hy_pkg::*;
  import hy_blend_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic            i_wide,
    input hy_state_table_t i_state_table,

    // Cycle 0
    input logic         i_valid,
    input hy_blend_in_t i_quad,

    // Cycle 1, cleared pixels already replaced by the clear color
    input hy_tm_data_t i_dst,

    // Cycle 3
    output logic                         o_wr_valid,
    output logic        [     BUF_W-1:0] o_wr_buf,
    output logic        [QUAD_IDX_W-1:0] o_wr_quad,
    output logic        [           3:0] o_wr_pixels,
    output hy_tm_data_t                  o_wr_data,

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
    logic                  blend_en;
    hy_blend_eq_e          eq_rgb;
    hy_blend_eq_e          eq_alpha;
    logic [3:0]            mask;
  } ctl_t;

  logic      [LAST:1] valid_r;
  ctl_t               ctl_r   [LAST:1];
  /* verilator lint_off UNUSEDSIGNAL */
  hy_state_t          state;
  /* verilator lint_on UNUSEDSIGNAL */

  assign state = i_state_table[i_quad.state];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAST-1:1], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    ctl_r[1].tag      <= i_quad.tag;
    ctl_r[1].buf_id   <= i_quad.buf_id;
    ctl_r[1].quad     <= quad_index(i_quad.qx, i_quad.qy);
    ctl_r[1].cov      <= i_quad.cov;
    ctl_r[1].blend_en <= state.blend_en;
    ctl_r[1].eq_rgb   <= state.eq_rgb;
    ctl_r[1].eq_alpha <= state.eq_alpha;
    ctl_r[1].mask     <= state.color_mask;
    for (int s = 2; s <= LAST; s++) begin
      ctl_r[s] <= ctl_r[s-1];
    end
  end

  // ==========================================================================
  // Cycle 1: source and constant conversion, factor decode
  // ==========================================================================

  hy_qcolor_t                          s1_color;
  logic             [3:0][COLOR_W-1:0] s1_const;
  hy_blend_factor_e                    s1_src_rgb;
  hy_blend_factor_e                    s1_dst_rgb;
  hy_blend_factor_e                    s1_src_alpha;
  hy_blend_factor_e                    s1_dst_alpha;

  always_ff @(posedge i_clk) begin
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

  logic [3:0] bits_rgb;

  assign bits_rgb = i_wide ? 4'd10 : 4'd8;

  logic [      3:0][RGB_W-1:0] src_alpha_rgb;
  logic [RGB_W-1:0]            const_alpha_rgb;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      src_alpha_rgb[p] = convert(s1_color[p][3], bits_rgb);
    end
    const_alpha_rgb = convert(s1_const[3], bits_rgb);
  end

  // The format is taken once per quad here, so that the sample datapaths
  // start from a register rather than from the descriptor
  logic                                    wide_r;
  hy_blend_color_t  [      3:0]            s2_src;
  logic             [      3:0][RGB_W-1:0] s2_src_alpha_rgb;
  hy_blend_color_t                         s2_const;
  logic             [RGB_W-1:0]            s2_const_alpha_rgb;
  hy_tm_data_t                             s2_dst;
  hy_blend_factor_e                        s2_src_rgb;
  hy_blend_factor_e                        s2_dst_rgb;
  hy_blend_factor_e                        s2_src_alpha;
  hy_blend_factor_e                        s2_dst_alpha;
  hy_blend_fsel_t                          s2_sel_src_rgb;
  hy_blend_fsel_t                          s2_sel_dst_rgb;
  hy_blend_fsel_t                          s2_sel_src_alpha;
  hy_blend_fsel_t                          s2_sel_dst_alpha;

  always_ff @(posedge i_clk) begin
    wide_r <= i_wide;
    for (int p = 0; p < 4; p++) begin
      for (int c = 0; c < 3; c++) begin
        s2_src[p].rgb[c] <= convert(s1_color[p][c], bits_rgb);
      end
      s2_src[p].alpha     <= convert_alpha(i_wide, s1_color[p][3], src_alpha_rgb[p]);
      s2_src_alpha_rgb[p] <= src_alpha_rgb[p];
    end
    for (int c = 0; c < 3; c++) begin
      s2_const.rgb[c] <= convert(s1_const[c], bits_rgb);
    end
    s2_const.alpha     <= convert_alpha(i_wide, s1_const[3], const_alpha_rgb);
    s2_const_alpha_rgb <= const_alpha_rgb;
    s2_dst             <= i_dst;
    s2_src_rgb         <= s1_src_rgb;
    s2_dst_rgb         <= s1_dst_rgb;
    s2_src_alpha       <= s1_src_alpha;
    s2_dst_alpha       <= s1_dst_alpha;
    s2_sel_src_rgb     <= factor_select(s1_src_rgb, 1'b0);
    s2_sel_dst_rgb     <= factor_select(s1_dst_rgb, 1'b0);
    s2_sel_src_alpha   <= factor_select(s1_src_alpha, 1'b1);
    s2_sel_dst_alpha   <= factor_select(s1_dst_alpha, 1'b1);
  end

  // ==========================================================================
  // Cycle 2: pixel factors
  // ==========================================================================

  hy_blend_color_t [3:0] pixel_fs;
  hy_blend_color_t [3:0] pixel_fd;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      pixel_fs[p] = pixel_color_factor(
        s2_src_rgb,
        s2_src_alpha,
        wide_r,
        s2_src[p],
        s2_src_alpha_rgb[p],
        s2_const,
        s2_const_alpha_rgb
      );
      pixel_fd[p] = pixel_color_factor(
        s2_dst_rgb,
        s2_dst_alpha,
        wide_r,
        s2_src[p],
        s2_src_alpha_rgb[p],
        s2_const,
        s2_const_alpha_rgb
      );
    end
  end

  hy_blend_color_t [3:0] s3_src;

  always_ff @(posedge i_clk) begin
    s3_src <= s2_src;
  end

  // ==========================================================================
  // Cycles 2 and 3: sample datapaths
  // ==========================================================================

  hy_tm_data_t s3_word;

  for (genvar gs = 0; gs < QUAD_SAMPLES; gs++) begin : g_sample
    hy_blend_sample u_sample (
        .i_clk          (i_clk),
        .i_wide         (wide_r),
        .i_src          (s2_src[gs/SAMPLES]),
        .i_src_alpha_rgb(s2_src_alpha_rgb[gs/SAMPLES]),
        .i_pixel_fs     (pixel_fs[gs/SAMPLES]),
        .i_pixel_fd     (pixel_fd[gs/SAMPLES]),
        .i_sel_src_rgb  (s2_sel_src_rgb),
        .i_sel_dst_rgb  (s2_sel_dst_rgb),
        .i_sel_src_alpha(s2_sel_src_alpha),
        .i_sel_dst_alpha(s2_sel_dst_alpha),
        .i_dst          (s2_dst[gs]),
        .i_eq_src       (s3_src[gs/SAMPLES]),
        .i_blend_en     (ctl_r[3].blend_en),
        .i_eq_rgb       (ctl_r[3].eq_rgb),
        .i_eq_alpha     (ctl_r[3].eq_alpha),
        .i_mask         (ctl_r[3].mask),
        .i_cov          (ctl_r[3].cov[gs]),
        .o_word         (s3_word[gs])
    );
  end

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
  assign o_wr_data      = s3_word;
  assign o_retire_valid = valid_r[LAST];
  assign o_retire_tag   = ctl_r[LAST].tag;

endmodule
