// =============================================================================
// bw_ecmp.sv : highest-random-weight member selection
// =============================================================================

module bw_ecmp #(
    parameter bw_pkg::bw_cfg_t CFG         = bw_pkg::BW_CFG_DEFAULT,
    parameter type             route_sel_t = bw_pkg::bw_route_sel_t,
    parameter type             ecmp_out_t  = bw_pkg::bw_ecmp_out_t,
    parameter type             mop_t       = bw_pkg::bw_mop_t,
    parameter type             rd_ret_t    = bw_pkg::bw_rd_ret_t
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  bw_pkg::bw_init_t                         init_i,
    input  mop_t                                     mop_i,
    output logic                [ bw_pkg::BANKS-1:0] done_o,
    output rd_ret_t                                  rd_ret_o,
    output bw_pkg::bw_ecc_evt_t                      ecc_evt_o,
    input  bw_pkg::bw_slot_t                         slot_i,
    input  route_sel_t                               route_i,
    input  logic                [bw_pkg::HASH_W-1:0] hash_i,
    output bw_pkg::bw_slot_t                         slot_o,
    output ecmp_out_t                                ecmp_o
);

  import bw_pkg::*;

  localparam int STAGES = (CFG.ecmp_members + ECMP_PER_STAGE - 1) / ECMP_PER_STAGE;
  localparam int SLOTS = (CFG.ecmp_members < ECMP_PER_STAGE) ? CFG.ecmp_members : ECMP_PER_STAGE;
  localparam int GROUP_AW = $clog2(CFG.ecmp_groups);
  localparam int ROW_W = GROUP_AW + 1;
  localparam int WORD_BITS = $bits(bw_member_word_t);
  localparam int DEPTH = 2 * CFG.ecmp_groups;
  localparam int BUILT = STAGES * SLOTS;
  localparam int LEVELS = (BUILT > 2) ? $clog2(BUILT) : 1;
  localparam int LEAVES = 1 << LEVELS;
  localparam int TREE_CYCLES = (LEVELS + 1) / 2;

  // slowest member bank, which sets the read cycle of all of them
  function automatic int member_bank_lat();
    int slowest;
    int lat;
    slowest = 0;
    for (int k = 0; k < STAGES; k++) begin
      lat     = tbl_lat(int'(bk_ecmp(k)), DEPTH, WORD_BITS, 1);
      slowest = (lat > slowest) ? lat : slowest;
    end
    return slowest;
  endfunction

  localparam int TIE_W = NH_W + 8;
  localparam int SCORE_W = 32;
  localparam int RANK_W = SCORE_W + TIE_W;
  localparam int NIBBLES = SCORE_W / 4;
  localparam int ROUNDS = 8;
  localparam int ROUNDS_PER_CYCLE = ROUNDS / 2;
  localparam int SCORE_CYCLES = ROUNDS / ROUNDS_PER_CYCLE;
  localparam int BANK_LAT = member_bank_lat();
  localparam int PIPE_LAT = BANK_LAT + 1 + SCORE_CYCLES + TREE_CYCLES;
  localparam int ROUTE_DELAY = lat_ecmp(CFG) - 1;

  typedef struct packed {
    logic [RANK_W-1:0]   rank;   // {score, inverted {nh, replica}}
    logic [MEMBER_W-1:0] index;
  } candidate_t;

  // lookup flag and read error that travel beside the candidates
  typedef struct packed {
    logic    lk;
    bw_err_t dbe;
  } tag_t;

  // ===========================================================================
  // Score network
  // ===========================================================================

  localparam logic [3:0] SBOX[16] = '{
      4'hC,
      4'h5,
      4'h6,
      4'hB,
      4'h9,
      4'h0,
      4'hA,
      4'hD,
      4'h3,
      4'hE,
      4'hF,
      4'h8,
      4'h4,
      4'h7,
      4'h1,
      4'h2
  };

  function automatic logic [SCORE_W-1:0] round_constant(input int round);
    case (round)
      0:       return 32'h428A_2F98;
      1:       return 32'h7137_4491;
      2:       return 32'hB5C0_FBCF;
      3:       return 32'hE9B5_DBA5;
      4:       return 32'h3956_C25B;
      5:       return 32'h59F1_11F1;
      6:       return 32'h923F_82A4;
      default: return 32'hAB1C_5ED5;
    endcase
  endfunction

  // The round key is the member key rotated left by one byte per round, which
  // is wiring because the round number is a constant.
  function automatic logic [SCORE_W-1:0] score_round(
      input logic [SCORE_W-1:0] state, input logic [TIE_W-1:0] member, input int round);
    logic [SCORE_W-1:0] key;
    logic [SCORE_W-1:0] keyed;
    logic [SCORE_W-1:0] substituted;
    logic [SCORE_W-1:0] permuted;
    key = {member, 8'h00};
    if (round % 4 != 0) begin
      key = (key << (8 * (round % 4))) | (key >> (SCORE_W - 8 * (round % 4)));
    end
    keyed = state ^ key ^ round_constant(round);
    for (int n = 0; n < NIBBLES; n++) begin
      substituted[4*n+:4] = SBOX[keyed[4*n+:4]];
    end
    for (int i = 0; i < SCORE_W; i++) begin
      permuted[NIBBLES*(i%4)+i/4] = substituted[i];
    end
    return permuted;
  endfunction

  // ===========================================================================
  // Member banks
  // ===========================================================================

  logic                                group_lk;
  logic    [ ROW_W-1:0]                row;
  logic    [STAGES-1:0][WORD_BITS-1:0] bank_data;
  logic    [STAGES-1:0]                bank_sbe;
  logic    [STAGES-1:0]                bank_dbe;
  logic    [STAGES-1:0]                bank_done;
  rd_ret_t [STAGES-1:0]                bank_ret;
  logic    [STAGES-1:0]                bank_ret_valid;
  logic    [STAGES-1:0]                bank_err_sbe;
  logic    [STAGES-1:0]                bank_err_dbe;
  logic    [STAGES-1:0][   ADDR_W-1:0] bank_err_addr;
  logic                                unused_bank;

  assign group_lk = slot_i.hdr && route_i.route.valid && route_i.route.is_group && !init_i.active;
  assign row = {slot_i.version, route_i.route.id[GROUP_AW-1:0]};

  // corrected silently, reported through the bank error events
  assign unused_bank = ^bank_sbe;

  // One address selects a row in every member bank, so a lookup or a
  // maintenance slot accesses all of them in the same cycle.
  for (genvar k = 0; k < STAGES; k++) begin : g_bank
    bw_tbl_bank #(
        .BANK    (int'(bk_ecmp(k))),
        .DEPTH   (DEPTH),
        .DATA_W  (WORD_BITS),
        .COLS    (1),
        .mop_t   (mop_t),
        .rd_ret_t(rd_ret_t)
    ) u_bank (
        .clk       (clk),
        .rst_n     (rst_n),
        .init_i    (init_i),
        .mop_i     (mop_i),
        .mnt_go_i  (slot_i.maint && slot_i.mask[bk_ecmp(k)]),
        .lk_en_i   (group_lk),
        .lk_addr_i (row),
        .rdata_o   (bank_data[k]),
        .sbe_o     (bank_sbe[k]),
        .dbe_o     (bank_dbe[k]),
        .done_o    (bank_done[k]),
        .rd_ret_o  (bank_ret[k]),
        .err_sbe_o (bank_err_sbe[k]),
        .err_dbe_o (bank_err_dbe[k]),
        .err_addr_o(bank_err_addr[k])
    );

    assign bank_ret_valid[k] = bank_ret[k].valid;
  end

  // Done and read return of the member banks. The valid gate is kept
  // although a bank return register already drives zero while its valid bit
  // is low.
  always_comb begin
    done_o   = '0;
    rd_ret_o = '0;
    for (int k = 0; k < STAGES; k++) begin
      done_o[bk_ecmp(k)] = bank_done[k];
      if (bank_ret[k].valid) begin
        rd_ret_o = rd_ret_o | bank_ret[k];
      end
    end
  end

  // ===========================================================================
  // Read stage
  // ===========================================================================

  logic       [BANK_LAT-1:0] lk_line;
  logic                      lk_read;
  logic       [        31:0] hash_read;
  bw_member_t [  LEAVES-1:0] member_mix;
  logic       [  LEAVES-1:0] valid_mix;
  logic                      lk_mix;
  logic       [        31:0] hash_mix;
  bw_err_t                   dbe_read;
  bw_err_t                   dbe_mix;

  // lookup flag and hash follow the bank access stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_line <= '0;
    end else begin
      lk_line[0] <= group_lk;
      for (int i = 1; i < BANK_LAT; i++) begin
        lk_line[i] <= lk_line[i-1];
      end
    end
  end

  assign lk_read = lk_line[BANK_LAT-1];

  bw_delay #(
      .data_t(logic [HASH_W-1:0]),
      .CYCLES(BANK_LAT)
  ) u_hash_delay (
      .clk (clk),
      .din (hash_i),
      .dout(hash_read)
  );

  bw_member_word_t [STAGES-1:0] words;

  assign words = bank_data;

  // lowest member bank with an uncorrectable word
  always_comb begin
    dbe_read = '0;
    for (int k = STAGES - 1; k >= 0; k--) begin
      if (bank_dbe[k]) begin
        dbe_read.dbe  = lk_read;
        dbe_read.bank = bk_ecmp(k);
      end
    end
  end

  // Members of a word with an uncorrectable error are dropped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_mix <= '0;
      lk_mix    <= 1'b0;
      dbe_mix   <= '0;
    end else begin
      valid_mix <= '0;
      for (int k = 0; k < STAGES; k++) begin
        for (int s = 0; s < SLOTS; s++) begin
          valid_mix[k*ECMP_PER_STAGE+s] <= lk_read && !bank_dbe[k] && words[k][s].valid;
        end
      end
      lk_mix  <= lk_read;
      dbe_mix <= dbe_read;
    end
  end

  always_ff @(posedge clk) begin
    hash_mix   <= hash_read;
    member_mix <= '0;
    for (int k = 0; k < STAGES; k++) begin
      for (int s = 0; s < SLOTS; s++) begin
        member_mix[k*ECMP_PER_STAGE+s] <= words[k][s];
      end
    end
  end

  // ===========================================================================
  // Score, first half of the rounds
  // ===========================================================================

  logic    [LEAVES-1:0][  TIE_W-1:0] member_key;
  logic    [LEAVES-1:0][SCORE_W-1:0] state_first;
  logic    [LEAVES-1:0]              valid_half;
  logic    [LEAVES-1:0][SCORE_W-1:0] state_half;
  logic    [LEAVES-1:0][  TIE_W-1:0] key_half;
  logic                              lk_half;
  bw_err_t                           dbe_half;

  for (genvar c = 0; c < LEAVES; c++) begin : g_first_half
    logic [ROUNDS_PER_CYCLE:0][SCORE_W-1:0] state;

    assign member_key[c] = {member_mix[c].nh, member_mix[c].replica};
    assign state[0]      = hash_mix;
    for (genvar r = 0; r < ROUNDS_PER_CYCLE; r++) begin : g_round
      assign state[r+1] = score_round(state[r], member_key[c], r);
    end
    assign state_first[c] = state[ROUNDS_PER_CYCLE];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_half <= '0;
      lk_half    <= 1'b0;
      dbe_half   <= '0;
    end else begin
      valid_half <= valid_mix;
      lk_half    <= lk_mix;
      dbe_half   <= dbe_mix;
    end
  end

  always_ff @(posedge clk) begin
    state_half <= state_first;
    key_half   <= member_key;
  end

  // ===========================================================================
  // Score, second half of the rounds
  // ===========================================================================

  logic       [LEAVES-1:0][SCORE_W-1:0] state_second;
  logic       [LEAVES-1:0]              scored_valid;
  candidate_t [LEAVES-1:0]              scored;
  tag_t                                 scored_tag;

  for (genvar c = 0; c < LEAVES; c++) begin : g_second_half
    logic [ROUNDS_PER_CYCLE:0][SCORE_W-1:0] state;

    assign state[0] = state_half[c];
    for (genvar r = 0; r < ROUNDS_PER_CYCLE; r++) begin : g_round
      assign state[r+1] = score_round(state[r], key_half[c], ROUNDS_PER_CYCLE + r);
    end
    assign state_second[c] = state[ROUNDS_PER_CYCLE];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scored_valid <= '0;
      scored_tag   <= '0;
    end else begin
      scored_valid   <= valid_half;
      scored_tag.lk  <= lk_half;
      scored_tag.dbe <= dbe_half;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < LEAVES; c++) begin
      scored[c].rank  <= {state_second[c], ~key_half[c]};
      scored[c].index <= MEMBER_W'(c);
    end
  end

  // ===========================================================================
  // Maximum tree
  // ===========================================================================

  // Two pairwise levels a cycle, with the last one or two in the output
  // cycle. The left input always holds the lower member indices, so it keeps
  // full ties.
  for (genvar l = 0; l < LEVELS; l++) begin : g_level
    localparam int NODES = LEAVES >> (l + 1);

    logic       [2*NODES-1:0] valid_in;
    candidate_t [2*NODES-1:0] level_in;
    tag_t                     tag_in;
    logic       [  NODES-1:0] valid_pick;
    candidate_t [  NODES-1:0] pick;
    logic       [  NODES-1:0] valid_out;
    candidate_t [  NODES-1:0] level_out;
    tag_t                     tag_out;

    if (l == 0) begin : g_first
      assign valid_in = scored_valid;
      assign level_in = scored;
      assign tag_in   = scored_tag;
    end else begin : g_next
      assign valid_in = g_level[l-1].valid_out;
      assign level_in = g_level[l-1].level_out;
      assign tag_in   = g_level[l-1].tag_out;
    end

    always_comb begin
      for (int n = 0; n < NODES; n++) begin
        valid_pick[n] = valid_in[2*n] || valid_in[2*n+1];
        if (valid_in[2*n+1] && (!valid_in[2*n] || level_in[2*n+1].rank > level_in[2*n].rank)) begin
          pick[n] = level_in[2*n+1];
        end else begin
          pick[n] = level_in[2*n];
        end
      end
    end

    if (l % 2 == 1 && l < LEVELS - 1) begin : g_cut
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_out <= '0;
          tag_out   <= '0;
        end else begin
          valid_out <= valid_pick;
          tag_out   <= tag_in;
        end
      end

      always_ff @(posedge clk) begin
        level_out <= pick;
      end
    end else begin : g_pass
      assign valid_out = valid_pick;
      assign level_out = pick;
      assign tag_out   = tag_in;
    end
  end

  // ===========================================================================
  // Route alignment
  // ===========================================================================

  route_sel_t       route_late;
  bw_pkg::bw_slot_t slot_late;
  tag_t             tag_late;
  bw_err_t          dbe_late;
  logic             winner_valid;
  candidate_t       winner;

  bw_delay #(
      .data_t(route_sel_t),
      .CYCLES(ROUTE_DELAY)
  ) u_route_delay (
      .clk (clk),
      .din (route_i),
      .dout(route_late)
  );

  bw_slot_delay #(
      .CYCLES(ROUTE_DELAY)
  ) u_slot_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (slot_i),
      .dout (slot_late)
  );

  assign tag_late     = g_level[LEVELS-1].tag_out;
  assign dbe_late     = tag_late.dbe;
  assign winner_valid = g_level[LEVELS-1].valid_out[0];
  assign winner       = g_level[LEVELS-1].level_out[0];

  // ===========================================================================
  // Output
  // ===========================================================================

  logic      is_group;
  ecmp_out_t result;

  assign is_group = route_late.route.valid && route_late.route.is_group;

  always_comb begin
    result     = '0;
    result.src = route_late.src;
    if (is_group) begin
      result.ecmp_v = 1'b1;
      result.group  = route_late.route.id[GROUP_W-1:0];
      if (winner_valid) begin
        result.nh_v   = 1'b1;
        result.nh     = ~winner.rank[8+:NH_W];
        result.member = winner.index;
      end
    end else begin
      result.nh_v = route_late.route.valid;
      result.nh   = route_late.route.id;
    end

    result.err = route_late.err;
    if (dbe_late.dbe && (!route_late.err.dbe || dbe_late.bank < route_late.err.bank)) begin
      result.err = dbe_late;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecmp_o <= '0;
    end else if (slot_late.hdr) begin
      ecmp_o <= result;
    end else begin
      ecmp_o <= '0;
    end
  end

  bw_slot_delay #(
      .CYCLES(1)
  ) u_slot_out (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (slot_late),
      .dout (slot_o)
  );

  // ===========================================================================
  // ECC events
  // ===========================================================================

  bw_ecc_evt_t              evt;
  logic        [STAGES-1:0] evt_named;

  // uncorrectable banks first
  assign evt_named = (|bank_err_dbe) ? bank_err_dbe : bank_err_sbe;

  always_comb begin
    evt = '0;
    for (int k = STAGES - 1; k >= 0; k--) begin
      evt.sbe[bk_ecmp(k)] = bank_err_sbe[k];
      evt.dbe[bk_ecmp(k)] = bank_err_dbe[k];
      if (evt_named[k]) begin
        evt.bank = bk_ecmp(k);
        evt.addr = bank_err_addr[k];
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
  property p_hdr_xor_maint;
    @(posedge clk) disable iff (!rst_n) !(slot_i.hdr && slot_i.maint);
  endproperty
  a_hdr_xor_maint :
  assert property (p_hdr_xor_maint);

  property p_member_in_range;
    @(posedge clk) disable iff (!rst_n) ecmp_o.nh_v && ecmp_o.ecmp_v |-> int'(ecmp_o.member) < STAGES * ECMP_PER_STAGE;
  endproperty
  a_member_in_range :
  assert property (p_member_in_range);

  property p_no_valid_past_slots;
    @(posedge clk) disable iff (!rst_n) ecmp_o.nh_v && ecmp_o.ecmp_v |-> int'(ecmp_o.member[2:0]) < SLOTS;
  endproperty
  a_no_valid_past_slots :
  assert property (p_no_valid_past_slots);

  // The OR of the bank returns needs the one read in flight in the block.
  property p_one_return;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        bank_ret_valid
    );
  endproperty
  a_one_return :
  assert property (p_one_return);

  // A lookup reaches the output stage exactly when its partners do.
  logic [ROUTE_DELAY-1:0] lk_expect;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_expect <= '0;
    end else begin
      lk_expect[0] <= group_lk;
      for (int i = 1; i < ROUTE_DELAY; i++) begin
        lk_expect[i] <= lk_expect[i-1];
      end
    end
  end

  property p_lookup_latency;
    @(posedge clk) disable iff (!rst_n) tag_late.lk == lk_expect[ROUTE_DELAY-1];
  endproperty
  a_lookup_latency :
  assert property (p_lookup_latency);

  initial begin
    assert (CFG.ecmp_members >= 1 && CFG.ecmp_members <= ECMP_STAGES * ECMP_PER_STAGE)
    else $fatal(1, "bw_ecmp: %0d members per group not supported", CFG.ecmp_members);
    assert (PIPE_LAT == lat_ecmp(CFG))
    else $fatal(1, "bw_ecmp: pipeline of %0d cycles, lat_ecmp gives %0d", PIPE_LAT, lat_ecmp(CFG));
    for (int k = 0; k < STAGES; k++) begin
      assert (tbl_lat(int'(bk_ecmp(k)), DEPTH, WORD_BITS, 1) == BANK_LAT)
      else $fatal(1, "bw_ecmp: member bank %0d does not share the latency of the others", k);
    end
  end
`endif

endmodule
