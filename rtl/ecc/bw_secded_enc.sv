// =============================================================================
// bw_secded_enc.sv : SECDED check-bit generator
// =============================================================================

// Codeword layout is {overall parity, check[R-1:0], data[K-1:0]}. Data bit i
// takes the Hamming position of the i-th integer from 3 upward that is not a
// power of two, and check bit j covers the data bits whose position has bit j.
module bw_secded_enc #(
    parameter  int K = 64,
    localparam int R = bw_pkg::secded_r(K),
    localparam int N = K + R + 1
) (
    input  logic [K-1:0] data,
    input  logic         poison,  // flip two check bits so the word decodes as uncorrectable
    output logic [N-1:0] code
);

  logic [R-1:0] check;

  for (genvar j = 0; j < R; j++) begin : g_check
    localparam logic [K-1:0] COVER = bw_secded_cover(K, j);
    assign check[j] = ^(data & COVER);
  end

  assign code = {^{check, data}, check ^ R'({poison, poison}), data};

  // ===========================================================================
  // Coverage masks
  // ===========================================================================

  function automatic logic [K-1:0] bw_secded_cover(input int k, input int j);
    logic [K-1:0] m;
    int           p;
    m = '0;
    p = 2;
    for (int i = 0; i < k; i++) begin
      p++;
      if ((p & (p - 1)) == 0) p++;
      m[i] = 1'((p >> j) & 1);
    end
    return m;
  endfunction

endmodule
