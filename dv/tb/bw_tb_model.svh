// =============================================================================
// bw_tb_model.svh : acl_table_id contents and reference model
// =============================================================================

// =============================================================================
// Logical tables of one version
// =============================================================================

typedef struct {
  bit [VRF_W-1:0] vrf;
  bit             ipv6;
  bit [127:0]     value;
  int             len;
  bw_route_t      route;
} bw_prefix_t;

localparam int MEMBERS_MAX = ECMP_STAGES * ECMP_PER_STAGE;

class bw_tables;
  bw_profile_t  profile[64];
  bw_vrf_word_t vrf_word[256];
  bw_prefix_t   prefixes[$];
  bw_em_host_t  hosts[$];
  bw_em_flow_t  flows[$];
  bw_acl_rule_t acl[16][$];
  bw_member_t   members[int];   // key group * 32 + member index

  function new();
    foreach (profile[i]) profile[i] = '0;
    foreach (vrf_word[i]) vrf_word[i] = '0;
  endfunction

  function bw_tables copy();
    bw_tables other;
    other = new();
    other.profile = profile;
    other.vrf_word = vrf_word;
    other.prefixes = prefixes;
    other.hosts = hosts;
    other.flows = flows;
    foreach (acl[t]) other.acl[t] = acl[t];
    other.members = members;
    return other;
  endfunction

  function bw_member_t member(int group, int index);
    int key;
    key = group * MEMBERS_MAX + index;
    if (members.exists(key)) return members[key];
    return '0;
  endfunction

  function void set_member(int group, int index, bw_member_t value);
    members[group * MEMBERS_MAX + index] = value;
  endfunction

  // member entries that exist for the build
  static function int member_stages();
    return (int'(BW_CFG_BUILD.ecmp_members) + ECMP_PER_STAGE - 1) / ECMP_PER_STAGE;
  endfunction

  static function bit member_present(int index);
    int per_stage;
    per_stage = BW_CFG_BUILD.ecmp_members < ECMP_PER_STAGE ? int'(BW_CFG_BUILD.ecmp_members)
                                                            : ECMP_PER_STAGE;
    return index / ECMP_PER_STAGE < member_stages() && index % ECMP_PER_STAGE < per_stage;
  endfunction
endclass

// =============================================================================
// Expected result
// =============================================================================

class bw_expect;
  bw_result_t result;
  bw_result_t care;       // compared bits
  bw_fields_t sel;
  bit         exc_applied;
  bit         route_key_v;
  bw_route_key_t route_key;
  string      why;
endclass

// =============================================================================
// Reference model
// =============================================================================

class bw_ref_model;
  byte unsigned tkey[40];

  function new();
    bit [319:0] key;
    key = 320'h6d5a56da255b0ec24167253d43a38fb0d0ca2bcbae7b30b477cb2da38030f20c6a42b73bbeac01fa;
    for (int i = 0; i < 40; i++) tkey[i] = key[319-8*i-:8];
  endfunction

  // ---------------------------------------------------------------------------
  // Toeplitz hash
  // ---------------------------------------------------------------------------

  function bit [31:0] toeplitz(bw_bytes_t input_bytes);
    bit [31:0] result;
    bit [31:0] window;
    int        bit_index;

    result = '0;
    for (int i = 0; i < input_bytes.size(); i++) begin
      for (int b = 7; b >= 0; b--) begin
        bit_index = 8 * i + (7 - b);
        if (input_bytes[i][b]) begin
          for (int k = 0; k < 32; k++) begin
            window[31-k] = tkey[(bit_index + k) / 8][7-((bit_index + k) % 8)];
          end
          result ^= window;
        end
      end
    end
    return result;
  endfunction

  function bit [31:0] flow_hash(bw_fields_t f, bit sym);
    bw_bytes_t  q;
    bit [127:0] src;
    bit [127:0] dst;
    bit [15:0]  sport;
    bit [15:0]  dport;
    bit         ports;
    bit [127:0] swap_addr;
    bit [15:0]  swap_port;

    if (!f.ipv4 && !f.ipv6) return '0;
    ports = f.sport_v && f.dport_v && f.proto_v && (f.proto == 8'd6 || f.proto == 8'd17);
    src = f.src;
    dst = f.dst;
    sport = ports ? f.sport : '0;
    dport = ports ? f.dport : '0;
    if (sym && (src > dst || (src == dst && sport > dport))) begin
      swap_addr = src;
      src = dst;
      dst = swap_addr;
      swap_port = sport;
      sport = dport;
      dport = swap_port;
    end
    put_addr(q, src, f.ipv6);
    put_addr(q, dst, f.ipv6);
    if (ports) begin
      put16(q, sport);
      put16(q, dport);
    end
    return toeplitz(q);
  endfunction

  // ---------------------------------------------------------------------------
  // ECMP score
  // ---------------------------------------------------------------------------

  static function bit [31:0] rotl(bit [31:0] value, int amount);
    if (amount % 32 == 0) return value;
    return (value << (amount % 32)) | (value >> (32 - amount % 32));
  endfunction

  // PRESENT S-box on each nibble
  static function bit [31:0] substitute(bit [31:0] value);
    bit [63:0] table_row;
    bit [31:0] result;
    table_row = 64'hC56B_90AD_3EF8_4712;
    for (int n = 0; n < 8; n++) result[4*n+:4] = table_row[60-4*value[4*n+:4]+:4];
    return result;
  endfunction

  // bit b of nibble n goes to bit 8b + n
  static function bit [31:0] permute(bit [31:0] value);
    bit [31:0] result;
    for (int n = 0; n < 8; n++)
      for (int b = 0; b < 4; b++) result[8*b+n] = value[4*n+b];
    return result;
  endfunction

  static function bit [31:0] score(bit [31:0] hash, bit [15:0] nh, bit [7:0] replica);
    bit [31:0] constants[8];
    bit [31:0] key;
    bit [31:0] x;
    constants = '{32'h428A_2F98, 32'h7137_4491, 32'hB5C0_FBCF, 32'hE9B5_DBA5,
                  32'h3956_C25B, 32'h59F1_11F1, 32'h923F_82A4, 32'hAB1C_5ED5};
    key = {nh, replica, 8'h00};
    x = hash;
    for (int i = 0; i < 8; i++) x = permute(substitute(x ^ rotl(key, 8 * (i % 4)) ^ constants[i]));
    return x;
  endfunction

  // index of the selected member, -1 when none is valid
  static function int hrw_pick(bw_tables t, int group, bit [31:0] hash);
    int        best;
    bit [31:0] best_score;
    bit [31:0] value;
    bw_member_t entry;
    bw_member_t winner;

    best = -1;
    best_score = '0;
    winner = '0;
    for (int i = 0; i < MEMBERS_MAX; i++) begin
      if (!bw_tables::member_present(i)) continue;
      entry = t.member(group, i);
      if (!entry.valid) continue;
      value = score(hash, entry.nh, entry.replica);
      if (best < 0 || value > best_score ||
          (value == best_score && {entry.nh, entry.replica} < {winner.nh, winner.replica})) begin
        best = i;
        best_score = value;
        winner = entry;
      end
    end
    return best;
  endfunction

  // ---------------------------------------------------------------------------
  // Searches
  // ---------------------------------------------------------------------------

  static function bit acl_rule_match(bw_acl_rule_t r, bw_acl_key_t k);
    if (!r.valid) return 1'b0;
    if (r.src.care && !(k.v[AF_SRC] && prefix_match(k.src, r.src.value, int'(r.src.len)))) return 0;
    if (r.dst.care && !(k.v[AF_DST] && prefix_match(k.dst, r.dst.value, int'(r.dst.len)))) return 0;
    if (r.sport.care && !(k.v[AF_SPORT] && k.sport >= r.sport.lo && k.sport <= r.sport.hi)) return 0;
    if (r.dport.care && !(k.v[AF_DPORT] && k.dport >= r.dport.lo && k.dport <= r.dport.hi)) return 0;
    if (r.proto.care && !(k.v[AF_PROTO] && ((k.proto ^ r.proto.value) & r.proto.mask) == 0)) return 0;
    if (r.dscp.care &&
        !(k.v[AF_DSCP] && ((8'(k.dscp) ^ r.dscp.value) & r.dscp.mask & 8'h3F) == 0)) return 0;
    if (r.tcp_flags.care &&
        !(k.v[AF_TCPFLAGS] && ((k.tcp_flags ^ r.tcp_flags.value) & r.tcp_flags.mask) == 0))
      return 0;
    if (r.inport.care &&
        !(k.v[AF_INPORT] && ((8'(k.inport) ^ r.inport.value) & r.inport.mask & 8'h3F) == 0))
      return 0;
    if (r.flags.care &&
        !(k.v[AF_FLAGS] && ((8'(k.flags) ^ r.flags.value) & r.flags.mask & 8'h03) == 0)) return 0;
    return 1'b1;
  endfunction

  static function bw_acl_key_t acl_key(bw_fields_t f, int port);
    bw_acl_key_t k;
    k = '0;
    k.v[AF_SRC] = f.src_v;
    k.src = f.src;
    k.v[AF_DST] = f.dst_v;
    k.dst = f.dst;
    if (f.icmp_v) begin
      k.v[AF_SPORT] = 1'b1;
      k.sport = {8'h00, f.icmp_type};
      k.v[AF_DPORT] = 1'b1;
      k.dport = {8'h00, f.icmp_code};
    end else begin
      k.v[AF_SPORT] = f.sport_v;
      k.sport = f.sport;
      k.v[AF_DPORT] = f.dport_v;
      k.dport = f.dport;
    end
    k.v[AF_PROTO] = f.proto_v;
    k.proto = f.proto;
    k.v[AF_DSCP] = f.dscp_v;
    k.dscp = f.dscp;
    k.v[AF_TCPFLAGS] = f.tcp_flags_v;
    k.tcp_flags = f.tcp_flags;
    k.v[AF_INPORT] = 1'b1;
    k.inport = PORT_W'(port);
    k.v[AF_FLAGS] = f.ipv4 || f.ipv6;
    k.flags = {f.ipv6, f.is_frag};
    return k;
  endfunction

  // lowest-numbered matching rule, -1 for none
  static function int acl_search(bw_tables t, int acl_table_id, bw_acl_key_t k);
    int best;
    best = -1;
    foreach (t.acl[acl_table_id][i]) begin
      if (acl_rule_match(t.acl[acl_table_id][i], k) &&
          (best < 0 || t.acl[acl_table_id][i].rule < t.acl[acl_table_id][best].rule)) best = i;
    end
    return best;
  endfunction

  static function int lpm_search(bw_tables t, bit [VRF_W-1:0] vrf, bit ipv6, bit [127:0] dst);
    int best;
    best = -1;
    foreach (t.prefixes[i]) begin
      if (t.prefixes[i].vrf != vrf || t.prefixes[i].ipv6 != ipv6) continue;
      if (!prefix_match(dst, t.prefixes[i].value, t.prefixes[i].len)) continue;
      if (best < 0 || t.prefixes[i].len > t.prefixes[best].len) best = i;
    end
    return best;
  endfunction

  static function int host_search(bw_tables t, bit [VRF_W-1:0] vrf, bit ipv6, bit [127:0] dst);
    foreach (t.hosts[i]) begin
      if (t.hosts[i].vrf == vrf && t.hosts[i].ipv6 == ipv6 && t.hosts[i].dst == dst) return i;
    end
    return -1;
  endfunction

  static function int flow_search(bw_tables t, bw_flow_key_t k);
    foreach (t.flows[i]) begin
      if (t.flows[i].vrf == k.vrf && t.flows[i].ipv6 == k.ipv6 && t.flows[i].src == k.src &&
          t.flows[i].dst == k.dst && t.flows[i].sport == k.sport &&
          t.flows[i].dport == k.dport && t.flows[i].proto == k.proto) return i;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Whole result
  // ---------------------------------------------------------------------------

  function bw_expect predict(bw_hdr_item item, bw_tables t);
    bw_expect     e;
    bw_parse_t    p;
    bw_profile_t  prof;
    bit           inner;
    bw_fields_t   f;
    int           exc;
    bit           exc_inner;
    bw_route_t    route;
    int           src;
    int           index;
    bw_flow_key_t flow;
    bw_acl_key_t  key;
    int           rule;
    int           pick;
    bw_member_t   entry;
    bw_result_t   r;
    bw_result_t   care;

    e = new();
    p = item.parse;
    prof = t.profile[p.port];
    inner = prof.inner_key && p.vxlan_v;
    f = inner ? p.inner : p.outer;
    exc = int'(p.outer_exc);
    exc_inner = 1'b0;
    if (exc == 0 && inner && p.inner_exc != 0) begin
      exc = int'(p.inner_exc);
      exc_inner = 1'b1;
    end
    e.sel = f;
    e.exc_applied = exc != 0;

    r = '0;
    care = '1;
    care.epoch = '0;
    r.port = p.port;

    r.hash = flow_hash(f, prof.sym_hash);
    if (exc != 0) begin
      r.action = prof.exc_action;
      r.exc = EXC_W'(exc);
      r.exc_inner = exc_inner;
      r.qos = prof.def_qos;
      e.why = $sformatf("exception %0d", exc);
      e.result = r;
      e.care = care;
      return e;
    end

    // route
    e.route_key_v = f.dst_v && (f.ipv4 || f.ipv6);
    e.route_key.valid = e.route_key_v;
    e.route_key.ipv6 = f.ipv6;
    e.route_key.vrf = prof.vrf;
    e.route_key.dst = f.dst;
    route = '0;
    src = SRC_NONE;
    flow.vrf = prof.vrf;
    flow.ipv6 = f.ipv6;
    flow.src = f.src;
    flow.dst = f.dst;
    flow.sport = f.sport;
    flow.dport = f.dport;
    flow.proto = f.proto;
    if (f.src_v && f.dst_v && f.sport_v && f.dport_v && f.proto_v) begin
      index = flow_search(t, flow);
      if (index >= 0) begin
        route = t.flows[index].route;
        src = SRC_FLOW;
      end
    end
    if (src == SRC_NONE && e.route_key_v) begin
      index = host_search(t, prof.vrf, f.ipv6, f.dst);
      if (index >= 0) begin
        route = t.hosts[index].route;
        src = SRC_HOST;
      end else begin
        index = lpm_search(t, prof.vrf, f.ipv6, f.dst);
        if (index >= 0 && t.prefixes[index].route.valid) begin
          route = t.prefixes[index].route;
          src = SRC_LPM;
        end
      end
    end
    if (src == SRC_NONE) begin
      route = f.ipv4 ? t.vrf_word[prof.vrf].v4_default :
              f.ipv6 ? t.vrf_word[prof.vrf].v6_default : bw_route_t'('0);
      if (route.valid) src = SRC_DEFAULT;
      else route = '0;
    end
    r.route_src = 3'(src);

    // ECMP
    if (route.valid && route.is_group) begin
      r.ecmp_v = 1'b1;
      r.group = GROUP_W'(route.id);
      pick = hrw_pick(t, int'(r.group), r.hash);
      if (pick >= 0) begin
        entry = t.member(int'(r.group), pick);
        r.nh_v = 1'b1;
        r.nh = entry.nh;
        r.member = MEMBER_W'(pick);
      end
    end else begin
      r.nh_v = route.valid;
      r.nh = route.id;
    end

    // ACL
    key = acl_key(f, int'(p.port));
    rule = -1;
    if (prof.acl_en) rule = acl_search(t, int'(prof.acl_table), key);
    if (rule >= 0) begin
      r.rule_v = 1'b1;
      r.rule = t.acl[prof.acl_table][rule].rule;
      r.action = t.acl[prof.acl_table][rule].action;
      r.qos = t.acl[prof.acl_table][rule].qos;
    end else begin
      r.action = prof.def_action;
      r.qos = prof.def_qos;
    end
    if (r.action == ACT_REDIRECT) begin
      r.nh = rule >= 0 ? t.acl[prof.acl_table][rule].nh : prof.def_nh;
      r.nh_v = 1'b1;
    end
    if ((r.action == ACT_PERMIT || r.action == ACT_MIRROR) && !r.nh_v) r.action = ACT_PUNT;

    e.why = $sformatf("src %0d route %0d:%0d acl rule %0d", src, route.is_group, route.id, rule);
    e.result = r;
    e.care = care;
    return e;
  endfunction

  // uncorrectable word on the path: punt with the bank
  static function void apply_ecc(bw_expect e, int bank);
    bw_result_t r;
    r = '0;
    r.port = e.result.port;
    r.hash = e.result.hash;
    r.action = ACT_PUNT;
    r.exc = EXC_ECC;
    r.ecc_bank = BANK_W'(bank);
    e.result = r;
    e.care = '1;
    e.care.epoch = '0;
    // the keys, and with them the hash, are undefined after an uncorrectable profile word
    if (bank == BK_PROFILE) e.care.hash = '0;
    e.why = $sformatf("ecc bank %0d", bank);
  endfunction
endclass
