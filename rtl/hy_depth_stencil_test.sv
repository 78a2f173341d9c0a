// ============================================================================
// hy_depth_stencil_test.sv : stencil and depth test of one quad
// ============================================================================

module hy_depth_stencil_test
  import hy_pkg::*;
  import hy_depth_stencil_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // The depth source is chosen before the test
    input  hy_ds_ctl_t  i_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  hy_cov_t     i_cov,
    input  hy_qdepth_t  i_z,
    input  hy_tm_data_t i_word,
    output hy_tm_data_t o_word,
    output hy_cov_t     o_pass
);

  // ==========================================================================
  // Compare and stencil operations
  // ==========================================================================

  function automatic logic func_pass(hy_func_e func, logic [DEPTH_W-1:0] lhs,
                                     logic [DEPTH_W-1:0] rhs);
    logic less;
    logic equal;
    less  = lhs < rhs;
    equal = lhs == rhs;
    case (func)
      FUNC_NEVER:    return 1'b0;
      FUNC_LESS:     return less;
      FUNC_EQUAL:    return equal;
      FUNC_LEQUAL:   return less || equal;
      FUNC_GREATER:  return !less && !equal;
      FUNC_NOTEQUAL: return !equal;
      FUNC_GEQUAL:   return !less;
      default:       return 1'b1;
    endcase
  endfunction

  function automatic logic [STENCIL_W-1:0] stencil_op(hy_sop_e op, logic [STENCIL_W-1:0] value,
                                                      logic [STENCIL_W-1:0] ref_value);
    case (op)
      SOP_KEEP:      return value;
      SOP_ZERO:      return '0;
      SOP_REPLACE:   return ref_value;
      SOP_INCR:      return (value == '1) ? value : value + 1'b1;
      SOP_DECR:      return (value == '0) ? value : value - 1'b1;
      SOP_INVERT:    return ~value;
      SOP_INCR_WRAP: return value + 1'b1;
      default:       return value - 1'b1;
    endcase
  endfunction

  // ==========================================================================
  // Per-sample test
  // ==========================================================================

  logic                 z_write;
  logic [STENCIL_W-1:0] ref_masked;

  assign z_write    = i_ctl.depth_test && i_ctl.depth_write;
  assign ref_masked = i_ctl.face.ref_value & i_ctl.face.compare_mask;

  always_comb begin
    for (int k = 0; k < QUAD_SAMPLES; k++) begin
      logic    [  DEPTH_W-1:0] stored_z;
      logic    [STENCIL_W-1:0] stored_s;
      logic    [STENCIL_W-1:0] op_s;
      logic    [STENCIL_W-1:0] new_s;
      logic    [  DEPTH_W-1:0] new_z;
      logic                    s_pass;
      logic                    d_pass;
      hy_sop_e                 op;

      stored_z = i_word[k][DEPTH_W-1:0];
      stored_s = i_word[k][31:DEPTH_W];

      s_pass = !i_ctl.stencil_en || func_pass(i_ctl.face.func, DEPTH_W'(ref_masked),
                                              DEPTH_W'(stored_s & i_ctl.face.compare_mask));
      d_pass = !i_ctl.depth_test || func_pass(i_ctl.depth_func, i_z[k], stored_z);

      if (!s_pass) begin
        op = i_ctl.face.op_fail;
      end else if (!d_pass) begin
        op = i_ctl.face.op_depth_fail;
      end else begin
        op = i_ctl.face.op_pass;
      end
      op_s = stencil_op(op, stored_s, i_ctl.face.ref_value);

      new_s = i_ctl.stencil_en
          ? ((stored_s & ~i_ctl.face.write_mask) | (op_s & i_ctl.face.write_mask)) : stored_s;
      new_z = (s_pass && d_pass && z_write) ? i_z[k] : stored_z;

      if (i_cov[k]) begin
        o_word[k] = {new_s, new_z};
        o_pass[k] = s_pass && d_pass;
      end else begin
        o_word[k] = i_word[k];
        o_pass[k] = 1'b0;
      end
    end
  end

endmodule
