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

// Toeplitz key after reset, byte 0 in the top bits as TOEPLITZ_KEY0 to 9 read
localparam bit [319:0] RSS_KEY =
    320'h6d5a56da255b0ec24167253d43a38fb0d0ca2bcbae7b30b477cb2da38030f20c6a42b73bbeac01fa;

class bw_ref_model;
  byte unsigned tkey[40];

  function new();
    set_key(RSS_KEY);
  endfunction

  // key as the TOEPLITZ_KEY registers hold it, {KEY0, KEY1, ..., KEY9}
  function void set_key(bit [319:0] key);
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

  // The entry is read into a variable once per step, because Verilator copies
  // the whole queue entry for every field read and these scans dominate the
  // EM capacity tests.
  static function int host_search(bw_tables t, bit [VRF_W-1:0] vrf, bit ipv6, bit [127:0] dst);
    bw_em_host_t entry;
    foreach (t.hosts[i]) begin
      entry = t.hosts[i];
      if (entry.vrf == vrf && entry.ipv6 == ipv6 && entry.dst == dst) return i;
    end
    return -1;
  endfunction

  static function int flow_search(bw_tables t, bw_flow_key_t k);
    bw_em_flow_t entry;
    foreach (t.flows[i]) begin
      entry = t.flows[i];
      if (entry.vrf == k.vrf && entry.ipv6 == k.ipv6 && entry.src == k.src &&
          entry.dst == k.dst && entry.sport == k.sport && entry.dport == k.dport &&
          entry.proto == k.proto) return i;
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

// =============================================================================
// ECC view of the table words
// =============================================================================

typedef class bw_builder;

localparam int ECC_CLEAN = 0;
localparam int ECC_SBE = 1;
localparam int ECC_DBE = 2;
localparam int ECC_SBE_OR_CLEAN = 3;   // single-bit error that the scrubber may have repaired

// bank kinds for the statistics of the ECC tests
localparam int ECC_KIND_PROFILE  = 0;
localparam int ECC_KIND_VRF      = 1;
localparam int ECC_KIND_LPM_L0   = 2;
localparam int ECC_KIND_LPM_NODE = 3;
localparam int ECC_KIND_LPM_RES  = 4;
localparam int ECC_KIND_EM_HOST  = 5;
localparam int ECC_KIND_EM_FLOW  = 6;
localparam int ECC_KIND_HSTASH   = 7;
localparam int ECC_KIND_FSTASH   = 8;
localparam int ECC_KIND_ACL_ROOT = 9;
localparam int ECC_KIND_ACL_NODE = 10;
localparam int ECC_KIND_ACL_HASH = 11;
localparam int ECC_KIND_ACL_LEAF = 12;
localparam int ECC_KIND_ECMP     = 13;
localparam int ECC_KIND_LPM_L0P  = 14;
localparam int ECC_KIND_LPM_PFX  = 15;
localparam int ECC_KIND_ACL_DESC = 16;
localparam int ECC_KINDS         = 17;

function automatic string ecc_kind_name(int kind);
  case (kind)
    ECC_KIND_PROFILE:  return "PROFILE";
    ECC_KIND_VRF:      return "VRF";
    ECC_KIND_LPM_L0:   return "LPM_L0";
    ECC_KIND_LPM_NODE: return "LPM_NODE";
    ECC_KIND_LPM_RES:  return "LPM_RES";
    ECC_KIND_EM_HOST:  return "EM_HOST";
    ECC_KIND_EM_FLOW:  return "EM_FLOW";
    ECC_KIND_HSTASH:   return "EM_HSTASH";
    ECC_KIND_FSTASH:   return "EM_FSTASH";
    ECC_KIND_ACL_ROOT: return "ACL_ROOT";
    ECC_KIND_ACL_NODE: return "ACL_NODE";
    ECC_KIND_ACL_HASH: return "ACL_HASH";
    ECC_KIND_ACL_LEAF: return "ACL_LEAF";
    ECC_KIND_LPM_L0P:  return "LPM_L0P";
    ECC_KIND_LPM_PFX:  return "LPM_PFX";
    ECC_KIND_ACL_DESC: return "ACL_DESC";
    default:           return "ECMP";
  endcase
