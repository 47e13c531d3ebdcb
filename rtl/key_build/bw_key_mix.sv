// =============================================================================
// bw_key_mix.sv : four-round bucket mix of an EM hash
// =============================================================================

module bw_key_mix #(
    parameter int FUNC  = 0,
    parameter int OUT_W = bw_pkg::EM_HASH_W
) (
    input  logic [     31:0] crc_i,
    output logic [OUT_W-1:0] hash_o
);

  localparam int WORD_W = 32;
  localparam int NIBBLE_W = 4;
  localparam int NIBBLES = WORD_W / NIBBLE_W;
  localparam int ROUNDS = 4;
  localparam int FUNCS = 4;
  localparam int STRIDE = 8;

  // ===========================================================================
  // Constant tables
  // ===========================================================================

  // PRESENT S-box, input 0 first
  localparam logic [NIBBLE_W-1:0] SBOX[2**NIBBLE_W] = '{
      4'hC,
      4'h5,
      4'h6,
      4'hB,
      4'h9,
      4'h0,
      4'hA,
      4'hD,
      4'h3,
      4'hE,
      4'hF,
      4'h8,
      4'h4,
      4'h7,
      4'h1,
      4'h2
  };

  // fractional part of pi, four words per function
  localparam logic [WORD_W-1:0] ROUND_KEY[FUNCS*ROUNDS] = '{
      32'h243F_6A88,
      32'h85A3_08D3,
      32'h1319_8A2E,
      32'h0370_7344,
      32'hA409_3822,
      32'h299F_31D0,
      32'h082E_FA98,
      32'hEC4E_6C89,
      32'h4528_21E6,
      32'h38D0_1377,
      32'hBE54_66CF,
      32'h34E9_0C6C,
      32'hC0AC_29B7,
      32'hC97C_50DD,
      32'h3F84_D5B5,
      32'hB547_0917
  };

  // ===========================================================================
  // Rounds
  // ===========================================================================

  logic [WORD_W-1:0] state;
  logic [WORD_W-1:0] moved;

  // Every index below is a loop constant, so each round unrolls to key
  // inverters, eight 4-input S-box functions and wiring.
  always_comb begin
    state = crc_i;
    moved = '0;
    for (int r = 0; r < ROUNDS; r++) begin
      state = state ^ ROUND_KEY[ROUNDS*FUNC+r];

      for (int n = 0; n < NIBBLES; n++) begin
        state[NIBBLE_W*n+:NIBBLE_W] = SBOX[state[NIBBLE_W*n+:NIBBLE_W]];
      end

      moved[WORD_W-1] = state[WORD_W-1];
      for (int i = 0; i < WORD_W - 1; i++) begin
        moved[(STRIDE*i)%(WORD_W-1)] = state[i];
      end
      state = moved;
    end
  end

  assign hash_o = state[OUT_W-1:0];

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (FUNC >= 0 && FUNC < FUNCS)
    else $fatal(1, "bw_key_mix: function %0d has no round keys", FUNC);
    assert (OUT_W > 0 && OUT_W <= WORD_W)
    else $fatal(1, "bw_key_mix: output width %0d", OUT_W);
  end
`endif

endmodule
