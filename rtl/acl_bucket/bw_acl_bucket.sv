// =============================================================================
// bw_acl_bucket.sv : leaf rule compare and priority select
// =============================================================================

module bw_acl_bucket #(
    parameter bw_pkg::bw_cfg_t CFG        = bw_pkg::BW_CFG_DEFAULT,
    parameter type             walk_out_t = bw_pkg::bw_walk_out_t,
    parameter type             acl_out_t  = bw_pkg::bw_acl_out_t,
    parameter type             mop_t      = bw_pkg::bw_mop_t,
    parameter type             rd_ret_t   = bw_pkg::bw_rd_ret_t
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  bw_pkg::bw_init_t                        init_i,
    input  mop_t                                    mop_i,
    output logic                [bw_pkg::BANKS-1:0] done_o,
    output rd_ret_t                                 rd_ret_o,
    output bw_pkg::bw_ecc_evt_t                     ecc_evt_o,
    input  bw_pkg::bw_slot_t                        slot_i,
    input  walk_out_t                               walk_i,
    output acl_out_t                                acl_o
);

  import bw_pkg::*;

  localparam int LEAF_AW = CFG.acl_leaf_aw;
  localparam int RULE_BITS = $bits(bw_acl_rule_t);
  localparam int ADDR_FIELD_W = 128;

  // field match bits of one slot
  typedef enum int {
    FM_SRC,
    FM_DST,
    FM_SPORT,
    FM_DPORT,
    FM_PROTO,
    FM_DSCP,
    FM_TCPFLAGS,
    FM_INPORT,
    FM_FLAGS,
    FM_COUNT
  } field_match_e;

  typedef struct packed {
    logic              match;
    logic [RULE_W-1:0] rule;
    logic [2:0]        action;
    logic [QOS_W-1:0]  qos;
    logic [NH_W-1:0]   nh;
  } cand_t;

  // ===========================================================================
  // Constraint checks
  // ===========================================================================

  // A length past 128 compares the whole address.
  function automatic logic addr_match(input bw_rc_addr_t rc, input logic valid,
                                      input logic [ADDR_FIELD_W-1:0] field);
    logic [ADDR_FIELD_W-1:0] prefix_mask;
    prefix_mask = (rc.len >= 8'(ADDR_FIELD_W)) ? '1 : ~({ADDR_FIELD_W{1'b1}} >> rc.len);
    return !rc.care || (valid && (((field ^ rc.value) & prefix_mask) == '0));
  endfunction

  function automatic logic range_match(input bw_rc_range_t rc, input logic valid,
                                       input logic [15:0] field);
    return !rc.care || (valid && (rc.lo <= field) && (field <= rc.hi));
  endfunction

  function automatic logic mask_match(input bw_rc_mask8_t rc, input logic valid,
                                      input logic [7:0] field, input logic [7:0] width_mask);
    return !rc.care || (valid && (((field ^ rc.value) & rc.mask & width_mask) == '0));
  endfunction

  // lower slot wins a tie
  function automatic cand_t pick(input cand_t low, input cand_t high);
    if (high.match && (!low.match || (high.rule < low.rule))) begin
      return high;
    end
    return low;
  endfunction

  // ===========================================================================
  // Leaf banks
  // ===========================================================================

  logic                                   leaf_rd;
  logic    [ACL_SLOTS-1:0][RULE_BITS-1:0] rule_data;
  logic    [ACL_SLOTS-1:0]                rule_sbe;
  logic    [ACL_SLOTS-1:0]                rule_dbe;
  logic    [ACL_SLOTS-1:0]                bank_done;
  rd_ret_t [ACL_SLOTS-1:0]                bank_ret;
  logic    [ACL_SLOTS-1:0]                bank_err_sbe;
  logic    [ACL_SLOTS-1:0]                bank_err_dbe;
  logic    [ACL_SLOTS-1:0][   ADDR_W-1:0] bank_err_addr;

  assign leaf_rd = slot_i.hdr && walk_i.leaf_v && !init_i.active;

  for (genvar j = 0; j < ACL_SLOTS; j++) begin : g_bank
    bw_tbl_bank #(
        .BANK    (int'(bk_acl_leaf(j))),
        .DEPTH   (2 ** LEAF_AW),
        .DATA_W  (RULE_BITS),
        .COLS    (1),
        .mop_t   (mop_t),
        .rd_ret_t(rd_ret_t)
    ) u_bank (
        .clk       (clk),
        .rst_n     (rst_n),
        .init_i    (init_i),
        .mop_i     (mop_i),
        .mnt_go_i  (slot_i.maint && slot_i.mask[bk_acl_leaf(j)]),
        .lk_en_i   (leaf_rd),
        .lk_addr_i (walk_i.leaf[LEAF_AW-1:0]),
        .rdata_o   (rule_data[j]),
        .sbe_o     (rule_sbe[j]),
        .dbe_o     (rule_dbe[j]),
        .done_o    (bank_done[j]),
        .rd_ret_o  (bank_ret[j]),
        .err_sbe_o (bank_err_sbe[j]),
        .err_dbe_o (bank_err_dbe[j]),
        .err_addr_o(bank_err_addr[j])
    );
  end

  // ===========================================================================
  // Rule read with ECC
  // ===========================================================================

  logic        hdr_r;
  logic        leaf_rd_r;
  bw_err_t     err_r;
  bw_acl_key_t key_r;
  bw_err_t     leaf_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_r     <= 1'b0;
      leaf_rd_r <= 1'b0;
      err_r     <= '0;
    end else begin
      hdr_r     <= slot_i.hdr;
      leaf_rd_r <= leaf_rd;
      err_r     <= slot_i.hdr ? walk_i.err : '0;
    end
  end

  always_ff @(posedge clk) begin
    key_r <= walk_i.key;
  end

  // Walk banks are numbered below the leaf banks, so a walk error stands.
  always_comb begin
    leaf_err = err_r;
    if (!err_r.dbe) begin
      for (int j = ACL_SLOTS - 1; j >= 0; j--) begin
        if (leaf_rd_r && rule_dbe[j]) begin
          leaf_err.dbe  = 1'b1;
          leaf_err.bank = bk_acl_leaf(j);
        end
      end
    end
  end

  bw_acl_rule_t [ACL_SLOTS-1:0] rule_word;
  logic                         hdr_c;
  logic         [ACL_SLOTS-1:0] live_c;
  bw_err_t                      err_c;
  bw_acl_key_t                  key_c;
  bw_acl_rule_t [ACL_SLOTS-1:0] rule_c;

  always_comb begin
    for (int j = 0; j < ACL_SLOTS; j++) begin
      rule_word[j] = bw_acl_rule_t'(rule_data[j]);
    end
  end

  // A damaged rule word takes no part in the select.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_c  <= 1'b0;
      live_c <= '0;
      err_c  <= '0;
    end else begin
      hdr_c <= hdr_r;
      for (int j = 0; j < ACL_SLOTS; j++) begin
        live_c[j] <= leaf_rd_r && !rule_dbe[j] && rule_word[j].valid;
      end
      err_c <= leaf_err;
    end
  end

  always_ff @(posedge clk) begin
    key_c  <= key_r;
    rule_c <= rule_word;
  end

  // ===========================================================================
  // Field compare
  // ===========================================================================

  logic                                  hdr_f;
  logic    [ACL_SLOTS-1:0]               live_f;
  bw_err_t                               err_f;
  logic    [ACL_SLOTS-1:0][FM_COUNT-1:0] fmatch_f;
  cand_t   [ACL_SLOTS-1:0]               cand_f;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_f  <= 1'b0;
      live_f <= '0;
      err_f  <= '0;
    end else begin
      hdr_f  <= hdr_c;
      live_f <= live_c;
      err_f  <= err_c;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < ACL_SLOTS; j++) begin
      fmatch_f[j][FM_SRC] <= addr_match(rule_c[j].src, key_c.v[AF_SRC], key_c.src);
      fmatch_f[j][FM_DST] <= addr_match(rule_c[j].dst, key_c.v[AF_DST], key_c.dst);
      fmatch_f[j][FM_SPORT] <= range_match(rule_c[j].sport, key_c.v[AF_SPORT], key_c.sport);
      fmatch_f[j][FM_DPORT] <= range_match(rule_c[j].dport, key_c.v[AF_DPORT], key_c.dport);
      fmatch_f[j][FM_PROTO] <= mask_match(rule_c[j].proto, key_c.v[AF_PROTO], key_c.proto, 8'hFF);
      fmatch_f[j][FM_DSCP] <= mask_match(rule_c[j].dscp, key_c.v[AF_DSCP], 8'(key_c.dscp), 8'h3F);
      fmatch_f[j][FM_TCPFLAGS] <= mask_match(
          rule_c[j].tcp_flags, key_c.v[AF_TCPFLAGS], key_c.tcp_flags, 8'hFF
      );
      fmatch_f[j][FM_INPORT] <= mask_match(
          rule_c[j].inport, key_c.v[AF_INPORT], 8'(key_c.inport), 8'h3F
      );
      fmatch_f[j][FM_FLAGS] <= mask_match(
          rule_c[j].flags, key_c.v[AF_FLAGS], 8'(key_c.flags), 8'h03
      );
      cand_f[j].match <= 1'b0;
      cand_f[j].rule <= rule_c[j].rule;
      cand_f[j].action <= rule_c[j].action;
      cand_f[j].qos <= rule_c[j].qos;
      cand_f[j].nh <= rule_c[j].nh;
    end
  end

  // ===========================================================================
  // Slot match and first round
  // ===========================================================================

  cand_t   [  ACL_SLOTS-1:0] slot_cand;
  logic                      hdr_1;
  bw_err_t                   err_1;
  cand_t   [ACL_SLOTS/2-1:0] cand_1;

  always_comb begin
    for (int j = 0; j < ACL_SLOTS; j++) begin
      slot_cand[j]       = cand_f[j];
      slot_cand[j].match = live_f[j] && (&fmatch_f[j]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_1 <= 1'b0;
      err_1 <= '0;
    end else begin
      hdr_1 <= hdr_f;
      err_1 <= err_f;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < ACL_SLOTS / 2; j++) begin
      cand_1[j] <= pick(slot_cand[2*j], slot_cand[2*j+1]);
    end
  end

  // ===========================================================================
  // Second round
  // ===========================================================================

  logic                      hdr_2;
  bw_err_t                   err_2;
  cand_t   [ACL_SLOTS/4-1:0] cand_2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_2 <= 1'b0;
      err_2 <= '0;
    end else begin
      hdr_2 <= hdr_1;
      err_2 <= err_1;
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < ACL_SLOTS / 4; j++) begin
      cand_2[j] <= pick(cand_1[2*j], cand_1[2*j+1]);
    end
  end

  // ===========================================================================
  // Final round and output
  // ===========================================================================

  cand_t best;

  assign best = pick(cand_2[0], cand_2[1]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acl_o <= '0;
    end else begin
      acl_o <= '0;
      if (hdr_2) begin
        acl_o.err <= err_2;
        if (best.match) begin
          acl_o.hit    <= 1'b1;
          acl_o.rule   <= best.rule;
          acl_o.action <= best.action;
          acl_o.qos    <= best.qos;
          acl_o.nh     <= best.nh;
        end
      end
    end
  end

  // ===========================================================================
  // Maintenance and error events
  // ===========================================================================

  always_comb begin
    done_o   = '0;
    rd_ret_o = '0;
    for (int j = 0; j < ACL_SLOTS; j++) begin
      done_o[bk_acl_leaf(j)] = bank_done[j];
      rd_ret_o               = rd_ret_o | bank_ret[j];
    end
  end

  bw_ecc_evt_t                 evt;
  logic        [ACL_SLOTS-1:0] evt_named;

  // uncorrectable banks first
  assign evt_named = (|bank_err_dbe) ? bank_err_dbe : bank_err_sbe;

  always_comb begin
    evt = '0;
    for (int j = ACL_SLOTS - 1; j >= 0; j--) begin
      evt.sbe[bk_acl_leaf(j)] = bank_err_sbe[j];
      evt.dbe[bk_acl_leaf(j)] = bank_err_dbe[j];
      if (evt_named[j]) begin
        evt.bank = bk_acl_leaf(j);
        evt.addr = bank_err_addr[j];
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

  // corrected silently, reported through the bank error events
  logic unused_sbe;
  assign unused_sbe = ^rule_sbe;

  logic unused_version;
  assign unused_version = slot_i.version;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_slot_kind;
    @(posedge clk) disable iff (!rst_n) !(slot_i.hdr && slot_i.maint);
  endproperty
  a_slot_kind :
  assert property (p_slot_kind);

  property p_leaf_needs_header;
    @(posedge clk) disable iff (!rst_n) walk_i.leaf_v |-> slot_i.hdr;
  endproperty
  a_leaf_needs_header :
  assert property (p_leaf_needs_header);

  // the walk stops at an uncorrectable word, so it never names a leaf with one
  property p_walk_err_no_leaf;
    @(posedge clk) disable iff (!rst_n) walk_i.err.dbe |-> !walk_i.leaf_v;
  endproperty
  a_walk_err_no_leaf :
  assert property (p_walk_err_no_leaf);

  property p_hit_needs_header;
    @(posedge clk) disable iff (!rst_n) acl_o.hit |-> $past(
        hdr_2
    );
  endproperty
  a_hit_needs_header :
  assert property (p_hit_needs_header);
`endif

endmodule
