// =============================================================================
// bw_bank_pnr.sv : one table bank between registers for placed timing
// =============================================================================

module bw_bank_pnr #(
    parameter  bw_pkg::bw_cfg_t CFG      = bw_pkg::BW_CFG_DEFAULT,
    parameter  int              BANK     = int'(bw_pkg::BK_EM_F0),
    parameter  int              DATA_W   = bw_pkg::bank_width(bw_pkg::BANK_W'(BANK)),
    parameter  type             mop_t    = bw_pkg::bw_mop_t,
    parameter  type             rd_ret_t = bw_pkg::bw_rd_ret_t,
    localparam int              DEPTH    = bw_pkg::bank_ram_rows(CFG, BANK),
    localparam int              COLS     = bw_pkg::bank_ram_cols(BANK),
    localparam int              AW       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  bw_pkg::bw_init_t                                  init_i,
    input  mop_t                                              mop_i,
    input  logic                                              mnt_go_i,
    input  logic                                              lk_en_i,
    input  logic             [            AW-1:0]             lk_addr_i,
    output logic             [          COLS-1:0][DATA_W-1:0] rdata_o,
    output logic             [          COLS-1:0]             sbe_o,
    output logic             [          COLS-1:0]             dbe_o,
    output logic                                              done_o,
    output rd_ret_t                                           rd_ret_o,
    output logic                                              err_sbe_o,
    output logic                                              err_dbe_o,
    output logic             [bw_pkg::ADDR_W-1:0]             err_addr_o
);

  // ===========================================================================
  // Input registers
  // ===========================================================================

  bw_pkg::bw_init_t          init_q;
  mop_t                      mop_q;
  logic                      mnt_go_q;
  logic                      lk_en_q;
  logic             [AW-1:0] lk_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q   <= '0;
      mop_q    <= '0;
      mnt_go_q <= 1'b0;
      lk_en_q  <= 1'b0;
    end else begin
      init_q   <= init_i;
      mop_q    <= mop_i;
      mnt_go_q <= mnt_go_i;
      lk_en_q  <= lk_en_i;
    end
  end

  always_ff @(posedge clk) begin
    lk_addr_q <= lk_addr_i;
  end

  // ===========================================================================
  // Bank
  // ===========================================================================

  logic    [          COLS-1:0][DATA_W-1:0] rdata;
  logic    [          COLS-1:0]             sbe;
  logic    [          COLS-1:0]             dbe;
  logic                                     done;
  rd_ret_t                                  rd_ret;
  logic                                     err_sbe;
  logic                                     err_dbe;
  logic    [bw_pkg::ADDR_W-1:0]             err_addr;

  bw_tbl_bank #(
      .BANK    (BANK),
      .DEPTH   (DEPTH),
      .DATA_W  (DATA_W),
      .COLS    (COLS),
      .mop_t   (mop_t),
      .rd_ret_t(rd_ret_t)
  ) u_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_q),
      .mop_i     (mop_q),
      .mnt_go_i  (mnt_go_q),
      .lk_en_i   (lk_en_q),
      .lk_addr_i (lk_addr_q),
      .rdata_o   (rdata),
      .sbe_o     (sbe),
      .dbe_o     (dbe),
      .done_o    (done),
      .rd_ret_o  (rd_ret),
      .err_sbe_o (err_sbe),
      .err_dbe_o (err_dbe),
      .err_addr_o(err_addr)
  );

  // ===========================================================================
  // Output registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sbe_o     <= '0;
      dbe_o     <= '0;
      done_o    <= 1'b0;
      rd_ret_o  <= '0;
      err_sbe_o <= 1'b0;
      err_dbe_o <= 1'b0;
    end else begin
      sbe_o     <= sbe;
      dbe_o     <= dbe;
      done_o    <= done;
      rd_ret_o  <= rd_ret;
      err_sbe_o <= err_sbe;
      err_dbe_o <= err_dbe;
    end
  end

  always_ff @(posedge clk) begin
    rdata_o    <= rdata;
    err_addr_o <= err_addr;
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Stashes and the banks that a build leaves out have no rows.
  if (DEPTH == 0) begin : g_no_rows
    $error("bw_bank_pnr: bank %0d has no RAM in this build", BANK);
  end

  // Elaboration report for syn/bank_floorplan.py
`ifdef BW_SRAM_REPORT
  $info("bw_bank_pnr bank %0d rows %0d data %0d cols %0d", BANK, DEPTH, DATA_W, COLS);
`endif

endmodule
