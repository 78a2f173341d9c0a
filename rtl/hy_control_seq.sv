// ============================================================================
// hy_control_seq.sv : frame and pass sequencing
// ============================================================================

module hy_control_seq
  import hy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_frame_queued,
    input  logic i_load_done,
    output logic o_load_start,
    output logic o_frame_done,

    output hy_phase_e o_phase,
    output logic      o_partial,
    output logic      o_final,
    output logic      o_frame_start,

    output logic o_bin_en,
    input  logic i_bin_done,
    output logic o_bin_resume,
    input  logic i_lm_exhausted,
    output logic o_flush_req,
    input  logic i_flush_done,
    output logic o_pass_reset,
    input  logic i_pass_reset_done,
    output logic o_pass_start,
    input  logic i_pass_done
);

  hy_phase_e phase_r;
  logic      partial_r;
  logic      final_r;
  logic      resume_r;
  logic      frame_start_r;
  logic      pass_reset_r;
  logic      bin_resume_r;
  logic      flush_req_r;
  logic      pass_start_r;

  assign o_load_start = (phase_r == PHASE_IDLE) && i_frame_queued;
  assign o_frame_done = (phase_r == PHASE_RENDER) && i_pass_done && final_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r       <= PHASE_IDLE;
      partial_r     <= 1'b0;
      final_r       <= 1'b0;
      resume_r      <= 1'b0;
      frame_start_r <= 1'b0;
      pass_reset_r  <= 1'b0;
      bin_resume_r  <= 1'b0;
      flush_req_r   <= 1'b0;
      pass_start_r  <= 1'b0;
    end else begin
      frame_start_r <= 1'b0;
      pass_reset_r  <= 1'b0;
      bin_resume_r  <= 1'b0;
      flush_req_r   <= 1'b0;
      pass_start_r  <= 1'b0;
      case (phase_r)
        PHASE_IDLE: begin
          if (o_load_start) begin
            phase_r   <= PHASE_LOAD;
            partial_r <= 1'b0;
            resume_r  <= 1'b0;
          end
        end
        PHASE_LOAD: begin
          if (i_load_done) begin
            phase_r       <= PHASE_RESET;
            frame_start_r <= 1'b1;
            pass_reset_r  <= 1'b1;
          end
        end
        PHASE_RESET: begin
          if (i_pass_reset_done) begin
            phase_r      <= PHASE_BIN;
            bin_resume_r <= resume_r;
            resume_r     <= 1'b0;
          end
        end
        PHASE_BIN: begin
          if (i_lm_exhausted || i_bin_done) begin
            phase_r     <= PHASE_FLUSH;
            flush_req_r <= 1'b1;
            final_r     <= !i_lm_exhausted;
          end
        end
        PHASE_FLUSH: begin
          if (i_flush_done) begin
            phase_r      <= PHASE_RENDER;
            pass_start_r <= 1'b1;
            if (!final_r) begin
              partial_r <= 1'b1;
            end
          end
        end
        PHASE_RENDER: begin
          if (i_pass_done) begin
            if (final_r) begin
              phase_r <= PHASE_IDLE;
            end else begin
              phase_r      <= PHASE_RESET;
              pass_reset_r <= 1'b1;
              resume_r     <= 1'b1;
            end
          end
        end
        default: phase_r <= PHASE_IDLE;
      endcase
    end
  end

  assign o_phase       = phase_r;
  assign o_partial     = partial_r;
  assign o_final       = final_r;
  assign o_frame_start = frame_start_r;
  assign o_pass_reset  = pass_reset_r;
  assign o_bin_resume  = bin_resume_r;
  assign o_bin_en      = (phase_r == PHASE_BIN);
  assign o_flush_req   = flush_req_r;
  assign o_pass_start  = pass_start_r;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  property p_pass_done_in_render;
    @(posedge i_clk) disable iff (!i_rst_n) i_pass_done |-> (phase_r == PHASE_RENDER);
  endproperty
  assert property (p_pass_done_in_render);

  property p_flush_done_in_flush;
    @(posedge i_clk) disable iff (!i_rst_n) i_flush_done |-> (phase_r == PHASE_FLUSH);
  endproperty
  assert property (p_flush_done_in_flush);

  property p_reset_done_in_reset;
    @(posedge i_clk) disable iff (!i_rst_n) i_pass_reset_done |-> (phase_r == PHASE_RESET);
  endproperty
  assert property (p_reset_done_in_reset);

  // Every request is one clock and answered before the next one
  logic [3:0] requests;

  assign requests = {bin_resume_r, flush_req_r, pass_start_r, pass_reset_r};

  property p_strobes_one_hot;
    @(posedge i_clk) disable iff (!i_rst_n) (requests & (requests - 1'b1)) == '0;
  endproperty
  assert property (p_strobes_one_hot);

  property p_frame_start_resets;
    @(posedge i_clk) disable iff (!i_rst_n) frame_start_r |-> pass_reset_r;
  endproperty
  assert property (p_frame_start_resets);

  property p_partial_not_final;
    @(posedge i_clk) disable iff (!i_rst_n) (phase_r == PHASE_RENDER) && !final_r |-> partial_r;
  endproperty
  assert property (p_partial_not_final);
`endif

endmodule
