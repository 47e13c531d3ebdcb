// =============================================================================
// bw_lpm_pnr_l0_bank.sv : LPM level-0 walk bank laid out alone
// =============================================================================

module bw_lpm_pnr_l0_bank #(
    parameter  bw_pkg::bw_cfg_t CFG    = bw_pkg::BW_CFG_DEFAULT,
    localparam int              STRIDE = 8,
    localparam int              AW     = 2 + CFG.vrf_bits + STRIDE,
    localparam int              DATA_W = $bits(bw_pkg::bw_lpm_l0_walk_t)
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  bw_pkg::bw_init_t                                    init_i,
    input  bw_pkg::bw_mop_t                                     mop_i,
    input  logic                                                mnt_go_i,
    input  logic                                                lk_en_i,
    input  logic               [            AW-1:0]             lk_addr_i,
    output logic               [               0:0][DATA_W-1:0] rdata_o,
    output logic               [               0:0]             sbe_o,
    output logic               [               0:0]             dbe_o,
    output logic                                                done_o,
    output bw_pkg::bw_rd_ret_t                                  rd_ret_o,
    output logic                                                err_sbe_o,
    output logic                                                err_dbe_o,
    output logic               [bw_pkg::ADDR_W-1:0]             err_addr_o
);

  bw_tbl_bank #(
      .BANK    (int'(bw_pkg::BK_LPM_L0)),
      .DEPTH   (1 << AW),
      .DATA_W  (DATA_W),
      .mop_t   (bw_pkg::bw_mop_t),
      .rd_ret_t(bw_pkg::bw_rd_ret_t)
  ) u_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_i),
      .mop_i     (mop_i),
      .mnt_go_i  (mnt_go_i),
      .lk_en_i   (lk_en_i),
      .lk_addr_i (lk_addr_i),
      .rdata_o   (rdata_o),
      .sbe_o     (sbe_o),
      .dbe_o     (dbe_o),
      .done_o    (done_o),
      .rd_ret_o  (rd_ret_o),
      .err_sbe_o (err_sbe_o),
      .err_dbe_o (err_dbe_o),
      .err_addr_o(err_addr_o)
  );

endmodule
