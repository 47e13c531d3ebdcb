// =============================================================================
// bw_lpm_pnr_stage.sv : LPM stage pair for placed timing
// =============================================================================

module bw_lpm_pnr_stage #(
    parameter  bw_pkg::bw_cfg_t CFG         = bw_pkg::BW_CFG_DEFAULT,
    parameter  int              FRONT_DEPTH = 2,
    localparam int              FRONT_AW    = $clog2(FRONT_DEPTH),
    localparam int              TAG_W       = bw_lpm_pkg::TAG_W,
    localparam int              CNT_W       = bw_lpm_pkg::CNT_W,
    localparam int              CHUNK       = bw_lpm_pkg::CHUNK
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  bw_pkg::bw_init_t                        init_i,
    input  bw_pkg::bw_mop_t                         mop_i,
    input  bw_pkg::bw_slot_t                        slot_i,
    input  logic                                    walk_i,
    input  logic               [      FRONT_AW-1:0] addr_i,
    input  logic               [         CNT_W-1:0] rank_count_i,
    input  logic               [         CHUNK-1:0] rank_bits_i,
    input  logic                                    ipv6_i,
    input  logic               [             127:0] dst_i,
    input  bw_pkg::bw_err_t                         err_i,
    input  logic               [         TAG_W-1:0] tag_i,
    input  logic                                    best_v_i,
    input  logic               [ bw_pkg::PTR_W-1:0] best_i,
    input  bw_pkg::bw_err_t                         best_err_i,
    input  logic               [         TAG_W-1:0] best_tag_i,
    output logic               [               3:0] done_o,
    output bw_pkg::bw_rd_ret_t                      rd_ret_o,
    output logic               [               3:0] err_sbe_o,
    output logic               [               3:0] err_dbe_o,
    output logic               [bw_pkg::ADDR_W-1:0] err_addr_o,
    output bw_pkg::bw_slot_t                        slot_o,
    output logic                                    walk_o,
    output logic               [ bw_pkg::PTR_W-1:0] addr_o,
    output logic               [         CNT_W-1:0] rank_count_o,
    output logic               [         CHUNK-1:0] rank_bits_o,
    output logic                                    ipv6_o,
    output logic               [             127:0] dst_o,
    output bw_pkg::bw_err_t                         err_o,
    output logic               [         TAG_W-1:0] tag_o,
    output logic                                    best_v_o,
    output logic               [ bw_pkg::PTR_W-1:0] best_o,
    output bw_pkg::bw_err_t                         best_err_o,
    output logic               [         TAG_W-1:0] best_tag_o
);

  import bw_pkg::*;

  localparam int BACK_AW = CFG.lpm_n2_aw;
  localparam int LAG = lpm_lag(CFG, 1'b0);

  // ===========================================================================
  // Input registers
  // ===========================================================================

  bw_init_t                init_q;
  bw_mop_t                 mop_q;
  bw_slot_t                slot_q;
  logic                    walk_q;
  logic     [FRONT_AW-1:0] addr_q;
  logic     [   CNT_W-1:0] rank_count_q;
  logic     [   CHUNK-1:0] rank_bits_q;
  logic                    ipv6_q;
  logic     [       127:0] dst_q;
  bw_err_t                 err_q;
  logic     [   TAG_W-1:0] tag_q;
  logic                    best_v_q;
  logic     [   PTR_W-1:0] best_q;
  bw_err_t                 best_err_q;
  logic     [   TAG_W-1:0] best_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q     <= '0;
      mop_q      <= '0;
      slot_q     <= '0;
      walk_q     <= 1'b0;
      err_q      <= '0;
      best_v_q   <= 1'b0;
      best_err_q <= '0;
    end else begin
      init_q     <= init_i;
      mop_q      <= mop_i;
      slot_q     <= slot_i;
      walk_q     <= walk_i;
      err_q      <= err_i;
      best_v_q   <= best_v_i;
      best_err_q <= best_err_i;
    end
  end

  always_ff @(posedge clk) begin
    addr_q       <= addr_i;
    rank_count_q <= rank_count_i;
    rank_bits_q  <= rank_bits_i;
    ipv6_q       <= ipv6_i;
    dst_q        <= dst_i;
    tag_q        <= tag_i;
    best_q       <= best_i;
    best_tag_q   <= best_tag_i;
  end

  // ===========================================================================
  // Front stage with two-row banks
  // ===========================================================================

  // bank events, walk and prefix bank of the front stage, then of the back
  logic       [       3:0] done;
  bw_rd_ret_t              rd_ret       [4];
  logic       [       3:0] err_sbe;
  logic       [       3:0] err_dbe;
  logic       [ADDR_W-1:0] err_addr     [4];

  bw_slot_t                mid_slot;
  logic                    mid_walk;
  logic       [ PTR_W-1:0] mid_addr;
  logic       [ CNT_W-1:0] mid_count;
  logic       [ CHUNK-1:0] mid_bits;
  logic                    mid_ipv6;
  logic       [     127:0] mid_dst;
  bw_err_t                 mid_err;
  logic       [ TAG_W-1:0] mid_tag;
  logic                    mid_best_v;
  logic       [ PTR_W-1:0] mid_best;
  bw_err_t                 mid_best_err;
  logic       [ TAG_W-1:0] mid_best_tag;
  logic                    unused_mid;

  assign unused_mid = ^mid_addr[PTR_W-1:BACK_AW];

  bw_lpm_stage #(
      .STAGE(1),
      .IPV6 (1'b0),
      .WALK (1'b1),
      .DEPTH(FRONT_DEPTH),
      .LAG  (LAG)
  ) u_front (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_i           (init_q),
      .mop_i            (mop_q),
      .walk_done_o      (done[0]),
      .walk_rd_ret_o    (rd_ret[0]),
      .walk_err_sbe_o   (err_sbe[0]),
      .walk_err_dbe_o   (err_dbe[0]),
      .walk_err_addr_o  (err_addr[0]),
      .prefix_done_o    (done[1]),
      .prefix_rd_ret_o  (rd_ret[1]),
      .prefix_err_sbe_o (err_sbe[1]),
      .prefix_err_dbe_o (err_dbe[1]),
      .prefix_err_addr_o(err_addr[1]),
      .slot_i           (slot_q),
      .walk_i           (walk_q),
      .addr_i           (addr_q),
      .rank_count_i     (rank_count_q),
      .rank_bits_i      (rank_bits_q),
      .ipv6_i           (ipv6_q),
      .dst_i            (dst_q),
      .err_i            (err_q),
      .tag_i            (tag_q),
      .best_v_i         (best_v_q),
      .best_i           (best_q),
      .best_err_i       (best_err_q),
      .best_tag_i       (best_tag_q),
      .slot_o           (mid_slot),
      .walk_o           (mid_walk),
      .addr_o           (mid_addr),
      .rank_count_o     (mid_count),
      .rank_bits_o      (mid_bits),
      .ipv6_o           (mid_ipv6),
      .dst_o            (mid_dst),
      .err_o            (mid_err),
      .tag_o            (mid_tag),
      .best_v_o         (mid_best_v),
      .best_o           (mid_best),
      .best_err_o       (mid_best_err),
      .best_tag_o       (mid_best_tag)
  );

  // ===========================================================================
  // Measured stage, node banks of the build
  // ===========================================================================

  bw_slot_t             back_slot;
  logic                 back_walk;
  logic     [PTR_W-1:0] back_addr;
  logic     [CNT_W-1:0] back_count;
  logic     [CHUNK-1:0] back_bits;
  logic                 back_ipv6;
  logic     [    127:0] back_dst;
  bw_err_t              back_err;
  logic     [TAG_W-1:0] back_tag;
  logic                 back_best_v;
  logic     [PTR_W-1:0] back_best;
  bw_err_t              back_best_err;
  logic     [TAG_W-1:0] back_best_tag;

  bw_lpm_stage #(
      .STAGE(2),
      .IPV6 (1'b0),
      .WALK (1'b1),
      .DEPTH(1 << BACK_AW),
      .LAG  (LAG)
  ) u_back (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_i           (init_q),
      .mop_i            (mop_q),
      .walk_done_o      (done[2]),
      .walk_rd_ret_o    (rd_ret[2]),
      .walk_err_sbe_o   (err_sbe[2]),
      .walk_err_dbe_o   (err_dbe[2]),
      .walk_err_addr_o  (err_addr[2]),
      .prefix_done_o    (done[3]),
      .prefix_rd_ret_o  (rd_ret[3]),
      .prefix_err_sbe_o (err_sbe[3]),
      .prefix_err_dbe_o (err_dbe[3]),
      .prefix_err_addr_o(err_addr[3]),
      .slot_i           (mid_slot),
      .walk_i           (mid_walk),
      .addr_i           (mid_addr[BACK_AW-1:0]),
      .rank_count_i     (mid_count),
      .rank_bits_i      (mid_bits),
      .ipv6_i           (mid_ipv6),
      .dst_i            (mid_dst),
      .err_i            (mid_err),
      .tag_i            (mid_tag),
      .best_v_i         (mid_best_v),
      .best_i           (mid_best),
      .best_err_i       (mid_best_err),
      .best_tag_i       (mid_best_tag),
      .slot_o           (back_slot),
      .walk_o           (back_walk),
      .addr_o           (back_addr),
      .rank_count_o     (back_count),
      .rank_bits_o      (back_bits),
      .ipv6_o           (back_ipv6),
      .dst_o            (back_dst),
      .err_o            (back_err),
      .tag_o            (back_tag),
      .best_v_o         (back_best_v),
      .best_o           (back_best),
      .best_err_o       (back_best_err),
      .best_tag_o       (back_best_tag)
  );

  // ===========================================================================
  // Output registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_o     <= '0;
      rd_ret_o   <= '0;
      err_sbe_o  <= '0;
      err_dbe_o  <= '0;
      slot_o     <= '0;
      walk_o     <= 1'b0;
      err_o      <= '0;
      best_v_o   <= 1'b0;
      best_err_o <= '0;
    end else begin
      done_o     <= done;
      rd_ret_o   <= rd_ret[0] | rd_ret[1] | rd_ret[2] | rd_ret[3];
      err_sbe_o  <= err_sbe;
      err_dbe_o  <= err_dbe;
      slot_o     <= back_slot;
      walk_o     <= back_walk;
      err_o      <= back_err;
      best_v_o   <= back_best_v;
      best_err_o <= back_best_err;
    end
  end

  // an uncorrectable word of the measured stage first
  logic [ADDR_W-1:0] err_addr_next;

  always_comb begin
    if (err_dbe[2]) begin
      err_addr_next = err_addr[2];
    end else if (err_dbe[3]) begin
      err_addr_next = err_addr[3];
    end else if (err_dbe[1]) begin
      err_addr_next = err_addr[1];
    end else begin
      err_addr_next = err_addr[0];
    end
  end

  always_ff @(posedge clk) begin
    err_addr_o   <= err_addr_next;
    addr_o       <= back_addr;
    rank_count_o <= back_count;
    rank_bits_o  <= back_bits;
    ipv6_o       <= back_ipv6;
    dst_o        <= back_dst;
    tag_o        <= back_tag;
    best_o       <= back_best;
    best_tag_o   <= back_best_tag;
  end

endmodule
