// =============================================================================
// bw_lpm.sv : tree-bitmap longest-prefix match
// =============================================================================

module bw_lpm #(
    parameter bw_pkg::bw_cfg_t CFG       = bw_pkg::BW_CFG_DEFAULT,
    parameter type             keys_t    = bw_pkg::bw_keys_t,
    parameter type             lpm_out_t = bw_pkg::bw_lpm_out_t,
    parameter type             mop_t     = bw_pkg::bw_mop_t,
    parameter type             rd_ret_t  = bw_pkg::bw_rd_ret_t
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  bw_pkg::bw_init_t                        init_i,
    input  mop_t                                    mop_i,
    output logic                [bw_pkg::BANKS-1:0] done_o,
    output rd_ret_t                                 rd_ret_o,
    output bw_pkg::bw_ecc_evt_t                     ecc_evt_o,
    input  bw_pkg::bw_slot_t                        slot_i,
    // only the route key is read
    /* verilator lint_off UNUSEDSIGNAL */
    input  keys_t                                   keys_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output bw_pkg::bw_slot_t                        slot_o,
    output lpm_out_t                                lpm_o
);

  import bw_pkg::*;
  import bw_lpm_pkg::*;

  localparam int L0_AW = 2 + CFG.vrf_bits + STRIDE;
  localparam int RES_AW = CFG.lpm_res_aw;
  localparam int L0_WALK_W = $bits(bw_lpm_l0_walk_t);
  localparam int L0_PREFIX_W = $bits(bw_lpm_l0_pfx_t);
  localparam int WALK_W = $bits(bw_lpm_walk_t);
  localparam int PREFIX_W = $bits(bw_lpm_pfx_t);
  localparam int RESULT_W = $bits(bw_lpm_res_word_t);
  localparam int LEVELS = LPM_STAGES + 1;
  localparam int RET_W = $bits(rd_ret_t);
  localparam int RET_PARTS = 5;
  localparam int RET_PART_W = (RET_W + RET_PARTS - 1) / RET_PARTS;

  // Bank sources in bank order: the walk arrays and the result array, then
  // the prefix arrays
  localparam int RES_SOURCE = LEVELS;
  localparam int PREFIX_SOURCE = LEVELS + 1;
  localparam int SOURCES = 2 * LEVELS + 1;

  function automatic int node_aw(input int stage);
    case (stage)
      1:       return CFG.lpm_n1_aw;
      2:       return CFG.lpm_n2_aw;
      3:       return CFG.lpm_n3_aw;
      default: return CFG.lpm_deep_aw;
    endcase
  endfunction

  function automatic int level_depth(input int level);
    return (level == 0) ? (1 << L0_AW) : (1 << node_aw(level));
  endfunction

  // cycles from the access of a level to its walk decode
  function automatic int walk_cycles(input int level);
    return tbl_lat(lpm_walk_bank(level), level_depth(level), (level == 0) ? L0_WALK_W : WALK_W, 1);
  endfunction

  // cycles from the access of a level to its prefix decode
  function automatic int prefix_cycles(input int level);
    return
        lpm_pfx_lat(lpm_pfx_bank(level), level_depth(level), (level == 0) ? L0_PREFIX_W : PREFIX_W);
  endfunction

  // cycles the best match follows the walk
  function automatic int match_lag();
    int lag;
    lag = 0;
    for (int level = 0; level < LEVELS; level++) begin
      if (prefix_cycles(level) - walk_cycles(level) > lag) begin
        lag = prefix_cycles(level) - walk_cycles(level);
      end
    end
    return lag;
  endfunction

  function automatic int access_cycle(input int level);
    int cycle;
    cycle = 0;
    for (int k = 0; k < level; k++) begin
      cycle += walk_cycles(k);
    end
    return cycle;
  endfunction

  // first level whose cycles differ from those of bw_pkg, -1 for none
  function automatic int level_off();
    for (int level = 0; level < LEVELS; level++) begin
      if (walk_cycles(
              level
          ) != lpm_walk_cycles(
              CFG, level
          ) || prefix_cycles(
              level
          ) != lpm_pfx_cycles(
              CFG, level
          )) begin
        return level;
      end
    end
    return -1;
  endfunction

  function automatic int bank_of(input int source);
    if (source < PREFIX_SOURCE) return int'(BK_LPM_L0) + source;
    return int'(BK_LPM_L0P) + source - PREFIX_SOURCE;
  endfunction

  localparam int LAG = match_lag();
  localparam int L0_CYCLES = walk_cycles(0);
  localparam int L0P_CYCLES = prefix_cycles(0);
  localparam int L0P_HOLD = L0_CYCLES + LAG - L0P_CYCLES;
  localparam bw_stages_t L0P_ST = tbl_stages(int'(BK_LPM_L0P), 1 << L0_AW, L0_PREFIX_W, 1);
  localparam int RES_LAT = tbl_lat(int'(BK_LPM_RES), 1 << RES_AW, RESULT_W, 1);
  localparam int UNIT_LAT = access_cycle(LEVELS) + LAG + RES_LAT + 1;

  // ===========================================================================
  // Bank events, indexed by source
  // ===========================================================================

  logic     [SOURCES-1:0] bank_done;
  rd_ret_t                bank_ret  [SOURCES];
  logic     [SOURCES-1:0] bank_sbe;
  logic     [SOURCES-1:0] bank_dbe;
  logic     [ ADDR_W-1:0] bank_addr [SOURCES];

  // ===========================================================================
  // Walk and best match between levels, index 0 leaves level 0
  // ===========================================================================

  bw_slot_t               walk_slot [ LEVELS];
  logic                   walk      [ LEVELS];
  logic     [  PTR_W-1:0] walk_addr [ LEVELS];
  logic     [  CNT_W-1:0] walk_count[ LEVELS];
  logic     [  CHUNK-1:0] walk_bits [ LEVELS];
  logic                   walk_ipv6 [ LEVELS];
  logic     [      127:0] walk_dst  [ LEVELS];
  bw_err_t                walk_err  [ LEVELS];
  logic     [  TAG_W-1:0] walk_tag  [ LEVELS];
  logic                   best_v    [ LEVELS];
  logic     [  PTR_W-1:0] best      [ LEVELS];
  bw_err_t                best_err  [ LEVELS];
  logic     [  TAG_W-1:0] best_tag  [ LEVELS];

  // ===========================================================================
  // Lookup tag
  // ===========================================================================

  // The tag numbers the slots in entry order and only feeds the assertions,
  // so synthesis ties it off.
  logic     [  TAG_W-1:0] tag;

`ifndef SYNTHESIS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag <= '0;
    end else begin
      tag <= tag + 1'b1;
    end
  end
`else
  assign tag = '0;
`endif

  // ===========================================================================
  // Level 0 banks
  // ===========================================================================

  logic                              l0_lookup;
  logic [L0_AW-1:0]                  l0_addr;
  logic                              l0_go;
  logic                              l0p_go;
  logic [      0:0][  L0_WALK_W-1:0] l0_rdata;
  logic [      0:0]                  l0_sbe;
  logic [      0:0]                  l0_dbe;
  logic [      0:0][L0_PREFIX_W-1:0] l0p_rdata;
  logic [      0:0]                  l0p_sbe;
  logic [      0:0]                  l0p_dbe;
  logic                              unused_l0_sbe;

  assign l0_lookup = slot_i.hdr && keys_i.route_key.valid;
  assign l0_go = slot_i.maint && slot_i.mask[BK_LPM_L0];
  assign l0p_go = slot_i.maint && slot_i.mask[BK_LPM_L0P];
  assign l0_addr = {
    slot_i.version,
    keys_i.route_key.ipv6,
    keys_i.route_key.vrf[CFG.vrf_bits-1:0],
    keys_i.route_key.dst[127-:STRIDE]
  };
  assign unused_l0_sbe = ^{l0_sbe, l0p_sbe};

  bw_tbl_bank #(
      .BANK    (int'(BK_LPM_L0)),
      .DEPTH   (1 << L0_AW),
      .DATA_W  (L0_WALK_W),
      .mop_t   (mop_t),
      .rd_ret_t(rd_ret_t)
  ) u_l0_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_i),
      .mop_i     (mop_i),
      .mnt_go_i  (l0_go),
      .lk_en_i   (l0_lookup),
      .lk_addr_i (l0_addr),
      .rdata_o   (l0_rdata),
      .sbe_o     (l0_sbe),
      .dbe_o     (l0_dbe),
      .done_o    (bank_done[0]),
      .rd_ret_o  (bank_ret[0]),
      .err_sbe_o (bank_sbe[0]),
      .err_dbe_o (bank_dbe[0]),
      .err_addr_o(bank_addr[0])
  );

  bw_tbl_bank #(
      .BANK    (int'(BK_LPM_L0P)),
      .DEPTH   (1 << L0_AW),
      .DATA_W  (L0_PREFIX_W),
      .mop_t   (mop_t),
      .rd_ret_t(rd_ret_t)
  ) u_l0p_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_i),
      .mop_i     (mop_i),
      .mnt_go_i  (l0p_go),
      .lk_en_i   (l0_lookup),
      .lk_addr_i (l0_addr),
      .rdata_o   (l0p_rdata),
      .sbe_o     (l0p_sbe),
      .dbe_o     (l0p_dbe),
      .done_o    (bank_done[PREFIX_SOURCE]),
      .rd_ret_o  (bank_ret[PREFIX_SOURCE]),
      .err_sbe_o (bank_sbe[PREFIX_SOURCE]),
      .err_dbe_o (bank_dbe[PREFIX_SOURCE]),
      .err_addr_o(bank_addr[PREFIX_SOURCE])
  );

  // ===========================================================================
  // Level 0 walk
  // ===========================================================================

  typedef struct packed {
    bw_slot_t         slot;
    logic             lookup;
    logic [TAG_W-1:0] tag;
  } l0_ctrl_t;

  typedef struct packed {
    logic         ipv6;
    logic [127:0] dst;
  } l0_carry_t;

  l0_ctrl_t        l0_line       [L0_CYCLES];
  l0_carry_t       l0_carry_in;
  l0_carry_t       l0_carry_dec;
  logic            l0_lookup_dec;
  logic            l0_dbe_dec;
  bw_lpm_l0_walk_t l0_word_dec;

  // slot and key beside the bank read, up to the decode cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < L0_CYCLES; i++) begin
        l0_line[i] <= '0;
      end
    end else begin
      l0_line[0] <= '{slot: slot_i, lookup: l0_lookup, tag: tag};
      for (int i = 1; i < L0_CYCLES; i++) begin
        l0_line[i] <= l0_line[i-1];
      end
    end
  end

  assign l0_carry_in = '{ipv6: keys_i.route_key.ipv6, dst: keys_i.route_key.dst};

  bw_delay #(
      .data_t(l0_carry_t),
      .CYCLES(L0_CYCLES)
  ) u_l0_carry (
      .clk (clk),
      .din (l0_carry_in),
      .dout(l0_carry_dec)
  );

  assign l0_lookup_dec = l0_line[L0_CYCLES-1].lookup;
  assign l0_dbe_dec    = l0_dbe[0];
  assign l0_word_dec   = bw_lpm_l0_walk_t'(l0_rdata[0]);

  // Walk decode in the cycle the word arrives. Stage 1 stops the walk of an
  // uncorrectable word, and its child row has no rank.
  assign walk_slot[0]  = l0_line[L0_CYCLES-1].slot;
  assign walk[0]       = l0_lookup_dec && l0_word_dec.child_v;
  assign walk_addr[0]  = l0_word_dec.child;
  assign walk_count[0] = '0;
  assign walk_bits[0]  = '0;
  assign walk_ipv6[0]  = l0_carry_dec.ipv6;
  assign walk_dst[0]   = l0_carry_dec.dst;

  always_comb begin
    walk_err[0] = '0;
    if (l0_lookup_dec && l0_dbe_dec) begin
      walk_err[0].dbe  = 1'b1;
      walk_err[0].bank = BK_LPM_L0;
    end
  end

  // ===========================================================================
  // Level 0 prefix
  // ===========================================================================

  typedef struct packed {
    logic             rd;
    logic [TAG_W-1:0] tag;
  } l0_read_t;

  typedef struct packed {
    logic             hit;
    logic             dbe;
    logic [TAG_W-1:0] tag;
  } l0_match_t;

  l0_read_t                   l0p_line      [L0P_CYCLES];
  logic                       l0p_rd_dec;
  logic                       l0p_dbe_dec;
  bw_lpm_l0_pfx_t             l0p_word_dec;
  l0_match_t                  l0p_match_dec;
  l0_match_t                  l0p_match;
  logic           [PTR_W-1:0] l0p_res;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < L0P_CYCLES; i++) begin
        l0p_line[i] <= '0;
      end
    end else begin
      l0p_line[0] <= '{rd: l0_lookup, tag: tag};
      for (int i = 1; i < L0P_CYCLES; i++) begin
        l0p_line[i] <= l0p_line[i-1];
      end
    end
  end

  assign l0p_rd_dec = l0p_line[L0P_CYCLES-1].rd;

  // Prefix word, from the correction register where the bank has one
  if (L0P_ST.ecc) begin : g_l0p_corrected
    assign l0p_dbe_dec  = l0p_dbe[0];
    assign l0p_word_dec = bw_lpm_l0_pfx_t'(l0p_rdata[0]);
  end else begin : g_l0p_register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        l0p_dbe_dec <= 1'b0;
      end else begin
        l0p_dbe_dec <= l0p_dbe[0];
      end
    end

    always_ff @(posedge clk) begin
      l0p_word_dec <= bw_lpm_l0_pfx_t'(l0p_rdata[0]);
    end
  end

  assign l0p_match_dec = '{
          hit: l0p_rd_dec && !l0p_dbe_dec && l0p_word_dec.best_v,
          dbe: l0p_rd_dec && l0p_dbe_dec,
          tag: l0p_line[L0P_CYCLES-1].tag
      };

  // Prefix match to the first merge cycle
  if (L0P_HOLD == 0) begin : g_l0p_now
    assign l0p_match = l0p_match_dec;
    assign l0p_res   = l0p_word_dec.best_res;
  end else begin : g_l0p_hold
    l0_match_t l0p_hold[L0P_HOLD];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int i = 0; i < L0P_HOLD; i++) begin
          l0p_hold[i] <= '0;
        end
      end else begin
        l0p_hold[0] <= l0p_match_dec;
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
        .din (l0p_word_dec.best_res),
        .dout(l0p_res)
    );

    assign l0p_match = l0p_hold[L0P_HOLD-1];
  end

  assign best_v[0] = l0p_match.hit;
  assign best[0]   = l0p_res;

  always_comb begin
    best_err[0] = '0;
    if (l0p_match.dbe) begin
      best_err[0].dbe  = 1'b1;
      best_err[0].bank = BK_LPM_L0P;
    end
  end

  // Level 0 tags
`ifndef SYNTHESIS
  assign walk_tag[0] = l0_line[L0_CYCLES-1].tag;
  assign best_tag[0] = l0p_match.tag;
`else
  assign walk_tag[0] = '0;
  assign best_tag[0] = '0;
`endif

  // ===========================================================================
  // Node stages 1 to 15
  // ===========================================================================

  for (genvar s = 1; s <= LPM_STAGES; s++) begin : g_stage
    localparam int AW = node_aw(s);

    logic unused_addr;

    assign unused_addr = ^walk_addr[s-1][PTR_W-1:AW];

    bw_lpm_stage #(
        .STAGE   (s),
        .DEPTH   (1 << AW),
        .LAG     (LAG),
        .mop_t   (mop_t),
        .rd_ret_t(rd_ret_t)
    ) u_stage (
        .clk              (clk),
        .rst_n            (rst_n),
        .init_i           (init_i),
        .mop_i            (mop_i),
        .walk_done_o      (bank_done[s]),
        .walk_rd_ret_o    (bank_ret[s]),
        .walk_err_sbe_o   (bank_sbe[s]),
        .walk_err_dbe_o   (bank_dbe[s]),
        .walk_err_addr_o  (bank_addr[s]),
        .prefix_done_o    (bank_done[PREFIX_SOURCE+s]),
        .prefix_rd_ret_o  (bank_ret[PREFIX_SOURCE+s]),
        .prefix_err_sbe_o (bank_sbe[PREFIX_SOURCE+s]),
        .prefix_err_dbe_o (bank_dbe[PREFIX_SOURCE+s]),
        .prefix_err_addr_o(bank_addr[PREFIX_SOURCE+s]),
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
  end

  // The last stage never has a child, and its key is spent
  logic unused_tail;

  assign unused_tail = ^{walk[LPM_STAGES],
                         walk_addr[LPM_STAGES],
                         walk_count[LPM_STAGES],
                         walk_bits[LPM_STAGES],
                         walk_ipv6[LPM_STAGES],
                         walk_dst[LPM_STAGES],
                         best[LPM_STAGES][PTR_W-1:RES_AW]};

  // ===========================================================================
  // Walk end to the result access
  // ===========================================================================

  typedef struct packed {
    bw_slot_t         slot;
    bw_err_t          err;
    logic [TAG_W-1:0] tag;
  } tail_t;

  tail_t tail_in;
  tail_t tail;

  assign tail_in = '{
          slot: walk_slot[LPM_STAGES],
          err: walk_err[LPM_STAGES],
          tag: walk_tag[LPM_STAGES]
      };

  // the walk waits LAG cycles for the best match of its last level
  if (LAG == 0) begin : g_tail_now
    assign tail = tail_in;
  end else begin : g_tail_wait
    tail_t tail_line[LAG];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int i = 0; i < LAG; i++) begin
          tail_line[i] <= '0;
        end
      end else begin
        tail_line[0] <= tail_in;
        for (int i = 1; i < LAG; i++) begin
          tail_line[i] <= tail_line[i-1];
        end
      end
    end

    assign tail = tail_line[LAG-1];
  end

  // ===========================================================================
  // Result array
  // ===========================================================================

  bw_slot_t                             res_slot;
  bw_err_t                              res_err;
  logic                                 res_lookup;
  logic                                 res_go;
  logic             [0:0][RESULT_W-1:0] res_rdata;
  logic             [0:0]               res_sbe;
  logic             [0:0]               res_dbe;
  bw_lpm_res_word_t                     res_word;
  logic                                 unused_res;

  // walk banks are numbered below prefix banks
  assign res_slot   = tail.slot;
  assign res_err    = tail.err.dbe ? tail.err : best_err[LPM_STAGES];
  assign res_lookup = best_v[LPM_STAGES] && !res_err.dbe;
  assign res_go     = res_slot.maint && res_slot.mask[BK_LPM_RES];
  assign res_word   = bw_lpm_res_word_t'(res_rdata[0]);
  assign unused_res = res_sbe[0];

  bw_tbl_bank #(
      .BANK    (int'(BK_LPM_RES)),
      .DEPTH   (1 << RES_AW),
      .DATA_W  (RESULT_W),
      .mop_t   (mop_t),
      .rd_ret_t(rd_ret_t)
  ) u_res_bank (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_i    (init_i),
      .mop_i     (mop_i),
      .mnt_go_i  (res_go),
      .lk_en_i   (res_lookup),
      .lk_addr_i (best[LPM_STAGES][RES_AW-1:0]),
      .rdata_o   (res_rdata),
      .sbe_o     (res_sbe),
      .dbe_o     (res_dbe),
      .done_o    (bank_done[RES_SOURCE]),
      .rd_ret_o  (bank_ret[RES_SOURCE]),
      .err_sbe_o (bank_sbe[RES_SOURCE]),
      .err_dbe_o (bank_dbe[RES_SOURCE]),
      .err_addr_o(bank_addr[RES_SOURCE])
  );

  // Result read
  typedef struct packed {
    bw_slot_t slot;
    logic     lookup;
    bw_err_t  err;
  } res_ctrl_t;

  res_ctrl_t res_line      [RES_LAT];
  bw_slot_t  res_slot_rd;
  logic      res_lookup_rd;
  bw_err_t   res_err_rd;
  logic      res_hit;
  logic      out_hit;
  bw_route_t out_route;
  bw_err_t   out_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < RES_LAT; i++) begin
        res_line[i] <= '0;
      end
    end else begin
      res_line[0] <= '{slot: res_slot, lookup: res_lookup, err: res_err};
      for (int i = 1; i < RES_LAT; i++) begin
        res_line[i] <= res_line[i-1];
      end
    end
  end

  assign res_slot_rd   = res_line[RES_LAT-1].slot;
  assign res_lookup_rd = res_line[RES_LAT-1].lookup;
  assign res_err_rd    = res_line[RES_LAT-1].err;

  assign res_hit       = res_lookup_rd && !res_dbe[0] && res_word.valid;

  // ===========================================================================
  // Output registers
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_o  <= '0;
      out_hit <= 1'b0;
      out_err <= '0;
    end else begin
      slot_o  <= res_slot_rd;
      out_hit <= res_hit;
      out_err <= res_err_rd;
      if (res_lookup_rd && res_dbe[0]) begin
        out_err.dbe  <= 1'b1;
        out_err.bank <= BK_LPM_RES;
      end
    end
  end

  always_ff @(posedge clk) begin
    out_route <= res_hit ? res_word : '0;
  end

  always_comb begin
    lpm_o       = '0;
    lpm_o.hit   = out_hit;
    lpm_o.route = out_route;
    lpm_o.err   = out_err;
  end

  // ===========================================================================
  // Maintenance and error events
  // ===========================================================================

  bw_ecc_evt_t               evt;
  logic        [SOURCES-1:0] evt_named;

  always_comb begin
    done_o = '0;
    for (int k = 0; k < SOURCES; k++) begin
      done_o[bank_of(k)] = bank_done[k];
    end
  end

  // The returns are merged without priority. Only one maintenance read is in
  // flight in the block, so two banks never return in the same cycle. The
  // merge is split in RET_PARTS bit slices, each in a module of its own, so
  // that no layout of the unit takes every bank's full return. Each slice
  // takes the valid bits of all returns, so that a return enters it only
  // while valid, as in the merge of whole returns. The gate is kept although
  // a bank return register already drives zero while its valid bit is low.
  logic [             SOURCES-1:0]                                           ret_valid;
  logic [             SOURCES-1:0][RET_PARTS*RET_PART_W-1:0]                 ret_source;
  logic [           RET_PARTS-1:0][             SOURCES-1:0][RET_PART_W-1:0] ret_slice;
  logic [RET_PARTS*RET_PART_W-1:0]                                           ret_merged;

  always_comb begin
    for (int k = 0; k < SOURCES; k++) begin
      ret_valid[k]  = bank_ret[k].valid;
      ret_source[k] = (RET_PARTS * RET_PART_W)'(bank_ret[k]);
    end
    for (int p = 0; p < RET_PARTS; p++) begin
      for (int k = 0; k < SOURCES; k++) begin
        ret_slice[p][k] = ret_source[k][p*RET_PART_W+:RET_PART_W];
      end
    end
  end

  for (genvar p = 0; p < RET_PARTS; p++) begin : g_ret
    bw_lpm_ret #(
        .rd_ret_t(rd_ret_t),
        .PARTS   (RET_PARTS)
    ) u_ret (
        .valid_i(ret_valid),
        .ret_i  (ret_slice[p]),
        .ret_o  (ret_merged[p*RET_PART_W+:RET_PART_W])
    );
  end

  assign rd_ret_o = ret_merged[RET_W-1:0];

  if (RET_PARTS * RET_PART_W > RET_W) begin : g_ret_pad
    logic unused_ret_pad;
    assign unused_ret_pad = ^ret_merged[RET_PARTS*RET_PART_W-1:RET_W];
  end

  // uncorrectable banks first, the lowest bank named
  assign evt_named = (|bank_dbe) ? bank_dbe : bank_sbe;

  always_comb begin
    evt = '0;
    for (int k = SOURCES - 1; k >= 0; k--) begin
      evt.sbe[bank_of(k)] = bank_sbe[k];
      evt.dbe[bank_of(k)] = bank_dbe[k];
      if (evt_named[k]) begin
        evt.bank = BANK_W'(bank_of(k));
        evt.addr = bank_addr[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_evt_o <= '0;
    end else begin
      ecc_evt_o <= evt;
    end
  end

  // ===========================================================================
  // Parameter checks
  // ===========================================================================

  if (level_off() >= 0) begin : g_level_check
    $error("bw_lpm: level %0d cycles differ from lpm_walk_cycles or lpm_pfx_cycles", level_off());
  end

  if (L0P_HOLD < 0) begin : g_l0p_hold_check
    $error("bw_lpm: level-0 prefix decodes %0d cycles after its merge", -L0P_HOLD);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_one_return;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        ret_valid
    );
  endproperty
  a_one_return :
  assert property (p_one_return);

  property p_hit_clean;
    @(posedge clk) disable iff (!rst_n) lpm_o.hit |-> !lpm_o.err.dbe;
  endproperty
  a_hit_clean :
  assert property (p_hit_clean);

  property p_result_on_header;
    @(posedge clk) disable iff (!rst_n) (lpm_o.hit || lpm_o.err.dbe) |-> slot_o.hdr;
  endproperty
  a_result_on_header :
  assert property (p_result_on_header);

  property p_result_read_on_header;
    @(posedge clk) disable iff (!rst_n) res_lookup |-> res_slot.hdr;
  endproperty
  a_result_read_on_header :
  assert property (p_result_read_on_header);

  // the best match and the prefix errors meet the walk of their own lookup
  property p_best_on_header;
    @(posedge clk) disable iff (!rst_n) (best_v[LPM_STAGES] || best_err[LPM_STAGES].dbe) |->
        res_slot.hdr;
  endproperty
  a_best_on_header :
  assert property (p_best_on_header);

  property p_best_own_lookup;
    @(posedge clk) disable iff (!rst_n) res_slot.hdr |-> (tail.tag == best_tag[LPM_STAGES]);
  endproperty
  a_best_own_lookup :
  assert property (p_best_own_lookup);

  initial begin
    assert (CFG.vrf_bits <= VRF_W)
    else $fatal(1, "bw_lpm: %0d VRF bits exceed the key", CFG.vrf_bits);
    assert (LAG == lpm_lag(CFG))
    else $fatal(1, "bw_lpm: the best match lags %0d cycles, lpm_lag is %0d", LAG, lpm_lag(CFG));
    assert (UNIT_LAT == lat_lpm(CFG))
    else $fatal(1, "bw_lpm: stages add up to %0d cycles, lat_lpm is %0d", UNIT_LAT, lat_lpm(CFG));
  end
`endif

endmodule
