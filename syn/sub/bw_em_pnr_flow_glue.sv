// =============================================================================
// bw_em_pnr_flow_glue.sv : EM flow table glue, banks and stash cut out
// =============================================================================

module bw_em_pnr_flow_glue #(
    parameter  bw_pkg::bw_cfg_t CFG     = bw_pkg::BW_CFG_DEFAULT,
    localparam int              ENTRY_W = $bits(bw_pkg::bw_em_flow_t),
    localparam int              LIVE_W  = 2,
    localparam int              KEY_W   = ENTRY_W - LIVE_W - $bits(bw_pkg::bw_route_t),
    localparam int              SOURCES = 3
) (
    input  logic                                                           clk,
    input  logic                                                           rst_n,
    input  bw_pkg::bw_init_t                                               init_i,
    input  bw_pkg::bw_mop_t                                                mop_i,
    input  bw_pkg::bw_slot_t                                               slot_i,
    input  logic                                                           lk_i,
    input  logic               [            KEY_W-1:0]                     key_i,
    input  logic               [bw_pkg::EM_HASH_W-1:0]                     h0_i,
    input  logic               [bw_pkg::EM_HASH_W-1:0]                     h1_i,
    output logic               [    bw_pkg::BANKS-1:0]                     done_o,
    output bw_pkg::bw_rd_ret_t                                             rd_ret_o,
    output logic               [          SOURCES-1:0]                     err_sbe_o,
    output logic               [          SOURCES-1:0]                     err_dbe_o,
    output logic               [          SOURCES-1:0][bw_pkg::ADDR_W-1:0] err_addr_o,
    output logic                                                           hit_o,
    output bw_pkg::bw_route_t                                              route_o,
    output logic               [          SOURCES-1:0]                     dbe_o
);

  bw_em_table #(
      .entry_t   (bw_pkg::bw_em_flow_t),
      .AW        (CFG.em_flow_aw),
      .STASH     (CFG.em_stash),
      .BANK_C0   (int'(bw_pkg::BK_EM_F0)),
      .BANK_C1   (int'(bw_pkg::BK_EM_F1)),
      .BANK_STASH(int'(bw_pkg::BK_EM_FSTASH)),
      .mop_t     (bw_pkg::bw_mop_t),
      .rd_ret_t  (bw_pkg::bw_rd_ret_t)
  ) u_flow (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_i),
      .mop_i     (mop_i),
      .slot_i    (slot_i),
      .lk_i      (lk_i),
      .key_i     (key_i),
      .h0_i      (h0_i),
      .h1_i      (h1_i),
      .done_o    (done_o),
      .rd_ret_o  (rd_ret_o),
      .err_sbe_o (err_sbe_o),
      .err_dbe_o (err_dbe_o),
      .err_addr_o(err_addr_o),
      .hit_o     (hit_o),
      .route_o   (route_o),
      .dbe_o     (dbe_o)
  );

endmodule
