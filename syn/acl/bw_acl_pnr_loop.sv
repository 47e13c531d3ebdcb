// =============================================================================
// bw_acl_pnr_loop.sv : one ACL level loop for placed timing
// =============================================================================

module bw_acl_pnr_loop #(
    parameter bw_pkg::bw_cfg_t CFG   = bw_pkg::BW_CFG_DEFAULT,
    parameter int              LEVEL = 0
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  bw_pkg::bw_init_t                         init_i,
    input  bw_pkg::bw_mop_t                          mop_i,
    input  logic                                     go_i,
    input  bw_pkg::bw_slot_t                         slot_i,
    input  bw_pkg::bw_acl_key_t                      key_i,
    input  bw_pkg::bw_err_t                          err_i,
    input  bw_pkg::bw_acl_ptr_t                      ptr_i,
    output logic                                     node_done_o,
    output logic                                     hash_done_o,
    output logic                                     desc_done_o,
    output bw_pkg::bw_rd_ret_t                       rd_ret_o,
    output logic                                     node_sbe_o,
    output logic                                     node_dbe_o,
    output logic                [bw_pkg::ADDR_W-1:0] node_err_addr_o,
    output logic                                     hash_sbe_o,
    output logic                                     hash_dbe_o,
    output logic                [bw_pkg::ADDR_W-1:0] hash_err_addr_o,
    output logic                                     desc_sbe_o,
    output logic                                     desc_dbe_o,
    output logic                [bw_pkg::ADDR_W-1:0] desc_err_addr_o,
    output bw_pkg::bw_slot_t                         slot_o,
    output bw_pkg::bw_acl_key_t                      key_o,
    output bw_pkg::bw_err_t                          err_o,
    output bw_pkg::bw_acl_ptr_t                      ptr_o
);

  import bw_pkg::*;

  // ===========================================================================
  // Input registers
  // ===========================================================================

  bw_init_t    init_q;
  bw_mop_t     mop_q;
  logic        go_q;
  bw_slot_t    slot_q;
  bw_acl_key_t key_q;
  bw_err_t     err_q;
  bw_acl_ptr_t ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= '0;
      mop_q  <= '0;
      go_q   <= 1'b0;
      slot_q <= '0;
      err_q  <= '0;
      ptr_q  <= '0;
    end else begin
      init_q <= init_i;
      mop_q  <= mop_i;
      go_q   <= go_i;
      slot_q <= slot_i;
      err_q  <= err_i;
      ptr_q  <= ptr_i;
    end
  end

  always_ff @(posedge clk) begin
    key_q <= key_i;
  end

  // ===========================================================================
  // Level, fed by its own outputs
  // ===========================================================================

  // The child select of the level addresses the level again, which stands in
  // for level k addressing level k + 1 of the same geometry. The slot, key and
  // error come from registers, as from the level before, so only the pointer
  // is fed back and the start select drives no more than its bits.
  bw_slot_t                 slot_next;
  bw_acl_key_t              key_next;
  bw_err_t                  err_next;
  bw_acl_ptr_t              ptr_next;
  bw_acl_ptr_t              ptr_in;
  logic                     node_done;
  logic                     hash_done;
  logic                     desc_done;
  bw_rd_ret_t               rd_ret;
  logic                     node_sbe;
  logic                     node_dbe;
  logic        [ADDR_W-1:0] node_err_addr;
  logic                     hash_sbe;
  logic                     hash_dbe;
  logic        [ADDR_W-1:0] hash_err_addr;
  logic                     desc_sbe;
  logic                     desc_dbe;
  logic        [ADDR_W-1:0] desc_err_addr;

  assign ptr_in = go_q ? ptr_q : ptr_next;

  bw_acl_level #(
      .CFG     (CFG),
      .LEVEL   (LEVEL),
      .mop_t   (bw_mop_t),
      .rd_ret_t(bw_rd_ret_t)
  ) u_level (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_i         (init_q),
      .mop_i          (mop_q),
      .node_done_o    (node_done),
      .hash_done_o    (hash_done),
      .desc_done_o    (desc_done),
      .rd_ret_o       (rd_ret),
      .node_sbe_o     (node_sbe),
      .node_dbe_o     (node_dbe),
      .node_err_addr_o(node_err_addr),
      .hash_sbe_o     (hash_sbe),
      .hash_dbe_o     (hash_dbe),
      .hash_err_addr_o(hash_err_addr),
      .desc_sbe_o     (desc_sbe),
      .desc_dbe_o     (desc_dbe),
      .desc_err_addr_o(desc_err_addr),
      .slot_i         (slot_q),
      .key_i          (key_q),
      .err_i          (err_q),
      .ptr_i          (ptr_in),
      .slot_o         (slot_next),
      .key_o          (key_next),
      .err_o          (err_next),
      .ptr_o          (ptr_next)
  );

  // ===========================================================================
  // Output registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      node_done_o <= 1'b0;
      hash_done_o <= 1'b0;
      desc_done_o <= 1'b0;
      rd_ret_o    <= '0;
      node_sbe_o  <= 1'b0;
      node_dbe_o  <= 1'b0;
      hash_sbe_o  <= 1'b0;
      hash_dbe_o  <= 1'b0;
      desc_sbe_o  <= 1'b0;
      desc_dbe_o  <= 1'b0;
      slot_o      <= '0;
      err_o       <= '0;
      ptr_o       <= '0;
    end else begin
      node_done_o <= node_done;
      hash_done_o <= hash_done;
      desc_done_o <= desc_done;
      rd_ret_o    <= rd_ret;
      node_sbe_o  <= node_sbe;
      node_dbe_o  <= node_dbe;
      hash_sbe_o  <= hash_sbe;
      hash_dbe_o  <= hash_dbe;
      desc_sbe_o  <= desc_sbe;
      desc_dbe_o  <= desc_dbe;
      slot_o      <= slot_next;
      err_o       <= err_next;
      ptr_o       <= ptr_next;
    end
  end

  always_ff @(posedge clk) begin
    node_err_addr_o <= node_err_addr;
    hash_err_addr_o <= hash_err_addr;
    desc_err_addr_o <= desc_err_addr;
    key_o           <= key_next;
  end

  // ===========================================================================
  // Parameter checks
  // ===========================================================================

  if (LEVEL < 0 || LEVEL >= ACL_LEVELS) begin : g_level_range
    $error("bw_acl_pnr_loop: LEVEL %0d is not a walk level", LEVEL);
  end

endmodule
