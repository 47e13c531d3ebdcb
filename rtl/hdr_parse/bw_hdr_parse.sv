// =============================================================================
// bw_hdr_parse.sv : header walk, field extraction and exceptions
// =============================================================================

module bw_hdr_parse #(
  parameter bw_pkg::bw_cfg_t CFG = bw_pkg::BW_CFG_DEFAULT,
  parameter type beat_t    = bw_pkg::bw_beat_t,
  parameter type parse_t   = bw_pkg::bw_parse_t
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  bw_pkg::bw_slot_t       slot_i,
  input  beat_t                  beat_i,
  output bw_pkg::bw_slot_t       slot_o,
  output parse_t                 parse_o
);

  assign slot_o = '0;
  assign parse_o = '0;

endmodule
