// ============================================================================
// hy_control_stage.sv : descriptor staging registers and their check
// ============================================================================

module hy_control_stage
  import hy_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic        i_wr,
    input  logic [ 4:0] i_index,
    input  logic [31:0] i_wdata,
    input  logic [31:0] i_strb_mask,
    output logic [31:0] o_rdata,

    output hy_desc_t o_desc,
    output logic     o_desc_ok
);

  // Descriptor staging registers, by word index from 0x040
  localparam int STAGE_REGS = 18;

  localparam int REG_RT_SIZE = 0;
  localparam int REG_FORMAT = 1;
  localparam int REG_COLOR_LO = 2;
  localparam int REG_COLOR_HI = 3;
  localparam int REG_COLOR_STRIDE = 4;
  localparam int REG_DS_LO = 5;
  localparam int REG_DS_HI = 6;
  localparam int REG_SPILL_LO = 7;
  localparam int REG_SPILL_HI = 8;
  localparam int REG_HEAP_LO = 9;
  localparam int REG_HEAP_HI = 10;
  localparam int REG_HEAP_SIZE = 11;
  localparam int REG_TILE_HDR_LO = 12;
  localparam int REG_TILE_HDR_HI = 13;
  localparam int REG_GROUP_HDR_LO = 14;
  localparam int REG_GROUP_HDR_HI = 15;
  localparam int REG_CLEAR_COLOR = 16;
  localparam int REG_CLEAR_DS = 17;

  localparam logic [31:0] STAGE_MASK[STAGE_REGS] = '{
      32'h3FFF_3FFF,
      32'h0000_0003,
      32'hFFFF_FFFF,
      32'h0000_00FF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_00FF,
      32'hFFFF_FFFF,
      32'h0000_00FF,
      32'hFFFF_FFFF,
      32'h0000_00FF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_00FF,
      32'hFFFF_FFFF,
      32'h0000_00FF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF
  };

  logic     [STAGE_REGS-1:0][31:0] stage_r;
  logic                            desc_ok_r;
  hy_desc_t                        desc;
  logic     [STAGE_REGS-1:0][31:0] write_mask;

  // ==========================================================================
  // Registers
  // ==========================================================================

  // Masks are applied per register, so that the bits outside a mask are
  // constant zero and synthesis removes their flops
  always_comb begin
    for (int k = 0; k < STAGE_REGS; k++) begin
      write_mask[k] = i_strb_mask & STAGE_MASK[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else if (i_wr) begin
      for (int k = 0; k < STAGE_REGS; k++) begin
        if (i_index == 5'(k)) begin
          stage_r[k] <= (stage_r[k] & ~write_mask[k]) | (i_wdata & write_mask[k]);
        end
      end
    end
  end

  assign o_rdata = stage_r[i_index];

  // ==========================================================================
  // Descriptor and its check
  // ==========================================================================

  function automatic logic [AXI_AW-1:0] stage_addr(logic [31:0] lo, logic [AXI_AW-33:0] hi);
    return {hi, lo};
  endfunction

  always_comb begin
    desc.width = stage_r[REG_RT_SIZE][RT_DIM_W-1:0];
    desc.height = stage_r[REG_RT_SIZE][16+:RT_DIM_W];
    desc.fmt_rgb10a2 = stage_r[REG_FORMAT][0];
    desc.store_ds = stage_r[REG_FORMAT][1];
    desc.color_base = stage_addr(stage_r[REG_COLOR_LO], stage_r[REG_COLOR_HI][AXI_AW-33:0]);
    desc.color_stride = stage_r[REG_COLOR_STRIDE];
    desc.ds_base = stage_addr(stage_r[REG_DS_LO], stage_r[REG_DS_HI][AXI_AW-33:0]);
    desc.spill_base = stage_addr(stage_r[REG_SPILL_LO], stage_r[REG_SPILL_HI][AXI_AW-33:0]);
    desc.heap_base = stage_addr(stage_r[REG_HEAP_LO], stage_r[REG_HEAP_HI][AXI_AW-33:0]);
    desc.heap_size = stage_r[REG_HEAP_SIZE];
    desc.tile_hdr_base =
        stage_addr(stage_r[REG_TILE_HDR_LO], stage_r[REG_TILE_HDR_HI][AXI_AW-33:0]);
    desc.group_hdr_base =
        stage_addr(stage_r[REG_GROUP_HDR_LO], stage_r[REG_GROUP_HDR_HI][AXI_AW-33:0]);
    desc.clear_color = stage_r[REG_CLEAR_COLOR];
    desc.clear_depth = stage_r[REG_CLEAR_DS][DEPTH_W-1:0];
    desc.clear_stencil = stage_r[REG_CLEAR_DS][DEPTH_W+:STENCIL_W];
  end

  // Registered one clock after the staging write, which the APB setup
  // phase of the next access always covers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_ok_r <= 1'b0;
    end else begin
      desc_ok_r <= (desc.width != '0)
                && ({18'd0, desc.width} <= 32'(MAX_RT_PX))
                && (desc.height != '0)
                && ({18'd0, desc.height} <= 32'(MAX_RT_PX))
                && (desc.color_base[5:0] == '0)
                && (desc.ds_base[5:0] == '0)
                && (desc.spill_base[5:0] == '0)
                && (desc.heap_base[5:0] == '0)
                && (desc.tile_hdr_base[5:0] == '0)
                && (desc.group_hdr_base[5:0] == '0)
                && (desc.color_stride[5:0] == '0)
                && (desc.color_stride >= {16'd0, desc.width, 2'b00})
                && (desc.heap_size[5:0] == '0)
                && (desc.heap_size >= 32'(HEAP_MIN_BYTES));
    end
  end

  assign o_desc    = desc;
  assign o_desc_ok = desc_ok_r;

`ifndef SYNTHESIS
  // ==========================================================================
  // Assertions
  // ==========================================================================

  property p_index_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_wr |-> 32'(i_index) < STAGE_REGS;
  endproperty
  assert property (p_index_range);
`endif

endmodule
