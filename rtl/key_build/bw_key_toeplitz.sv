// =============================================================================
// bw_key_toeplitz.sv : Toeplitz hash as a pipelined XOR network
// =============================================================================

module bw_key_toeplitz #(
    parameter  int IN_W  = 288,
    parameter  int OUT_W = bw_pkg::HASH_W,
    parameter  int CHUNK = 64,
    localparam int KEY_W = IN_W + OUT_W - 1,
    localparam int PARTS = (IN_W + CHUNK - 1) / CHUNK,
    localparam int PAD_W = PARTS * CHUNK
) (
    input  logic             clk,
    input  logic [ IN_W-1:0] data_i,  // first stream bit at the MSB
    input  logic [KEY_W-1:0] key_i,   // first key bit at the MSB
    output logic [OUT_W-1:0] hash_o
);

  // ===========================================================================
  // Partial sums
  // ===========================================================================

  // Output bit k sees the key window key_i[k +: IN_W]. Padding sits below
  // bit 0 of both vectors and contributes nothing because the data pad is zero.
  logic [      PAD_W-1:0]            data_pad;
  logic [PAD_W+OUT_W-2:0]            key_pad;
  logic [      PARTS-1:0][OUT_W-1:0] partial_q;

  assign data_pad = PAD_W'(data_i) << (PAD_W - IN_W);
  assign key_pad  = (PAD_W + OUT_W - 1)'(key_i) << (PAD_W - IN_W);

  always_ff @(posedge clk) begin
    for (int p = 0; p < PARTS; p++) begin
      for (int k = 0; k < OUT_W; k++) begin
        partial_q[p][k] <= ^(data_pad[p*CHUNK+:CHUNK] & key_pad[k+p*CHUNK+:CHUNK]);
      end
    end
  end

  // ===========================================================================
  // Final fold
  // ===========================================================================

  always_comb begin
    hash_o = '0;
    for (int p = 0; p < PARTS; p++) begin
      hash_o = hash_o ^ partial_q[p];
    end
  end

endmodule
