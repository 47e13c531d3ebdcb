// =============================================================================
// acl_graph.svh : decision-graph compiler and software walk for the testbench
// =============================================================================

typedef struct {
  int                            bank;
  int                            addr;
  bit [bw_pkg::WORD_W-1:0]       data;
  bit                            root;
} acl_op_t;

typedef struct {
  int bank;
  int row;
} acl_word_t;

// split taken at one position of a table's graph, kept for its next build
typedef struct {
  int               kind;
  bw_pkg::bw_pred_t p0;
  bw_pkg::bw_pred_t p1;
} acl_choice_t;

// =============================================================================
// Predicate model
// =============================================================================

function automatic int acl_field_width(int field);
  case (field)
    bw_pkg::AF_SRC, bw_pkg::AF_DST:          return 128;
    bw_pkg::AF_SPORT, bw_pkg::AF_DPORT:      return 16;
    bw_pkg::AF_PROTO, bw_pkg::AF_TCPFLAGS:   return 8;
    bw_pkg::AF_DSCP, bw_pkg::AF_INPORT:      return 6;
    bw_pkg::AF_FLAGS:                        return 2;
    default:                                 return 0;
  endcase
endfunction

// right-aligned field value
function automatic bit [127:0] acl_key_field(bw_pkg::bw_acl_key_t k, int field);
  case (field)
    bw_pkg::AF_SRC:      return k.src;
    bw_pkg::AF_DST:      return k.dst;
    bw_pkg::AF_SPORT:    return 128'(k.sport);
    bw_pkg::AF_DPORT:    return 128'(k.dport);
    bw_pkg::AF_PROTO:    return 128'(k.proto);
    bw_pkg::AF_DSCP:     return 128'(k.dscp);
    bw_pkg::AF_TCPFLAGS: return 128'(k.tcp_flags);
    bw_pkg::AF_INPORT:   return 128'(k.inport);
    bw_pkg::AF_FLAGS:    return 128'(k.flags);
    default:             return '0;
  endcase
endfunction

function automatic bit acl_key_valid(bw_pkg::bw_acl_key_t k, int field);
  return field < bw_pkg::ACL_FIELDS && k.v[field];
endfunction

