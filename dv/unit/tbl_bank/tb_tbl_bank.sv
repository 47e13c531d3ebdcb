// =============================================================================
// tb_tbl_bank.sv : table bank benches of one build
// =============================================================================

module tb_tbl_bank;

  // +bank= and +cols= select the bench that runs, and the others stay idle.
  // The stage build holds the banks that BW_STAGE_TEST gives stages, the
  // plain build bank 21 without them.
`ifdef BW_STAGE_TEST
  localparam int BENCHES = 10;
  localparam int BANKS[BENCHES] = '{0, 4, 1, 36, 2, 18, 126, 126, 74, 77};
  localparam int COLUMNS[BENCHES] = '{1, 1, 1, 1, 1, 1, 1, 4, 1, 1};
`else
  localparam int BENCHES = 2;
  localparam int BANKS[BENCHES] = '{21, 21};
  localparam int COLUMNS[BENCHES] = '{1, 4};
`endif

  // The rank build gives every bench the count and rank bit widths of a
  // trie walk address.
`ifdef BW_RANK_TEST
  localparam int RANK_CNT_W = 8;
  localparam int RANK_BITS_W = 32;
`else
  localparam int RANK_CNT_W = 0;
  localparam int RANK_BITS_W = 0;
`endif

  initial begin
    int bank;
    int cols;
    bit found;
    if (!$value$plusargs("bank=%d", bank)) bank = 21;
    if (!$value$plusargs("cols=%d", cols)) cols = 1;
    found = 1'b0;
    for (int i = 0; i < BENCHES; i++) begin
      if (BANKS[i] == bank && COLUMNS[i] == cols) found = 1'b1;
    end
    if (!found) $fatal(1, "no bench of bank %0d with %0d columns in this build", bank, cols);
  end

  for (genvar i = 0; i < BENCHES; i++) begin : g_bench
    tb_tbl_bank_bench #(
        .BANK       (BANKS[i]),
        .COLS       (COLUMNS[i]),
        .RANK_CNT_W (RANK_CNT_W),
        .RANK_BITS_W(RANK_BITS_W)
    ) u_bench ();
  end

endmodule