endfunction

// state of every damaged word at one moment
class bw_ecc_view;
  int state[longint];
  bit banks[BANKS];  // banks holding a damaged word

  function int at(int bank, int addr);
    longint k;
    k = (longint'(bank) << 32) | longint'(addr);
    return state.exists(k) ? state[k] : ECC_CLEAN;
  endfunction
endclass

// One bank access of a header, with the words it returns. A read marked
// maybe is made at a row the model does not know, or not at all, and lists
// every damaged word of its bank.
class bw_ecc_read;
  int bank;
  int addrs[$];
  bit maybe;
endclass

// =============================================================================
// Words read by one header
// =============================================================================

class bw_ecc_paths;

  static function bw_ecc_read add(ref bw_ecc_read list[$], input int bank, input int addr);
    bw_ecc_read r;
    r = new();
    r.bank = bank;
    r.addrs.push_back(addr);
    list.push_back(r);
    return r;
  endfunction

  static function bit acl_field(bw_acl_key_t k, int field, output bit [127:0] value);
    value = '0;
    if (field > AF_FLAGS) return 1'b0;
    case (field)
      AF_SRC:      value = k.src;
      AF_DST:      value = k.dst;
      AF_SPORT:    value = 128'(k.sport);
      AF_DPORT:    value = 128'(k.dport);
      AF_PROTO:    value = 128'(k.proto);
      AF_DSCP:     value = 128'(k.dscp);
      AF_TCPFLAGS: value = 128'(k.tcp_flags);
      AF_INPORT:   value = 128'(k.inport);
      default:     value = 128'(k.flags);
    endcase
    return k.v[field];
  endfunction

  static function bit pred(bw_pred_t p, bw_acl_key_t k);
    bit [127:0] value;
    bit [127:0] mask;
    int         width;
    int         len;
    if (!acl_field(k, int'(p.field), value)) return 1'b0;
    width = bw_builder::field_width(int'(p.field));
    mask = width == 128 ? ~128'h0 : ~(~128'h0 << width);
    case (int'(p.op))
      PRED_PREFIX: begin
        len = int'(p.arg) < width ? int'(p.arg) : width;
        return prefix_match(value << (128 - width), (p.value & mask) << (128 - width), len);
      end
      PRED_RANGE: return width <= 16 && value[15:0] >= p.value[15:0] && value[15:0] <= p.arg;
      PRED_EXACT: return value == (p.value & mask);
      default:    return 1'b0;
    endcase
  endfunction

  // The walk ends at an uncorrectable root, node, descriptor or hash entry
  // (ACL sections 2.4 and 4). A pointer with hash set reads its descriptor
  // beside the node word, and the entry of the descriptor's field when the
  // descriptor is intact and the field valid, whatever the node kind and even
  // when the node word is damaged. The node kind alone selects the child, and
  // a hash node reached without the flag takes child 0.
  static function void acl(bw_builder b, bit version, int table_id, bw_acl_key_t k,
                           bw_ecc_view view, ref bw_ecc_read list[$]);
    bw_ecc_read   r;
    bw_acl_ptr_t  ptr;
    bw_acl_node_t node;
    bw_acl_desc_t desc;
    bw_acl_hash_t entry;
    bit [127:0]   value;
    int           addr;
    int           desc_addr;
    int           row;
    bit           dbe;
    bit           hit;

    addr = int'({version, 4'(table_id)});
    r = add(list, BK_ACL_ROOT, addr);
    if (view.at(BK_ACL_ROOT, addr) == ECC_DBE) return;
    ptr = bw_acl_ptr_t'(b.stored(BK_ACL_ROOT, addr));
    for (int level = 0; level < ACL_LEVELS && ptr.valid && !ptr.leaf; level++) begin
      r = add(list, int'(bk_acl_node(level)), int'(ptr.idx));
      dbe = view.at(int'(bk_acl_node(level)), int'(ptr.idx)) == ECC_DBE;
      hit = 1'b0;
      if (ptr.hash) begin
        desc_addr = (int'(version) << BW_CFG_BUILD.acl_desc_aw) | int'(ptr.desc);
        r = add(list, int'(bk_acl_desc(level)), desc_addr);
        desc = bw_acl_desc_t'(b.stored(int'(bk_acl_desc(level)), desc_addr));
        if (view.at(int'(bk_acl_desc(level)), desc_addr) == ECC_DBE) return;
        if (acl_field(k, int'(desc.field), value)) begin
          row = bw_builder::acl_hash_row(desc, value);
          r = add(list, int'(bk_acl_hash(level)), row);
          if (view.at(int'(bk_acl_hash(level)), row) == ECC_DBE) dbe = 1'b1;
          entry = bw_acl_hash_t'(b.stored(int'(bk_acl_hash(level)), row));
          hit = entry.valid && entry.owner == PTR_W'(ptr.idx) && entry.value == value;
        end
      end
      if (dbe) return;
      node = bw_acl_node_t'(b.stored(int'(bk_acl_node(level)), int'(ptr.idx)));
      case (int'(node.kind))
        NODE_BIN:  ptr = node.child[int'(pred(node.pred0, k))];
        NODE_QUAD: ptr = node.child[2 * int'(pred(node.pred0, k)) + int'(pred(node.pred1, k))];
        NODE_HASH: ptr = hit ? entry.child : node.child[0];
        default:   ptr = '0;
      endcase
    end
    if (!ptr.valid || !ptr.leaf) return;
    for (int s = 0; s < ACL_SLOTS; s++) r = add(list, int'(bk_acl_leaf(s)), int'(ptr.idx));
  endfunction

  // The level after an uncorrectable walk word is still read, both words at
  // the row that the data bits of the damaged word decode to (LPM section
  // 7). A flip may have hit any bit of the code word, and the code layout is
  // not part of the specification, so that row is unknown. Any damaged word
  // of the two banks may be read, and the counts allow for it.
  static function void lpm_late(bw_ecc_view view, bit ipv6, int banks[$], bit dbe[$], int count,
                                ref bw_ecc_read list[$]);
    bw_ecc_read r;
    int         level;
    int         next[2];
    if (count < 2 || !dbe[count-2] || !is_lpm_walk_bank(banks[count-2])) return;
    level = trie_level(banks[count-2]);
    if (level >= trie_last_stage(ipv6)) return;
    next = '{trie_has_walk(level + 1, ipv6) ? trie_walk_bank(level + 1, ipv6) : -1,
             trie_pfx_bank(level + 1, ipv6)};
    foreach (next[n]) begin
      if (next[n] < 0 || !view.banks[next[n]]) continue;
      r = new();
      r.bank = next[n];
      r.maybe = 1'b1;
      foreach (view.state[k]) if (int'(k >> 32) == next[n]) r.addrs.push_back(int'(k & 32'hFFFF_FFFF));
      if (r.addrs.size() != 0) list.push_back(r);
    end
  endfunction

  // both bucket rows and the whole stash of one table
  static function void em(bit is_flow, int bucket0, int bucket1, ref bw_ecc_read list[$]);
    bw_ecc_read r;
    r = add(list, is_flow ? BK_EM_F0 : BK_EM_H0, bucket0 * EM_WAYS);
    for (int w = 1; w < EM_WAYS; w++) r.addrs.push_back(bucket0 * EM_WAYS + w);
    r = add(list, is_flow ? BK_EM_F1 : BK_EM_H1, bucket1 * EM_WAYS);
    for (int w = 1; w < EM_WAYS; w++) r.addrs.push_back(bucket1 * EM_WAYS + w);
    r = add(list, is_flow ? BK_EM_FSTASH : BK_EM_HSTASH, 0);
    for (int s = 1; s < int'(BW_CFG_BUILD.em_stash); s++) r.addrs.push_back(s);
  endfunction

  // Every bank access of a header, from the expectation that predict() made on
  // clean tables. upstream_dbe is set when a profile, VRF, LPM or EM word was
  // uncorrectable, because the route and so the ECMP read are then unknown.
  static function void reads(bw_builder b, bit version, bw_tables t, bw_expect e,
                             bw_ecc_view view, ref bw_ecc_read list[$], output bit keys_unknown,
                             output bit upstream_dbe);
    bw_ecc_read   r;
    bw_profile_t  prof;
    bw_em_host_t  host;
    bw_em_flow_t  flow;
    bw_fields_t   f;
    int           banks[$];
    int           rows[$];
    bit           dbe[$];
    int           buckets;
    int           addr;
    int           count;

    list.delete();
    keys_unknown = 1'b0;
    upstream_dbe = 1'b0;
    prof = t.profile[e.result.port];
    addr = int'({version, e.result.port});
    r = add(list, BK_PROFILE, addr);
    if (view.at(BK_PROFILE, addr) == ECC_DBE) begin
      keys_unknown = 1'b1;
      upstream_dbe = 1'b1;
      return;
    end
    addr = int'({version, prof.vrf});
    r = add(list, BK_VRF, addr);
    if (view.at(BK_VRF, addr) == ECC_DBE) upstream_dbe = 1'b1;
    if (e.exc_applied) return;
    f = e.sel;

    // trie, up to the first uncorrectable walk word
    if (e.route_key_v) begin
      b.lpm_path(version, e.route_key, banks, rows);
      foreach (banks[i]) dbe.push_back(view.at(banks[i], rows[i]) == ECC_DBE);
      count = bw_builder::lpm_reads(banks, dbe);
      for (int i = 0; i < count; i++) begin
        r = add(list, banks[i], rows[i]);
        if (dbe[i]) upstream_dbe = 1'b1;
      end
      lpm_late(view, e.route_key.ipv6, banks, dbe, count, list);

      // host table
      host = '0;
      host.vrf = prof.vrf;
      host.ipv6 = f.ipv6;
      host.dst = f.dst;
      buckets = 1 << BW_CFG_BUILD.em_host_aw;
      em(1'b0, int'(bw_builder::host_hash(0, host)) & (buckets - 1),
         int'(bw_builder::host_hash(1, host)) & (buckets - 1), list);
    end

    // flow table
    if (f.src_v && f.dst_v && f.sport_v && f.dport_v && f.proto_v) begin
      flow = '0;
      flow.vrf = prof.vrf;
      flow.ipv6 = f.ipv6;
      flow.src = f.src;
      flow.dst = f.dst;
      flow.sport = f.sport;
      flow.dport = f.dport;
      flow.proto = f.proto;
      buckets = 1 << BW_CFG_BUILD.em_flow_aw;
      em(1'b1, int'(bw_builder::flow_hash(0, flow)) & (buckets - 1),
         int'(bw_builder::flow_hash(1, flow)) & (buckets - 1), list);
    end
    foreach (list[i]) begin
      if (list[i].bank < BK_EM_H0 || list[i].bank > BK_EM_FSTASH) continue;
      foreach (list[i].addrs[j])
        if (view.at(list[i].bank, list[i].addrs[j]) == ECC_DBE) upstream_dbe = 1'b1;
    end

    if (prof.acl_en)
      acl(b, version, int'(prof.acl_table), bw_ref_model::acl_key(f, int'(e.result.port)), view,
          list);

    // member words of a group route
    if (e.result.ecmp_v) begin
      for (int s = 0; s < bw_tables::member_stages(); s++)
        r = add(list, int'(bk_ecmp(s)), int'({version, 10'(e.result.group)}));
    end
  endfunction

  // lowest bank with an uncorrectable word among the reads, -1 for none
  static function int dbe_bank(bw_ecc_read list[$], bw_ecc_view view);
    int best;
    best = -1;
    foreach (list[i]) begin
      if (list[i].maybe) continue;
      foreach (list[i].addrs[j]) begin
        if (view.at(list[i].bank, list[i].addrs[j]) == ECC_DBE &&
            (best < 0 || list[i].bank < best)) best = list[i].bank;
      end
    end
    return best;
  endfunction
endclass
