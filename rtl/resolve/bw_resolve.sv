// =============================================================================
// bw_resolve.sv : final action, exception override and result
// =============================================================================

module bw_resolve #(
    parameter bw_pkg::bw_cfg_t CFG        = bw_pkg::BW_CFG_DEFAULT,
    parameter type             ecmp_out_t = bw_pkg::bw_ecmp_out_t,
    parameter type             acl_out_t  = bw_pkg::bw_acl_out_t,
    parameter type             result_t   = bw_pkg::bw_result_t
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  bw_pkg::bw_slot_t     slot_i,
    input  bw_pkg::bw_meta_t     meta_i,
    input  ecmp_out_t            ecmp_i,
    input  acl_out_t             acl_i,
    output logic                 res_valid_o,
    output logic                 res_version_o,
    output result_t              res_o,
    output bw_pkg::bw_stat_evt_t stat_o
);

  import bw_pkg::*;

  // the default route was consumed by route selection
  logic unused_inputs;

  assign unused_inputs = ^{CFG, slot_i.maint, slot_i.mask, meta_i.vrf_default};

  // ===========================================================================
  // Uncorrectable errors
  // ===========================================================================

  logic              ecc;
  logic [BANK_W-1:0] ecc_bank;

  always_comb begin
    ecc      = meta_i.kb_dbe || ecmp_i.err.dbe || acl_i.err.dbe;
    ecc_bank = BK_NONE;
    if (meta_i.kb_dbe) begin
      ecc_bank = meta_i.kb_dbe_bank;
    end
    if (ecmp_i.err.dbe && (ecmp_i.err.bank < ecc_bank)) begin
      ecc_bank = ecmp_i.err.bank;
    end
    if (acl_i.err.dbe && (acl_i.err.bank < ecc_bank)) begin
      ecc_bank = acl_i.err.bank;
    end
  end

  // ===========================================================================
  // Action and route
  // ===========================================================================

  result_t       res_d;
  logic          rule_hit;
  logic    [2:0] action;

  always_comb begin
    res_d       = '0;
    rule_hit    = 1'b0;
    action      = ACT_PUNT;

    res_d.port  = meta_i.port;
    res_d.epoch = meta_i.epoch;
    res_d.hash  = meta_i.hash;

    if (ecc) begin
      res_d.action   = ACT_PUNT;
      res_d.exc      = EXC_ECC;
      res_d.ecc_bank = ecc_bank;
    end else if (meta_i.exc != '0) begin
      res_d.action    = meta_i.exc_action;
      res_d.exc       = meta_i.exc;
      res_d.exc_inner = meta_i.exc_inner;
      res_d.qos       = meta_i.def_qos;
    end else begin
      res_d.route_src = ecmp_i.src;
      res_d.nh_v      = ecmp_i.nh_v;
      res_d.nh        = ecmp_i.nh;
      res_d.ecmp_v    = ecmp_i.ecmp_v;
      res_d.group     = ecmp_i.group;
      res_d.member    = ecmp_i.member;

      if (acl_i.hit) begin
        rule_hit     = 1'b1;
        action       = acl_i.action;
        res_d.qos    = acl_i.qos;
        res_d.rule_v = 1'b1;
        res_d.rule   = acl_i.rule;
      end else begin
        action    = meta_i.def_action;
        res_d.qos = meta_i.def_qos;
      end

      // redirect replaces the next hop
      if (action == ACT_REDIRECT) begin
        res_d.nh_v = 1'b1;
        res_d.nh   = acl_i.hit ? acl_i.nh : meta_i.def_nh;
      end

      // forwarding without a next hop
      if (((action == ACT_PERMIT) || (action == ACT_MIRROR)) && !res_d.nh_v) begin
        action = ACT_PUNT;
      end

      res_d.action = action;
    end
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================

  logic    valid_q;
  logic    version_q;
  result_t res_q;
  logic    rule_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= 1'b0;
      version_q <= 1'b0;
    end else begin
      valid_q   <= slot_i.hdr;
      version_q <= slot_i.version;
    end
  end

  // The ACL delay line holds unreset data for its length after reset, so a
  // hit counts only beside a header.
  always_ff @(posedge clk) begin
    res_q      <= res_d;
    rule_hit_q <= rule_hit && slot_i.hdr;
  end

  assign res_valid_o     = valid_q;
  assign res_version_o   = version_q;
  assign res_o           = res_q;

  assign stat_o.valid    = valid_q;
  assign stat_o.exc      = res_q.exc;
  assign stat_o.rule_hit = rule_hit_q;
  assign stat_o.rule     = res_q.rule;
  assign stat_o.action   = res_q.action;

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_ecc_punts;
    @(posedge clk) disable iff (!rst_n)
      res_valid_o && (res_o.exc == EXC_ECC) |-> (res_o.action == ACT_PUNT) && !res_o.rule_v
        && !res_o.nh_v && (res_o.qos == '0);
  endproperty
  a_ecc_punts :
  assert property (p_ecc_punts);

  property p_hit_needs_rule;
    @(posedge clk) disable iff (!rst_n) stat_o.valid && stat_o.rule_hit |-> res_o.rule_v;
  endproperty
  a_hit_needs_rule :
  assert property (p_hit_needs_rule);

  property p_forward_has_next_hop;
    @(posedge clk) disable iff (!rst_n)
      res_valid_o && (res_o.exc == EXC_NONE)
        && ((res_o.action == ACT_PERMIT) || (res_o.action == ACT_MIRROR)) |-> res_o.nh_v;
  endproperty
  a_forward_has_next_hop :
  assert property (p_forward_has_next_hop);
`endif

endmodule
