// =============================================================================
// bw_secded_dec.sv : SECDED syndrome, correction and error flags
// =============================================================================

module bw_secded_dec #(
    parameter  int K = 64,
    localparam int R = bw_pkg::secded_r(K),
    localparam int N = K + R + 1
) (
    input  logic [N-1:0] code,
    output logic [K-1:0] data,
    output logic         sbe,
    output logic         dbe
);

  logic [K-1:0] raw;
  logic [R-1:0] syndrome;
  logic         parity_err;
  logic [K-1:0] flip;
  logic         named;

  assign raw = code[K-1:0];

  // Syndrome
  for (genvar j = 0; j < R; j++) begin : g_syn
    localparam logic [K-1:0] COVER = cover_mask(j);
    assign syndrome[j] = code[K+j] ^ (^(raw & COVER));
  end

  assign parity_err = ^code;

  // Correction through a one-hot decode of the syndrome, so every data bit
  // taps one decoded line instead of repeating the syndrome compare
  logic [(1 << R)-1:0] position;

  assign position = parity_err ? ((1 << R)'(1) << syndrome) : '0;

  for (genvar i = 0; i < K; i++) begin : g_flip
    localparam int POS = data_pos(i);
    assign flip[i] = position[POS];
  end

  // Odd parity with a syndrome that is zero, a check bit, or a data bit is
  // correctable. Odd parity naming a position past the word is a multi-bit
  // error, as is even parity with a nonzero syndrome.
  assign named = (syndrome == '0) || ((syndrome & (syndrome - 1'b1)) == '0) || (|flip);
  assign data  = raw ^ flip;
  assign sbe   = parity_err && named;
  assign dbe   = (!parity_err && (syndrome != '0)) || (parity_err && !named);

  // ===========================================================================
  // Positions
  // ===========================================================================

  function automatic logic [K-1:0] cover_mask(input int j);
    logic [K-1:0] m;
    int           p;
    m = '0;
    p = 2;
    for (int i = 0; i < K; i++) begin
      p++;
      if ((p & (p - 1)) == 0) p++;
      m[i] = 1'((p >> j) & 1);
    end
    return m;
  endfunction

  function automatic int data_pos(input int i);
    int p;
    p = 2;
    for (int n = 0; n <= i; n++) begin
      p++;
      if ((p & (p - 1)) == 0) p++;
    end
    return p;
  endfunction

endmodule
