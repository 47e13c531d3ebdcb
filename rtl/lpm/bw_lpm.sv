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
  localparam int RET_W = $bits(rd_ret_t);
  localparam int RET_PARTS = 5;
  localparam int RET_PART_W = (RET_W + RET_PARTS - 1) / RET_PARTS;

  // ===========================================================================
  // Geometry and timing of the two walks
  // ===========================================================================

  function automatic int node_aw(input int stage, input logic ipv6);
    if (ipv6) return CFG.lpm_deep_aw;
    case (stage)
      1:       return CFG.lpm_n1_aw;
      2:       return CFG.lpm_n2_aw;
      default: return CFG.lpm_n3_aw;
    endcase
  endfunction

  // cycles from the access of a level to its walk decode, none for the
  // last stage of a family
  function automatic int walk_cycles(input int level, input logic ipv6);
    if (level == 0) return tbl_lat(int'(BK_LPM_L0), 1 << L0_AW, L0_WALK_W, 1);
    if (level >= lpm_last_stage(ipv6)) return 0;
    return tbl_lat(int'(bk_lpm_node(level, ipv6)), 1 << node_aw(level, ipv6), WALK_W, 1);
  endfunction

  // cycles from the access of a level to its prefix decode
  function automatic int prefix_cycles(input int level, input logic ipv6);
    if (level == 0) return lpm_pfx_lat(int'(BK_LPM_L0P), 1 << L0_AW, L0_PREFIX_W);
    return lpm_pfx_lat(int'(bk_lpm_pfx(level, ipv6)), 1 << node_aw(level, ipv6), PREFIX_W);
  endfunction

  // cycles the best match of a walk follows it
  function automatic int match_lag(input logic ipv6);
    int lag;
    lag = 0;
    for (int level = 0; level <= lpm_last_stage(ipv6); level++) begin
      if (prefix_cycles(level, ipv6) - walk_cycles(level, ipv6) > lag) begin
        lag = prefix_cycles(level, ipv6) - walk_cycles(level, ipv6);
      end
    end
    return lag;
  endfunction

  function automatic int access_cycle(input int level, input logic ipv6);
    int cycle;
    cycle = 0;
    for (int k = 0; k < level; k++) begin
      cycle += walk_cycles(k, ipv6);
    end
    return cycle;
  endfunction

  // cycle in which the best match of a walk is complete
  function automatic int match_done(input logic ipv6);
    return access_cycle(lpm_last_stage(ipv6), ipv6) + match_lag(ipv6);
  endfunction

  function automatic int meet_cycle();
    return (match_done(1'b1) > match_done(1'b0)) ? match_done(1'b1) : match_done(1'b0);
  endfunction

  // first level whose cycles differ from those of bw_pkg, -1 for none
  function automatic int level_off();
    for (int f = 0; f < 2; f++) begin
      for (int level = 0; level <= lpm_last_stage(1'(f)); level++) begin
        if (walk_cycles(
                level, 1'(f)
            ) != lpm_walk_cycles(
                CFG, level, 1'(f)
            ) || prefix_cycles(
                level, 1'(f)
            ) != lpm_pfx_cycles(
                CFG, level, 1'(f)
            )) begin
          return level;
        end
      end
    end
    return -1;
  endfunction

  // ===========================================================================
  // Bank sources
  // ===========================================================================

  // The unit's arrays in bank order: walk arrays, the result array, prefix
  // arrays, then the IPv6 arrays of stages 1 to 3
  function automatic logic unit_bank(input int bank);
    return (is_lpm_walk_bank(bank) || is_lpm_pfx_bank(bank) || bank == int'(BK_LPM_RES)) &&
        !is_lpm_absent_bank(bank);
  endfunction

  function automatic int source_count();
    int count;
    count = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (unit_bank(bank)) count++;
    end
    return count;
  endfunction

  function automatic int source_of(input int bank);
    int count;
    count = 0;
    for (int b = 0; b < bank; b++) begin
      if (unit_bank(b)) count++;
    end
    return count;
  endfunction

  localparam int SOURCES = source_count();

  typedef logic [SOURCES-1:0][BANK_W-1:0] source_banks_t;

  // bank of each source, evaluated once so that the merges below index a
  // constant table
  function automatic source_banks_t source_banks();
    source_banks_t banks;
    int            count;
    banks = '0;
    count = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (unit_bank(bank)) begin
        banks[count] = BANK_W'(bank);
        count++;
      end
    end
    return banks;
  endfunction

  localparam source_banks_t SOURCE_BANK = source_banks();
  localparam int LAG_V4 = match_lag(1'b0);
  localparam int LAG_V6 = match_lag(1'b1);
  localparam int MEET = meet_cycle();
  localparam int L0_CYCLES = walk_cycles(0, 1'b0);
  localparam int L0P_CYCLES = prefix_cycles(0, 1'b0);
  localparam bw_stages_t L0P_ST = tbl_stages(int'(BK_LPM_L0P), 1 << L0_AW, L0_PREFIX_W, 1);
  localparam int RES_LAT = tbl_lat(int'(BK_LPM_RES), 1 << RES_AW, RESULT_W, 1);
  localparam int UNIT_LAT = MEET + RES_LAT + 1;

  // ===========================================================================
  // Bank events, indexed by source
  // ===========================================================================

  logic    [SOURCES-1:0] bank_done;
  rd_ret_t               bank_ret  [SOURCES];
  logic    [SOURCES-1:0] bank_sbe;
  logic    [SOURCES-1:0] bank_dbe;
  logic    [ ADDR_W-1:0] bank_addr [SOURCES];

  // ===========================================================================
  // Lookup tag
  // ===========================================================================

  // The tag numbers the slots in entry order and only feeds the assertions,
  // so synthesis ties it off.
  logic    [  TAG_W-1:0] tag;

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
      .done_o    (bank_done[source_of(int'(BK_LPM_L0))]),
      .rd_ret_o  (bank_ret[source_of(int'(BK_LPM_L0))]),
      .err_sbe_o (bank_sbe[source_of(int'(BK_LPM_L0))]),
      .err_dbe_o (bank_dbe[source_of(int'(BK_LPM_L0))]),
      .err_addr_o(bank_addr[source_of(int'(BK_LPM_L0))])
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
      .done_o    (bank_done[source_of(int'(BK_LPM_L0P))]),
      .rd_ret_o  (bank_ret[source_of(int'(BK_LPM_L0P))]),
      .err_sbe_o (bank_sbe[source_of(int'(BK_LPM_L0P))]),
      .err_dbe_o (bank_dbe[source_of(int'(BK_LPM_L0P))]),
      .err_addr_o(bank_addr[source_of(int'(BK_LPM_L0P))])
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

  // ===========================================================================
  // Level 0 prefix
  // ===========================================================================

  typedef struct packed {
    logic             rd;
    logic             ipv6;
    logic [TAG_W-1:0] tag;
  } l0_read_t;

  typedef struct packed {
    logic             hit;
    logic             dbe;
    logic             ipv6;
    logic [TAG_W-1:0] tag;
  } l0_match_t;

  l0_read_t       l0p_line      [L0P_CYCLES];
  logic           l0p_rd_dec;
  logic           l0p_dbe_dec;
  bw_lpm_l0_pfx_t l0p_word_dec;
  l0_match_t      l0p_match_dec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < L0P_CYCLES; i++) begin
        l0p_line[i] <= '0;
      end
    end else begin
      l0p_line[0] <= '{rd: l0_lookup, ipv6: keys_i.route_key.ipv6, tag: tag};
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
          ipv6: l0p_line[L0P_CYCLES-1].ipv6,
          tag: l0p_line[L0P_CYCLES-1].tag
      };

  // ===========================================================================
  // The two walks
  // ===========================================================================

  // Ends of the walks at the meeting cycle: the walk state and the best
  // match of each family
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

  tail_t              meet_tail [2];
  match_t             meet_match[2];
  logic   [PTR_W-1:0] meet_best [2];

  for (genvar f = 0; f < 2; f++) begin : g_walk
    localparam logic FAMILY = 1'(f);
    localparam int LAST = lpm_last_stage(FAMILY);
    localparam int LAG = match_lag(FAMILY);

    logic    [  LAST-1:1] walk_done;
    rd_ret_t              walk_ret    [1:LAST-1];
    logic    [  LAST-1:1] walk_sbe;
    logic    [  LAST-1:1] walk_dbe;
    logic    [ADDR_W-1:0] walk_addr   [1:LAST-1];
    logic    [    LAST:1] prefix_done;
    rd_ret_t              prefix_ret  [  1:LAST];
    logic    [    LAST:1] prefix_sbe;
    logic    [    LAST:1] prefix_dbe;
    logic    [ADDR_W-1:0] prefix_addr [  1:LAST];

    bw_lpm_walk #(
        .CFG     (CFG),
        .IPV6    (FAMILY),
        .LAG     (LAG),
        .WAIT    (MEET - match_done(FAMILY)),
        .L0P_HOLD(L0_CYCLES + LAG - L0P_CYCLES),
        .mop_t   (mop_t),
        .rd_ret_t(rd_ret_t)
    ) u_walk (
        .clk              (clk),
        .rst_n            (rst_n),
        .init_i           (init_i),
        .mop_i            (mop_i),
        .walk_done_o      (walk_done),
        .walk_rd_ret_o    (walk_ret),
        .walk_err_sbe_o   (walk_sbe),
        .walk_err_dbe_o   (walk_dbe),
        .walk_err_addr_o  (walk_addr),
        .prefix_done_o    (prefix_done),
        .prefix_rd_ret_o  (prefix_ret),
        .prefix_err_sbe_o (prefix_sbe),
        .prefix_err_dbe_o (prefix_dbe),
        .prefix_err_addr_o(prefix_addr),
        .l0_slot_i        (l0_line[L0_CYCLES-1].slot),
        .l0_lookup_i      (l0_lookup_dec),
        .l0_ipv6_i        (l0_carry_dec.ipv6),
        .l0_dst_i         (l0_carry_dec.dst),
        .l0_child_v_i     (l0_word_dec.child_v),
        .l0_child_i       (l0_word_dec.child),
        .l0_dbe_i         (l0_dbe_dec),
        .l0_tag_i         (l0_line[L0_CYCLES-1].tag),
        .l0p_hit_i        (l0p_match_dec.hit),
        .l0p_dbe_i        (l0p_match_dec.dbe),
        .l0p_ipv6_i       (l0p_match_dec.ipv6),
        .l0p_tag_i        (l0p_match_dec.tag),
        .l0p_res_i        (l0p_word_dec.best_res),
        .slot_o           (meet_tail[f].slot),
        .ipv6_o           (meet_tail[f].ipv6),
        .err_o            (meet_tail[f].err),
        .tag_o            (meet_tail[f].tag),
        .best_v_o         (meet_match[f].best_v),
        .best_o           (meet_best[f]),
        .best_err_o       (meet_match[f].err),
        .best_tag_o       (meet_match[f].tag)
    );

    // bank events of the family's arrays, by source
    for (genvar s = 1; s <= LAST; s++) begin : g_source
      localparam int PREFIX_SOURCE = source_of(int'(bk_lpm_pfx(s, FAMILY)));

      assign bank_done[PREFIX_SOURCE] = prefix_done[s];
      assign bank_ret[PREFIX_SOURCE]  = prefix_ret[s];
      assign bank_sbe[PREFIX_SOURCE]  = prefix_sbe[s];
      assign bank_dbe[PREFIX_SOURCE]  = prefix_dbe[s];
      assign bank_addr[PREFIX_SOURCE] = prefix_addr[s];

      if (s < LAST) begin : g_walk_source
        localparam int WALK_SOURCE = source_of(int'(bk_lpm_node(s, FAMILY)));

        assign bank_done[WALK_SOURCE] = walk_done[s];
        assign bank_ret[WALK_SOURCE]  = walk_ret[s];
        assign bank_sbe[WALK_SOURCE]  = walk_sbe[s];
        assign bank_dbe[WALK_SOURCE]  = walk_dbe[s];
        assign bank_addr[WALK_SOURCE] = walk_addr[s];
      end
    end
  end

  // ===========================================================================
  // Meeting cycle
  // ===========================================================================

  // The slot, its family and the walk state come from the IPv6 walk, which
  // every slot passes. The other family's walk carries nothing for a lookup.
  logic               meet_ipv6;
  tail_t              tail;
  match_t             match;
  logic   [PTR_W-1:0] match_best;
  logic               unused_meet;

  assign meet_ipv6 = meet_tail[1].ipv6;
  assign tail = meet_ipv6 ? meet_tail[1] : meet_tail[0];
  assign match = meet_ipv6 ? meet_match[1] : meet_match[0];
  assign match_best = meet_ipv6 ? meet_best[1] : meet_best[0];
  assign unused_meet = ^{meet_tail[0].slot, meet_tail[0].ipv6, tail.slot, tail.ipv6, tail.tag,
                         match.tag, match_best[PTR_W-1:RES_AW]};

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

  // an uncorrectable walk word names its bank ahead of any prefix word
  assign res_slot   = meet_tail[1].slot;
  assign res_err    = tail.err.dbe ? tail.err : match.err;
  assign res_lookup = match.best_v && !res_err.dbe;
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
      .lk_addr_i (match_best[RES_AW-1:0]),
      .rdata_o   (res_rdata),
      .sbe_o     (res_sbe),
      .dbe_o     (res_dbe),
      .done_o    (bank_done[source_of(int'(BK_LPM_RES))]),
      .rd_ret_o  (bank_ret[source_of(int'(BK_LPM_RES))]),
      .err_sbe_o (bank_sbe[source_of(int'(BK_LPM_RES))]),
      .err_dbe_o (bank_dbe[source_of(int'(BK_LPM_RES))]),
      .err_addr_o(bank_addr[source_of(int'(BK_LPM_RES))])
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
      done_o[SOURCE_BANK[k]] = bank_done[k];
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
        .PARTS   (RET_PARTS),
        .SOURCES (SOURCES)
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
      evt.sbe[SOURCE_BANK[k]] = bank_sbe[k];
      evt.dbe[SOURCE_BANK[k]] = bank_dbe[k];
      if (evt_named[k]) begin
        evt.bank = SOURCE_BANK[k];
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
    @(posedge clk) disable iff (!rst_n) (match.best_v || match.err.dbe) |-> res_slot.hdr;
  endproperty
  a_best_on_header :
  assert property (p_best_on_header);

  for (genvar f = 0; f < 2; f++) begin : g_walk_check
    property p_best_own_lookup;
      @(posedge clk) disable iff (!rst_n) res_slot.hdr |-> (meet_tail[f].tag == meet_match[f].tag);
    endproperty
    a_best_own_lookup :
    assert property (p_best_own_lookup);

    // the walk of the other family carries nothing for a lookup
    property p_other_walk_empty;
      @(posedge clk) disable iff (!rst_n) (meet_ipv6 != 1'(f)) |->
          !(meet_match[f].best_v || meet_match[f].err.dbe || meet_tail[f].err.dbe);
    endproperty
    a_other_walk_empty :
    assert property (p_other_walk_empty);
  end

  // both walks of a slot meet in one cycle
  property p_walks_meet;
    @(posedge clk) disable iff (!rst_n) meet_tail[0].tag == meet_tail[1].tag;
  endproperty
  a_walks_meet :
  assert property (p_walks_meet);

  if (CFG.vrf_bits > VRF_W) begin : g_vrf_check
    $error("bw_lpm: %0d VRF bits exceed the key", CFG.vrf_bits);
  end

  if (LAG_V4 != lpm_lag(CFG, 1'b0) || LAG_V6 != lpm_lag(CFG, 1'b1)) begin : g_lag_check
    $error(
        "bw_lpm: the best matches lag %0d and %0d cycles, lpm_lag gives %0d and %0d",
        LAG_V4,
        LAG_V6,
        lpm_lag(
            CFG, 1'b0
        ),
        lpm_lag(
            CFG, 1'b1
        )
    );
  end

  if (MEET != lpm_meet(CFG)) begin : g_meet_check
    $error("bw_lpm: the walks meet at cycle %0d, lpm_meet is %0d", MEET, lpm_meet(CFG));
  end

  if (UNIT_LAT != lat_lpm(CFG)) begin : g_latency_check
    $error("bw_lpm: stages add up to %0d cycles, lat_lpm is %0d", UNIT_LAT, lat_lpm(CFG));
  end
`endif

endmodule
