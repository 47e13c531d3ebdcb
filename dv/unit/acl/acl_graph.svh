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

function automatic int acl_hash_row(bw_pkg::bw_acl_node_t n, bit [127:0] value, int rows);
  bit [31:0] crc;
  bit [31:0] mask;
  crc  = bw_pkg::crc32_bits(bw_pkg::CRC_POLY_H0, n.hash_seed, 512'(value), 128);
  mask = (n.hash_bits == 0) ? 32'h0 : (32'hFFFF_FFFF >> (32 - int'(n.hash_bits)));
  return int'((64'(n.hash_base) + 64'(crc & mask)) % 64'(rows));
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
  bit  shuffle_slots = 1'b0;
  bw_rng rng;

  bw_pkg::bw_acl_rule_t rules[$];

  // storage images, as written to the banks
  bw_pkg::bw_acl_node_t node_mem[LEVELS][int];
  bw_pkg::bw_acl_hash_t hash_mem[LEVELS][int];
  bw_pkg::bw_acl_rule_t leaf_mem[SLOTS][int];
  bw_pkg::bw_acl_ptr_t  root_mem[int];
  int                   node_next[LEVELS];
  int                   hash_next[LEVELS];
  int                   leaf_next;
  int                   node_sig[LEVELS][string];
  int                   leaf_sig[string];
  bw_pkg::bw_acl_ptr_t  memo[string];
  acl_op_t              ops[$];
  string                failure;

  // statistics of the last build
  int st_bin[LEVELS];
  int st_quad[LEVELS];
  int st_hash[LEVELS];
  int st_entries[LEVELS];
  int st_new_leaves;
  int st_shared;
  bit st_reach_node[LEVELS][int];
  bit st_reach_leaf[int];

  function new(bw_pkg::bw_cfg_t cfg, bw_rng source);
    node_rows = 1 << cfg.acl_node_aw;
    hash_rows = 1 << cfg.acl_hash_aw;
    leaf_rows = 1 << cfg.acl_leaf_aw;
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
        int         best_gap;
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
        best_gap = -1;
        foreach (count[b]) begin
          int gap;
          gap = (2 * count[b] > n) ? 2 * count[b] - n : n - 2 * count[b];
          if (deep) gap = count[b];
          if (best_gap < 0 || gap < best_gap) begin
            best_gap   = gap;
            best_block = b;
          end
        end
        if (best_gap >= 0) cands.push_back(make_pred(field, bw_pkg::PRED_PREFIX, best_block, l));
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
    p.valid = 1'b1;
    p.leaf  = 1'b1;
    p.idx   = 18'(idx);
    return p;
  endfunction

  function bw_pkg::bw_acl_ptr_t node_ptr(int idx);
    bw_pkg::bw_acl_ptr_t p;
    p.valid = 1'b1;
    p.leaf  = 1'b0;
    p.idx   = 18'(idx);
    return p;
  endfunction

  function bw_pkg::bw_acl_ptr_t make_leaf(ref int ids[$]);
    string sig;
    int    order[SLOTS];
    int    idx;
    sig = "";
    foreach (ids[i]) sig = {sig, $sformatf("%h,", rules[ids[i]])};
    if (leaf_sig.exists(sig)) begin
      st_reach_leaf[leaf_sig[sig]] = 1'b1;
      st_shared++;
      return leaf_ptr(leaf_sig[sig]);
    end
    if (leaf_next >= leaf_rows) begin
      if (failure == "") failure = "leaf banks full";
      return '0;
    end
    idx = leaf_next++;
    leaf_sig[sig] = idx;
    st_reach_leaf[idx] = 1'b1;
    st_new_leaves++;
    foreach (order[j]) order[j] = j;
    if (shuffle_slots) order.shuffle();
    foreach (ids[i]) begin
      leaf_mem[order[i]][idx] = rules[ids[i]];
      emit(int'(bw_pkg::bk_acl_leaf(order[i])), idx, bw_pkg::WORD_W'(rules[ids[i]]), 1'b0);
    end
    return leaf_ptr(idx);
  endfunction

  function bw_pkg::bw_acl_ptr_t place_node(int level, bw_pkg::bw_acl_node_t n, string sig,
                                           output bit fresh);
    int idx;
    fresh = 1'b0;
    if (node_sig[level].exists(sig)) begin
      st_reach_node[level][node_sig[level][sig]] = 1'b1;
      st_shared++;
      return node_ptr(node_sig[level][sig]);
    end
    if (node_next[level] >= node_rows) begin
      if (failure == "") failure = $sformatf("node bank of level %0d full", level);
      return '0;
    end
    idx = node_next[level]++;
    node_sig[level][sig] = idx;
    st_reach_node[level][idx] = 1'b1;
    fresh = 1'b1;
    return node_ptr(idx);
  endfunction

  function void write_node(int level, int idx, bw_pkg::bw_acl_node_t n);
    node_mem[level][idx] = n;
    emit(int'(bw_pkg::bk_acl_node(level)), idx, bw_pkg::WORD_W'(n), 1'b0);
  endfunction

  // ---------------------------------------------------------------------------
  // Hash nodes
  // ---------------------------------------------------------------------------

  // Exact values that collide stay out of the table; their rules join the
  // miss child, which every key without a table hit reaches.
  function bit try_hash(ref int ids[$], input int level, input int field, input int bar,
                        output bw_pkg::bw_acl_ptr_t result);
    int         exact[bit [127:0]][$];
    int         loose[$];
    bit [127:0] values[$];
    int         m;
    int         bits;
    int         size;
    bw_pkg::bw_acl_node_t n;
    bit [31:0]  best_seed;
    int         best_placed;
    bit [127:0] placed[$];
    int         miss[$];
    int         worst;
    int         children[bit [127:0]][$];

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

    // seed that places the most rules
    foreach (exact[v]) values.push_back(v);
    n           = '0;
    n.kind      = bw_pkg::NODE_HASH;
    n.pred0     = make_pred(field, bw_pkg::PRED_EXACT, '0, 0);
    n.hash_base = bw_pkg::PTR_W'(hash_next[level]);
    n.hash_bits = 5'(bits);
    best_placed = -1;
    for (int attempt = 0; attempt < 8; attempt++) begin
      bit        used[int];
      int        rules_placed;
      n.hash_seed  = rng.next32();
      rules_placed = 0;
      foreach (values[i]) begin
        int row;
        row = acl_hash_row(n, values[i], hash_rows);
        if (!used.exists(row)) begin
          used[row] = 1'b1;
          rules_placed += exact[values[i]].size();
        end
      end
      if (rules_placed > best_placed) begin
        best_placed = rules_placed;
        best_seed   = n.hash_seed;
      end
    end
    n.hash_seed = best_seed;

    // children
    miss = loose;
    begin
      bit used[int];
      foreach (values[i]) begin
        int row;
        row = acl_hash_row(n, values[i], hash_rows);
        if (used.exists(row)) begin
          foreach (exact[values[i]][j]) miss.push_back(exact[values[i]][j]);
        end else begin
          used[row] = 1'b1;
          placed.push_back(values[i]);
        end
      end
    end
    miss.sort();
    worst = miss.size();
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
      if (children[placed[i]].size() > worst) worst = children[placed[i]].size();
    end
    if (worst >= bar) return 1'b0;

    begin
      bw_pkg::bw_acl_ptr_t child_ptr[bit [127:0]];
      bw_pkg::bw_acl_ptr_t ptr;
      string               sig;
      bit                  fresh;
      n.child[0] = build(miss, level + 1);
      sig = $sformatf("H%0d:%h:%0d:%h", field, n.hash_seed, bits, n.child[0]);
      foreach (placed[i]) begin
        int subset[$];
        subset = children[placed[i]];
        child_ptr[placed[i]] = build(subset, level + 1);
        sig = {sig, $sformatf(",%h>%h", placed[i], child_ptr[placed[i]])};
      end
      ptr = place_node(level, n, sig, fresh);
      if (fresh) begin
        hash_next[level] += size;
        foreach (placed[i]) begin
          bw_pkg::bw_acl_hash_t e;
          int row;
          row     = acl_hash_row(n, placed[i], hash_rows);
          e.valid = 1'b1;
          e.owner = bw_pkg::PTR_W'(ptr.idx);
          e.value = placed[i];
          e.child = child_ptr[placed[i]];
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

  function bw_pkg::bw_acl_ptr_t build(ref int ids[$], input int level);
    string               key;
    bw_pkg::bw_pred_t    cands[$];
    bw_pkg::bw_pred_t    p0;
    bw_pkg::bw_pred_t    p1;
    int                  best;
    int                  best_cost;
    int                  best_sum;
    int                  t[$];
    int                  f[$];
    bw_pkg::bw_acl_ptr_t ptr;

    if (ids.size() == 0) return '0;
    if (ids.size() <= leaf_cap) return make_leaf(ids);
    if (level >= LEVELS) begin
      if (failure == "") failure = $sformatf("%0d rules left after the last level", ids.size());
      return '0;
    end
    key = ids_text(level, ids);
    if (memo.exists(key)) begin
      ptr = memo[key];
      if (ptr.valid && !ptr.leaf) st_reach_node[level][int'(ptr.idx)] = 1'b1;
      return ptr;
    end

    // best single predicate
    candidates(ids, cands);
    best      = -1;
    best_cost = 0;
    best_sum  = 0;
    foreach (cands[c]) begin
      int tc;
      int fc;
      int cost;
      count_sides(ids, cands[c], tc, fc);
      cost = tc > fc ? tc : fc;
      if (cost < ids.size()) begin
        if (best < 0 || (deep ? (cost > best_cost) : (cost < best_cost ||
            (cost == best_cost && tc + fc < best_sum)))) begin
          best      = c;
          best_cost = cost;
          best_sum  = tc + fc;
        end
      end
    end

    // a hash node when it beats the binary split
    if (allow_hash && !deep) begin
      int fields[5] = '{bw_pkg::AF_DPORT, bw_pkg::AF_PROTO, bw_pkg::AF_SPORT, bw_pkg::AF_DST,
                        bw_pkg::AF_SRC};
      foreach (fields[i]) begin
        if (try_hash(ids, level, fields[i], (best < 0) ? ids.size() : best_cost, ptr)) begin
          memo[key] = ptr;
          return ptr;
        end
      end
    end

    if (best < 0) begin
      if (failure == "") failure = $sformatf("%0d rules cannot be split at level %0d",
                                             ids.size(), level);
      return '0;
    end
    p0 = cands[best];
    split(ids, p0, t, f);

    begin
      bw_pkg::bw_acl_node_t n;
      bit                   quad;
      int                   best1;
      int                   cost1;
      string                sig;
      bit                   fresh;
      n     = '0;
      quad  = 1'b0;
      best1 = -1;
      cost1 = best_cost;
      if (allow_quad && !deep) begin
        foreach (cands[c]) begin
          int a;
          int b;
          int d;
          int e;
          int cost;
          count_sides(t, cands[c], a, b);
          count_sides(f, cands[c], d, e);
          cost = a;
          if (b > cost) cost = b;
          if (d > cost) cost = d;
          if (e > cost) cost = e;
          if (cost < cost1) begin
            best1 = c;
            cost1 = cost;
          end
        end
      end
      n.pred0 = p0;
      if (best1 >= 0) begin
        int tt[$];
        int tf[$];
        int ft[$];
        int ff[$];
        p1 = cands[best1];
        split(t, p1, tt, tf);
        split(f, p1, ft, ff);
        n.kind     = bw_pkg::NODE_QUAD;
        n.pred1    = p1;
        n.child[0] = build(ff, level + 1);
        n.child[1] = build(ft, level + 1);
        n.child[2] = build(tf, level + 1);
        n.child[3] = build(tt, level + 1);
        quad       = 1'b1;
      end else begin
        n.kind     = bw_pkg::NODE_BIN;
        n.child[0] = build(f, level + 1);
        n.child[1] = build(t, level + 1);
      end
      sig = $sformatf("%h", n);
      ptr = place_node(level, n, sig, fresh);
      if (fresh) begin
        write_node(level, int'(ptr.idx), n);
        if (quad) st_quad[level]++;
        else st_bin[level]++;
      end
    end
    memo[key] = ptr;
    return ptr;
  endfunction

  // Builds the rule list into free space and writes the root of one version
  // and table last, so the new graph becomes visible in one word.
  function bit compile(ref bw_pkg::bw_acl_rule_t rule_list[$], input bit version, input int table_id);
    int                  ids[$];
    bw_pkg::bw_acl_ptr_t root;
    rules = rule_list;
    memo.delete();
    failure = "";
    st_new_leaves = 0;
    st_shared = 0;
    st_reach_leaf.delete();
    foreach (st_bin[k]) begin
      st_bin[k] = 0;
      st_quad[k] = 0;
      st_hash[k] = 0;
      st_entries[k] = 0;
      st_reach_node[k].delete();
    end
    foreach (rules[i]) ids.push_back(i);
    root = build(ids, 0);
    if (failure != "") return 1'b0;
    set_root(version, table_id, root);
    return 1'b1;
  endfunction

  function void set_root(bit version, int table_id, bw_pkg::bw_acl_ptr_t root);
    int row;
    row = (int'(version) << $clog2(bw_pkg::BW_CFG_BUILD.acl_tables)) | table_id;
    root_mem[row] = root;
    emit(int'(bw_pkg::BK_ACL_ROOT), row, bw_pkg::WORD_W'(root), 1'b1);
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
    $display("%s: %0d leaves (%0d new), %0d rule slots, replication %0.2f, %0d shared words",
             name, st_reach_leaf.num(), st_new_leaves, slots,
             real'(slots) / real'(rules.size() > 0 ? rules.size() : 1), st_shared);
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
      if (ptr.valid && !ptr.leaf) begin
        path.push_back('{int'(bw_pkg::bk_acl_node(level)), int'(ptr.idx)});
        n = node_mem[level].exists(int'(ptr.idx)) ? node_mem[level][int'(ptr.idx)] : '0;
        case (n.kind)
          bw_pkg::NODE_BIN:  ptr = n.child[int'(acl_pred_eval(n.pred0, k))];
          bw_pkg::NODE_QUAD: ptr = n.child[{acl_pred_eval(n.pred0, k), acl_pred_eval(n.pred1, k)}];
          bw_pkg::NODE_HASH: begin
            if (acl_key_valid(k, int'(n.pred0.field))) begin
              bit [127:0] value;
              bw_pkg::bw_acl_hash_t e;
              int r;
              value = acl_key_field(k, int'(n.pred0.field));
              r     = acl_hash_row(n, value, hash_rows);
              path.push_back('{int'(bw_pkg::bk_acl_hash(level)), r});
              e = hash_mem[level].exists(r) ? hash_mem[level][r] : '0;
              if (e.valid && e.owner == bw_pkg::PTR_W'(ptr.idx) && e.value == value) ptr = e.child;
              else ptr = n.child[0];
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
