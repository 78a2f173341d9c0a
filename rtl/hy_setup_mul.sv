// ============================================================================
// hy_setup_mul.sv : three-stage signed multiplier
// ============================================================================

// Operands are cut into 16-bit chunks, so every partial product is a 17x17
// signed multiply. Only the top chunk of each operand carries the sign.
module hy_setup_mul #(
    parameter  int A_W = 16,
    parameter  int B_W = 16,
    localparam int P_W = A_W + B_W
) (
    input  logic                  i_clk,
    input  logic                  i_en,
    input  logic signed [A_W-1:0] i_a,
    input  logic signed [B_W-1:0] i_b,
    output logic signed [P_W-1:0] o_p
);

  localparam int CHUNK = 16;
  localparam int PART_W = 2 * CHUNK + 2;
  localparam int NUM_A = (A_W + CHUNK - 1) / CHUNK;
  localparam int NUM_B = (B_W + CHUNK - 1) / CHUNK;

  // --------------------------------------------------------------------------
  // Chunks
  // --------------------------------------------------------------------------

  logic signed [CHUNK:0] chunk_a[NUM_A];
  logic signed [CHUNK:0] chunk_b[NUM_B];

  always_comb begin
    for (int i = 0; i < NUM_A; i++) begin
      for (int bit_index = 0; bit_index <= CHUNK; bit_index++) begin
        if (CHUNK * i + bit_index < A_W && (bit_index < CHUNK || i == NUM_A - 1)) begin
          chunk_a[i][bit_index] = i_a[CHUNK*i+bit_index];
        end else if (i == NUM_A - 1) begin
          chunk_a[i][bit_index] = i_a[A_W-1];
        end else begin
          chunk_a[i][bit_index] = 1'b0;
        end
      end
    end
    for (int j = 0; j < NUM_B; j++) begin
      for (int bit_index = 0; bit_index <= CHUNK; bit_index++) begin
        if (CHUNK * j + bit_index < B_W && (bit_index < CHUNK || j == NUM_B - 1)) begin
          chunk_b[j][bit_index] = i_b[CHUNK*j+bit_index];
        end else if (j == NUM_B - 1) begin
          chunk_b[j][bit_index] = i_b[B_W-1];
        end else begin
          chunk_b[j][bit_index] = 1'b0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Partial products
  // --------------------------------------------------------------------------

  logic signed [PART_W-1:0] part_r[NUM_B][NUM_A];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      for (int j = 0; j < NUM_B; j++) begin
        for (int i = 0; i < NUM_A; i++) begin
          part_r[j][i] <= PART_W'(chunk_a[i] * chunk_b[j]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Row sums and result
  // --------------------------------------------------------------------------

  logic signed [P_W-1:0] row_nxt[NUM_B];
  logic signed [P_W-1:0] row_r[NUM_B];
  logic signed [P_W-1:0] sum_nxt;

  always_comb begin
    for (int j = 0; j < NUM_B; j++) begin
      row_nxt[j] = '0;
      for (int i = 0; i < NUM_A; i++) begin
        row_nxt[j] = row_nxt[j] + (P_W'(part_r[j][i]) <<< (CHUNK * i));
      end
    end
    sum_nxt = '0;
    for (int j = 0; j < NUM_B; j++) begin
      sum_nxt = sum_nxt + (row_r[j] <<< (CHUNK * j));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      row_r <= row_nxt;
      o_p   <= sum_nxt;
    end
  end

endmodule