function automatic bit [127:0] acl_low_bits(bit [127:0] value, int width);
  if (width >= 128) return value;
  return value & ((128'(1) << width) - 1);
endfunction

function automatic bit acl_pred_eval(bw_pkg::bw_pred_t p, bw_pkg::bw_acl_key_t k);
  int w;
  int len;
  bit [127:0] field;
  bit [127:0] value;
  w = acl_field_width(int'(p.field));
  if (!acl_key_valid(k, int'(p.field))) return 1'b0;
  field = acl_key_field(k, int'(p.field));
  value = acl_low_bits(p.value, w);
  case (p.op)
    bw_pkg::PRED_PREFIX: begin
      len = int'(p.arg) > w ? w : int'(p.arg);
      if (len == 0) return 1'b1;
      return (field >> (w - len)) == (value >> (w - len));
    end
    bw_pkg::PRED_RANGE: begin
      if (w > 16) return 1'b0;
      return p.value[15:0] <= field[15:0] && field[15:0] <= p.arg;
    end
    bw_pkg::PRED_EXACT: return field == value;
    default: return 1'b0;
  endcase
endfunction

// Hash row of a hash node: the CRC of the key field with a zero initial
// register, XOR the seed, the four-round mix of EM function 0, the row mask
// and the base. Written from the specification, apart from the RTL.
localparam bit [3:0] ACL_MIX_SBOX[16] = '{
    4'hC, 4'h5, 4'h6, 4'hB, 4'h9, 4'h0, 4'hA, 4'hD,
    4'h3, 4'hE, 4'hF, 4'h8, 4'h4, 4'h7, 4'h1, 4'h2
};

localparam bit [31:0] ACL_MIX_KEY[4] = '{
    32'h243F_6A88, 32'h85A3_08D3, 32'h1319_8A2E, 32'h0370_7344
};

function automatic bit [31:0] acl_mix(bit [31:0] word);
  bit [31:0] x;
  bit [31:0] moved;
  x = word;
  for (int r = 0; r < 4; r++) begin
    x ^= ACL_MIX_KEY[r];
    for (int k = 0; k < 8; k++) x[4*k+:4] = ACL_MIX_SBOX[x[4*k+:4]];
    moved     = '0;
    moved[31] = x[31];
    for (int i = 0; i < 31; i++) moved[(8*i)%31] = x[i];
    x = moved;
  end
  return x;
endfunction

function automatic bit [31:0] acl_value_crc(bit [127:0] value);
  return bw_pkg::crc32_bits(bw_pkg::CRC_POLY_H0, 32'h0, 512'(value), 128);
endfunction

function automatic int acl_row_of(bw_pkg::bw_acl_desc_t d, bit [31:0] hash, int rows);
  bit [31:0] mask;
  mask = (d.bits == 0) ? 32'h0 : (32'hFFFF_FFFF >> (32 - int'(d.bits)));
  return int'((64'(d.base) + 64'(hash & mask)) % 64'(rows));
endfunction

function automatic int acl_hash_row(bw_pkg::bw_acl_desc_t d, bit [127:0] value, int rows);
  return acl_row_of(d, acl_mix(acl_value_crc(value) ^ d.seed), rows);
endfunction

// The row of the earlier design, a CRC with the seed as its initial
// register, kept only to compare seed searches against. It is affine in
// seed and value, so two values that share a row share it under every seed.
function automatic int acl_hash_row_affine(bw_pkg::bw_acl_desc_t d, bit [127:0] value, int rows);
  return acl_row_of(d, bw_pkg::crc32_bits(bw_pkg::CRC_POLY_H0, d.seed, 512'(value), 128), rows);
endfunction

// =============================================================================
// Key regions
// =============================================================================

// Keys that can reach one position of the graph, as a box per field. A field
// with its valid bit set is known valid. The prefix, range and known bits
// hold for every key of the region on which the field is valid, and a field
// with its none bit set is valid on no key of the region.
typedef struct {
  bit [bw_pkg::ACL_FIELDS-1:0] valid;
  bit [127:0]                  addr_value[2];
  int                          addr_len[2];
  int                          port_lo[2];
  int                          port_hi[2];
  bit [7:0]                    known[5];
  bit [7:0]                    bits[5];
  bit [bw_pkg::ACL_FIELDS-1:0] none;
} acl_region_t;

function automatic acl_region_t acl_region_all();
  acl_region_t r;
  r.valid = '0;
  r.none  = '0;
  for (int i = 0; i < 2; i++) begin
    r.addr_value[i] = '0;
    r.addr_len[i]   = 0;
    r.port_lo[i]    = 0;
    r.port_hi[i]    = 65535;
  end
  for (int i = 0; i < 5; i++) begin
    r.known[i] = '0;
    r.bits[i]  = '0;
  end
  return r;
endfunction

function automatic string acl_region_text(acl_region_t r);
  string s;
  s = $sformatf("%h:%h", r.valid, r.none);
  for (int i = 0; i < 2; i++) begin
    s = {s, $sformatf("|%h/%0d|%0d-%0d", r.addr_value[i], r.addr_len[i], r.port_lo[i],
                      r.port_hi[i])};
  end
  for (int i = 0; i < 5; i++) s = {s, $sformatf("|%h:%h", r.known[i], r.bits[i])};
  return s;
endfunction

function automatic bit [7:0] acl_keep(int field);
  return 8'((1 << acl_field_width(field)) - 1);
endfunction

// narrows an address block, or leaves no valid value when they are disjoint
function automatic void acl_region_addr(ref acl_region_t r, input int side, input bit [127:0] value,
                                        input int len);
  int common;
  if (len > 128) len = 128;
  common = len < r.addr_len[side] ? len : r.addr_len[side];
  if (!acl_prefix_equal(value, r.addr_value[side], common)) r.none[bw_pkg::AF_SRC+side] = 1'b1;
  else if (len > r.addr_len[side]) begin
    r.addr_value[side] = value;
    r.addr_len[side]   = len;
  end
endfunction

function automatic void acl_region_port(ref acl_region_t r, input int side, input int lo,
                                        input int hi);
  if (lo > r.port_lo[side]) r.port_lo[side] = lo;
  if (hi < r.port_hi[side]) r.port_hi[side] = hi;
  if (r.port_lo[side] > r.port_hi[side]) r.none[bw_pkg::AF_SPORT+side] = 1'b1;
endfunction

function automatic void acl_region_bits(ref acl_region_t r, input int field, input bit [7:0] value,
                                        input bit [7:0] mask);
  int       i;
  bit [7:0] both;
  i    = field - bw_pkg::AF_PROTO;
  mask = mask & acl_keep(field);
  both = mask & r.known[i];
  if (((value ^ r.bits[i]) & both) != 8'h0) r.none[field] = 1'b1;
  r.bits[i]  = (r.bits[i] & ~mask) | (value & mask);
  r.known[i] = r.known[i] | mask;
endfunction

// The region below one outcome of a predicate. A false outcome also admits
// keys with the field invalid, so it narrows only the values of valid ones.
function automatic acl_region_t acl_region_pred(acl_region_t r, bw_pkg::bw_pred_t p, bit truth);
  int field;
  int side;
  int len;
  int lo;
  int hi;
  field = int'(p.field);
  if (field >= bw_pkg::ACL_FIELDS || p.op == 2'd3) return r;
  if (truth) r.valid[field] = 1'b1;
  case (field)
    bw_pkg::AF_SRC, bw_pkg::AF_DST: begin
      side = field - bw_pkg::AF_SRC;
      len  = (p.op == bw_pkg::PRED_EXACT) ? 128 : (int'(p.arg) > 128 ? 128 : int'(p.arg));
      if (p.op == bw_pkg::PRED_RANGE) begin
        if (truth) r.none[field] = 1'b1;
      end else if (truth) begin
        acl_region_addr(r, side, p.value, len);
      end else if (len == r.addr_len[side] + 1 &&
                   acl_prefix_equal(p.value, r.addr_value[side], r.addr_len[side])) begin
        // the other half of the block
        acl_region_addr(r, side, p.value ^ (128'(1) << (128 - len)), len);
      end
    end
    bw_pkg::AF_SPORT, bw_pkg::AF_DPORT: begin
      side = field - bw_pkg::AF_SPORT;
      lo   = int'(p.value[15:0]);
      hi   = (p.op == bw_pkg::PRED_EXACT) ? lo : int'(p.arg);
      if (p.op == bw_pkg::PRED_PREFIX) return r;
      if (truth) acl_region_port(r, side, lo, hi);
      else if (lo <= r.port_lo[side] && hi >= r.port_lo[side]) begin
        acl_region_port(r, side, hi + 1, 65535);
      end else if (hi >= r.port_hi[side] && lo <= r.port_hi[side]) begin
        acl_region_port(r, side, 0, lo - 1);
      end
    end
    default: begin
      if (truth && p.op == bw_pkg::PRED_EXACT) acl_region_bits(r, field, p.value[7:0], 8'hFF);
    end
  endcase
  return r;
endfunction

// the keys of a region that a rule matches, empty when valid and none meet
function automatic acl_region_t acl_region_rule(acl_region_t r, bw_pkg::bw_acl_rule_t rule);
  bw_pkg::bw_rc_mask8_t masks[5];
  if (rule.src.care) begin
    r.valid[bw_pkg::AF_SRC] = 1'b1;
    acl_region_addr(r, 0, rule.src.value, int'(rule.src.len));
  end
  if (rule.dst.care) begin
    r.valid[bw_pkg::AF_DST] = 1'b1;
    acl_region_addr(r, 1, rule.dst.value, int'(rule.dst.len));
  end
  if (rule.sport.care) begin
    r.valid[bw_pkg::AF_SPORT] = 1'b1;
    acl_region_port(r, 0, int'(rule.sport.lo), int'(rule.sport.hi));
  end
  if (rule.dport.care) begin
    r.valid[bw_pkg::AF_DPORT] = 1'b1;
    acl_region_port(r, 1, int'(rule.dport.lo), int'(rule.dport.hi));
  end
  masks = '{rule.proto, rule.dscp, rule.tcp_flags, rule.inport, rule.flags};
  foreach (masks[i]) begin
    if (masks[i].care) begin
      r.valid[bw_pkg::AF_PROTO+i] = 1'b1;
      acl_region_bits(r, bw_pkg::AF_PROTO + i, masks[i].value, masks[i].mask);
    end
  end
  return r;
endfunction

// whether a rule matches every key of a region
function automatic bit acl_rule_covers(bw_pkg::bw_acl_rule_t rule, acl_region_t r);
  bw_pkg::bw_rc_addr_t  addrs[2];
  bw_pkg::bw_rc_range_t ports[2];
  bw_pkg::bw_rc_mask8_t masks[5];
  int                   len;
  bit [7:0]             need;
  if (!rule.valid) return 1'b0;
  addrs = '{rule.src, rule.dst};
  ports = '{rule.sport, rule.dport};
  masks = '{rule.proto, rule.dscp, rule.tcp_flags, rule.inport, rule.flags};
  foreach (addrs[i]) begin
    if (addrs[i].care) begin
      len = int'(addrs[i].len) > 128 ? 128 : int'(addrs[i].len);
      if (!r.valid[bw_pkg::AF_SRC+i] || r.addr_len[i] < len ||
          !acl_prefix_equal(r.addr_value[i], addrs[i].value, len)) return 1'b0;
    end
  end
  foreach (ports[i]) begin
    if (ports[i].care) begin
      if (!r.valid[bw_pkg::AF_SPORT+i] || r.port_lo[i] < int'(ports[i].lo) ||
          r.port_hi[i] > int'(ports[i].hi)) return 1'b0;
    end
  end
  foreach (masks[i]) begin
    if (masks[i].care) begin
      need = masks[i].mask & acl_keep(bw_pkg::AF_PROTO + i);
      if (!r.valid[bw_pkg::AF_PROTO+i] || (need & ~r.known[i]) != 8'h0 ||
          ((r.bits[i] ^ masks[i].value) & need) != 8'h0) return 1'b0;
    end
  end
  return 1'b1;
endfunction

// =============================================================================
// Compiler
// =============================================================================

class acl_graph;
  localparam int LEVELS = bw_pkg::ACL_LEVELS;
  localparam int SLOTS  = bw_pkg::ACL_SLOTS;

  int  node_rows;
  int  hash_rows;
  int  leaf_rows;
  int  leaf_cap      = SLOTS;
  bit  allow_quad    = 1'b1;
  bit  allow_hash    = 1'b1;
  bit  deep          = 1'b0;
  int  deep_levels   = 0;
  bit  shuffle_slots = 1'b0;
  real growth        = 0.25;
  int  quad_tries    = 3;
  real depth_margin  = 1.5;
  real crowding      = 3.0;
  int  rule_cands    = 64;
  real reach_factor  = 2.0;
  real stickiness    = 0.15;
  real hash_bias     = 1.0;
  bit  prune         = 1'b1;
  bit  share_leaves  = 1'b1;
  int  prune_pairs   = 256;
  int  retry_level   = 4;
  bit  retrying      = 1'b0;
  bw_rng rng;

  bw_pkg::bw_acl_rule_t rules[$];

  // storage images, as written to the banks
  bw_pkg::bw_acl_node_t node_mem[LEVELS][int];
  bw_pkg::bw_acl_hash_t hash_mem[LEVELS][int];
  bw_pkg::bw_acl_rule_t leaf_mem[SLOTS][int];
  bw_pkg::bw_acl_ptr_t  root_mem[int];
  int                   node_next[LEVELS];
  int                   hash_next[LEVELS];

  // Hash descriptors. Each hash node owns one index of its level for the
  // whole run, and every version that reaches it holds its descriptor at
  // {version, index}.
  int                   desc_aw;
  int                   desc_slots;
  int                   seed_tries    = 256;
  bw_pkg::bw_acl_desc_t desc_of[LEVELS][int];
  int                   desc_index[LEVELS][int];
  int                   desc_owner[LEVELS][int];
  bw_pkg::bw_acl_desc_t desc_mem[LEVELS][int];
  int                   leaf_next;
  int                   node_sig[LEVELS][string];
  int                   leaf_sig[string];
  bw_pkg::bw_acl_ptr_t  memo[string];
  acl_choice_t          choice_at[string];
  acl_op_t              ops[$];
  string                failure;

  // previous build of each table, for updates
  bw_pkg::bw_acl_rule_t last_rules[int][$];
  string                last_key[string];
  bw_pkg::bw_acl_ptr_t  last_ptr[string];
  bit                   updating;
  bit                   changed[int];

  // rule sets of every leaf, and the build in which each rule last changed
  int                   table_now;
  int                   generation[int];
  int                   changed_at[int][int];
  int                   leaf_ids[int][$];
  int                   leaf_table[int];
  int                   leaf_generation[int];
  int                   set_leaf[string];

  // leaves written by the current build, which may still take rules
  int                   open_ids[int][$];
  int                   open_of[int][$];
  int                   recent[$];

  // statistics of the last build
  int st_bin[LEVELS];
  int st_quad[LEVELS];
  int st_hash[LEVELS];
  int st_reseeded[LEVELS];
  int st_collided[LEVELS];
  int st_desc_full[LEVELS];
  int st_entries[LEVELS];
  int st_new_leaves;
  int st_packed;
  int st_retries;
  int st_shared;
  bit st_reach_node[LEVELS][int];
  bit st_reach_leaf[int];

  function new(bw_pkg::bw_cfg_t cfg, bw_rng source);
    node_rows = 1 << cfg.acl_node_aw;
    hash_rows = 1 << cfg.acl_hash_aw;
    leaf_rows = 1 << cfg.acl_leaf_aw;
    desc_aw   = cfg.acl_desc_aw;
    desc_slots = 1 << cfg.acl_desc_aw;
    rng       = source;
    leaf_next = 0;
    foreach (node_next[k]) begin
      node_next[k] = 0;
      hash_next[k] = 0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Rule sides of a predicate
  // ---------------------------------------------------------------------------

  // {can be true, can be false}: whether the rule can match a key for which
  // the predicate is true, and one for which it is false (invalid included)
  function bit [1:0] sides(bw_pkg::bw_acl_rule_t r, bw_pkg::bw_pred_t p);
    int w;
    w = acl_field_width(int'(p.field));
    case (int'(p.field))
      bw_pkg::AF_SRC, bw_pkg::AF_DST: begin
        bw_pkg::bw_rc_addr_t rc;
        int m;
        int l;
        int both;
        rc = (int'(p.field) == bw_pkg::AF_SRC) ? r.src : r.dst;
        if (!rc.care) return 2'b11;
        m    = int'(rc.len) > 128 ? 128 : int'(rc.len);
        l    = (p.op == bw_pkg::PRED_EXACT) ? 128 : (int'(p.arg) > 128 ? 128 : int'(p.arg));
        both = m < l ? m : l;
        return {acl_prefix_equal(rc.value, p.value, both),
                !(m >= l && acl_prefix_equal(rc.value, p.value, l))};
      end
      bw_pkg::AF_SPORT, bw_pkg::AF_DPORT: begin
        bw_pkg::bw_rc_range_t rc;
        int lo;
        int hi;
        rc = (int'(p.field) == bw_pkg::AF_SPORT) ? r.sport : r.dport;
        if (!rc.care) return 2'b11;
        lo = int'(p.value[15:0]);
        hi = (p.op == bw_pkg::PRED_EXACT) ? lo : int'(p.arg);
        return {!(int'(rc.hi) < lo || int'(rc.lo) > hi),
                !(int'(rc.lo) >= lo && int'(rc.hi) <= hi)};
      end
      default: begin
        bw_pkg::bw_rc_mask8_t rc;
        bit [7:0] keep;
        bit [7:0] m;
        bit [7:0] v;
        case (int'(p.field))
          bw_pkg::AF_PROTO:    rc = r.proto;
          bw_pkg::AF_DSCP:     rc = r.dscp;
          bw_pkg::AF_TCPFLAGS: rc = r.tcp_flags;
          bw_pkg::AF_INPORT:   rc = r.inport;
          default:             rc = r.flags;
        endcase
        if (!rc.care) return 2'b11;
        keep = 8'((1 << w) - 1);
        m    = rc.mask & keep;
        v    = p.value[7:0] & keep;
        return {((v ^ rc.value) & m) == 8'h0, !(m == keep && (rc.value & keep) == v)};
      end
    endcase
  endfunction

  function bit exact_on(bw_pkg::bw_acl_rule_t r, int field, output bit [127:0] value);
    value = '0;
    case (field)
      bw_pkg::AF_SRC: begin
        value = r.src.value;
        return r.src.care && r.src.len >= 128;
      end
      bw_pkg::AF_DST: begin
        value = r.dst.value;
        return r.dst.care && r.dst.len >= 128;
      end
      bw_pkg::AF_SPORT: begin
        value = 128'(r.sport.lo);
        return r.sport.care && r.sport.lo == r.sport.hi;
      end
      bw_pkg::AF_DPORT: begin
        value = 128'(r.dport.lo);
        return r.dport.care && r.dport.lo == r.dport.hi;
      end
      bw_pkg::AF_PROTO: begin
        value = 128'(r.proto.value);
        return r.proto.care && r.proto.mask == 8'hFF;
      end
      default: return 1'b0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Candidate predicates
  // ---------------------------------------------------------------------------

  function bw_pkg::bw_pred_t make_pred(int field, int op, bit [127:0] value, int arg);
    bw_pkg::bw_pred_t p;
    p.field = 4'(field);
    p.op    = 2'(op);
    p.value = value;
    p.arg   = 16'(arg);
    return p;
  endfunction

  function void candidates(ref int ids[$], ref bw_pkg::bw_pred_t cands[$]);
    int lens[$] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20,
                    21, 22, 23, 24, 25, 26, 27, 28, 29, 30, 31, 32, 40, 48, 56, 64, 96, 128};
    int n;
    n = ids.size();
    cands.delete();

    // address blocks nearest to half the set, one per length
    foreach (lens[li]) begin
      for (int field = bw_pkg::AF_SRC; field <= bw_pkg::AF_DST; field++) begin
        int         count[bit [127:0]];
        bit [127:0] block;
        bit [127:0] best_block;
        bit [127:0] big_block;
        int         best_gap;
        int         best_size;
        int         l;
        l = lens[li];
        foreach (ids[i]) begin
          bw_pkg::bw_rc_addr_t rc;
          rc = (field == bw_pkg::AF_SRC) ? rules[ids[i]].src : rules[ids[i]].dst;
          if (rc.care && int'(rc.len) >= l) begin
            block = (rc.value >> (128 - l)) << (128 - l);
            if (count.exists(block)) count[block]++;
            else count[block] = 1;
          end
        end
        best_gap  = -1;
        best_size = 0;
        foreach (count[b]) begin
          int gap;
          gap = (2 * count[b] > n) ? 2 * count[b] - n : n - 2 * count[b];
          if (deep) gap = count[b];
          if (best_gap < 0 || gap < best_gap) begin
            best_gap   = gap;
            best_block = b;
          end
          if (count[b] > best_size) begin
            best_size  = count[b];
            big_block  = b;
          end
        end
        if (best_gap >= 0) cands.push_back(make_pred(field, bw_pkg::PRED_PREFIX, best_block, l));
        if (best_gap >= 0 && !deep && big_block != best_block) begin
          cands.push_back(make_pred(field, bw_pkg::PRED_PREFIX, big_block, l));
        end
      end
    end

    // port boundaries and common exact ports
    for (int field = bw_pkg::AF_SPORT; field <= bw_pkg::AF_DPORT; field++) begin
      int ends[$];
      int exact[int];
      foreach (ids[i]) begin
        bw_pkg::bw_rc_range_t rc;
        rc = (field == bw_pkg::AF_SPORT) ? rules[ids[i]].sport : rules[ids[i]].dport;
        if (rc.care) begin
          if (rc.lo > 0) ends.push_back(int'(rc.lo) - 1);
          if (rc.hi < 16'hFFFF) ends.push_back(int'(rc.hi));
          if (rc.lo == rc.hi) begin
            if (exact.exists(int'(rc.lo))) exact[int'(rc.lo)]++;
            else exact[int'(rc.lo)] = 1;
          end
        end
      end
      ends.sort();
      for (int q = 1; q < 12 && ends.size() > 0; q++) begin
        cands.push_back(make_pred(field, bw_pkg::PRED_RANGE, '0, ends[(ends.size() * q) / 12]));
      end
      begin
        int taken;
        taken = 0;
        foreach (exact[v]) begin
          if (taken < 6 && exact[v] > 1) begin
            cands.push_back(make_pred(field, bw_pkg::PRED_RANGE, 128'(v), v));
            taken++;
          end
        end
      end
    end

    // the own blocks and port ranges of the rules of a small set
    if (n <= rule_cands && !deep) begin
      foreach (ids[i]) begin
        bw_pkg::bw_acl_rule_t r;
        r = rules[ids[i]];
        if (r.src.care && r.src.len > 0) begin
          cands.push_back(make_pred(bw_pkg::AF_SRC, bw_pkg::PRED_PREFIX, r.src.value, int'(r.src.len)));
        end
        if (r.dst.care && r.dst.len > 0) begin
          cands.push_back(make_pred(bw_pkg::AF_DST, bw_pkg::PRED_PREFIX, r.dst.value, int'(r.dst.len)));
        end
        if (r.sport.care) begin
          cands.push_back(make_pred(bw_pkg::AF_SPORT, bw_pkg::PRED_RANGE, 128'(r.sport.lo),
                                    int'(r.sport.hi)));
        end
        if (r.dport.care) begin
          cands.push_back(make_pred(bw_pkg::AF_DPORT, bw_pkg::PRED_RANGE, 128'(r.dport.lo),
                                    int'(r.dport.hi)));
        end
      end
    end

    // exact values of the masked fields
    for (int field = bw_pkg::AF_PROTO; field <= bw_pkg::AF_FLAGS; field++) begin
      int seen[int];
      int w;
      w = acl_field_width(field);
      foreach (ids[i]) begin
        bw_pkg::bw_rc_mask8_t rc;
        bit [7:0] keep;
        case (field)
          bw_pkg::AF_PROTO:    rc = rules[ids[i]].proto;
          bw_pkg::AF_DSCP:     rc = rules[ids[i]].dscp;
          bw_pkg::AF_TCPFLAGS: rc = rules[ids[i]].tcp_flags;
          bw_pkg::AF_INPORT:   rc = rules[ids[i]].inport;
          default:             rc = rules[ids[i]].flags;
        endcase
        keep = 8'((1 << w) - 1);
        if (rc.care && (rc.mask & keep) != 0) seen[int'(rc.value & rc.mask & keep)] = 1;
      end
      foreach (seen[v]) begin
        if (cands.size() < 400) cands.push_back(make_pred(field, bw_pkg::PRED_EXACT, 128'(v), 0));
      end
    end
  endfunction

  function void split(ref int ids[$], input bw_pkg::bw_pred_t p, ref int t[$], ref int f[$]);
    t.delete();
    f.delete();
    foreach (ids[i]) begin
      bit [1:0] s;
      s = sides(rules[ids[i]], p);
      if (s[1]) t.push_back(ids[i]);
      if (s[0]) f.push_back(ids[i]);
    end
  endfunction

  // Drops the rules that match no key of the region, and those that match
  // only keys on which a rule of a lower number matches as well. Large sets
  // are checked against the first rule that covers the whole region only.
  function void prune_set(ref int ids[$], input acl_region_t region);
    int          order[$];
    int          kept[$];
    bit          keep[int];
    acl_region_t box[int];
    int          top;
    int          out[$];
    if (!prune) return;
    foreach (ids[i]) begin
      acl_region_t b;
      b = acl_region_rule(region, rules[ids[i]]);
      if ((b.valid & b.none) == '0) begin
        box[ids[i]] = b;
        order.push_back(ids[i]);
      end
    end
    order.sort() with (int'(rules[item].rule));
    top = -1;
    if (order.size() > prune_pairs) begin
      foreach (order[i]) begin
        if (top < 0 && acl_rule_covers(rules[order[i]], region)) top = order[i];
      end
    end
    foreach (order[i]) begin
      bit shadowed;
      shadowed = 1'b0;
      if (order.size() > prune_pairs) begin
        shadowed = top >= 0 && rules[order[i]].rule > rules[top].rule;
      end else begin
        foreach (kept[j]) begin
          if (!shadowed && rules[kept[j]].rule < rules[order[i]].rule &&
              acl_rule_covers(rules[kept[j]], box[order[i]])) shadowed = 1'b1;
        end
      end
      if (!shadowed) begin
        kept.push_back(order[i]);
        keep[order[i]] = 1'b1;
      end
    end
    foreach (ids[i]) if (keep.exists(ids[i])) out.push_back(ids[i]);
    ids = out;
  endfunction

  function void count_sides(ref int ids[$], input bw_pkg::bw_pred_t p, output int t, output int f);
    t = 0;
    f = 0;
    foreach (ids[i]) begin
      bit [1:0] s;
      s = sides(rules[ids[i]], p);
      t += int'(s[1]);
      f += int'(s[0]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Allocation and writes
  // ---------------------------------------------------------------------------

  function void emit(int bank, int addr, bit [bw_pkg::WORD_W-1:0] data, bit root);
    acl_op_t op;
    op.bank = bank;
    op.addr = addr;
    op.data = data;
    op.root = root;
    ops.push_back(op);
  endfunction

  function string ids_text(int level, ref int ids[$]);
    string s;
    s = $sformatf("%0d:", level);
    foreach (ids[i]) s = {s, $sformatf("%0d,", ids[i])};
    return s;
  endfunction

  function bw_pkg::bw_acl_ptr_t leaf_ptr(int idx);
    bw_pkg::bw_acl_ptr_t p;
    p       = '0;
    p.valid = 1'b1;
    p.leaf  = 1'b1;
    p.idx   = 18'(idx);
    return p;
  endfunction

  function bw_pkg::bw_acl_ptr_t node_ptr(int idx);
    bw_pkg::bw_acl_ptr_t p;
    p       = '0;
    p.valid = 1'b1;
    p.leaf  = 1'b0;
    p.idx   = 18'(idx);
    return p;
  endfunction

  // pointer to a hash node, naming its descriptor
  function bw_pkg::bw_acl_ptr_t hash_ptr(int level, int idx);
    bw_pkg::bw_acl_ptr_t p;
    p      = node_ptr(idx);
    p.hash = 1'b1;
    p.desc = bw_pkg::ACL_DESC_AW'(desc_index[level][idx]);
    return p;
  endfunction

  // Gives a hash node a free descriptor index of its level, or returns 0
  // when the level has none left.
  function bit take_desc(int level, int idx, bw_pkg::bw_acl_desc_t d);
    for (int i = 0; i < desc_slots; i++) begin
      if (!desc_owner[level].exists(i)) begin
        desc_owner[level][i]   = idx;
        desc_index[level][idx] = i;
        desc_of[level][idx]    = d;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function int desc_row(bit version, int index);
    return (int'(version) << desc_aw) | index;
  endfunction

  // Writes the descriptor of every hash node that a root reaches into the
  // half of its version, ahead of the root write.
  function void write_descs(bit version, bw_pkg::bw_acl_ptr_t root, int first_level = 0);
    bit seen[LEVELS][int];
    bw_pkg::bw_acl_ptr_t stack[$];
    int levels[$];
    stack.push_back(root);
    levels.push_back(first_level);
    while (stack.size() > 0) begin
      bw_pkg::bw_acl_ptr_t ptr;
      bw_pkg::bw_acl_node_t n;
      int level;
      int idx;
      ptr   = stack.pop_back();
      level = levels.pop_back();
      idx   = int'(ptr.idx);
      if (!ptr.valid || ptr.leaf || level >= LEVELS || seen[level].exists(idx)) continue;
      seen[level][idx] = 1'b1;
      n = node_mem[level][idx];
      if (ptr.hash != (n.kind == bw_pkg::NODE_HASH)) begin
        if (failure == "") failure = $sformatf("level %0d node %0d: hash flag and kind disagree", level, idx);
      end
      if (n.kind == bw_pkg::NODE_HASH) begin
        int row;
        row = desc_row(version, desc_index[level][idx]);
        if (int'(ptr.desc) != desc_index[level][idx] && failure == "") begin
          failure = $sformatf("level %0d node %0d reached with descriptor %0d", level, idx, ptr.desc);
        end
        if (!desc_mem[level].exists(row) || desc_mem[level][row] != desc_of[level][idx]) begin
          desc_mem[level][row] = desc_of[level][idx];
          emit(int'(bw_pkg::bk_acl_desc(level)), row, bw_pkg::WORD_W'(desc_of[level][idx]), 1'b0);
        end
        for (int r = 0; r < (1 << int'(desc_of[level][idx].bits)); r++) begin
          int entry_row;
          entry_row = (int'(desc_of[level][idx].base) + r) % hash_rows;
          if (hash_mem[level].exists(entry_row) && hash_mem[level][entry_row].valid &&
              int'(hash_mem[level][entry_row].owner) == idx) begin
            stack.push_back(hash_mem[level][entry_row].child);
            levels.push_back(level + 1);
          end
        end
      end
      foreach (n.child[i]) begin
        stack.push_back(n.child[i]);
        levels.push_back(level + 1);
      end
    end
  endfunction

  function string leaf_text(ref int ids[$]);
    string sig;
    sig = "";
    foreach (ids[i]) sig = {sig, $sformatf("%h,", rules[ids[i]])};
    return sig;
  endfunction

  // Any two rule sets of one build may share a leaf whose union holds them,
  // because a rule left out of a set matches no key that reaches it or only
  // keys on which a kept rule of a lower number matches. Leaves of earlier
  // builds are never extended, since their rules may have changed since.
  function int packed_leaf(ref int ids[$]);
    bit  seen[int];
    int  cands[$];
    int  best;
    int  best_added;
    int  best_size;
    foreach (ids[i]) begin
      if (open_of.exists(ids[i])) begin
        foreach (open_of[ids[i]][j]) begin
          if (!seen.exists(open_of[ids[i]][j])) begin
            seen[open_of[ids[i]][j]] = 1'b1;
            cands.push_back(open_of[ids[i]][j]);
          end
        end
      end
    end
    foreach (recent[i]) begin
      if (!seen.exists(recent[i])) begin
        seen[recent[i]] = 1'b1;
        cands.push_back(recent[i]);
      end
    end
    best       = -1;
    best_added = SLOTS + 1;
    best_size  = 0;
    foreach (cands[c]) begin
      int u[$];
      int added;
      merge_ids(open_ids[cands[c]], ids, u);
      added = u.size() - open_ids[cands[c]].size();
      if (u.size() <= leaf_cap && (added < best_added || (added == best_added && u.size() > best_size))) begin
        best       = cands[c];
        best_added = added;
        best_size  = u.size();
      end
    end
    return best;
  endfunction

  function void fill_leaf(int idx, ref int ids[$]);
    int u[$];
    int slot;
    merge_ids(open_ids[idx], ids, u);
    foreach (u[i]) begin
      bit present;
      present = 1'b0;
      foreach (open_ids[idx][j]) if (open_ids[idx][j] == u[i]) present = 1'b1;
      if (!present) begin
        slot = 0;
        while (leaf_mem[slot].exists(idx) && leaf_mem[slot][idx].valid) slot++;
        leaf_mem[slot][idx] = rules[u[i]];
        emit(int'(bw_pkg::bk_acl_leaf(slot)), idx, bw_pkg::WORD_W'(rules[u[i]]), 1'b0);
        open_of[u[i]].push_back(idx);
      end
    end
    begin
      int    was[$];
      string old_sig;
      was     = open_ids[idx];
      old_sig = leaf_text(was);
      if (leaf_sig.exists(old_sig) && leaf_sig[old_sig] == idx) leaf_sig.delete(old_sig);
    end
    open_ids[idx] = u;
    leaf_ids[idx] = u;
    leaf_sig[leaf_text(u)] = idx;
  endfunction

  // whether every rule of a leaf is unchanged since the leaf was written
  function bit leaf_current(int idx);
    foreach (leaf_ids[idx][i]) begin
      if (changed_at[table_now].exists(leaf_ids[idx][i]) &&
          changed_at[table_now][leaf_ids[idx][i]] > leaf_generation[idx]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function bw_pkg::bw_acl_ptr_t make_leaf(ref int ids[$]);
    string sig;
    string set_key;
    int    order[SLOTS];
    int    idx;
    sig     = leaf_text(ids);
    set_key = $sformatf("%0d/%s", table_now, ids_text(0, ids));
    if (leaf_sig.exists(sig)) begin
      st_shared++;
      return leaf_ptr(leaf_sig[sig]);
    end

    // a set served before by a leaf that holds it with other rules
    if (set_leaf.exists(set_key) && leaf_table[set_leaf[set_key]] == table_now &&
        leaf_current(set_leaf[set_key])) begin
      st_shared++;
      return leaf_ptr(set_leaf[set_key]);
    end
    if (share_leaves && !shuffle_slots) begin
      idx = packed_leaf(ids);
      if (idx >= 0) begin
        fill_leaf(idx, ids);
        set_leaf[set_key] = idx;
        st_packed++;
        return leaf_ptr(idx);
      end
    end
    if (leaf_next >= leaf_rows) begin
      if (failure == "") failure = "leaf banks full";
      return '0;
    end
    idx = leaf_next++;
    leaf_sig[sig] = idx;
    st_new_leaves++;
    foreach (order[j]) order[j] = j;
    if (shuffle_slots) order.shuffle();
    foreach (ids[i]) begin
      leaf_mem[order[i]][idx] = rules[ids[i]];
      emit(int'(bw_pkg::bk_acl_leaf(order[i])), idx, bw_pkg::WORD_W'(rules[ids[i]]), 1'b0);
      open_of[ids[i]].push_back(idx);
    end
    open_ids[idx]        = ids;
    leaf_ids[idx]        = ids;
    leaf_table[idx]      = table_now;
    leaf_generation[idx] = generation[table_now];
    set_leaf[set_key]    = idx;
    if (ids.size() < leaf_cap) begin
      recent.push_back(idx);
      if (recent.size() > 16) void'(recent.pop_front());
    end
    return leaf_ptr(idx);
  endfunction

  function bw_pkg::bw_acl_ptr_t place_node(int level, bw_pkg::bw_acl_node_t n, string sig,
                                           output bit fresh);
    int idx;
    fresh = 1'b0;
    if (node_sig[level].exists(sig)) begin
      st_shared++;
      return node_ptr(node_sig[level][sig]);
    end
    if (node_next[level] >= node_rows) begin
      if (failure == "") failure = $sformatf("node bank of level %0d full", level);
      return '0;
    end
    idx = node_next[level]++;
    node_sig[level][sig] = idx;
    fresh = 1'b1;
    return node_ptr(idx);
  endfunction

  function void write_node(int level, int idx, bw_pkg::bw_acl_node_t n);
    node_mem[level][idx] = n;
    emit(int'(bw_pkg::bk_acl_node(level)), idx, bw_pkg::WORD_W'(n), 1'b0);
  endfunction

  // ---------------------------------------------------------------------------
  // Split cost
  // ---------------------------------------------------------------------------

  // Estimated slots that a set of m rules ends up in on a node of the given
  // level. A small set costs one leaf. A large one grows by replication on
  // every further split, and faster once it needs more splits than there are
  // levels left, because the extra ones must share quaternary predicates.
  function real child_cost(int m, int level);
    real splits;
    real excess;
    if (m == 0) return 0.0;
    if (m <= leaf_cap) return real'(SLOTS);
    if (level >= LEVELS) return 1.0e6 * real'(m);
    splits = $ln(real'(m) / real'(SLOTS)) / $ln(2.0);
    excess = splits * depth_margin - real'(LEVELS - level);
    if (excess < 0.0) excess = 0.0;
    return real'(m) * (1.0 + growth * splits + crowding * excess) + 1.0e3 * over_reach(m, level);
  endfunction

  // rules beyond what the levels left can resolve with a safe margin
  function real over_reach(int m, int level);
    real limit;
    limit = real'(leaf_cap);
    for (int k = level; k < LEVELS; k++) limit = limit * reach_factor;
    return (real'(m) > limit) ? real'(m) - limit : 0.0;
  endfunction

  // Cost of the children of one node. Children that fit in a leaf are
  // packed together, so they are counted by their rules.
  function real set_cost(int sizes[$], int level);
    real cost;
    int  fill;
    cost   = 0.0;
    fill   = 0;
    foreach (sizes[i]) begin
      if (sizes[i] <= leaf_cap) fill += sizes[i];
      else cost += child_cost(sizes[i], level);
    end
    return cost + real'(SLOTS * ((fill + leaf_cap - 1) / leaf_cap));
  endfunction

  function void merge_ids(input int a[$], input int b[$], ref int u[$]);
    int i;
    int j;
    u.delete();
    i = 0;
    j = 0;
    while (i < a.size() || j < b.size()) begin
      if (j >= b.size() || (i < a.size() && a[i] < b[j])) u.push_back(a[i++]);
      else if (i >= a.size() || b[j] < a[i]) u.push_back(b[j++]);
      else begin
        u.push_back(a[i++]);
        j++;
      end
    end
  endfunction

  // Builds the children of one node. Small sets whose union fits in a leaf
  // share that leaf, because a rule that cannot match in a branch never wins
  // there.
  function void build_children(ref int sets[int][$], input int level, input string path,
                               ref acl_region_t regions[int], ref bw_pkg::bw_acl_ptr_t ptrs[int]);
    int short_sets[$];
    int packs[int][$];
    int pack_of[int];
    int npacks;
    ptrs.delete();
    foreach (sets[i]) begin
      int members[$];
      members = sets[i];
      prune_set(members, regions[i]);
      sets[i] = members;
    end
    foreach (sets[i]) begin
      if (sets[i].size() == 0) ptrs[i] = '0;
      else if (sets[i].size() <= leaf_cap) short_sets.push_back(i);
    end
    short_sets.sort() with (-sets[item].size());
    npacks = 0;
    foreach (short_sets[i]) begin
      int  u[$];
      bit  placed;
      placed = 1'b0;
      for (int b = 0; b < npacks && !placed; b++) begin
        merge_ids(packs[b], sets[short_sets[i]], u);
        if (u.size() <= leaf_cap) begin
          packs[b]          = u;
          pack_of[short_sets[i]] = b;
          placed           = 1'b1;
        end
      end
      if (!placed) begin
        packs[npacks]      = sets[short_sets[i]];
        pack_of[short_sets[i]] = npacks;
        npacks++;
      end
    end
    for (int b = 0; b < npacks; b++) begin
      bw_pkg::bw_acl_ptr_t leaf;
      int                  members[$];
      members = packs[b];
      leaf    = make_leaf(members);
      foreach (pack_of[i]) if (pack_of[i] == b) ptrs[i] = leaf;
    end
    foreach (sets[i]) begin
      if (sets[i].size() > leaf_cap) begin
        int subset[$];
        subset  = sets[i];
        ptrs[i] = build(subset, level, $sformatf("%s.%0d", path, i), regions[i]);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Hash nodes
  // ---------------------------------------------------------------------------

  // Seed of a given attempt. The sequence is fixed, so that a rebuild of an
  // unchanged rule set finds the same seed and shares its nodes.
  function bit [31:0] hash_seed(int level, int field, int attempt);
    return (32'(attempt + 1) * 32'h9E37_79B9) ^ 32'(level << 8) ^ 32'(field);
  endfunction

  // Tries the seeds in turn until every value has a row of its own, at most
  // seed_tries of them. Returns the attempt that fitted, or -1 with the seed
  // that placed the most weight. The affine row of the earlier design can be
  // searched in the same way for comparison.
  function int fit_seed(ref bit [127:0] values[$], ref int weight[$], input int level,
                        input int field, inout bw_pkg::bw_acl_desc_t d, input bit affine = 1'b0);
    bit [31:0] crc[$];
    bit [31:0] best_seed;
    int        best_placed;
    foreach (values[i]) crc.push_back(acl_value_crc(values[i]));
    best_placed = -1;
    best_seed   = '0;
    for (int attempt = 0; attempt < seed_tries; attempt++) begin
      bit used[int];
      int placed;
      int fitted;
      d.seed = hash_seed(level, field, attempt);
      placed = 0;
      fitted = 0;
      foreach (values[i]) begin
        int row;
        row = affine ? acl_hash_row_affine(d, values[i], hash_rows) :
                       acl_row_of(d, acl_mix(crc[i] ^ d.seed), hash_rows);
        if (!used.exists(row)) begin
          used[row] = 1'b1;
          placed += weight[i];
          fitted++;
        end
      end
      if (fitted == values.size()) return attempt;
      if (placed > best_placed) begin
        best_placed = placed;
        best_seed   = d.seed;
      end
    end
    d.seed = best_seed;
    return -1;
  endfunction

  // Exact values that still collide stay out of the table, and their rules
  // join the miss child, which every key without a table hit reaches. A
  // level without a free descriptor takes a node of another kind.
  function bit try_hash(ref int ids[$], input int level, input int field, input real bar,
                        input string path, input acl_region_t region,
                        output bw_pkg::bw_acl_ptr_t result);
    int                   exact[bit [127:0]][$];
    int                   loose[$];
    bit [127:0]           values[$];
    int                   m;
    int                   bits;
    int                   size;
    bw_pkg::bw_acl_node_t n;
    bw_pkg::bw_acl_desc_t d;
    int                   weight[$];
    int                   fitted;
    bit [127:0]           placed[$];
    int                   miss[$];
    int                   sizes[$];
    int                   children[bit [127:0]][$];

    result = '0;
    foreach (ids[i]) begin
      bit [127:0] v;
      if (exact_on(rules[ids[i]], field, v)) exact[v].push_back(ids[i]);
      else loose.push_back(ids[i]);
    end
    m = exact.num();
    if (m < 4 || loose.size() * 2 > ids.size()) return 1'b0;
    bits = $clog2(m) + 2;
    size = 1 << bits;
    if (hash_next[level] + size > hash_rows) return 1'b0;
    if (desc_owner[level].num() >= desc_slots) begin
      st_desc_full[level]++;
      return 1'b0;
    end

    foreach (exact[v]) begin
      values.push_back(v);
      weight.push_back(exact[v].size());
    end
    n         = '0;
    n.kind    = bw_pkg::NODE_HASH;
    n.pred0   = make_pred(field, bw_pkg::PRED_EXACT, '0, 0);
    d         = '0;
    d.field   = 4'(field);
    d.bits    = 5'(bits);
    d.base    = 16'(hash_next[level]);
    fitted    = fit_seed(values, weight, level, field, d);

    // children
    miss = loose;
    begin
      bit used[int];
      foreach (values[i]) begin
        int row;
        row = acl_hash_row(d, values[i], hash_rows);
        if (used.exists(row)) begin
          foreach (exact[values[i]][j]) miss.push_back(exact[values[i]][j]);
        end else begin
          used[row] = 1'b1;
          placed.push_back(values[i]);
        end
      end
    end
    miss.sort();
    sizes.push_back(miss.size());
    foreach (placed[i]) begin
      bw_pkg::bw_pred_t p;
      p = make_pred(field, bw_pkg::PRED_EXACT, placed[i], 0);
      children[placed[i]] = exact[placed[i]];
      foreach (loose[j]) begin
        bit [1:0] s;
        s = sides(rules[loose[j]], p);
        if (s[1]) children[placed[i]].push_back(loose[j]);
      end
      children[placed[i]].sort();
      sizes.push_back(children[placed[i]].size());
    end
    if (set_cost(sizes, level + 1) >= bar) return 1'b0;

    begin
      int                  sets[int][$];
      acl_region_t         regions[int];
      bw_pkg::bw_acl_ptr_t ptrs[int];
      bw_pkg::bw_acl_ptr_t ptr;
      string               sig;
      bit                  fresh;
      sets[0]    = miss;
      regions[0] = region;
      foreach (placed[i]) begin
        sets[i+1]    = children[placed[i]];
        regions[i+1] = acl_region_pred(region, make_pred(field, bw_pkg::PRED_EXACT, placed[i], 0),
                                       1'b1);
      end
      choice_at[path] = '{bw_pkg::NODE_HASH, n.pred0, n.pred0};
      build_children(sets, level + 1, path, regions, ptrs);
      n.child[0] = ptrs[0];
      sig = $sformatf("H%0d:%h:%0d:%h", field, d.seed, bits, n.child[0]);
      foreach (placed[i]) sig = {sig, $sformatf(",%h>%h", placed[i], ptrs[i+1])};
      ptr = place_node(level, n, sig, fresh);
      if (fresh) void'(take_desc(level, int'(ptr.idx), d));
      if (ptr.valid) ptr = hash_ptr(level, int'(ptr.idx));
      if (fresh) begin
        if (fitted > 0) st_reseeded[level]++;
        if (fitted < 0) st_collided[level]++;
        hash_next[level] += size;
        foreach (placed[i]) begin
          bw_pkg::bw_acl_hash_t e;
          int                   row;
          row     = acl_hash_row(d, placed[i], hash_rows);
          e.valid = 1'b1;
          e.owner = bw_pkg::PTR_W'(ptr.idx);
          e.value = placed[i];
          e.child = ptrs[i+1];
          hash_mem[level][row] = e;
          emit(int'(bw_pkg::bk_acl_hash(level)), row, bw_pkg::WORD_W'(e), 1'b0);
          st_entries[level]++;
        end
        write_node(level, int'(ptr.idx), n);
        st_hash[level]++;
      end
      result = ptr;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Tree build
  // ---------------------------------------------------------------------------

  // Writes a binary or quaternary node over its children.
  function bw_pkg::bw_acl_ptr_t make_node(ref int ids[$], input int level, input string path,
                                          input acl_region_t region, input bw_pkg::bw_pred_t p0,
                                          input bw_pkg::bw_pred_t p1, input bit quad);
    bw_pkg::bw_acl_node_t n_word;
    int                   sets[int][$];
    acl_region_t          regions[int];
    bw_pkg::bw_acl_ptr_t  ptrs[int];
    int                   t[$];
    int                   f[$];
    string                sig;
    bit                   fresh;
    bw_pkg::bw_acl_ptr_t  ptr;
    n_word       = '0;
    n_word.pred0 = p0;
    split(ids, p0, t, f);
    if (quad) begin
      n_word.kind  = bw_pkg::NODE_QUAD;
      n_word.pred1 = p1;
      begin
        int tt[$];
        int tf[$];
        int ft[$];
        int ff[$];
        split(t, p1, tt, tf);
        split(f, p1, ft, ff);
        sets[0] = ff;
        sets[1] = ft;
        sets[2] = tf;
        sets[3] = tt;
      end
      for (int i = 0; i < 4; i++) begin
        regions[i] = acl_region_pred(acl_region_pred(region, p0, i[1]), p1, i[0]);
      end
    end else begin
      n_word.kind = bw_pkg::NODE_BIN;
      sets[0]     = f;
      sets[1]     = t;
      regions[0]  = acl_region_pred(region, p0, 1'b0);
      regions[1]  = acl_region_pred(region, p0, 1'b1);
    end
    choice_at[path] = '{int'(n_word.kind), n_word.pred0, n_word.pred1};
    build_children(sets, level + 1, path, regions, ptrs);
    foreach (ptrs[i]) n_word.child[i] = ptrs[i];
    sig = $sformatf("%h", n_word);
    ptr = place_node(level, n_word, sig, fresh);
    if (fresh) begin
      write_node(level, int'(ptr.idx), n_word);
      if (quad) st_quad[level]++;
      else st_bin[level]++;
    end
    return ptr;
  endfunction

  // largest child of a split, with every child pruned in its region
  function int pruned_max(ref int ids[$], input acl_region_t region, input bw_pkg::bw_pred_t p0,
                          input bw_pkg::bw_pred_t p1, input bit quad);
    int t[$];
    int f[$];
    int part[$];
    int largest;
    largest = 0;
    split(ids, p0, t, f);
    for (int i = 0; i < (quad ? 4 : 2); i++) begin
      acl_region_t r;
      r    = acl_region_pred(region, p0, quad ? i[1] : i[0]);
      part = (quad ? i[1] : i[0]) ? t : f;
      if (quad) begin
        int pt[$];
        int pf[$];
        split(part, p1, pt, pf);
        part = i[0] ? pt : pf;
        r    = acl_region_pred(r, p1, i[0]);
      end
      prune_set(part, r);
      if (part.size() > largest) largest = part.size();
    end
    return largest;
  endfunction

  // An update follows the split of the previous build at the same position
  // while it still divides the set, so that only the paths to the changed
  // rules are copied.
  function bit follow(ref int ids[$], input int level, input string path, input acl_region_t region,
                      output bw_pkg::bw_acl_ptr_t ptr);
    acl_choice_t earlier;
    int          a;
    int          b;
    int          c;
    int          d;
    int          n;
    bit          quad;
    earlier = choice_at[path];
    n       = ids.size();
    if (earlier.kind == bw_pkg::NODE_HASH) begin
      return allow_hash && try_hash(ids, level, int'(earlier.p0.field), 1.0e30, path, region, ptr);
    end
    quad = earlier.kind == bw_pkg::NODE_QUAD;
    begin
      int t[$];
      int f[$];
      split(ids, earlier.p0, t, f);
      if (quad) begin
        count_sides(t, earlier.p1, a, b);
        count_sides(f, earlier.p1, c, d);
      end else begin
        a = t.size();
        b = f.size();
        c = 0;
        d = 0;
      end
    end
    if (a >= n || b >= n || c >= n || d >= n) return 1'b0;
    if (level == LEVELS - 1 && pruned_max(ids, region, earlier.p0, earlier.p1, quad) > leaf_cap) begin
      return 1'b0;
    end
    ptr = make_node(ids, level, path, region, earlier.p0, earlier.p1, quad);
    return 1'b1;
  endfunction

  function bit touches_change(ref int ids[$]);
    foreach (ids[i]) if (changed.exists(ids[i])) return 1'b1;
    return 1'b0;
  endfunction

  function bw_pkg::bw_acl_ptr_t build(ref int ids[$], input int level, input string path,
                                      input acl_region_t region);
    string               key;
    string               here;
    string               prior;
    bw_pkg::bw_acl_ptr_t ptr;
    bit                  peel_saved;

    if (ids.size() == 0) return '0;
    if (ids.size() <= leaf_cap) return make_leaf(ids);
    if (level >= LEVELS) begin
      if (failure == "") failure = $sformatf("%0d rules left after the last level", ids.size());
      return '0;
    end
    key  = ids_text(level, ids);
    here = {key, "/", acl_region_text(region)};
    if (memo.exists(here)) return memo[here];

    // an unchanged set in an unchanged region keeps its subtree
    if (updating && last_key.exists(path) && last_key[path] == here && !touches_change(ids)) begin
      return last_ptr[path];
    end
    // With deep_levels set, the levels above it peel like a deep build and
    // the rest are built as usual, so a hash node can be placed deep down.
    peel_saved = deep;
    if (deep_levels > 0) deep = level < deep_levels;

    prior = failure;
    if (!(updating && choice_at.exists(path) && !deep && follow(ids, level, path, region, ptr))) begin
      ptr = search(ids, level, path, region);
    end

    // A subtree that runs out of levels is built again once or twice with
    // a tighter reach limit. The rows of the failed attempt stay unused.
    for (int attempt = 1; attempt <= 2 && prior == "" && failure != "" && !retrying &&
                          level >= retry_level; attempt++) begin
      real saved;
      saved        = reach_factor;
      reach_factor = reach_factor * (1.0 - 0.2 * real'(attempt));
      retrying     = 1'b1;
      failure      = "";
      memo.delete();
      ptr          = search(ids, level, path, region);
      retrying     = 1'b0;
      reach_factor = saved;
      st_retries++;
    end
    deep = peel_saved;
    if (failure != "") return ptr;
    memo[here]     = ptr;
    last_key[path] = here;
    last_ptr[path] = ptr;
    return ptr;
  endfunction

  // Chooses and writes the split of lowest estimated cost.
  function bw_pkg::bw_acl_ptr_t search(ref int ids[$], input int level, input string path,
                                       input acl_region_t region);
    bw_pkg::bw_pred_t    cands[$];
    int                  n;
    int                  order[$];
    real                 cost[int];
    int                  best;
    int                  best1;
    real                 best_cost;
    int                  deep_cost;
    bit                  sticky;
    acl_choice_t         earlier;
    int                  earlier0;
    int                  earlier1;
    bw_pkg::bw_acl_ptr_t ptr;

    n = ids.size();

    // single predicates that leave every branch smaller, with the split of
    // the previous build at this position
    candidates(ids, cands);
    sticky = choice_at.exists(path) && !deep;
    if (sticky) begin
      earlier = choice_at[path];
      cands.push_back(earlier.p0);
      earlier0 = cands.size() - 1;
      cands.push_back(earlier.p1);
      earlier1 = cands.size() - 1;
    end
    best      = -1;
    deep_cost = 0;
    foreach (cands[c]) begin
      int tc;
      int fc;
      count_sides(ids, cands[c], tc, fc);
      if (tc < n && fc < n) begin
        cost[c] = set_cost('{tc, fc}, level + 1);
        order.push_back(c);
        if (deep && (tc > deep_cost || fc > deep_cost)) begin
          best      = c;
          deep_cost = tc > fc ? tc : fc;
        end
      end
    end
    if (order.size() == 0) begin
      if (failure == "") failure = $sformatf("%0d rules cannot be split at level %0d", n, level);
      return '0;
    end
    order.sort() with (cost[item]);
    if (!deep) best = order[0];
    best_cost = cost[best];

    // second predicate of a quaternary node, tried under the best few first ones
    best1 = -1;
    if (allow_quad && !deep) begin
      for (int q = 0; q < order.size() && q < quad_tries; q++) begin
        int t[$];
        int f[$];
        split(ids, cands[order[q]], t, f);
        foreach (cands[c]) begin
          int  a;
          int  b;
          int  d;
          int  e;
          real c4;
          count_sides(t, cands[c], a, b);
          count_sides(f, cands[c], d, e);
          c4 = set_cost('{a, b, d, e}, level + 1);
          if (a < n && b < n && d < n && e < n && c4 < best_cost) begin
            best      = order[q];
            best1     = c;
            best_cost = c4;
          end
        end
      end
    end

    // On the last level every child must fit in a leaf, so the search goes
    // on through all first predicates until a quaternary node does. The
    // children are pruned in their regions when the raw counts come close.
    if (allow_quad && !deep && level == LEVELS - 1 && best_cost >= 1.0e6) begin
      for (int q = 0; q < order.size() && best_cost >= 1.0e6; q++) begin
        int t[$];
        int f[$];
        split(ids, cands[order[q]], t, f);
        foreach (cands[c]) begin
          int a;
          int b;
          int d;
          int e;
          int most;
          count_sides(t, cands[c], a, b);
          count_sides(f, cands[c], d, e);
          most = a > b ? a : b;
          most = most > d ? most : d;
          most = most > e ? most : e;
          if (most <= leaf_cap ||
              (prune && most <= 3 * leaf_cap &&
               pruned_max(ids, region, cands[order[q]], cands[c], 1'b1) <= leaf_cap)) begin
            best      = order[q];
            best1     = c;
            best_cost = real'(4 * SLOTS);
            break;
          end
        end
      end
    end

    // The previous split is kept when it costs little more, so that a
    // rebuild after a few rule changes shares the unchanged subtrees.
    if (sticky) begin
      real limit;
      limit = best_cost * (1.0 + stickiness);
      case (earlier.kind)
        bw_pkg::NODE_BIN: begin
          if (cost.exists(earlier0) && cost[earlier0] <= limit) begin
            best      = earlier0;
            best1     = -1;
            best_cost = -1.0;
          end
        end
        bw_pkg::NODE_QUAD: begin
          int t[$];
          int f[$];
          int a;
          int b;
          int d;
          int e;
          split(ids, cands[earlier0], t, f);
          count_sides(t, cands[earlier1], a, b);
          count_sides(f, cands[earlier1], d, e);
          if (a < n && b < n && d < n && e < n &&
              set_cost('{a, b, d, e}, level + 1) <= limit) begin
            best      = earlier0;
            best1     = earlier1;
            best_cost = -1.0;
          end
        end
        default: begin
          if (allow_hash && try_hash(ids, level, int'(earlier.p0.field), limit, path, region, ptr)) begin
            return ptr;
          end
        end
      endcase
    end

    // a hash node when it beats both
    if (allow_hash && !deep) begin
      int fields[5] = '{bw_pkg::AF_DPORT, bw_pkg::AF_PROTO, bw_pkg::AF_SPORT, bw_pkg::AF_DST,
                        bw_pkg::AF_SRC};
      foreach (fields[i]) begin
        if (try_hash(ids, level, fields[i], best_cost * hash_bias, path, region, ptr)) begin
          return ptr;
        end
      end
    end

    return make_node(ids, level, path, region, cands[best], best1 >= 0 ? cands[best1] : cands[best],
                     best1 >= 0);
  endfunction

  // Builds the rule list into free space and writes the root of one version
  // and table last, so the new graph becomes visible in one word. A table
  // built before is updated along its previous splits.
  function bit compile(ref bw_pkg::bw_acl_rule_t rule_list[$], input bit version, input int table_id);
    int                  ids[$];
    bw_pkg::bw_acl_ptr_t root;
    rules = rule_list;
    memo.delete();
    failure = "";
    st_new_leaves = 0;
    st_shared = 0;
    st_packed = 0;
    st_retries = 0;
    open_ids.delete();
    open_of.delete();
    recent.delete();
    foreach (st_bin[k]) begin
      st_bin[k] = 0;
      st_quad[k] = 0;
      st_hash[k] = 0;
      st_entries[k] = 0;
      st_reseeded[k] = 0;
      st_collided[k] = 0;
      st_desc_full[k] = 0;
    end
    table_now = table_id;
    updating = last_rules.exists(table_id) && !deep;
    changed.delete();
    generation[table_id] = generation.exists(table_id) ? generation[table_id] + 1 : 0;
    if (updating) begin
      foreach (rules[i]) begin
        if (i >= last_rules[table_id].size() || rules[i] != last_rules[table_id][i]) begin
          changed[i] = 1'b1;
          changed_at[table_id][i] = generation[table_id];
        end
      end
    end else begin
      changed_at[table_id].delete();
      foreach (set_leaf[k]) if (leaf_table[set_leaf[k]] == table_id) set_leaf.delete(k);
    end
    last_rules[table_id] = rule_list;
    foreach (rules[i]) ids.push_back(i);
    prune_set(ids, acl_region_all());
    if (ids.size() <= leaf_cap) root = make_leaf(ids);
    else root = build(ids, 0, $sformatf("%0d", table_id), acl_region_all());
    if (failure != "") return 1'b0;
    write_descs(version, root);
    if (failure != "") return 1'b0;
    set_root(version, table_id, root);
    survey(root);
    return 1'b1;
  endfunction

  function void set_root(bit version, int table_id, bw_pkg::bw_acl_ptr_t root);
    int row;
    row = (int'(version) << $clog2(bw_pkg::BW_CFG_BUILD.acl_tables)) | table_id;
    root_mem[row] = root;
    emit(int'(bw_pkg::BK_ACL_ROOT), row, bw_pkg::WORD_W'(root), 1'b1);
  endfunction

  // nodes and leaves that one root reaches, for the statistics
  function void survey(bw_pkg::bw_acl_ptr_t root);
    st_reach_leaf.delete();
    foreach (st_reach_node[k]) st_reach_node[k].delete();
    visit(root, 0);
  endfunction

  function void visit(bw_pkg::bw_acl_ptr_t ptr, int level);
    bw_pkg::bw_acl_node_t n;
    int                   idx;
    if (!ptr.valid) return;
    idx = int'(ptr.idx);
    if (ptr.leaf) begin
      st_reach_leaf[idx] = 1'b1;
      return;
    end
    if (level >= LEVELS || st_reach_node[level].exists(idx)) return;
    st_reach_node[level][idx] = 1'b1;
    n = node_mem[level][idx];
    foreach (n.child[i]) visit(n.child[i], level + 1);
    if (n.kind == bw_pkg::NODE_HASH && desc_of[level].exists(idx)) begin
      for (int r = 0; r < (1 << int'(desc_of[level][idx].bits)); r++) begin
        int row;
        row = (int'(desc_of[level][idx].base) + r) % hash_rows;
        if (hash_mem[level].exists(row) && hash_mem[level][row].valid &&
            int'(hash_mem[level][row].owner) == idx) begin
          visit(hash_mem[level][row].child, level + 1);
        end
      end
    end
  endfunction

  function void report(string name);
    int slots;
    int depth;
    string line;
    slots = 0;
    depth = 0;
    foreach (st_reach_leaf[l]) begin
      for (int j = 0; j < SLOTS; j++) begin
        if (leaf_mem[j].exists(l) && leaf_mem[j][l].valid) slots++;
      end
    end
    line = "";
    for (int k = 0; k < LEVELS; k++) begin
      line = {line, $sformatf(" %0d", st_reach_node[k].num())};
      if (st_reach_node[k].num() > 0) depth = k + 1;
    end
    $display("%s: %0d rules, nodes per level%s, depth %0d", name, rules.size(), line, depth);
    line = "";
    for (int k = 0; k < LEVELS; k++) begin
      line = {line, $sformatf(" %0d/%0d/%0d", st_bin[k], st_quad[k], st_hash[k])};
    end
    $display("%s: new bin/quad/hash nodes per level%s", name, line);
    line = "";
    for (int k = 0; k < LEVELS; k++) line = {line, $sformatf(" %0d", st_entries[k])};
    $display("%s: hash entries per level%s", name, line);
    line = "";
    for (int k = 0; k < LEVELS; k++) begin
      line = {line, $sformatf(" %0d/%0d/%0d", st_reseeded[k], st_collided[k], st_desc_full[k])};
    end
    $display("%s: hash nodes reseeded/left colliding/refused for want of a descriptor per level%s",
             name, line);
    $display("%s: %0d leaves (%0d new), %0d rule slots, replication %0.2f, %0d shared words",
             name, st_reach_leaf.num(), st_new_leaves, slots,
             real'(slots) / real'(rules.size() > 0 ? rules.size() : 1), st_shared);
    $display("%s: %0d sets packed into leaves of other sets, %0d subtrees rebuilt, %0d of %0d leaf rows in use",
             name, st_packed, st_retries, leaf_next, leaf_rows);
  endfunction

  function int depth();
    int d;
    d = 0;
    for (int k = 0; k < LEVELS; k++) if (st_reach_node[k].num() > 0) d = k + 1;
    return d;
  endfunction

  // ---------------------------------------------------------------------------
  // Software walk over the written images
  // ---------------------------------------------------------------------------

  // Returns the leaf pointer and the words a lookup reads, in read order.
  function bw_pkg::bw_acl_ptr_t walk(bit version, int table_id, bw_pkg::bw_acl_key_t k,
                                     ref acl_word_t path[$]);
    bw_pkg::bw_acl_ptr_t ptr;
    int                  row;
    path.delete();
    row = (int'(version) << $clog2(bw_pkg::BW_CFG_BUILD.acl_tables)) | table_id;
    path.push_back('{int'(bw_pkg::BK_ACL_ROOT), row});
    ptr = root_mem.exists(row) ? root_mem[row] : '0;
    for (int level = 0; level < LEVELS; level++) begin
      bw_pkg::bw_acl_node_t n;
      bw_pkg::bw_acl_desc_t d;
      bw_pkg::bw_acl_hash_t e;
      bit [127:0]           value;
      bit                   hash_rd;
      int                   drow;
      int                   r;
      if (ptr.valid && !ptr.leaf) begin
        path.push_back('{int'(bw_pkg::bk_acl_node(level)), int'(ptr.idx)});
        n = node_mem[level].exists(int'(ptr.idx)) ? node_mem[level][int'(ptr.idx)] : '0;
        // As the hardware does: the pointer's hash flag reads the descriptor
        // and the entry, and the node kind decides the child.
        hash_rd = 1'b0;
        if (ptr.hash) begin
          drow = desc_row(version, int'(ptr.desc) % desc_slots);
          path.push_back('{int'(bw_pkg::bk_acl_desc(level)), drow});
          d = desc_mem[level].exists(drow) ? desc_mem[level][drow] : '0;
          hash_rd = acl_key_valid(k, int'(d.field));
        end
        if (hash_rd) begin
          value = acl_key_field(k, int'(d.field));
          r     = acl_hash_row(d, value, hash_rows);
          path.push_back('{int'(bw_pkg::bk_acl_hash(level)), r});
          e = hash_mem[level].exists(r) ? hash_mem[level][r] : '0;
        end
        case (n.kind)
          bw_pkg::NODE_BIN:  ptr = n.child[int'(acl_pred_eval(n.pred0, k))];
          bw_pkg::NODE_QUAD: ptr = n.child[{acl_pred_eval(n.pred0, k), acl_pred_eval(n.pred1, k)}];
          bw_pkg::NODE_HASH: begin
            if (hash_rd && e.valid && e.owner == bw_pkg::PTR_W'(ptr.idx) && e.value == value) begin
              ptr = e.child;
            end else begin
              ptr = n.child[0];
            end
          end
          default: ptr = '0;
        endcase
      end
    end
    if (ptr.valid && ptr.leaf) begin
      for (int j = 0; j < SLOTS; j++) path.push_back('{int'(bw_pkg::bk_acl_leaf(j)), int'(ptr.idx)});
    end else begin
      ptr = '0;
    end
    return ptr;
  endfunction
endclass
