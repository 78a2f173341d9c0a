// ============================================================================
// hy_control_queue.sv : render state staging, frame slots, active table
// ============================================================================

module hy_control_queue
  import hy_pkg::*;
#(
    parameter  int SLOTS         = 4,
    parameter  int RENDER_STATES = STATES,
    localparam int SLOT_W        = $clog2(SLOTS),
    localparam int STATE_ROW_W   = $clog2(RENDER_STATES)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Staging word access
    input  logic                   i_stage_rd,
    input  logic                   i_stage_wr,
    input  logic [STATE_ROW_W-1:0] i_stage_index,
    input  logic [            2:0] i_stage_word,
    input  logic [           31:0] i_stage_wdata,
    input  logic [            3:0] i_stage_strb,
    output logic                   o_stage_done,
    output logic [           31:0] o_stage_rdata,

    // Copy of the staging table into a slot
    input  logic              i_push,
    input  logic [SLOT_W-1:0] i_push_slot,
    output logic              o_push_done,

    // Load of a slot into the active table
    input  logic              i_load,
    input  logic [SLOT_W-1:0] i_load_slot,
    output logic              o_load_done,

    output hy_state_t [RENDER_STATES-1:0] o_state_table
);

  localparam int ROW_W = 8 * 32;
  localparam int SLOT_ROWS = SLOTS * RENDER_STATES;
  localparam int SLOT_ROW_W = $clog2(SLOT_ROWS);

  // The staging RAM keeps a row for every state ID at any RENDER_STATES. A
  // layout block with fewer states then keeps the macro of the full unit
  // instead of an array of flops. Rows past RENDER_STATES are never addressed.
  localparam int STAGE_ROWS = STATES;
  localparam int STAGE_ROW_W = $clog2(STAGE_ROWS);

  // ==========================================================================
  // Render state word decode
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */
  // Reserved bits of the words are kept in the slots but not decoded
  function automatic hy_stencil_face_t face_decode(logic [31:0] ops, logic [31:0] masks);
    hy_stencil_face_t face;
    face.func          = hy_func_e'(ops[2:0]);
    face.op_fail       = hy_sop_e'(ops[5:3]);
    face.op_depth_fail = hy_sop_e'(ops[8:6]);
    face.op_pass       = hy_sop_e'(ops[11:9]);
    face.ref_value     = ops[23:16];
    face.compare_mask  = masks[7:0];
    face.write_mask    = masks[15:8];
    return face;
  endfunction

  function automatic hy_state_t state_decode(logic [ROW_W-1:0] row);
    hy_state_t st;
    logic [31:0] w0;
    logic [31:0] w1;
    w0                     = row[0+:32];
    w1                     = row[32+:32];
    st.depth_test          = w0[0];
    st.depth_func          = hy_func_e'(w0[3:1]);
    st.depth_write         = w0[4];
    st.stencil_en          = w0[5];
    st.cull                = w0[7:6];
    st.shader_writes_depth = w0[8];
    st.shader_may_discard  = w0[9];
    st.color_mask          = w0[15:12];
    st.blend_en            = w1[0];
    st.eq_rgb              = hy_blend_eq_e'(w1[3:1]);
    st.eq_alpha            = hy_blend_eq_e'(w1[6:4]);
    st.src_rgb             = hy_blend_factor_e'(w1[11:8]);
    st.dst_rgb             = hy_blend_factor_e'(w1[15:12]);
    st.src_alpha           = hy_blend_factor_e'(w1[19:16]);
    st.dst_alpha           = hy_blend_factor_e'(w1[23:20]);
    st.front               = face_decode(row[64+:32], row[96+:32]);
    st.back                = face_decode(row[128+:32], row[160+:32]);
    st.const_color[0]      = row[192+:16];
    st.const_color[1]      = row[208+:16];
    st.const_color[2]      = row[224+:16];
    st.const_color[3]      = row[240+:16];
    return st;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Staging table
  // ==========================================================================

  typedef enum logic [1:0] {
    STAGE_IDLE  = 2'd0,
    STAGE_READ  = 2'd1,
    STAGE_WRITE = 2'd2
  } stage_state_e;

  stage_state_e                     stage_state_r;
  logic                             stage_we_pending_r;
  logic         [  STATE_ROW_W-1:0] stage_index_r;
  logic         [              2:0] stage_word_r;
  logic         [             31:0] stage_wdata_r;
  logic         [              3:0] stage_strb_r;
  logic                             stage_done_r;
  logic         [             31:0] stage_rdata_r;
  logic                             stage_en;
  logic                             stage_we;
  logic         [  STATE_ROW_W-1:0] stage_addr;
  logic         [        ROW_W-1:0] stage_wr_row;
  logic         [        ROW_W-1:0] stage_rd_row;
  logic         [        ROW_W-1:0] stage_row;
  logic         [RENDER_STATES-1:0] stage_written_r;
  logic                             stage_rd_written_r;
  logic         [             31:0] stage_old_word;
  logic         [             31:0] stage_new_word;

  // Push copy
  logic                             push_active_r;
  logic         [       SLOT_W-1:0] push_slot_r;
  logic         [    STATE_ROW_W:0] push_row_r;
  logic                             push_wr_r;
  logic         [  STATE_ROW_W-1:0] push_wr_row_r;
  logic                             push_done_r;
  logic                             push_rd;

  assign push_rd        = push_active_r && !push_row_r[STATE_ROW_W];

  // A row never written since reset reads as zero, because the macro
  // cannot be cleared in reset
  assign stage_row      = stage_rd_written_r ? stage_rd_row : '0;
  assign stage_old_word = stage_row[32*stage_word_r+:32];

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      stage_new_word[8*b+:8] = stage_strb_r[b] ? stage_wdata_r[8*b+:8] : stage_old_word[8*b+:8];
    end
    stage_wr_row = stage_row;
    stage_wr_row[32*stage_word_r+:32] = stage_new_word;
  end

  // Word writes are read-modify-write because the macros have no mask
  always_comb begin
    stage_en   = 1'b0;
    stage_we   = 1'b0;
    stage_addr = push_row_r[STATE_ROW_W-1:0];
    if (push_rd) begin
      stage_en = 1'b1;
    end else if (stage_state_r == STAGE_IDLE && (i_stage_rd || i_stage_wr)) begin
      stage_en   = 1'b1;
      stage_addr = i_stage_index;
    end else if (stage_state_r == STAGE_WRITE) begin
      stage_en   = 1'b1;
      stage_we   = 1'b1;
      stage_addr = stage_index_r;
    end
  end

  hy_ram_1rw #(
      .WIDTH(ROW_W),
      .DEPTH(STAGE_ROWS)
  ) u_stage_ram (
      .i_clk    (i_clk),
      .i_en     (stage_en),
      .i_we     (stage_we),
      .i_addr   (STAGE_ROW_W'(stage_addr)),
      .i_wr_data(stage_wr_row),
      .o_rd_data(stage_rd_row)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_written_r    <= '0;
      stage_rd_written_r <= 1'b0;
    end else if (stage_we) begin
      stage_written_r[stage_addr] <= 1'b1;
    end else if (stage_en) begin
      stage_rd_written_r <= stage_written_r[stage_addr];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_state_r <= STAGE_IDLE;
      stage_done_r  <= 1'b0;
    end else begin
      stage_done_r <= 1'b0;
      case (stage_state_r)
        STAGE_IDLE: begin
          if ((i_stage_rd || i_stage_wr) && !push_active_r) begin
            stage_state_r <= STAGE_READ;
          end
        end
        STAGE_READ: begin
          if (stage_we_pending_r) begin
            stage_state_r <= STAGE_WRITE;
          end else begin
            stage_state_r <= STAGE_IDLE;
            stage_done_r  <= 1'b1;
          end
        end
        STAGE_WRITE: begin
          stage_state_r <= STAGE_IDLE;
          stage_done_r  <= 1'b1;
        end
        default: stage_state_r <= STAGE_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_state_r == STAGE_IDLE && (i_stage_rd || i_stage_wr)) begin
      stage_index_r      <= i_stage_index;
      stage_word_r       <= i_stage_word;
      stage_wdata_r      <= i_stage_wdata;
      stage_strb_r       <= i_stage_strb;
      stage_we_pending_r <= i_stage_wr;
    end
    if (stage_state_r == STAGE_READ) begin
      stage_rdata_r <= stage_old_word;
    end
  end

  assign o_stage_done  = stage_done_r;
  assign o_stage_rdata = stage_rdata_r;

  // ==========================================================================
  // Frame slots
  // ==========================================================================

  // Pushes own the slot RAM while they copy and a load waits, so a push
  // never takes more than the staging rows plus a few clocks.
  logic                   slot_en;
  logic                   slot_we;
  logic [ SLOT_ROW_W-1:0] slot_addr;
  logic [      ROW_W-1:0] slot_rd_row;

  logic                   load_active_r;
  logic [     SLOT_W-1:0] load_slot_r;
  logic [  STATE_ROW_W:0] load_row_r;
  logic                   load_rd;
  logic                   load_data_r;
  logic [STATE_ROW_W-1:0] load_data_row_r;
  logic                   load_done_r;

  assign load_rd = load_active_r && !load_row_r[STATE_ROW_W] && !push_wr_r;

  always_comb begin
    slot_en   = 1'b0;
    slot_we   = 1'b0;
    slot_addr = {load_slot_r, load_row_r[STATE_ROW_W-1:0]};
    if (push_wr_r) begin
      slot_en   = 1'b1;
      slot_we   = 1'b1;
      slot_addr = {push_slot_r, push_wr_row_r};
    end else if (load_rd) begin
      slot_en = 1'b1;
    end
  end

  hy_ram_1rw #(
      .WIDTH(ROW_W),
      .DEPTH(SLOT_ROWS)
  ) u_slot_ram (
      .i_clk    (i_clk),
      .i_en     (slot_en),
      .i_we     (slot_we),
      .i_addr   (slot_addr),
      .i_wr_data(stage_row),
      .o_rd_data(slot_rd_row)
  );

  // Push copy, one row per clock
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_active_r <= 1'b0;
      push_row_r    <= '0;
      push_wr_r     <= 1'b0;
      push_done_r   <= 1'b0;
    end else begin
      push_wr_r   <= push_rd;
      push_done_r <= 1'b0;
      if (i_push && !push_active_r) begin
        push_active_r <= 1'b1;
        push_row_r    <= '0;
      end else if (push_rd) begin
        push_row_r <= push_row_r + 1'b1;
      end else if (push_active_r && !push_wr_r) begin
        push_active_r <= 1'b0;
        push_done_r   <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push && !push_active_r) begin
      push_slot_r <= i_push_slot;
    end
    push_wr_row_r <= push_row_r[STATE_ROW_W-1:0];
  end

  assign o_push_done = push_done_r;

  // Load into the active table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_active_r <= 1'b0;
      load_row_r    <= '0;
      load_data_r   <= 1'b0;
      load_done_r   <= 1'b0;
    end else begin
      load_data_r <= load_rd;
      load_done_r <= 1'b0;
      if (i_load && !load_active_r) begin
        load_active_r <= 1'b1;
        load_row_r    <= '0;
      end else if (load_rd) begin
        load_row_r <= load_row_r + 1'b1;
      end else if (load_active_r && load_row_r[STATE_ROW_W] && !load_data_r) begin
        load_active_r <= 1'b0;
        load_done_r   <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load && !load_active_r) begin
      load_slot_r <= i_load_slot;
    end
    load_data_row_r <= load_row_r[STATE_ROW_W-1:0];
  end

  assign o_load_done = load_done_r;

  // ==========================================================================
  // Active table
  // ==========================================================================

  hy_state_t [RENDER_STATES-1:0] table_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < RENDER_STATES; s++) begin
        table_r[s] <= '0;
      end
    end else if (load_data_r) begin
      table_r[load_data_row_r] <= state_decode(slot_rd_row);
    end
  end

  assign o_state_table = table_r;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Row counters end on their top bit, and state IDs index the table
  if (RENDER_STATES != (1 << STATE_ROW_W) || RENDER_STATES > STATES) begin : g_size_check
    $error("render states must be a power of two and at most the state ID range");
  end

  property p_push_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_push |-> !push_active_r;
  endproperty
  assert property (p_push_idle);

  property p_load_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_load |-> !load_active_r;
  endproperty
  assert property (p_load_idle);

  property p_stage_during_push;
    @(posedge i_clk) disable iff (!i_rst_n) (i_stage_rd || i_stage_wr) |-> !push_active_r;
  endproperty
  assert property (p_stage_during_push);

  property p_stage_request_idle;
    @(posedge i_clk) disable iff (!i_rst_n)
      (i_stage_rd || i_stage_wr) |-> (stage_state_r == STAGE_IDLE) && !(i_stage_rd && i_stage_wr);
  endproperty
  assert property (p_stage_request_idle);

  property p_push_slot_not_loading;
    @(posedge i_clk) disable iff (!i_rst_n)
      (push_active_r && load_active_r) |-> (push_slot_r != load_slot_r);
  endproperty
  assert property (p_push_slot_not_loading);
`endif

endmodule
