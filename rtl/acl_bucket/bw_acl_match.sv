// =============================================================================
// bw_acl_match.sv : field compare of one ACL leaf slot
// =============================================================================

// rule_i, rd_i and dbe_i arrive in the cycle the rule word is corrected.
// key_i arrives one cycle later, beside the rule register, because the unit
// keeps one key register for all slots.
module bw_acl_match (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 rd_i,
    input  logic                 dbe_i,
    input  bw_pkg::bw_acl_rule_t rule_i,
    input  bw_pkg::bw_acl_key_t  key_i,
    output bw_pkg::bw_acl_cand_t cand_o
);

  import bw_pkg::*;

  localparam int ADDR_FIELD_W = 128;

  // field match bits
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

  // ===========================================================================
  // Rule register
  // ===========================================================================

  logic         live_c;
  bw_acl_rule_t rule_c;

  // A damaged rule word takes no part in the select.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_c <= 1'b0;
    end else begin
      live_c <= rd_i && !dbe_i && rule_i.valid;
    end
  end

  always_ff @(posedge clk) begin
    rule_c <= rule_i;
  end

  // already taken into live_c
  logic unused_valid;
  assign unused_valid = rule_c.valid;

  // ===========================================================================
  // Field compare
  // ===========================================================================

  logic                        live_f;
  logic         [FM_COUNT-1:0] field_match_f;
  bw_acl_cand_t                cand_f;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_f <= 1'b0;
    end else begin
      live_f <= live_c;
    end
  end

  always_ff @(posedge clk) begin
    field_match_f[FM_SRC] <= addr_match(rule_c.src, key_i.v[AF_SRC], key_i.src);
    field_match_f[FM_DST] <= addr_match(rule_c.dst, key_i.v[AF_DST], key_i.dst);
    field_match_f[FM_SPORT] <= range_match(rule_c.sport, key_i.v[AF_SPORT], key_i.sport);
    field_match_f[FM_DPORT] <= range_match(rule_c.dport, key_i.v[AF_DPORT], key_i.dport);
    field_match_f[FM_PROTO] <= mask_match(rule_c.proto, key_i.v[AF_PROTO], key_i.proto, 8'hFF);
    field_match_f[FM_DSCP] <= mask_match(rule_c.dscp, key_i.v[AF_DSCP], 8'(key_i.dscp), 8'h3F);
    field_match_f[FM_TCPFLAGS] <= mask_match(
        rule_c.tcp_flags, key_i.v[AF_TCPFLAGS], key_i.tcp_flags, 8'hFF
    );
    field_match_f[FM_INPORT] <= mask_match(
        rule_c.inport, key_i.v[AF_INPORT], 8'(key_i.inport), 8'h3F
    );
    field_match_f[FM_FLAGS] <= mask_match(rule_c.flags, key_i.v[AF_FLAGS], 8'(key_i.flags), 8'h03);
    cand_f.match <= 1'b0;
    cand_f.rule <= rule_c.rule;
    cand_f.action <= rule_c.action;
    cand_f.qos <= rule_c.qos;
    cand_f.nh <= rule_c.nh;
  end

  // ===========================================================================
  // Slot match
  // ===========================================================================

  always_comb begin
    cand_o       = cand_f;
    cand_o.match = live_f && (&field_match_f);
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

`ifndef SYNTHESIS
  property p_match_needs_clean_read;
    @(posedge clk) disable iff (!rst_n) cand_o.match |-> $past(
        rd_i && !dbe_i && rule_i.valid, 2
    );
  endproperty
  a_match_needs_clean_read :
  assert property (p_match_needs_clean_read);

  // a valid rule that cares about no field matches every key
  logic care_none;
  assign care_none = !(rule_i.src.care || rule_i.dst.care || rule_i.sport.care
      || rule_i.dport.care || rule_i.proto.care || rule_i.dscp.care || rule_i.tcp_flags.care
      || rule_i.inport.care || rule_i.flags.care);

  property p_wildcard_matches;
    @(posedge clk) disable iff (!rst_n) $past(
        rd_i && !dbe_i && rule_i.valid && care_none, 2
    ) |-> cand_o.match;
  endproperty
  a_wildcard_matches :
  assert property (p_wildcard_matches);
`endif

endmodule
