// =============================================================================
// bw_lpm_pnr_l0.sv : LPM level-0 bank for placed timing
// =============================================================================

module bw_lpm_pnr_l0 #(
    parameter bw_pkg::bw_cfg_t CFG = bw_pkg::BW_CFG_DEFAULT
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  bw_pkg::bw_init_t                             init_i,
    input  bw_pkg::bw_mop_t                              mop_i,
    input  bw_pkg::bw_slot_t                             slot_i,
    input  bw_pkg::bw_route_key_t                        key_i,
    output logic                                         done_o,
    output bw_pkg::bw_rd_ret_t                           rd_ret_o,
    output logic                                         err_sbe_o,
    output logic                                         err_dbe_o,
    output logic                    [bw_pkg::ADDR_W-1:0] err_addr_o,
    output logic                                         lookup_o,
    output logic                                         dbe_o,
    output bw_pkg::bw_lpm_l0_walk_t                      word_o
);

  import bw_pkg::*;

  localparam int STRIDE = 8;
  localparam int L0_AW = 2 + CFG.vrf_bits + STRIDE;
  localparam int L0_W = $bits(bw_lpm_l0_walk_t);

  // ===========================================================================
  // Key registers
  // ===========================================================================

  bw_init_t      init_q;
  bw_mop_t       mop_q;
  bw_slot_t      slot_q;
  bw_route_key_t key_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= '0;
      mop_q  <= '0;
      slot_q <= '0;
    end else begin
      init_q <= init_i;
      mop_q  <= mop_i;
      slot_q <= slot_i;
    end
  end

  always_ff @(posedge clk) begin
    key_q <= key_i;
  end

  // ===========================================================================
  // Level-0 bank, addressed as in bw_lpm
  // ===========================================================================

  logic                       lookup;
  logic                       mnt_go;
  logic [L0_AW-1:0]           addr;
  logic [      0:0][L0_W-1:0] rdata;
  logic [      0:0]           rd_sbe;
  logic [      0:0]           rd_dbe;
  logic                       unused_key;

  assign lookup = slot_q.hdr && key_q.valid;
  assign mnt_go = slot_q.maint && slot_q.mask[BK_LPM_L0];
  assign addr = {slot_q.version, key_q.ipv6, key_q.vrf[CFG.vrf_bits-1:0], key_q.dst[127-:STRIDE]};
  assign unused_key = ^{key_q.vrf, key_q.dst, rd_sbe};

  bw_tbl_bank #(
      .BANK  (int'(BK_LPM_L0)),
      .DEPTH (1 << L0_AW),
      .DATA_W(L0_W)
  ) u_l0_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_q),
      .mop_i     (mop_q),
      .mnt_go_i  (mnt_go),
      .lk_en_i   (lookup),
      .lk_addr_i (addr),
      .rdata_o   (rdata),
      .sbe_o     (rd_sbe),
      .dbe_o     (rd_dbe),
      .done_o    (done_o),
      .rd_ret_o  (rd_ret_o),
      .err_sbe_o (err_sbe_o),
      .err_dbe_o (err_dbe_o),
      .err_addr_o(err_addr_o)
  );

  // ===========================================================================
  // Read registers
  // ===========================================================================

  logic lookup_rd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_rd <= 1'b0;
      lookup_o  <= 1'b0;
      dbe_o     <= 1'b0;
    end else begin
      lookup_rd <= lookup;
      lookup_o  <= lookup_rd;
      dbe_o     <= rd_dbe[0];
    end
  end

  always_ff @(posedge clk) begin
    word_o <= bw_lpm_l0_walk_t'(rdata[0]);
  end

endmodule
