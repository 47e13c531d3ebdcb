// =============================================================================
// tb_secded_width.sv : SECDED encode and decode check for one width
// =============================================================================

module tb_secded_width #(
  parameter  int K     = 64,
  parameter  int WORDS = 4,
  parameter  int PAIRS = 1500,
  localparam int N     = bw_pkg::secded_w(K)
) (
  input  logic start,
  output logic done,
  output int   errors
);

  logic [K-1:0] data;
  logic         poison;
  logic [N-1:0] code;
  logic [N-1:0] stored;
  logic [K-1:0] read_data;
  logic         sbe;
  logic         dbe;

  bw_secded_enc #(
    .K(K)
  ) u_enc (
    .data  (data),
    .poison(poison),
    .code  (code)
  );

  bw_secded_dec #(
    .K(K)
  ) u_dec (
    .code(stored),
    .data(read_data),
    .sbe (sbe),
    .dbe (dbe)
  );

  task automatic fail(input string msg);
    errors++;
    if (errors <= 10) $error("width %0d: %s", K, msg);
  endtask

  task automatic random_data();
    logic [K+31:0] wide;
    for (int i = 0; i < K; i += 32) wide[i+:32] = $urandom();
    data = wide[K-1:0];
  endtask

  initial begin
    done   = 1'b0;
    errors = 0;
    poison = 1'b0;
    data   = '0;
    stored = '0;
    wait (start);

    for (int w = 0; w < WORDS + 2; w++) begin
      // all-zero, all-one and random words
      if (w == 0) data = '0;
      else if (w == 1) data = '1;
      else random_data();
      poison = 1'b0;
      #1;

      // clean word
      stored = code;
      #1;
      if (sbe || dbe || read_data !== data) begin
        fail($sformatf("clean word %h read as %h, sbe %b dbe %b", data, read_data, sbe, dbe));
      end

      // every single-bit flip, data and check bits
      for (int b = 0; b < N; b++) begin
        stored = code ^ (N'(1) << b);
        #1;
        if (!sbe || dbe) fail($sformatf("flip of bit %0d: sbe %b dbe %b", b, sbe, dbe));
        if (read_data !== data) fail($sformatf("flip of bit %0d not corrected", b));
      end

      // a sample of double flips, adjacent pairs included
      for (int p = 0; p < PAIRS; p++) begin
        int b0;
        int b1;
        b0 = $urandom_range(N - 1);
        b1 = (p < N - 1) ? p + 1 : $urandom_range(N - 1);
        if (p < N - 1) b0 = p;
        if (b0 == b1) continue;
        stored = code ^ (N'(1) << b0) ^ (N'(1) << b1);
        #1;
        if (sbe || !dbe) fail($sformatf("flips of bits %0d and %0d: sbe %b dbe %b", b0, b1, sbe, dbe));
      end

      // poisoned word
      poison = 1'b1;
      #1;
      stored = code;
      #1;
      if (sbe || !dbe) fail("poisoned word not uncorrectable");
    end
    done = 1'b1;
  end

endmodule
