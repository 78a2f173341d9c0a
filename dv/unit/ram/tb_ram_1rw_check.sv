// ============================================================================
// tb_ram_1rw_check.sv : hy_ram_1rw against a reference array
// ============================================================================

module tb_ram_1rw_check #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic i_clk,
  input  logic i_rst,
  output int   o_errors,
  output int   o_reads,
  output int   o_holds,
  output bit   o_mapped
);

  localparam int WORDS32 = (WIDTH + 31) / 32;

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] rd_data;

  hy_ram_1rw #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_dut (
    .i_clk    (i_clk),
    .i_en     (en),
    .i_we     (we),
    .i_addr   (addr),
    .i_wr_data(wr_data),
    .o_rd_data(rd_data)
  );

  assign o_mapped = u_dut.USE_MACRO;

  // --------------------------------------------------------------------------
  // Reference
  // --------------------------------------------------------------------------

  logic [ WIDTH-1:0] ref_mem      [DEPTH];
  bit                ref_known    [DEPTH];
  logic [ WIDTH-1:0] ref_rd;
  bit                ref_rd_known;
  bit                read_last;
  logic [ADDR_W-1:0] last_wr_addr;

  always @(posedge i_clk) begin
    read_last <= en && !we;
    if (i_rst) begin
      ref_rd_known <= 1'b0;
      last_wr_addr <= '0;
    end else if (en && we) begin
      ref_mem[addr]   <= wr_data;
      ref_known[addr] <= 1'b1;
      last_wr_addr    <= addr;
    end else if (en) begin
      ref_rd       <= ref_mem[addr];
      ref_rd_known <= ref_known[addr];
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
    o_errors = 0;
    o_reads  = 0;
    o_holds  = 0;
    en       = 1'b0;
    we       = 1'b0;
    addr     = '0;
    wr_data  = '0;

    forever begin
      @(negedge i_clk);
      if (!i_rst && ref_rd_known) begin
        if (rd_data !== ref_rd) begin
          o_errors++;
          if (o_errors <= 5) begin
            $display("hy_ram_1rw %0dx%0d: read data %h, expected %h", WIDTH, DEPTH, rd_data,
                     ref_rd);
          end
        end else if (read_last) begin
          o_reads++;
        end else begin
          o_holds++;
        end
      end

      en      = !i_rst && ($urandom_range(99) < 75);
      we      = ($urandom_range(99) < 45);
      addr    = pick_addr();
      wr_data = pick_data();
    end
  end

endmodule
