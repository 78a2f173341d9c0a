// ============================================================================
// tb_binner_top.sv : binner with flat testbench ports
// ============================================================================

module tb_binner_top
  import hy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic         i_tvalid,
    output logic         o_tready,
    input  logic [255:0] i_tdata,
    input  logic         i_tuser,
    input  logic         i_tlast,

    input  logic [RT_DIM_W-1:0]   i_width,
    input  logic [RT_DIM_W-1:0]   i_height,
    input  logic [2*STATES-1:0]   i_cull,
    input  logic                  i_frame_start,
    input  logic                  i_bin_en,
    output logic                  o_bin_done,

    output logic                    o_bin_valid,
    input  logic                    i_bin_ready,
    output logic                    o_rec_valid,
    output logic [31:0]             o_rec_seq,
    output logic [1:0]              o_ent_valid,
    output logic [1:0]              o_ent_group,
    output logic [2*TILE_IDX_W-1:0] o_ent_index,
    output logic                    o_tri_last
);

  // ==========================================================================
  // Frame setup
  // ==========================================================================

  hy_desc_t        desc;
  hy_state_table_t state_table;

  always_comb begin
    desc        = '0;
    desc.width  = i_width;
    desc.height = i_height;
    for (int s = 0; s < STATES; s++) begin
      state_table[s]            = '0;
      state_table[s].cull       = i_cull[2*s+:2];
      state_table[s].color_mask = 4'hF;
    end
  end

  // ==========================================================================
  // Binner
  // ==========================================================================

  hy_bin_t bin;

  // Counter events are checked at the top level
  /* verilator lint_off UNUSEDSIGNAL */
  hy_bin_events_t events;
  /* verilator lint_on UNUSEDSIGNAL */

  hy_binner u_binner (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_tvalid      (i_tvalid),
    .o_tready      (o_tready),
    .i_tdata       (i_tdata),
    .i_tuser       (i_tuser),
    .i_tlast       (i_tlast),
    .i_desc        (desc),
    .i_state_table (state_table),
    .i_frame_start (i_frame_start),
    .i_bin_en      (i_bin_en),
    .i_resume      (1'b0),
    .o_bin_done    (o_bin_done),
    .o_bin_valid   (o_bin_valid),
    .i_bin_ready   (i_bin_ready),
    .o_bin         (bin),
    .o_events      (events)
  );

  assign o_rec_valid = bin.rec_valid;
  assign o_rec_seq   = bin.rec.seq;
  assign o_ent_valid = bin.ent_valid;
  assign o_ent_group = bin.ent_group;
  assign o_ent_index = bin.ent_index;
  assign o_tri_last  = bin.tri_last;

endmodule
