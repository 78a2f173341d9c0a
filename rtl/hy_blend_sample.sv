// ============================================================================
// hy_blend_sample.sv : per-sample blend arithmetic
// ============================================================================

// Channels are carried 10 bits wide. RGBA8 uses the low 8 bits of every
// channel and RGB10A2 the low 2 bits of alpha.
module hy_blend_sample
  import hy_pkg::*;
(
    input logic i_clk,
    input logic i_wide,

    // Cycle 2
    input logic             [ 3:0][9:0] i_src,
    input logic             [ 9:0]      i_src_alpha_rgb,
    input logic             [ 3:0][9:0] i_const,
    input logic             [ 9:0]      i_const_alpha_rgb,
    input logic             [31:0]      i_dst,
    input hy_blend_factor_e             i_src_rgb,
    input hy_blend_factor_e             i_dst_rgb,
    input hy_blend_factor_e             i_src_alpha,
    input hy_blend_factor_e             i_dst_alpha,

    // Cycle 5
    input logic               i_blend_en,
    input hy_blend_eq_e       i_eq_rgb,
    input hy_blend_eq_e       i_eq_alpha,
    input logic         [3:0] i_mask,
    input logic               i_cov,

    // Cycle 6
    output logic [31:0] o_word
);

  localparam int CH_W = 10;
  localparam int PROD_W = 2 * CH_W + 1;

  typedef logic [CH_W-1:0] chan_t;
  typedef logic [PROD_W-1:0] prod_t;

  // ==========================================================================
  // Format helpers
  // ==========================================================================

  function automatic chan_t chan_max(logic wide, logic alpha);
    if (wide) begin
      return alpha ? chan_t'(3) : chan_t'(1023);
    end
    return chan_t'(255);
  endfunction

  function automatic logic [3:0] chan_bits(logic wide, logic alpha);
    if (wide) begin
      return alpha ? 4'd2 : 4'd10;
    end
    return 4'd8;
  endfunction

  function automatic logic [3:0][CH_W-1:0] unpack(logic wide, logic [31:0] word);
    logic [3:0][CH_W-1:0] chan;
    if (wide) begin
      chan[0] = word[9:0];
      chan[1] = word[19:10];
      chan[2] = word[29:20];
      chan[3] = {8'd0, word[31:30]};
    end else begin
      chan[0] = {2'd0, word[7:0]};
      chan[1] = {2'd0, word[15:8]};
      chan[2] = {2'd0, word[23:16]};
      chan[3] = {2'd0, word[31:24]};
    end
    return chan;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] pack(logic wide, logic [3:0][CH_W-1:0] chan);
    if (wide) begin
      return {chan[3][1:0], chan[2], chan[1], chan[0]};
    end
    return {chan[3][7:0], chan[2][7:0], chan[1][7:0], chan[0][7:0]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Factor selection
  // ==========================================================================

  function automatic chan_t factor_rgb(hy_blend_factor_e code, chan_t max, chan_t s, chan_t d,
                                       chan_t c, chan_t as, chan_t ad, chan_t ac);
    chan_t sat;
    sat = (as < max - ad) ? as : max - ad;
    case (code)
      BF_ZERO:                  return '0;
      BF_ONE:                   return max;
      BF_SRC_COLOR:             return s;
      BF_ONE_MINUS_SRC_COLOR:   return max - s;
      BF_DST_COLOR:             return d;
      BF_ONE_MINUS_DST_COLOR:   return max - d;
      BF_SRC_ALPHA:             return as;
      BF_ONE_MINUS_SRC_ALPHA:   return max - as;
      BF_DST_ALPHA:             return ad;
      BF_ONE_MINUS_DST_ALPHA:   return max - ad;
      BF_CONST_COLOR:           return c;
      BF_ONE_MINUS_CONST_COLOR: return max - c;
      BF_CONST_ALPHA:           return ac;
      BF_ONE_MINUS_CONST_ALPHA: return max - ac;
      BF_SRC_ALPHA_SATURATE:    return sat;
      default:                  return '0;
    endcase
  endfunction

  function automatic chan_t factor_alpha(hy_blend_factor_e code, chan_t max, chan_t as, chan_t ad,
                                         chan_t ac);
    case (code)
      BF_ZERO:                  return '0;
      BF_ONE:                   return max;
      BF_SRC_COLOR:             return as;
      BF_ONE_MINUS_SRC_COLOR:   return max - as;
      BF_DST_COLOR:             return ad;
      BF_ONE_MINUS_DST_COLOR:   return max - ad;
      BF_SRC_ALPHA:             return as;
      BF_ONE_MINUS_SRC_ALPHA:   return max - as;
      BF_DST_ALPHA:             return ad;
      BF_ONE_MINUS_DST_ALPHA:   return max - ad;
      BF_CONST_COLOR:           return ac;
      BF_ONE_MINUS_CONST_COLOR: return max - ac;
      BF_CONST_ALPHA:           return ac;
      BF_ONE_MINUS_CONST_ALPHA: return max - ac;
      BF_SRC_ALPHA_SATURATE:    return max;
      default:                  return '0;
    endcase
  endfunction

  // ==========================================================================
  // Cycle 2: unpack and select factors
  // ==========================================================================

  logic  [3:0][CH_W-1:0] dst_chan;
  chan_t                 dst_alpha_rgb;
  chan_t                 max_rgb;
  chan_t                 max_alpha;

  assign dst_chan      = unpack(i_wide, i_dst);
  assign dst_alpha_rgb = i_wide ? {5{i_dst[31:30]}} : dst_chan[3];
  assign max_rgb       = chan_max(i_wide, 1'b0);
  assign max_alpha     = chan_max(i_wide, 1'b1);

  logic [3:0][CH_W-1:0] s3_src;
  logic [3:0][CH_W-1:0] s3_dst;
  logic [3:0][CH_W-1:0] s3_fs;
  logic [3:0][CH_W-1:0] s3_fd;

  always_ff @(posedge i_clk) begin
    s3_src <= i_src;
    s3_dst <= dst_chan;
    for (int c = 0; c < 3; c++) begin
      s3_fs[c] <= factor_rgb(
          i_src_rgb,
          max_rgb,
          i_src[c],
          dst_chan[c],
          i_const[c],
          i_src_alpha_rgb,
          dst_alpha_rgb,
          i_const_alpha_rgb
      );
      s3_fd[c] <= factor_rgb(
          i_dst_rgb,
          max_rgb,
          i_src[c],
          dst_chan[c],
          i_const[c],
          i_src_alpha_rgb,
          dst_alpha_rgb,
          i_const_alpha_rgb
      );
    end
    s3_fs[3] <= factor_alpha(i_src_alpha, max_alpha, i_src[3], dst_chan[3], i_const[3]);
    s3_fd[3] <= factor_alpha(i_dst_alpha, max_alpha, i_src[3], dst_chan[3], i_const[3]);
  end

  // ==========================================================================
  // Cycle 3: products with the rounding term
  // ==========================================================================

  logic [3:0][PROD_W-1:0] s4_ts;
  logic [3:0][PROD_W-1:0] s4_td;
  logic [3:0][  CH_W-1:0] s4_src;
  logic [3:0][  CH_W-1:0] s4_dst;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 4; c++) begin
      s4_ts[c] <= prod_t'(s3_src[c]) * prod_t'(s3_fs[c]) + (prod_t'(1) << (chan_bits(
          i_wide, c == 3
      ) - 1));
      s4_td[c] <= prod_t'(s3_dst[c]) * prod_t'(s3_fd[c]) + (prod_t'(1) << (chan_bits(
          i_wide, c == 3
      ) - 1));
    end
    s4_src <= s3_src;
    s4_dst <= s3_dst;
  end

  // ==========================================================================
  // Cycle 4: fold and scale back to the channel width
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic chan_t scale(prod_t t, logic [3:0] n);
    prod_t sum;
    sum = t + (t >> n);
    return chan_t'(sum >> n);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [3:0][CH_W-1:0] s5_ps;
  logic [3:0][CH_W-1:0] s5_pd;
  logic [3:0][CH_W-1:0] s5_src;
  logic [3:0][CH_W-1:0] s5_dst;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < 4; c++) begin
      s5_ps[c] <= scale(s4_ts[c], chan_bits(i_wide, c == 3));
      s5_pd[c] <= scale(s4_td[c], chan_bits(i_wide, c == 3));
    end
    s5_src <= s4_src;
    s5_dst <= s4_dst;
  end

  // ==========================================================================
  // Cycle 5: equation, clamp, write mask and coverage
  // ==========================================================================

  function automatic chan_t equation(hy_blend_eq_e eq, chan_t max, chan_t s, chan_t d, chan_t ps,
                                     chan_t pd);
    logic [CH_W:0] sum;
    sum = {1'b0, ps} + {1'b0, pd};
    case (eq)
      EQ_SUB:     return (ps > pd) ? ps - pd : '0;
      EQ_REV_SUB: return (pd > ps) ? pd - ps : '0;
      EQ_MIN:     return (s < d) ? s : d;
      EQ_MAX:     return (s > d) ? s : d;
      default:    return (sum > {1'b0, max}) ? max : sum[CH_W-1:0];
    endcase
  endfunction

  logic [3:0][CH_W-1:0] result;

  always_comb begin
    for (int c = 0; c < 4; c++) begin
      if (!i_mask[c]) begin
        result[c] = s5_dst[c];
      end else if (!i_blend_en) begin
        result[c] = s5_src[c];
      end else if (c == 3) begin
        result[c] =
            equation(i_eq_alpha, chan_max(i_wide, 1'b1), s5_src[c], s5_dst[c], s5_ps[c], s5_pd[c]);
      end else begin
        result[c] =
            equation(i_eq_rgb, chan_max(i_wide, 1'b0), s5_src[c], s5_dst[c], s5_ps[c], s5_pd[c]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    o_word <= i_cov ? pack(i_wide, result) : pack(i_wide, s5_dst);
  end

endmodule
