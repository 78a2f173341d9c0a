// ============================================================================
// tb_ram_1r1w_check.sv : hy_ram_1r1w against a reference array
// ============================================================================

module tb_ram_1r1w_check #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic i_clk,
  input  logic i_rst,
  output int   o_errors,
  output int   o_reads,
  output int   o_holds,
  output int   o_collisions,
  output bit   o_mapped
);

  localparam int WORDS32 = (WIDTH + 31) / 32;

  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;

  hy_ram_1r1w #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_dut (
    .i_clk    (i_clk),
    .i_rd_en  (rd_en),
    .i_rd_addr(rd_addr),
    .o_rd_data(rd_data),
    .i_wr_en  (wr_en),
    .i_wr_addr(wr_addr),
    .i_wr_data(wr_data)
  );

  assign o_mapped = u_dut.USE_MACRO;

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------

  logic [ WIDTH-1:0] ref_mem        [DEPTH];
  bit                ref_known      [DEPTH];
  logic [ WIDTH-1:0] ref_rd;
  bit                ref_rd_known;
  bit                read_last;
  bit                collision_last;
  logic [ADDR_W-1:0] last_wr_addr;

  always @(posedge i_clk) begin
    read_last      <= rd_en;
    collision_last <= rd_en && wr_en && (rd_addr == wr_addr) && ref_known[rd_addr];
    if (i_rst) begin
      ref_rd_known <= 1'b0;
      last_wr_addr <= '0;
    end else if (rd_en) begin
      ref_rd       <= ref_mem[rd_addr];
      ref_rd_known <= ref_known[rd_addr];
    end
    if (!i_rst && wr_en) begin
      ref_mem[wr_addr]   <= wr_data;
      ref_known[wr_addr] <= 1'b1;
      last_wr_addr       <= wr_addr;
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus and compare
  // --------------------------------------------------------------------------

  function automatic logic [ADDR_W-1:0] pick_addr();
    int unsigned choice;
    choice = $urandom_range(99);
    if (choice < 20) begin
      return last_wr_addr;
    end else if (choice < 35) begin
      return ADDR_W'($urandom_range(3));
    end else if (choice < 45) begin
      return ADDR_W'(DEPTH - 1 - int'($urandom_range(3)));
    end
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  // Random bits past WIDTH are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [WIDTH-1:0] pick_data();
    logic [WORDS32*32-1:0] bits;
    for (int i = 0; i < WORDS32; i++) begin
      bits[i*32+:32] = $urandom;
    end
    return bits[WIDTH-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin
    logic [ADDR_W-1:0] next_wr_addr;

    o_errors     = 0;
    o_reads      = 0;
    o_holds      = 0;
    o_collisions = 0;
    rd_en        = 1'b0;
    rd_addr      = '0;
    wr_en        = 1'b0;
    wr_addr      = '0;
    wr_data      = '0;

    forever begin
      @(negedge i_clk);
      if (!i_rst && ref_rd_known) begin
        if (rd_data !== ref_rd) begin
          o_errors++;
          if (o_errors <= 5) begin
            $display("hy_ram_1r1w %0dx%0d: read data %h, expected %h", WIDTH, DEPTH, rd_data,
                     ref_rd);
          end
        end else if (read_last) begin
          o_reads++;
          if (collision_last) begin
            o_collisions++;
          end
        end else begin
          o_holds++;
        end
      end

      next_wr_addr = pick_addr();
      rd_en = !i_rst && ($urandom_range(99) < 60);
      wr_en = !i_rst && ($urandom_range(99) < 60);
      wr_addr = next_wr_addr;
      rd_addr = ($urandom_range(99) < 25) ? next_wr_addr : pick_addr();
      wr_data = pick_data();
    end
  end

endmodule
