// =============================================================================
// bw_admit.sv : input register, credits, slot issue and epoch stamp
// =============================================================================

module bw_admit #(
  parameter bw_pkg::bw_cfg_t CFG = bw_pkg::BW_CFG_DEFAULT,
  parameter type beat_t    = bw_pkg::bw_beat_t
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   s_valid,
  output logic                   s_ready,
  input  beat_t                  s_beat,
  input  logic                   init_done_i,
  input  logic                   admit_en_i,
  input  logic                   credit_ret_i,
  input  logic                   mslot_req_i,
  input  logic [bw_pkg::BANKS-1:0] mslot_mask_i,
  output logic                   mslot_grant_o,
  input  logic [bw_pkg::EPOCH_W-1:0] epoch_i,
  output logic                   hdr_admit_o,
  output logic                   hdr_version_o,
  output bw_pkg::bw_slot_t       slot_o,
  output beat_t                  beat_o,
  output logic [bw_pkg::EPOCH_W-1:0] epoch_o
);

  assign s_ready = '0;
  assign mslot_grant_o = '0;
  assign hdr_admit_o = '0;
  assign hdr_version_o = '0;
  assign slot_o = '0;
  assign beat_o = '0;
  assign epoch_o = '0;

endmodule
