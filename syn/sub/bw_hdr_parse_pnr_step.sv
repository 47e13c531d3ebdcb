// =============================================================================
// bw_hdr_parse_pnr_step.sv : one parser header step laid out alone
// =============================================================================

module bw_hdr_parse_pnr_step #(
    parameter  int STEP    = 1,
    localparam int WIN_IN  = bw_hdr_parse_pkg::step_window(4'(STEP)),
    localparam int WIN_OUT = bw_hdr_parse_pkg::step_window_out(4'(STEP))
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  bw_hdr_parse_pkg::walk_t                 walk_i,
    input  logic                    [ WIN_IN*8-1:0] win_i,
    input  bw_hdr_parse_pkg::acc_t                  acc_i,
    output bw_hdr_parse_pkg::walk_t                 walk_o,
    output logic                    [WIN_OUT*8-1:0] win_o,
    output bw_hdr_parse_pkg::acc_t                  acc_o
);

  bw_hdr_step #(
      .STEP(STEP)
  ) u_step (
      .clk   (clk),
      .rst_n (rst_n),
      .walk_i(walk_i),
      .win_i (win_i),
      .acc_i (acc_i),
      .walk_o(walk_o),
      .win_o (win_o),
      .acc_o (acc_o)
  );

  // ===========================================================================
  // Parameter checks
  // ===========================================================================

  if (STEP < 1 || STEP > bw_hdr_parse_pkg::MAX_STEPS) begin : g_step_range
    $error("bw_hdr_parse_pnr_step: STEP %0d is not a header step", STEP);
  end

endmodule
