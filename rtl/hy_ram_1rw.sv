// ============================================================================
// hy_ram_1rw.sv : single-port RAM wrapper
// ============================================================================

// One access per clock. Read data appears one clock after the address and
// holds until the next read.
module hy_ram_1rw #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    output logic [ WIDTH-1:0] o_rd_data
);

  // --------------------------------------------------------------------------
  // Macro choice
  // --------------------------------------------------------------------------

  // Arrays up to FLOP_BITS stay in flops. Larger ones are tiled from the
  // fakeram7 macro with the smallest cost, where the cost of a macro is its
  // footprint inside the placement halo plus a fixed allowance for pin
  // access, so that a few large macros win over many small ones.
  localparam int FLOP_BITS = 4096;
  localparam longint HALO_NM = 2000;
  localparam longint OVERHEAD_NM2 = 100_000_000;
  localparam int MACROS = 9;

  localparam int MACRO_WORDS[MACROS] = '{256, 64, 2048, 256, 256, 128, 64, 64, 64};
  localparam int MACRO_BITS[MACROS] = '{256, 256, 39, 32, 34, 64, 21, 25, 28};
  localparam longint MACRO_X_NM[MACROS] = '{
      33250,
      33250,
      20330,
      8360,
      8930,
      16720,
      5510,
      13110,
      14630
  };
  localparam longint MACRO_Y_NM[MACROS] = '{
      84000,
      46800,
      166600,
      42000,
      42000,
      21600,
      11200,
      6000,
      6000
  };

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
      if (i_en) begin
        if (i_we) begin
          mem_r[i_addr] <= i_wr_data;
        end else begin
          o_rd_data <= mem_r[i_addr];
        end
      end
    end

  end else begin : g_macros

    // ------------------------------------------------------------------------
    // Address split
    // ------------------------------------------------------------------------

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [      ROW_W-1:0] row;
    logic [      BUS_W-1:0] wr_bus;

    assign tile_addr = TILE_ADDR_W'(i_addr);
    assign wr_bus    = BUS_W'(i_wr_data);

    if (ROWS > 1) begin : g_row
      assign row = ROW_W'(i_addr >> TILE_ADDR_W);
    end else begin : g_one_row
      assign row = '0;
    end

    // ------------------------------------------------------------------------
    // Macro tiles
    // ------------------------------------------------------------------------

    // Columns past WIDTH are written with zero and never read back
    /* verilator lint_off UNUSEDSIGNAL */
    logic [BUS_W-1:0] rd_bus[ROWS];
    /* verilator lint_on UNUSEDSIGNAL */

    for (genvar r = 0; r < ROWS; r++) begin : g_tile_row
      logic ce;

      assign ce = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_tile_col
        logic [TILE_BITS-1:0] wd;
        logic [TILE_BITS-1:0] rd;

        assign wd = wr_bus[c*TILE_BITS+:TILE_BITS];
        assign rd_bus[r][c*TILE_BITS+:TILE_BITS] = rd;

        case (MACRO)
          0: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          1: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          2: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          4: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          5: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          6: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          default:
          begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
        endcase
      end
    end

    // ------------------------------------------------------------------------
    // Read data hold
    // ------------------------------------------------------------------------

    // The macro output is undefined after a write, so the last read word is
    // kept in flops and selected until the next read.
    logic             read_r;
    logic [WIDTH-1:0] rd_word;
    logic [WIDTH-1:0] hold_r;

    always_ff @(posedge i_clk) begin
      read_r <= i_en && !i_we;
      if (read_r) begin
        hold_r <= rd_word;
      end
    end

    if (ROWS > 1) begin : g_row_mux
      logic [ROW_W-1:0] row_r;

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          row_r <= row;
        end
      end

      assign rd_word = rd_bus[row_r][WIDTH-1:0];
    end else begin : g_no_mux
      assign rd_word = rd_bus[0][WIDTH-1:0];
    end

    assign o_rd_data = read_r ? rd_word : hold_r;

  end

`ifndef SYNTHESIS
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      assert (!$isunknown(i_addr))
      else $error("hy_ram_1rw: unknown address");
      assert (int'(i_addr) < DEPTH)
      else $error("hy_ram_1rw: address out of range");
    end
  end
`endif

endmodule
