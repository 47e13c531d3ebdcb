// =============================================================================
// bw_lpm_walk.sv : node stages of one family's trie walk
// =============================================================================

module bw_lpm_walk #(
    parameter  bw_pkg::bw_cfg_t CFG      = bw_pkg::BW_CFG_DEFAULT,
    parameter  bit              IPV6     = 1'b0,
    parameter  int              LAG      = 0,
    parameter  int              WAIT     = 0,
    parameter  int              L0P_HOLD = 0,
    parameter  type             mop_t    = bw_pkg::bw_mop_t,
    parameter  type             rd_ret_t = bw_pkg::bw_rd_ret_t,
    localparam int              LAST     = bw_pkg::lpm_last_stage(IPV6),
    localparam int              TAG_W    = bw_lpm_pkg::TAG_W
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  bw_pkg::bw_init_t                      init_i,
    input  mop_t                                  mop_i,
    output logic             [          LAST-1:1] walk_done_o,
    output rd_ret_t                               walk_rd_ret_o    [1:LAST-1],
    output logic             [          LAST-1:1] walk_err_sbe_o,
    output logic             [          LAST-1:1] walk_err_dbe_o,
    output logic             [bw_pkg::ADDR_W-1:0] walk_err_addr_o  [1:LAST-1],
    output logic             [            LAST:1] prefix_done_o,
    output rd_ret_t                               prefix_rd_ret_o  [  1:LAST],
    output logic             [            LAST:1] prefix_err_sbe_o,
    output logic             [            LAST:1] prefix_err_dbe_o,
    output logic             [bw_pkg::ADDR_W-1:0] prefix_err_addr_o[  1:LAST],

    // level-0 walk word, decode cycle
    input bw_pkg::bw_slot_t                     l0_slot_i,
    input logic                                 l0_lookup_i,
    input logic                                 l0_ipv6_i,
    input logic             [            127:0] l0_dst_i,
    input logic                                 l0_child_v_i,
    input logic             [bw_pkg::PTR_W-1:0] l0_child_i,
    input logic                                 l0_dbe_i,
    input logic             [        TAG_W-1:0] l0_tag_i,

    // level-0 prefix word, decode cycle
    input logic                     l0p_hit_i,
    input logic                     l0p_dbe_i,
    input logic                     l0p_ipv6_i,
    input logic [        TAG_W-1:0] l0p_tag_i,
    input logic [bw_pkg::PTR_W-1:0] l0p_res_i,

    // meeting cycle
    output bw_pkg::bw_slot_t                     slot_o,
    output logic                                 ipv6_o,
    output bw_pkg::bw_err_t                      err_o,
    output logic             [        TAG_W-1:0] tag_o,
    output logic                                 best_v_o,
    output logic             [bw_pkg::PTR_W-1:0] best_o,
    output bw_pkg::bw_err_t                      best_err_o,
    output logic             [        TAG_W-1:0] best_tag_o
);

  import bw_pkg::*;
  import bw_lpm_pkg::*;

  function automatic int node_aw(input int stage);
    if (IPV6) return CFG.lpm_deep_aw;
    case (stage)
      1:       return CFG.lpm_n1_aw;
      2:       return CFG.lpm_n2_aw;
      default: return CFG.lpm_n3_aw;
    endcase
  endfunction

  typedef struct packed {
    logic             hit;
    logic             dbe;
    logic             ipv6;
    logic [TAG_W-1:0] tag;
  } l0_match_t;

  typedef struct packed {
    bw_slot_t         slot;
    logic             ipv6;
    bw_err_t          err;
    logic [TAG_W-1:0] tag;
  } tail_t;

  typedef struct packed {
    logic             best_v;
    bw_err_t          err;
    logic [TAG_W-1:0] tag;
  } match_t;

  tail_t                meet_tail;
  match_t               meet_match;
  logic     [PTR_W-1:0] meet_best;

  // Walk and best match between levels, index 0 leaves level 0. The last
  // stage passes the walk state through, which Verilator takes for a loop
  // unless the arrays are split.
  bw_slot_t             walk_slot  [LAST+1]  /* verilator split_var */;
  logic                 walk       [LAST+1]  /* verilator split_var */;
  logic     [PTR_W-1:0] walk_addr  [LAST+1]  /* verilator split_var */;
  logic     [CNT_W-1:0] walk_count [LAST+1]  /* verilator split_var */;
  logic     [CHUNK-1:0] walk_bits  [LAST+1]  /* verilator split_var */;
  logic                 walk_ipv6  [LAST+1]  /* verilator split_var */;
  logic     [    127:0] walk_dst   [LAST+1]  /* verilator split_var */;
  bw_err_t              walk_err   [LAST+1]  /* verilator split_var */;
  logic     [TAG_W-1:0] walk_tag   [LAST+1]  /* verilator split_var */;
  logic                 best_v     [LAST+1]  /* verilator split_var */;
  logic     [PTR_W-1:0] best       [LAST+1]  /* verilator split_var */;
  bw_err_t              best_err   [LAST+1]  /* verilator split_var */;
  logic     [TAG_W-1:0] best_tag   [LAST+1]  /* verilator split_var */;

  // =========================================================================
  // Level 0 of the family
  // =========================================================================

  // Stage 1 stops the walk of an uncorrectable word, and its child row has
  // no rank. A lookup of the other family leaves this walk empty.
  logic                 mine;

  assign mine          = l0_ipv6_i == IPV6;
  assign walk_slot[0]  = l0_slot_i;
  assign walk[0]       = l0_lookup_i && mine && l0_child_v_i;
  assign walk_addr[0]  = l0_child_i;
  assign walk_count[0] = '0;
  assign walk_bits[0]  = '0;
  assign walk_ipv6[0]  = l0_ipv6_i;
  assign walk_dst[0]   = l0_dst_i;

  always_comb begin
    walk_err[0] = '0;
    if (l0_lookup_i && mine && l0_dbe_i) begin
      walk_err[0].dbe  = 1'b1;
      walk_err[0].bank = BK_LPM_L0;
    end
  end

  // level-0 prefix match to the first merge cycle of this walk
  l0_match_t             l0p_match_in;
  l0_match_t             l0p_match;
  logic      [PTR_W-1:0] l0p_res;

  assign l0p_match_in = '{hit: l0p_hit_i, dbe: l0p_dbe_i, ipv6: l0p_ipv6_i, tag: l0p_tag_i};

  if (L0P_HOLD == 0) begin : g_l0p_now
    assign l0p_match = l0p_match_in;
    assign l0p_res   = l0p_res_i;
  end else begin : g_l0p_hold
    l0_match_t l0p_hold[L0P_HOLD];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int i = 0; i < L0P_HOLD; i++) begin
          l0p_hold[i] <= '0;
        end
      end else begin
        l0p_hold[0] <= l0p_match_in;
        for (int i = 1; i < L0P_HOLD; i++) begin
          l0p_hold[i] <= l0p_hold[i-1];
        end
      end
    end

    bw_delay #(
        .data_t(logic [PTR_W-1:0]),
        .CYCLES(L0P_HOLD)
    ) u_l0p_res (
        .clk (clk),
        .din (l0p_res_i),
        .dout(l0p_res)
    );

    assign l0p_match = l0p_hold[L0P_HOLD-1];
  end

  assign best_v[0] = l0p_match.hit && l0p_match.ipv6 == IPV6;
  assign best[0]   = l0p_res;

  always_comb begin
    best_err[0] = '0;
    if (l0p_match.dbe && l0p_match.ipv6 == IPV6) begin
      best_err[0].dbe  = 1'b1;
      best_err[0].bank = BK_LPM_L0P;
    end
  end

