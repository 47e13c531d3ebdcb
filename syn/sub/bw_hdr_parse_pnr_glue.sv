// =============================================================================
// bw_hdr_parse_pnr_glue.sv : parser glue, entry, steps and result cut out
// =============================================================================

module bw_hdr_parse_pnr_glue #(
    parameter bw_pkg::bw_cfg_t CFG = bw_pkg::BW_CFG_DEFAULT
) (
    input  logic              clk,
    input  logic              rst_n,
    input  bw_pkg::bw_slot_t  slot_i,
    input  bw_pkg::bw_beat_t  beat_i,
    output bw_pkg::bw_slot_t  slot_o,
    output bw_pkg::bw_parse_t parse_o
);

  bw_hdr_parse #(
      .CFG    (CFG),
      .beat_t (bw_pkg::bw_beat_t),
      .parse_t(bw_pkg::bw_parse_t)
  ) u_unit (
      .clk    (clk),
      .rst_n  (rst_n),
      .slot_i (slot_i),
      .beat_i (beat_i),
      .slot_o (slot_o),
      .parse_o(parse_o)
  );

endmodule
