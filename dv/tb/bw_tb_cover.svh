// =============================================================================
// bw_tb_cover.svh : top-level covergroups
// =============================================================================

// The scoreboard samples a result only after it has matched the model, so a
// bin counts a checked case, not an attempted one.
class bw_coverage;

  static bw_coverage only;

  // ===========================================================================
  // Results
  // ===========================================================================

  covergroup cg_exception with function sample (int exc, bit inner_profile, bit inner_walk);
    cp_exc: coverpoint exc {
      bins mac = {EXC_MAC};
      bins trunc = {EXC_TRUNC};
      bins keep = {EXC_KEEP};
      bins ihl = {EXC_IHL};
      bins ipv4_len = {EXC_IPV4_LEN};
      bins ipv6_len = {EXC_IPV6_LEN};
      bins udp_len = {EXC_UDP_LEN};
      bins tcp_doff = {EXC_TCP_DOFF};
      bins ext_len = {EXC_EXT_LEN};
      bins ext_chain = {EXC_EXT_CHAIN};
      bins etype = {EXC_ETYPE};
      bins ip_ver = {EXC_IP_VER};
      bins ecc = {EXC_ECC};
    }
    cp_profile: coverpoint inner_profile {
      bins outer = {0};
      bins inner = {1};
    }
    x_exc_profile: cross cp_exc, cp_profile;

    // MAC and KEEP are checked before the walk, so the inner walk has neither
    cp_inner_walk: coverpoint exc iff (inner_walk) {
      bins trunc = {EXC_TRUNC};
      bins ihl = {EXC_IHL};
      bins ipv4_len = {EXC_IPV4_LEN};
      bins ipv6_len = {EXC_IPV6_LEN};
      bins udp_len = {EXC_UDP_LEN};
      bins tcp_doff = {EXC_TCP_DOFF};
      bins ext_len = {EXC_EXT_LEN};
      bins ext_chain = {EXC_EXT_CHAIN};
      bins etype = {EXC_ETYPE};
      bins ip_ver = {EXC_IP_VER};
    }
  endgroup

  covergroup cg_decision with function sample (int source, int action, bit ipv6, bit rule);
    cp_source: coverpoint source {
      bins none = {SRC_NONE};
      bins flow = {SRC_FLOW};
      bins host = {SRC_HOST};
      bins lpm = {SRC_LPM};
      bins vrf_default = {SRC_DEFAULT};
    }
    cp_family: coverpoint ipv6 {
      bins ipv4 = {0};
      bins ipv6 = {1};
    }
    x_source_family: cross cp_source, cp_family;
    cp_action: coverpoint action {
      bins permit = {ACT_PERMIT};
      bins deny = {ACT_DENY};
      bins punt = {ACT_PUNT};
      bins mirror = {ACT_MIRROR};
      bins redirect = {ACT_REDIRECT};
    }
    cp_rule: coverpoint rule {
      bins profile_default = {0};
      bins rule_hit = {1};
    }
    x_action_rule: cross cp_action, cp_rule;
  endgroup

  // ===========================================================================
  // Command port
  // ===========================================================================

  covergroup cg_commit with function sample (bit result_valid, bit result_ready);
    cp_output: coverpoint {result_valid, result_ready} {
      bins idle = {2'b00, 2'b01};
      bins flowing = {2'b11};
      bins backpressured = {2'b10};
    }
  endgroup

  covergroup cg_response with function sample (bit is_read, bit [1:0] resp);
    cp_channel: coverpoint is_read {
      bins write = {0};
      bins read = {1};
    }
    cp_resp: coverpoint resp {
      bins okay = {2'b00};
      bins slverr = {2'b10};
    }
    x_channel_resp: cross cp_channel, cp_resp;
  endgroup

  function new();
    cg_exception = new();
    cg_decision = new();
    cg_commit = new();
    cg_response = new();
  endfunction

  static function bw_coverage get();
    if (only == null) only = new();
    return only;
  endfunction

  // ===========================================================================
  // Sampling
  // ===========================================================================

  function void result(bw_expect e, bw_profile_t prof);
    bw_result_t r;
    r = e.result;
    if (r.exc != 0) begin
      cg_exception.sample(int'(r.exc), prof.inner_key, r.exc_inner);
    end else begin
      cg_decision.sample(int'(r.route_src), int'(r.action), e.sel.ipv6, r.rule_v);
    end
  endfunction

endclass
