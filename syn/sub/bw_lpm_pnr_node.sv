// =============================================================================
// bw_lpm_pnr_node.sv : one LPM node stage laid out alone
// =============================================================================

module bw_lpm_pnr_node #(
    parameter  bw_pkg::bw_cfg_t CFG   = bw_pkg::BW_CFG_DEFAULT,
    parameter  int              STAGE = 1,
    parameter  bit              IPV6  = 1'b0,
    localparam int              BANK  = int'(bw_pkg::bk_lpm_pfx(STAGE, IPV6)),
    localparam int              DEPTH = bw_pkg::bank_ram_rows(CFG, BANK),
    localparam int              AW    = $clog2(DEPTH),
    localparam int              TAG_W = bw_lpm_pkg::TAG_W
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  bw_pkg::bw_init_t                           init_i,
    input  bw_pkg::bw_mop_t                            mop_i,
    output logic                                       walk_done_o,
    output bw_pkg::bw_rd_ret_t                         walk_rd_ret_o,
    output logic                                       walk_err_sbe_o,
    output logic                                       walk_err_dbe_o,
    output logic               [   bw_pkg::ADDR_W-1:0] walk_err_addr_o,
    output logic                                       prefix_done_o,
    output bw_pkg::bw_rd_ret_t                         prefix_rd_ret_o,
    output logic                                       prefix_err_sbe_o,
    output logic                                       prefix_err_dbe_o,
    output logic               [   bw_pkg::ADDR_W-1:0] prefix_err_addr_o,
    input  bw_pkg::bw_slot_t                           slot_i,
    input  logic                                       walk_i,
    input  logic               [               AW-1:0] addr_i,
    input  logic               [bw_lpm_pkg::CNT_W-1:0] rank_count_i,
    input  logic               [bw_lpm_pkg::CHUNK-1:0] rank_bits_i,
    input  logic                                       ipv6_i,
    input  logic               [                127:0] dst_i,
    input  bw_pkg::bw_err_t                            err_i,
    input  logic               [            TAG_W-1:0] tag_i,
    input  logic                                       best_v_i,
    input  logic               [    bw_pkg::PTR_W-1:0] best_i,
    input  bw_pkg::bw_err_t                            best_err_i,
    input  logic               [            TAG_W-1:0] best_tag_i,
    output bw_pkg::bw_slot_t                           slot_o,
    output logic                                       walk_o,
    output logic               [    bw_pkg::PTR_W-1:0] addr_o,
    output logic               [bw_lpm_pkg::CNT_W-1:0] rank_count_o,
    output logic               [bw_lpm_pkg::CHUNK-1:0] rank_bits_o,
    output logic                                       ipv6_o,
    output logic               [                127:0] dst_o,
    output bw_pkg::bw_err_t                            err_o,
    output logic               [            TAG_W-1:0] tag_o,
    output logic                                       best_v_o,
    output logic               [    bw_pkg::PTR_W-1:0] best_o,
    output bw_pkg::bw_err_t                            best_err_o,
    output logic               [            TAG_W-1:0] best_tag_o
);

  bw_lpm_stage #(
      .STAGE   (STAGE),
      .IPV6    (IPV6),
      .WALK    (STAGE < bw_pkg::lpm_last_stage(IPV6)),
      .DEPTH   (DEPTH),
      .LAG     (bw_pkg::lpm_lag(CFG, IPV6)),
      .mop_t   (bw_pkg::bw_mop_t),
      .rd_ret_t(bw_pkg::bw_rd_ret_t)
  ) u_stage (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_i           (init_i),
      .mop_i            (mop_i),
      .walk_done_o      (walk_done_o),
      .walk_rd_ret_o    (walk_rd_ret_o),
      .walk_err_sbe_o   (walk_err_sbe_o),
      .walk_err_dbe_o   (walk_err_dbe_o),
      .walk_err_addr_o  (walk_err_addr_o),
      .prefix_done_o    (prefix_done_o),
      .prefix_rd_ret_o  (prefix_rd_ret_o),
      .prefix_err_sbe_o (prefix_err_sbe_o),
      .prefix_err_dbe_o (prefix_err_dbe_o),
      .prefix_err_addr_o(prefix_err_addr_o),
      .slot_i           (slot_i),
      .walk_i           (walk_i),
      .addr_i           (addr_i),
      .rank_count_i     (rank_count_i),
      .rank_bits_i      (rank_bits_i),
      .ipv6_i           (ipv6_i),
      .dst_i            (dst_i),
      .err_i            (err_i),
      .tag_i            (tag_i),
      .best_v_i         (best_v_i),
      .best_i           (best_i),
      .best_err_i       (best_err_i),
      .best_tag_i       (best_tag_i),
      .slot_o           (slot_o),
      .walk_o           (walk_o),
      .addr_o           (addr_o),
      .rank_count_o     (rank_count_o),
      .rank_bits_o      (rank_bits_o),
      .ipv6_o           (ipv6_o),
      .dst_o            (dst_o),
      .err_o            (err_o),
      .tag_o            (tag_o),
      .best_v_o         (best_v_o),
      .best_o           (best_o),
      .best_err_o       (best_err_o),
      .best_tag_o       (best_tag_o)
  );

  // ===========================================================================
  // Parameter checks
  // ===========================================================================

  if (STAGE < 1 || STAGE > bw_pkg::LPM_STAGES) begin : g_stage_range
    $error("bw_lpm_pnr_node: STAGE %0d is not a node stage", STAGE);
  end

endmodule
