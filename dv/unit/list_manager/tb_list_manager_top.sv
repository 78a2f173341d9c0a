// ============================================================================
// tb_list_manager_top.sv : list manager with flat testbench ports
// ============================================================================

module tb_list_manager_top
  import hy_pkg::*;
#(
    parameter int SETS = 2,
    parameter int WAYS = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [AXI_AW-1:0] i_heap_base,
    input logic [      31:0] i_heap_size,
    input logic [AXI_AW-1:0] i_tile_hdr_base,
    input logic [AXI_AW-1:0] i_group_hdr_base,
    input logic              i_frame_start,

    input  logic         i_bin_valid,
    output logic         o_bin_ready,
    input  logic         i_rec_valid,
    input  logic [255:0] i_rec,
    input  logic [  1:0] i_ent_valid,
    input  logic [  1:0] i_ent_group,
    input  logic [ 31:0] i_ent_index,
    input  logic         i_tri_last,

    input  logic i_pass_reset,
    output logic o_pass_reset_done,
    input  logic i_flush_req,
    output logic o_flush_done,
    output logic o_exhausted,

    input  logic        i_map_rd,
    input  logic        i_map_group,
    input  logic [ 9:0] i_map_addr,
    output logic [63:0] o_map_data,

    output logic                 o_ar_valid,
    input  logic                 i_ar_ready,
    output logic [   AXI_AW-1:0] o_ar_addr,
    output logic [          7:0] o_ar_len,
    input  logic                 i_r_valid,
    input  logic [   AXI_DW-1:0] i_r_data,
    input  logic [          1:0] i_r_resp,
    input  logic                 i_r_last,
    output logic                 o_aw_valid,
    input  logic                 i_aw_ready,
    output logic [   AXI_AW-1:0] o_aw_addr,
    output logic [          7:0] o_aw_len,
    output logic                 o_w_valid,
    input  logic                 i_w_ready,
    output logic [   AXI_DW-1:0] o_w_data,
    output logic [AXI_STRBW-1:0] o_w_strb,
    output logic                 o_w_last,
    input  logic                 i_b_valid,
    input  logic [          1:0] i_b_resp,
    output logic                 o_axi_err
);

  hy_desc_t  desc;
  hy_bin_t   bin;
  hy_axi_a_t ar;
  hy_axi_a_t aw;
  hy_axi_w_t w;
  hy_axi_r_t r;

  always_comb begin
    desc                = '0;
    desc.heap_base      = i_heap_base;
    desc.heap_size      = i_heap_size;
    desc.tile_hdr_base  = i_tile_hdr_base;
    desc.group_hdr_base = i_group_hdr_base;
    desc.width          = 14'd1;
    desc.height         = 14'd1;

    bin.rec_valid       = i_rec_valid;
    bin.rec             = i_rec;
    bin.ent_valid       = i_ent_valid;
    bin.ent_group       = i_ent_group;
    bin.ent_index       = i_ent_index;
    bin.tri_last        = i_tri_last;

    r.data              = i_r_data;
    r.resp              = i_r_resp;
    r.last              = i_r_last;
  end

  hy_list_manager #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_list_manager (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_desc           (desc),
      .i_frame_start    (i_frame_start),
      .i_bin_valid      (i_bin_valid),
      .o_bin_ready      (o_bin_ready),
      .i_bin            (bin),
      .i_pass_reset     (i_pass_reset),
      .o_pass_reset_done(o_pass_reset_done),
      .i_flush_req      (i_flush_req),
      .o_flush_done     (o_flush_done),
      .o_exhausted      (o_exhausted),
      .i_map_rd         (i_map_rd),
      .i_map_group      (i_map_group),
      .i_map_addr       (i_map_addr),
      .o_map_data       (o_map_data),
      .o_ar_valid       (o_ar_valid),
      .i_ar_ready       (i_ar_ready),
      .o_ar             (ar),
      .i_r_valid        (i_r_valid),
      .i_r              (r),
      .o_aw_valid       (o_aw_valid),
      .i_aw_ready       (i_aw_ready),
      .o_aw             (aw),
      .o_w_valid        (o_w_valid),
      .i_w_ready        (i_w_ready),
      .o_w              (w),
      .i_b_valid        (i_b_valid),
      .i_b              (i_b_resp),
      .o_axi_err        (o_axi_err)
  );

  assign o_ar_addr = ar.addr;
  assign o_ar_len  = ar.len;
  assign o_aw_addr = aw.addr;
  assign o_aw_len  = aw.len;
  assign o_w_data  = w.data;
  assign o_w_strb  = w.strb;
  assign o_w_last  = w.last;

endmodule