`ifndef SYNTHESIS
  assign walk_tag[0] = l0_tag_i;
  assign best_tag[0] = l0p_match.tag;
`else
  assign walk_tag[0] = '0;
  assign best_tag[0] = '0;
`endif

  // =========================================================================
  // Node stages, the last one without a walk array
  // =========================================================================

  for (genvar s = 1; s <= LAST; s++) begin : g_stage
    localparam bit WALK = s < LAST;
    localparam int AW = node_aw(s);

    logic                 walk_done;
    rd_ret_t              walk_ret;
    logic                 walk_sbe;
    logic                 walk_dbe;
    logic    [ADDR_W-1:0] walk_err_addr;
    logic                 unused_addr;

    assign unused_addr = ^walk_addr[s-1][PTR_W-1:AW];

    bw_lpm_stage #(
        .STAGE   (s),
        .IPV6    (IPV6),
        .WALK    (WALK),
        .DEPTH   (1 << AW),
        .LAG     (LAG),
        .mop_t   (mop_t),
        .rd_ret_t(rd_ret_t)
    ) u_stage (
        .clk              (clk),
        .rst_n            (rst_n),
        .init_i           (init_i),
        .mop_i            (mop_i),
        .walk_done_o      (walk_done),
        .walk_rd_ret_o    (walk_ret),
        .walk_err_sbe_o   (walk_sbe),
        .walk_err_dbe_o   (walk_dbe),
        .walk_err_addr_o  (walk_err_addr),
        .prefix_done_o    (prefix_done_o[s]),
        .prefix_rd_ret_o  (prefix_rd_ret_o[s]),
        .prefix_err_sbe_o (prefix_err_sbe_o[s]),
        .prefix_err_dbe_o (prefix_err_dbe_o[s]),
        .prefix_err_addr_o(prefix_err_addr_o[s]),
        .slot_i           (walk_slot[s-1]),
        .walk_i           (walk[s-1]),
        .addr_i           (walk_addr[s-1][AW-1:0]),
        .rank_count_i     (walk_count[s-1]),
        .rank_bits_i      (walk_bits[s-1]),
        .ipv6_i           (walk_ipv6[s-1]),
        .dst_i            (walk_dst[s-1]),
        .err_i            (walk_err[s-1]),
        .tag_i            (walk_tag[s-1]),
        .best_v_i         (best_v[s-1]),
        .best_i           (best[s-1]),
        .best_err_i       (best_err[s-1]),
        .best_tag_i       (best_tag[s-1]),
        .slot_o           (walk_slot[s]),
        .walk_o           (walk[s]),
        .addr_o           (walk_addr[s]),
        .rank_count_o     (walk_count[s]),
        .rank_bits_o      (walk_bits[s]),
        .ipv6_o           (walk_ipv6[s]),
        .dst_o            (walk_dst[s]),
        .err_o            (walk_err[s]),
        .tag_o            (walk_tag[s]),
        .best_v_o         (best_v[s]),
        .best_o           (best[s]),
        .best_err_o       (best_err[s]),
        .best_tag_o       (best_tag[s])
    );

    if (WALK) begin : g_walk_source
      assign walk_done_o[s]     = walk_done;
      assign walk_rd_ret_o[s]   = walk_ret;
      assign walk_err_sbe_o[s]  = walk_sbe;
      assign walk_err_dbe_o[s]  = walk_dbe;
      assign walk_err_addr_o[s] = walk_err_addr;
    end else begin : g_no_walk
      logic unused_walk;

      assign unused_walk = ^{walk_done, walk_ret, walk_sbe, walk_dbe, walk_err_addr};
    end
  end

  // The last stage has no child, and its key is spent
  logic unused_tail;

  assign unused_tail = ^{walk[LAST],
                         walk_addr[LAST],
                         walk_count[LAST],
                         walk_bits[LAST],
                         walk_dst[LAST]};

  // =========================================================================
  // Walk end to the meeting cycle
  // =========================================================================

  // The walk state waits LAG cycles for the best match of its last level,
  // and both wait WAIT cycles for the other walk.
  tail_t  tail_in;
  match_t match_in;

  assign tail_in = '{
          slot: walk_slot[LAST],
          ipv6: walk_ipv6[LAST],
          err: walk_err[LAST],
          tag: walk_tag[LAST]
      };
  assign match_in = '{best_v: best_v[LAST], err: best_err[LAST], tag: best_tag[LAST]};

  if (LAG + WAIT == 0) begin : g_tail_now
    assign meet_tail = tail_in;
  end else begin : g_tail_wait
    tail_t tail_line[LAG+WAIT];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int i = 0; i < LAG + WAIT; i++) begin
          tail_line[i] <= '0;
        end
      end else begin
        tail_line[0] <= tail_in;
        for (int i = 1; i < LAG + WAIT; i++) begin
          tail_line[i] <= tail_line[i-1];
        end
      end
    end

    assign meet_tail = tail_line[LAG+WAIT-1];
  end

  if (WAIT == 0) begin : g_match_now
    assign meet_match = match_in;
    assign meet_best  = best[LAST];
  end else begin : g_match_wait
    match_t match_line[WAIT];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int i = 0; i < WAIT; i++) begin
          match_line[i] <= '0;
        end
      end else begin
        match_line[0] <= match_in;
        for (int i = 1; i < WAIT; i++) begin
          match_line[i] <= match_line[i-1];
        end
      end
    end

    bw_delay #(
        .data_t(logic [PTR_W-1:0]),
        .CYCLES(WAIT)
    ) u_best (
        .clk (clk),
        .din (best[LAST]),
        .dout(meet_best)
    );

    assign meet_match = match_line[WAIT-1];
  end

  if (L0P_HOLD < 0) begin : g_l0p_hold_check
    $error(
        "bw_lpm_walk: level-0 prefix decodes %0d cycles after the merge of walk %0d",
        -L0P_HOLD,
        IPV6
    );
  end

  assign slot_o     = meet_tail.slot;
  assign ipv6_o     = meet_tail.ipv6;
  assign err_o      = meet_tail.err;
  assign tag_o      = meet_tail.tag;
  assign best_v_o   = meet_match.best_v;
  assign best_o     = meet_best;
  assign best_err_o = meet_match.err;
  assign best_tag_o = meet_match.tag;

endmodule
