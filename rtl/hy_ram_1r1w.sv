// ============================================================================
// hy_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

// Read data appears one clock after the read address. A read of the word
// being written in the same clock returns the old contents.
module hy_ram_1r1w #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data
);

  // --------------------------------------------------------------------------
  // Macro choice
  // --------------------------------------------------------------------------

  // Arrays up to FLOP_BITS stay in flops. Larger ones are tiled from the
  // fakeregfile macro with the smallest cost, counted as in hy_ram_1rw.
  localparam int FLOP_BITS = 4096;
  localparam longint HALO_NM = 2000;
  localparam longint OVERHEAD_NM2 = 100_000_000;
  localparam int MACROS = 3;

  localparam int MACRO_WORDS[MACROS] = '{128, 64, 32};
  localparam int MACRO_BITS[MACROS] = '{64, 64, 46};
  localparam longint MACRO_X_NM[MACROS] = '{8360, 8360, 6080};
  localparam longint MACRO_Y_NM[MACROS] = '{33600, 28000, 16800};

  function automatic int ceil_div(int num, int den);
    return (num + den - 1) / den;
  endfunction

  function automatic int pick_macro();
    longint best_cost;
    int     best;
    best      = 0;
    best_cost = -1;
    for (int m = 0; m < MACROS; m++) begin
      longint tiles;
      longint cost;
      tiles = longint'(ceil_div(WIDTH, MACRO_BITS[m])) * longint'(ceil_div(DEPTH, MACRO_WORDS[m]));
      cost = tiles * ((MACRO_X_NM[m] + 2 * HALO_NM) * (MACRO_Y_NM[m] + 2 * HALO_NM) + OVERHEAD_NM2);
      if (best_cost < 0 || cost < best_cost) begin
        best      = m;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam bit USE_MACRO = (WIDTH * DEPTH > FLOP_BITS);
  localparam int MACRO = pick_macro();
  localparam int TILE_WORDS = MACRO_WORDS[MACRO];
  localparam int TILE_BITS = MACRO_BITS[MACRO];
  localparam int TILE_ADDR_W = $clog2(TILE_WORDS);
  localparam int COLS = ceil_div(WIDTH, TILE_BITS);
  localparam int ROWS = ceil_div(DEPTH, TILE_WORDS);
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int BUS_W = COLS * TILE_BITS;

  if (!USE_MACRO) begin : g_flops

    // ------------------------------------------------------------------------
    // Behavioral array
    // ------------------------------------------------------------------------

    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        o_rd_data <= mem_r[i_rd_addr];
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem_r[i_wr_addr] <= i_wr_data;
      end
    end

  end else begin : g_macros

    // ------------------------------------------------------------------------
    // Address split
    // ------------------------------------------------------------------------

    logic [TILE_ADDR_W-1:0] rd_tile_addr;
    logic [TILE_ADDR_W-1:0] wr_tile_addr;
    logic [      ROW_W-1:0] rd_row;
    logic [      ROW_W-1:0] wr_row;
    logic [      BUS_W-1:0] wr_bus;

    assign rd_tile_addr = TILE_ADDR_W'(i_rd_addr);
    assign wr_tile_addr = TILE_ADDR_W'(i_wr_addr);
    assign wr_bus       = BUS_W'(i_wr_data);

    if (ROWS > 1) begin : g_row
      assign rd_row = ROW_W'(i_rd_addr >> TILE_ADDR_W);
      assign wr_row = ROW_W'(i_wr_addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign rd_row = '0;
      assign wr_row = '0;
    end

    // ------------------------------------------------------------------------
    // Macro tiles
    // ------------------------------------------------------------------------

    // The macro read port is assumed to return the old word when the same
    // word is written on the same edge, and to hold its output while the
    // read enable is low. The read-during-write rule and the read data hold
    // of this wrapper both rest on that.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [BUS_W-1:0] rd_bus[ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar r = 0; r < ROWS; r++) begin : g_tile_row
      logic ren;
      logic wen;

      assign ren = i_rd_en && (rd_row == ROW_W'(r));
      assign wen = i_wr_en && (wr_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_tile_col
        logic [TILE_BITS-1:0] wd;
        logic [TILE_BITS-1:0] rd;

        assign wd = wr_bus[c*TILE_BITS+:TILE_BITS];
        assign rd_bus[r][c*TILE_BITS+:TILE_BITS] = rd;

        case (MACRO)
          0: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (ren),
                .raddr_in (rd_tile_addr),
                .rdata_out(rd),
                .wen_in   (wen),
                .waddr_in (wr_tile_addr),
                .wdata_in (wd),
                .wmask_in ('1)
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (ren),
                .raddr_in (rd_tile_addr),
                .rdata_out(rd),
                .wen_in   (wen),
                .waddr_in (wr_tile_addr),
                .wdata_in (wd),
                .wmask_in ('1)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (i_clk),
                .wclk     (i_clk),
                .ren_in   (ren),
                .raddr_in (rd_tile_addr),
                .rdata_out(rd),
                .wen_in   (wen),
                .waddr_in (wr_tile_addr),
                .wdata_in (wd),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end

    // ------------------------------------------------------------------------
    // Read row select
    // ------------------------------------------------------------------------

    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] rd_row_r;

      always_ff @(posedge i_clk) begin
        if (i_rd_en) begin
          rd_row_r <= rd_row;
        end
      end

      assign o_rd_data = rd_bus[rd_row_r][WIDTH-1:0];
    end else begin : g_no_mux
      assign o_rd_data = rd_bus[0][WIDTH-1:0];
    end

  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $fatal(1, "hy_ram_1r1w: DEPTH below 2");
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      assert (!$isunknown(i_rd_addr))
      else $error("hy_ram_1r1w: unknown read address");
      assert (int'(i_rd_addr) < DEPTH)
      else $error("hy_ram_1r1w: read address out of range");
    end
    if (i_wr_en) begin
      assert (!$isunknown(i_wr_addr))
      else $error("hy_ram_1r1w: unknown write address");
      assert (int'(i_wr_addr) < DEPTH)
      else $error("hy_ram_1r1w: write address out of range");
    end
  end
`endif

endmodule
