// ============================================================================
// tb_ram.sv : RAM wrapper mapping testbench
// ============================================================================

module tb_ram;

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------

  // Each case gives width, depth and whether the wrapper must map it to
  // macros. The sizes cover exact macro fits, partial last columns and rows,
  // several rows and columns, and one flop array of each kind as a control.
  localparam int CYCLES = 40000;
  localparam int MIN_READS = 500;
  localparam int ONE_RW = 7;
  localparam int ONE_R1W = 10;

  localparam int RW_WIDTH[ONE_RW] = '{256, 256, 100, 70, 40, 300, 48};
  localparam int RW_DEPTH[ONE_RW] = '{256, 64, 200, 300, 2048, 40, 64};
  localparam bit RW_MAPPED[ONE_RW] = '{1, 1, 1, 1, 1, 1, 0};

  localparam int R1W_WIDTH[ONE_R1W] = '{128, 512, 512, 257, 64, 50, 100, 256, 512, 60};
  localparam int R1W_DEPTH[ONE_R1W] = '{64, 64, 16, 32, 1024, 100, 50, 17, 48, 40};
  localparam bit R1W_MAPPED[ONE_R1W] = '{1, 1, 1, 1, 1, 1, 1, 1, 1, 0};

  logic clk;
  logic rst;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    rst = 1'b1;
    repeat (4) @(negedge clk);
    rst = 1'b0;
  end

  int rw_errors[ONE_RW];
  int rw_reads[ONE_RW];
  int rw_holds[ONE_RW];
  bit rw_mapped[ONE_RW];

  int r1w_errors[ONE_R1W];
  int r1w_reads[ONE_R1W];
  int r1w_holds[ONE_R1W];
  int r1w_collisions[ONE_R1W];
  bit r1w_mapped[ONE_R1W];

  for (genvar i = 0; i < ONE_RW; i++) begin : g_rw
    tb_ram_1rw_check #(
      .WIDTH(RW_WIDTH[i]),
      .DEPTH(RW_DEPTH[i])
    ) u_check (
      .i_clk   (clk),
      .i_rst   (rst),
      .o_errors(rw_errors[i]),
      .o_reads (rw_reads[i]),
      .o_holds (rw_holds[i]),
      .o_mapped(rw_mapped[i])
    );
  end

  for (genvar i = 0; i < ONE_R1W; i++) begin : g_r1w
    tb_ram_1r1w_check #(
      .WIDTH(R1W_WIDTH[i]),
      .DEPTH(R1W_DEPTH[i])
    ) u_check (
      .i_clk       (clk),
      .i_rst       (rst),
      .o_errors    (r1w_errors[i]),
      .o_reads     (r1w_reads[i]),
      .o_holds     (r1w_holds[i]),
      .o_collisions(r1w_collisions[i]),
      .o_mapped    (r1w_mapped[i])
    );
  end

  // --------------------------------------------------------------------------
  // Result
  // --------------------------------------------------------------------------

  initial begin
    int failures;
    failures = 0;
    repeat (CYCLES) @(posedge clk);
    @(negedge clk);

    for (int i = 0; i < ONE_RW; i++) begin
      $display("hy_ram_1rw  %4d x %5d  mapped %0d  reads %6d  holds %6d  errors %0d", RW_WIDTH[i],
               RW_DEPTH[i], rw_mapped[i], rw_reads[i], rw_holds[i], rw_errors[i]);
      if (rw_errors[i] != 0 || rw_reads[i] < MIN_READS || rw_holds[i] < MIN_READS
          || rw_mapped[i] != RW_MAPPED[i]) begin
        failures++;
      end
    end

    for (int i = 0; i < ONE_R1W; i++) begin
      $display(
          "hy_ram_1r1w %4d x %5d  mapped %0d  reads %6d  holds %6d  collisions %5d  errors %0d",
          R1W_WIDTH[i], R1W_DEPTH[i], r1w_mapped[i], r1w_reads[i], r1w_holds[i], r1w_collisions[i],
          r1w_errors[i]);
      if (r1w_errors[i] != 0 || r1w_reads[i] < MIN_READS || r1w_holds[i] < MIN_READS
          || r1w_collisions[i] < MIN_READS / 10 || r1w_mapped[i] != R1W_MAPPED[i]) begin
        failures++;
      end
    end

    if (failures != 0) begin
      $fatal(1, "test-ram: %0d of %0d cases failed", failures, ONE_RW + ONE_R1W);
    end
    $display("test-ram: all %0d cases passed", ONE_RW + ONE_R1W);
    $finish;
  end

endmodule
