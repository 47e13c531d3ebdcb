// =============================================================================
// bw_key_crc.sv : EM bucket hash, CRC-32 network and mix
// =============================================================================

module bw_key_crc #(
    parameter  logic [31:0] POLY  = bw_pkg::CRC_POLY_H0,
    parameter  logic [31:0] INIT  = bw_pkg::CRC_INIT,
    parameter  int          N     = 137,
    parameter  int          FUNC  = 0,
    parameter  int          OUT_W = bw_pkg::EM_HASH_W,
    parameter  int          CHUNK = 64,
    localparam int          PARTS = (N + CHUNK - 1) / CHUNK,
    localparam int          PAD_W = PARTS * CHUNK
) (
    input  logic             clk,
    input  logic [    N-1:0] data_i,
    output logic [OUT_W-1:0] hash_o
);

  // ===========================================================================
  // Constant matrix
  // ===========================================================================

  localparam int CRC_W = 32;

  typedef logic [CRC_W-1:0][PAD_W-1:0] matrix_t;

  // The register is linear in its input, so each output bit is the preset's
  // own contribution XOR a fixed subset of input bits. Run the shift register
  // on bit masks to find the subsets.
  function automatic matrix_t crc_matrix();
    logic    [CRC_W-1:0][N-1:0] state;
    logic    [    N-1:0]        feedback;
    matrix_t                    matrix;
    for (int b = 0; b < CRC_W; b++) begin
      state[b] = '0;
    end
    for (int i = N - 1; i >= 0; i--) begin
      feedback    = state[CRC_W-1];
      feedback[i] = ~feedback[i];
      for (int b = CRC_W - 1; b > 0; b--) begin
        state[b] = state[b-1] ^ (POLY[b] ? feedback : '0);
      end
      state[0] = POLY[0] ? feedback : '0;
    end
    for (int b = 0; b < CRC_W; b++) begin
      matrix[b] = PAD_W'(state[b]);
    end
    return matrix;
  endfunction

  localparam matrix_t MATRIX = crc_matrix();
  localparam logic [CRC_W-1:0] OFFSET = bw_pkg::crc32_bits(POLY, INIT, '0, N);

  // ===========================================================================
  // Partial sums and final fold
  // ===========================================================================

  logic [PAD_W-1:0]            data_pad;
  logic [PARTS-1:0][CRC_W-1:0] partial_q;
  logic [CRC_W-1:0]            crc;

  assign data_pad = PAD_W'(data_i);

  always_ff @(posedge clk) begin
    for (int p = 0; p < PARTS; p++) begin
      for (int b = 0; b < CRC_W; b++) begin
        partial_q[p][b] <= ^(data_pad[p*CHUNK+:CHUNK] & MATRIX[b][p*CHUNK+:CHUNK]);
      end
    end
  end

  always_comb begin
    crc = OFFSET;
    for (int p = 0; p < PARTS; p++) begin
      crc = crc ^ partial_q[p];
    end
  end

  // ===========================================================================
  // Bucket mix
  // ===========================================================================

  bw_key_mix #(
      .FUNC (FUNC),
      .OUT_W(OUT_W)
  ) u_mix (
      .crc_i (crc),
      .hash_o(hash_o)
  );

endmodule
