// =============================================================================
// tb_secded.sv : SECDED testbench over the table word widths
// =============================================================================

module tb_secded;

  import bw_pkg::*;

  localparam logic [BANK_W-1:0] KINDS[12] = '{
      BK_PROFILE,
      BK_VRF,
      BK_LPM_L0,
      BK_LPM_N1,
      BK_LPM_RES,
      BK_EM_H0,
      BK_EM_F0,
      BK_ACL_ROOT,
      BK_ACL_NODE0,
      BK_ACL_HASH0,
      BK_ACL_LEAF0,
      BK_ECMP0
  };

  logic        start;
  logic [11:0] done;
  int          errors[12];

  for (genvar i = 0; i < 12; i++) begin : g_width
    tb_secded_width #(
      .K(bank_width(KINDS[i]))
    ) u_check (
      .start (start),
      .done  (done[i]),
      .errors(errors[i])
    );
  end

  initial begin
    int seed;
    int total;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    start = 1'b0;
    #1;
    start = 1'b1;
    wait (&done);
    total = 0;
    foreach (errors[i]) begin
      $display("width %0d: %0d errors", bank_width(KINDS[i]), errors[i]);
      total += errors[i];
    end
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d errors", total);
    end
    $finish;
  end

  initial begin
    #100000000;
    $fatal(1, "watchdog expired");
  end

endmodule
