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

  localparam int STRIDE = 8;
  localparam int L0_AW = 2 + CFG.vrf_bits + STRIDE;
  localparam int RES_AW = CFG.lpm_res_aw;
  localparam int L0_W = $bits(bw_lpm_l0_t);
  localparam int RESULT_W = $bits(bw_lpm_res_word_t);
  localparam int NODE_W = $bits(bw_lpm_node_t);
  localparam int LPM_BANKS = LPM_STAGES + 2;
  localparam int RES_BANK = LPM_STAGES + 1;
  localparam int RET_W = $bits(rd_ret_t);
  localparam int RET_PARTS = 5;
  localparam int RET_PART_W = (RET_W + RET_PARTS - 1) / RET_PARTS;

  function automatic int node_aw(input int stage);
    case (stage)
      1:       return CFG.lpm_n1_aw;
      2:       return CFG.lpm_n2_aw;
      3:       return CFG.lpm_n3_aw;
      default: return CFG.lpm_deep_aw;
    endcase
  endfunction

  // access latency of each bank, indexed from BK_LPM_L0
  function automatic int level_lat(input int level);
    if (level == 0) return tbl_lat(int'(BK_LPM_L0), 1 << L0_AW, L0_W, 1);
    if (level == RES_BANK) return tbl_lat(int'(BK_LPM_RES), 1 << RES_AW, RESULT_W, 1);
    return tbl_lat(int'(bk_lpm_node(level)), 1 << node_aw(level), NODE_W, 1);
  endfunction

  // cycles from the access of a level to that of the next, the result
  // array ending in the output registers
  function automatic int level_cycles(input int level);
    if (level == 0) return lpm_level_lat(int'(BK_LPM_L0), 1 << L0_AW, L0_W);
    if (level == RES_BANK) return level_lat(RES_BANK) + 1;
    return lpm_level_lat(int'(bk_lpm_node(level)), 1 << node_aw(level), NODE_W);
  endfunction

  function automatic int access_cycle(input int level);
    int cycle;
    cycle = 0;
    for (int k = 0; k < level; k++) begin
      cycle += level_cycles(k);
    end
    return cycle;
  endfunction

  localparam int L0_LAT = level_lat(0);
  localparam int L0_LINE = level_cycles(0);
  localparam int RES_LAT = level_lat(RES_BANK);
  localparam int UNIT_LAT = access_cycle(LPM_BANKS);

  // ===========================================================================
  // Bank events, indexed from BK_LPM_L0
  // ===========================================================================

  logic     [LPM_BANKS-1:0]           bank_done;
  rd_ret_t                            bank_ret   [   LPM_BANKS];
  logic     [LPM_BANKS-1:0]           bank_sbe;
  logic     [LPM_BANKS-1:0]           bank_dbe;
  logic     [   ADDR_W-1:0]           bank_addr  [   LPM_BANKS];

  // ===========================================================================
  // Walk state between stages, index 0 leaves level 0
  // ===========================================================================

  bw_slot_t                           walk_slot  [LPM_STAGES+1];
  logic                               walk       [LPM_STAGES+1];
  logic     [    PTR_W-1:0]           walk_addr  [LPM_STAGES+1];
  logic                               walk_ipv6  [LPM_STAGES+1];
  logic     [        127:0]           walk_dst   [LPM_STAGES+1];
  logic                               walk_best_v[LPM_STAGES+1];
  logic     [    PTR_W-1:0]           walk_best  [LPM_STAGES+1];
  bw_err_t                            walk_err   [LPM_STAGES+1];

  // ===========================================================================
  // Level 0
  // ===========================================================================

  logic                               l0_lookup;
  logic     [    L0_AW-1:0]           l0_addr;
  logic                               l0_go;
  logic     [          0:0][L0_W-1:0] l0_rdata;
  logic     [          0:0]           l0_sbe;
  logic     [          0:0]           l0_dbe;

  assign l0_lookup = slot_i.hdr && keys_i.route_key.valid;
  assign l0_go = slot_i.maint && slot_i.mask[BK_LPM_L0];
  assign l0_addr = {
    slot_i.version,
    keys_i.route_key.ipv6,
    keys_i.route_key.vrf[CFG.vrf_bits-1:0],
    keys_i.route_key.dst[127-:STRIDE]
  };

  bw_tbl_bank #(
      .BANK    (int'(BK_LPM_L0)),
      .DEPTH   (1 << L0_AW),
      .DATA_W  (L0_W),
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

  // Level 0 read
  typedef struct packed {
    bw_slot_t slot;
    logic     lookup;
  } l0_ctrl_t;

  typedef struct packed {
    logic         ipv6;
    logic [127:0] dst;
  } l0_carry_t;

  l0_ctrl_t           l0_line       [L0_LINE];
  l0_carry_t          l0_carry_in;
  l0_carry_t          l0_carry_dec;
  bw_slot_t           l0_slot_dec;
  logic               l0_lookup_dec;
  logic               l0_dbe_dec;
  logic               l0_ipv6_dec;
  logic       [127:0] l0_dst_dec;
  bw_lpm_l0_t         l0_word_dec;
  logic               l0_ok;
  logic               unused_l0_sbe;

  assign unused_l0_sbe = l0_sbe[0];

  // slot and key beside the bank read, up to the decode cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < L0_LINE; i++) begin
        l0_line[i] <= '0;
      end
    end else begin
      l0_line[0] <= '{slot: slot_i, lookup: l0_lookup};
      for (int i = 1; i < L0_LINE; i++) begin
        l0_line[i] <= l0_line[i-1];
      end
    end
  end

  assign l0_carry_in = '{ipv6: keys_i.route_key.ipv6, dst: keys_i.route_key.dst};

  bw_delay #(
      .data_t(l0_carry_t),
      .CYCLES(L0_LINE)
  ) u_l0_carry (
      .clk (clk),
      .din (l0_carry_in),
      .dout(l0_carry_dec)
  );

  assign l0_slot_dec   = l0_line[L0_LINE-1].slot;
  assign l0_lookup_dec = l0_line[L0_LINE-1].lookup;
  assign l0_ipv6_dec   = l0_carry_dec.ipv6;
  assign l0_dst_dec    = l0_carry_dec.dst;

  // Level 0 word, from the correction register where the bank has one
  if (L0_LINE == L0_LAT) begin : g_l0_corrected
    assign l0_dbe_dec  = l0_dbe[0];
    assign l0_word_dec = bw_lpm_l0_t'(l0_rdata[0]);
  end else begin : g_l0_register
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        l0_dbe_dec <= 1'b0;
      end else begin
        l0_dbe_dec <= l0_dbe[0];
      end
    end

    always_ff @(posedge clk) begin
      l0_word_dec <= bw_lpm_l0_t'(l0_rdata[0]);
    end
  end

  // Level 0 decode
  assign l0_ok          = l0_lookup_dec && !l0_dbe_dec;
  assign walk_slot[0]   = l0_slot_dec;
  assign walk[0]        = l0_ok && l0_word_dec.child_v;
  assign walk_addr[0]   = l0_word_dec.child;
  assign walk_ipv6[0]   = l0_ipv6_dec;
  assign walk_dst[0]    = l0_dst_dec;
  assign walk_best_v[0] = l0_ok && l0_word_dec.best_v;
  assign walk_best[0]   = l0_word_dec.best_res;

  always_comb begin
    walk_err[0] = '0;
    if (l0_lookup_dec && l0_dbe_dec) begin
      walk_err[0].dbe  = 1'b1;
      walk_err[0].bank = BK_LPM_L0;
    end
  end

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
        .mop_t   (mop_t),
        .rd_ret_t(rd_ret_t)
    ) u_stage (
        .clk       (clk),
        .rst_n     (rst_n),
        .init_i    (init_i),
        .mop_i     (mop_i),
        .done_o    (bank_done[s]),
        .rd_ret_o  (bank_ret[s]),
        .err_sbe_o (bank_sbe[s]),
        .err_dbe_o (bank_dbe[s]),
        .err_addr_o(bank_addr[s]),
        .slot_i    (walk_slot[s-1]),
        .walk_i    (walk[s-1]),
        .addr_i    (walk_addr[s-1][AW-1:0]),
        .ipv6_i    (walk_ipv6[s-1]),
        .dst_i     (walk_dst[s-1]),
        .best_v_i  (walk_best_v[s-1]),
        .best_i    (walk_best[s-1]),
        .err_i     (walk_err[s-1]),
        .slot_o    (walk_slot[s]),
        .walk_o    (walk[s]),
        .addr_o    (walk_addr[s]),
        .ipv6_o    (walk_ipv6[s]),
        .dst_o     (walk_dst[s]),
        .best_v_o  (walk_best_v[s]),
        .best_o    (walk_best[s]),
        .err_o     (walk_err[s])
    );
  end

  // The last stage never has a child, and its key is spent
  logic unused_tail;

  assign unused_tail = ^{walk[LPM_STAGES],
                         walk_addr[LPM_STAGES],
                         walk_ipv6[LPM_STAGES],
                         walk_dst[LPM_STAGES],
                         walk_best[LPM_STAGES][PTR_W-1:RES_AW]};

  // ===========================================================================
  // Result array
  // ===========================================================================

  bw_slot_t                             res_slot;
  logic                                 res_lookup;
  logic                                 res_go;
  logic             [0:0][RESULT_W-1:0] res_rdata;
  logic             [0:0]               res_sbe;
  logic             [0:0]               res_dbe;
  bw_lpm_res_word_t                     res_word;
  logic                                 unused_res_sbe;

  assign res_slot       = walk_slot[LPM_STAGES];
  assign res_lookup     = walk_best_v[LPM_STAGES] && !walk_err[LPM_STAGES].dbe;
  assign res_go         = res_slot.maint && res_slot.mask[BK_LPM_RES];
  assign res_word       = bw_lpm_res_word_t'(res_rdata[0]);
  assign unused_res_sbe = res_sbe[0];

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
      .lk_addr_i (walk_best[LPM_STAGES][RES_AW-1:0]),
      .rdata_o   (res_rdata),
      .sbe_o     (res_sbe),
      .dbe_o     (res_dbe),
      .done_o    (bank_done[RES_BANK]),
      .rd_ret_o  (bank_ret[RES_BANK]),
      .err_sbe_o (bank_sbe[RES_BANK]),
      .err_dbe_o (bank_dbe[RES_BANK]),
      .err_addr_o(bank_addr[RES_BANK])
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
      res_line[0] <= '{slot: res_slot, lookup: res_lookup, err: walk_err[LPM_STAGES]};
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

  bw_ecc_evt_t                 evt;
  logic        [LPM_BANKS-1:0] evt_named;

  assign done_o = BANKS'(bank_done) << BK_LPM_L0;

  // The returns are merged without priority. Only one maintenance read is in
  // flight in the block, so two banks never return in the same cycle. The
  // merge is split in RET_PARTS bit slices, each in a module of its own, so
  // that no layout of the unit takes every bank's full return. Each slice
  // takes the valid bits of all returns, so that a return enters it only
  // while valid, as in the merge of whole returns.
  logic [           LPM_BANKS-1:0]                                           ret_valid;
  logic [           LPM_BANKS-1:0][RET_PARTS*RET_PART_W-1:0]                 ret_source;
  logic [           RET_PARTS-1:0][           LPM_BANKS-1:0][RET_PART_W-1:0] ret_slice;
  logic [RET_PARTS*RET_PART_W-1:0]                                           ret_merged;

  always_comb begin
    for (int k = 0; k < LPM_BANKS; k++) begin
      ret_valid[k]  = bank_ret[k].valid;
      ret_source[k] = (RET_PARTS * RET_PART_W)'(bank_ret[k]);
    end
    for (int p = 0; p < RET_PARTS; p++) begin
      for (int k = 0; k < LPM_BANKS; k++) begin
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

  // uncorrectable banks first
  assign evt_named = (|bank_dbe) ? bank_dbe : bank_sbe;

  always_comb begin
    evt = '0;
    for (int k = LPM_BANKS - 1; k >= 0; k--) begin
      evt.sbe[int'(BK_LPM_L0)+k] = bank_sbe[k];
      evt.dbe[int'(BK_LPM_L0)+k] = bank_dbe[k];
      if (evt_named[k]) begin
        evt.bank = BANK_W'(int'(BK_LPM_L0) + k);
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

  initial begin
    assert (CFG.vrf_bits <= VRF_W)
    else $fatal(1, "bw_lpm: %0d VRF bits exceed the key", CFG.vrf_bits);
    assert (UNIT_LAT == lat_lpm(CFG))
    else $fatal(1, "bw_lpm: stages add up to %0d cycles, lat_lpm is %0d", UNIT_LAT, lat_lpm(CFG));
  end
`endif

endmodule
