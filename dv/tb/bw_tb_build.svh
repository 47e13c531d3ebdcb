// =============================================================================
// bw_tb_build.svh : table image builder and command writer
// =============================================================================

// =============================================================================
// Commands
// =============================================================================

class bw_cmd;
  bit [127:0] words[$];
  int         opcode;
  int         bank;
  int         addr;

  static function bit [127:0] header(int opcode, int bank, int addr, int len, bit [31:0] tag);
    bw_cmd_hdr_t h;
    h = '0;
    h.opcode = 8'(opcode);
    h.bank = BANK_W'(bank);
    h.addr = ADDR_W'(addr);
    h.len = 4'(len);
    h.tag = tag;
    return h;
  endfunction

  // MOVE of one word to another slot
  static function bw_cmd move(int bank, int addr, int dst_bank, int dst_addr);
    bw_cmd       cmd;
    bw_cmd_hdr_t head;
    head = '0;
    head.opcode = OP_MOVE;
    head.bank = BANK_W'(bank);
    head.addr = ADDR_W'(addr);
    head.bank2 = BANK_W'(dst_bank);
    head.addr2 = ADDR_W'(dst_addr);
    cmd = new();
    cmd.opcode = OP_MOVE;
    cmd.bank = bank;
    cmd.addr = addr;
    cmd.words.push_back(128'(head));
    return cmd;
  endfunction
endclass

// =============================================================================
// Bank geometry
// =============================================================================

function automatic int bank_rows(int bank);
  bw_cfg_t c;
  c = BW_CFG_BUILD;
  if (bank == BK_PROFILE) return 2 * int'(c.ports);
  if (bank == BK_VRF) return 2 * (1 << c.vrf_bits);
  if (is_lpm_walk_bank(bank) || is_lpm_pfx_bank(bank) || bank == BK_LPM_RES)
    return bank_ram_rows(c, bank);
  if (bank == BK_EM_H0 || bank == BK_EM_H1) return 4 << c.em_host_aw;
  if (bank == BK_EM_F0 || bank == BK_EM_F1) return 4 << c.em_flow_aw;
  if (bank == BK_EM_HSTASH || bank == BK_EM_FSTASH) return int'(c.em_stash);
  if (bank == BK_ACL_ROOT) return 2 * int'(c.acl_tables);
  if (bank >= BK_ACL_NODE0 && bank < BK_ACL_HASH0) return 1 << c.acl_node_aw;
  if (bank >= BK_ACL_HASH0 && bank < BK_ACL_LEAF0) return 1 << c.acl_hash_aw;
  if (bank >= BK_ACL_LEAF0 && bank < BK_ECMP0) return 1 << c.acl_leaf_aw;
  if (bank >= BK_ACL_DESC0 && bank < BK_ACL_DESC0 + ACL_LEVELS) return 2 << c.acl_desc_aw;
  if (bank >= BK_ECMP0 && bank < BK_ECMP0 + bw_tables::member_stages()) return 2 * int'(c.ecmp_groups);
  return 0;
endfunction

// =============================================================================
// Trie arrays of a family
// =============================================================================

// An IPv4 walk ends after stage 3 and an IPv6 walk after stage 15.
localparam int TRIE_V4_STAGES = 3;

function automatic int trie_last_stage(bit ipv6);
  return ipv6 ? LPM_STAGES : TRIE_V4_STAGES;
endfunction

// The last node stage of a family has no walk array, because its nodes have
// no children.
function automatic bit trie_has_walk(int stage, bit ipv6);
  return stage < trie_last_stage(ipv6);
endfunction

function automatic int trie_walk_bank(int stage, bit ipv6);
  return int'(bk_lpm_node(stage, ipv6));
endfunction

function automatic int trie_pfx_bank(int stage, bit ipv6);
  return int'(bk_lpm_pfx(stage, ipv6));
endfunction

// Rows of a node stage are allocated in its walk array, or in its prefix
// array where the walk array is left out. Both arrays take the same row.
function automatic int trie_alloc_bank(int stage, bit ipv6);
  return trie_has_walk(stage, ipv6) ? trie_walk_bank(stage, ipv6) : trie_pfx_bank(stage, ipv6);
endfunction

// Rows of one macro tile of a node stage of a family. A child block stays
// inside one, because the rank add does not carry past the tile.
function automatic int trie_tile_rows(int stage, bit ipv6);
  int bank;
  bank = trie_alloc_bank(stage, ipv6);
  return secded_tile_rows(bank_ram_rows(BW_CFG_BUILD, bank), bank_width(BANK_W'(bank)));
endfunction

typedef int bw_int_q[$];

// Every walk and prefix array of the build, in walk order, with the IPv4
// arrays of a stage ahead of the IPv6 ones
function automatic bw_int_q trie_arrays();
  bw_int_q arrays;
  arrays.push_back(BK_LPM_L0);
  arrays.push_back(BK_LPM_L0P);
  for (int s = 1; s <= LPM_STAGES; s++) begin
    for (int f = 0; f < 2; f++) begin
      if (s > trie_last_stage(f[0])) continue;
      if (trie_has_walk(s, f[0])) arrays.push_back(trie_walk_bank(s, f[0]));
      arrays.push_back(trie_pfx_bank(s, f[0]));
    end
  end
  return arrays;
endfunction

// Level of a trie walk or prefix array, -1 for any other bank
function automatic int trie_level(int bank);
  if (bank == BK_LPM_L0 || bank == BK_LPM_L0P) return 0;
  for (int s = 1; s <= LPM_STAGES; s++) begin
    for (int f = 0; f < 2; f++) begin
      if (bank == trie_walk_bank(s, f[0]) || bank == trie_pfx_bank(s, f[0])) return s;
    end
  end
  return -1;
endfunction

// Family of a node stage array: 1 for the IPv6 arrays of stages 1 to 3 and
// for stages 4 to 15, 0 for the IPv4 arrays, -1 for level 0 and others.
function automatic int trie_family(int bank);
  int level;
  level = trie_level(bank);
  if (level <= 0) return -1;
  if (level > TRIE_V4_STAGES) return 1;
  return (bank == trie_walk_bank(level, 1'b1) || bank == trie_pfx_bank(level, 1'b1)) ? 1 : 0;
endfunction

// The package leaves out exactly the walk arrays that the families do not
// walk, and the walk and prefix arrays of a stage have tiles of equal rows.
function automatic int trie_geometry_errors();
  int errors;
  errors = 0;
  for (int s = 1; s <= LPM_STAGES; s++) begin
    for (int f = 0; f < 2; f++) begin
      if (s > TRIE_V4_STAGES && f == 0) continue;
      if (is_lpm_absent_bank(trie_walk_bank(s, f[0])) == trie_has_walk(s, f[0])) begin
        $display("ERROR: trie stage %0d family %0d: walk bank %0d absent %0b", s, f,
                 trie_walk_bank(s, f[0]), is_lpm_absent_bank(trie_walk_bank(s, f[0])));
        errors++;
      end
      if ((bank_ram_rows(BW_CFG_BUILD, trie_walk_bank(s, f[0])) == 0) == trie_has_walk(s, f[0])) begin
        $display("ERROR: trie stage %0d family %0d: walk bank %0d has %0d rows", s, f,
                 trie_walk_bank(s, f[0]), bank_ram_rows(BW_CFG_BUILD, trie_walk_bank(s, f[0])));
        errors++;
      end
      if (trie_has_walk(s, f[0]) &&
          secded_tile_rows(bank_ram_rows(BW_CFG_BUILD, trie_pfx_bank(s, f[0])),
                           bank_width(BANK_W'(trie_pfx_bank(s, f[0])))) != trie_tile_rows(s, f[0])) begin
        $display("ERROR: trie stage %0d family %0d: prefix tile differs from walk tile", s, f);
        errors++;
      end
    end
  end
  return errors;
endfunction

// =============================================================================
// EM bucket mix
// =============================================================================

localparam bit [3:0] EM_MIX_SBOX[16] = '{
    4'hC, 4'h5, 4'h6, 4'hB, 4'h9, 4'h0, 4'hA, 4'hD,
    4'h3, 4'hE, 4'hF, 4'h8, 4'h4, 4'h7, 4'h1, 4'h2
};

// fractional part of pi, four words per hash function
localparam bit [31:0] EM_MIX_KEY[16] = '{
    32'h243F_6A88, 32'h85A3_08D3, 32'h1319_8A2E, 32'h0370_7344,
    32'hA409_3822, 32'h299F_31D0, 32'h082E_FA98, 32'hEC4E_6C89,
    32'h4528_21E6, 32'h38D0_1377, 32'hBE54_66CF, 32'h34E9_0C6C,
    32'hC0AC_29B7, 32'hC97C_50DD, 32'h3F84_D5B5, 32'hB547_0917
};

localparam int EM_MIX_ROUNDS = 4;

// =============================================================================
// Built images shared between versions
// =============================================================================

class bw_image;
  string sig;
  int    alloc_bank[$];
  int    alloc_base[$];
  int    alloc_count[$];
  int    last_epoch;
endclass

class bw_trie_image extends bw_image;
  bit [VRF_W-1:0]  vrf;
  bit              ipv6;
  bw_lpm_l0_walk_t l0_walk[256];
  bw_lpm_l0_pfx_t  l0_pfx[256];
endclass

class bw_acl_image extends bw_image;
  int           table_id;
  bw_acl_ptr_t  root;
  int           nodes[ACL_LEVELS];
  int           hash_nodes[ACL_LEVELS];
  int           leaves;
  int           slots;
  int           reseeds;      // seeds tried after the first, over all hash nodes
  int           left_out;     // values that no seed placed, on child 0

  // hash descriptors of the graph, written to {version, index} of every
  // version that uses it
  int           desc_level[$];
  int           desc_index[$];
  bw_acl_desc_t desc_word[$];
endclass

// =============================================================================
// Builder
// =============================================================================

class bw_builder;
  bw_rng             rng;
  bw_cmd             out[$];
  bit [WORD_W-1:0]   shadow[longint];
  bit                used[NUM_BANKS][];
  int                cursor[NUM_BANKS];
  int                epoch;
  int                probe_addr;
  bw_trie_image      tries[string];
  bw_acl_image       graphs[string];
  bw_image           users[int][$];
  bw_image           holding[int][$];
  bw_tables          current;

  // per-build statistics
  int                writes;
  int                total_writes;
  int                bank_writes[NUM_BANKS];
  int                build_fail;

  // ACL build scratch
  bw_acl_rule_t      acl_rules[$];
  bw_acl_image       acl_img;
  int                leaf_memo[string];
  int                node_memo[string];
  bit                desc_taken[ACL_LEVELS][int];  // indexes of the version being built
  int                hash_seed_tries;               // seeds tried per hash node

  function new(bw_rng rng);
    this.rng = rng;
    hash_seed_tries = 64;
    if (trie_geometry_errors() != 0) $fatal(1, "builder: trie arrays disagree with the package");
    reset();
  endfunction

  function void reset();
    out.delete();
    shadow.delete();
    for (int b = 0; b < NUM_BANKS; b++) begin
      used[b] = new[bank_rows(b) > 0 ? bank_rows(b) : 1];
      cursor[b] = 0;
    end
    epoch = 0;
    tries.delete();
    graphs.delete();
    users.delete();
    holding.delete();
    current = new();
    total_writes = 0;
    foreach (bank_writes[b]) bank_writes[b] = 0;
  endfunction

  static function longint key(int bank, int addr);
    return (longint'(bank) << 32) | longint'(addr);
  endfunction

  function bit [WORD_W-1:0] stored(int bank, int addr);
    if (shadow.exists(key(bank, addr))) return shadow[key(bank, addr)];
    return '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------

  function void write(int bank, int addr, bit [WORD_W-1:0] data, bit force_write = 0);
    bw_cmd cmd;
    int    beats;
    if (!force_write && stored(bank, addr) == data) return;
    if (addr >= bank_rows(bank)) $fatal(1, "builder: bank %0d row %0d out of range", bank, addr);
    beats = bank_beats(BANK_W'(bank));
    cmd = new();
    cmd.opcode = OP_WRITE;
    cmd.bank = bank;
    cmd.addr = addr;
    cmd.words.push_back(bw_cmd::header(OP_WRITE, bank, addr, beats, 0));
    for (int i = 0; i < beats; i++) cmd.words.push_back(data[128*i+:128]);
    out.push_back(cmd);
    shadow[key(bank, addr)] = data;
    writes++;
    total_writes++;
    bank_writes[bank]++;
  endfunction

  function void read(int bank, int addr);
    bw_cmd cmd;
    cmd = new();
    cmd.opcode = OP_READ;
    cmd.bank = bank;
    cmd.addr = addr;
    cmd.words.push_back(bw_cmd::header(OP_READ, bank, addr, 0, 0));
    out.push_back(cmd);
  endfunction

  function void simple(int opcode, bit [31:0] tag = 0);
    bw_cmd cmd;
    cmd = new();
    cmd.opcode = opcode;
    cmd.words.push_back(bw_cmd::header(opcode, 0, 0, 0, tag));
    out.push_back(cmd);
  endfunction

  // ---------------------------------------------------------------------------
  // Allocation in copy-on-write banks
  // ---------------------------------------------------------------------------

  // A block given a nonzero align stays inside one aligned run of that many
  // rows.
  function int alloc(bw_image img, int bank, int count, int align = 0);
    int rows;
    int start;
    int run;
    rows = bank_rows(bank);
    for (int pass = 0; pass < 2; pass++) begin
      start = pass == 0 ? cursor[bank] : 0;
      run = 0;
      for (int r = start; r < rows; r++) begin
        if (align > 0 && r % align == 0) run = 0;
        if (used[bank][r]) begin
          run = 0;
          continue;
        end
        run++;
        if (run == count) begin
          for (int k = r - count + 1; k <= r; k++) used[bank][k] = 1'b1;
          cursor[bank] = r + 1 < rows ? r + 1 : 0;
          img.alloc_bank.push_back(bank);
          img.alloc_base.push_back(r - count + 1);
          img.alloc_count.push_back(count);
          return r - count + 1;
        end
      end
    end
    $fatal(1, "builder: bank %0d has no %0d free rows", bank, count);
    return 0;
  endfunction

  function void release_image(bw_image img);
    foreach (img.alloc_bank[i]) begin
      for (int r = img.alloc_base[i]; r < img.alloc_base[i] + img.alloc_count[i]; r++)
        used[img.alloc_bank[i]][r] = 1'b0;
    end
  endfunction

  // Images that the next version no longer uses keep their rows until the
  // drain of the retiring version is reported, because its headers may still
  // be walking them. They leave the caches now so that no later version takes
  // them up again.
  function void retire(int retiring, int next_epoch);
    if (!users.exists(retiring)) return;
    foreach (users[retiring][i]) begin
      if (users[retiring][i].last_epoch != next_epoch) begin
        holding[retiring].push_back(users[retiring][i]);
        if (tries.exists(users[retiring][i].sig)) tries.delete(users[retiring][i].sig);
        if (graphs.exists(users[retiring][i].sig)) graphs.delete(users[retiring][i].sig);
      end
    end
    users.delete(retiring);
  endfunction

  // the drain of every epoch up to this one is reported
  function void reclaim(int drained);
    int epochs[$];
    foreach (holding[e]) if (e <= drained) epochs.push_back(e);
    foreach (epochs[i]) begin
      foreach (holding[epochs[i]][k]) release_image(holding[epochs[i]][k]);
      holding.delete(epochs[i]);
    end
  endfunction

  function int held_rows();
    int count;
    count = 0;
    foreach (holding[e]) foreach (holding[e][k]) foreach (holding[e][k].alloc_count[i])
      count += holding[e][k].alloc_count[i];
    return count;
  endfunction

  // ===========================================================================
  // LPM trie
  // ===========================================================================

  // A node is a walk word and a prefix word at one row of its stage and
  // family. The last stage of a family keeps only the prefix word.
  function void trie_node(bw_trie_image img, int stage, int row, bw_prefix_t list[$]);
    bw_lpm_walk_t node;
    bw_lpm_pfx_t  held;
    bw_route_t    route_at[int];
    bw_prefix_t   child_list[256][$];
    int           rel;
    int           stride;
    int           bit_index;
    int           count;
    int           base;
    int           rank;

    node = '0;
    held = '0;
    foreach (list[i]) begin
      stride = int'(list[i].value[127-8*stage-:8]);
      if (list[i].len < 8 * stage + 8) begin
        rel = list[i].len - 8 * stage;
        bit_index = (1 << rel) - 1 + (stride >> (8 - rel));
        held.int_bmp[bit_index] = 1'b1;
        route_at[bit_index] = list[i].route;
      end else begin
        child_list[stride].push_back(list[i]);
        node.ext_bmp[stride] = 1'b1;
      end
    end
    if (node.ext_bmp != 0 && !trie_has_walk(stage, img.ipv6))
      $fatal(1, "builder: prefix too long for stage %0d", stage);

    // results
    count = $countones(held.int_bmp);
    if (count != 0) begin
      base = alloc(img, BK_LPM_RES, count);
      held.res_base = PTR_W'(base);
      rank = 0;
      for (int b = 0; b < 255; b++) begin
        if (held.int_bmp[b]) begin
          write(BK_LPM_RES, base + rank, WORD_W'(route_at[b]), 1);
          rank++;
        end
      end
    end

    // children, deepest first, in one walk tile of the next stage
    count = $countones(node.ext_bmp);
    if (count != 0) begin
      base = alloc(img, trie_alloc_bank(stage + 1, img.ipv6), count,
                   trie_tile_rows(stage + 1, img.ipv6));
      node.child_base = PTR_W'(base);
      rank = 0;
      for (int v = 0; v < 256; v++) begin
        if (node.ext_bmp[v]) begin
          trie_node(img, stage + 1, base + rank, child_list[v]);
          rank++;
        end
      end
    end

    for (int c = 0; c < 8; c++) begin
      held.int_cnt[c] = '0;
      node.ext_cnt[c] = '0;
      for (int b = 0; b < 32 * c; b++) begin
        if (b < 255 && held.int_bmp[b]) held.int_cnt[c]++;
        if (node.ext_bmp[b]) node.ext_cnt[c]++;
      end
    end
    if (trie_has_walk(stage, img.ipv6)) write(trie_walk_bank(stage, img.ipv6), row, WORD_W'(node), 1);
    write(trie_pfx_bank(stage, img.ipv6), row, WORD_W'(held), 1);
  endfunction

  function bw_trie_image build_trie(bit [VRF_W-1:0] vrf, bit ipv6, bw_prefix_t list[$], string sig);
    bw_trie_image img;
    bw_prefix_t   deep[256][$];
    int           short_idx[$];
    int           base;
    int           best;
    int           row;
    int           top;

    img = new();
    img.sig = sig;
    img.vrf = vrf;
    img.ipv6 = ipv6;
    foreach (img.l0_walk[b]) img.l0_walk[b] = '0;
    foreach (img.l0_pfx[b]) img.l0_pfx[b] = '0;

    foreach (list[i]) begin
      top = int'(list[i].value[127:120]);
      if (list[i].len <= 8) short_idx.push_back(i);
      else deep[top].push_back(list[i]);
    end

    // prefixes up to /8 expand over level 0
    if (short_idx.size() != 0) begin
      base = alloc(img, BK_LPM_RES, short_idx.size());
      foreach (short_idx[k]) write(BK_LPM_RES, base + k, WORD_W'(list[short_idx[k]].route), 1);
      for (int b = 0; b < 256; b++) begin
        best = -1;
        foreach (short_idx[k]) begin
          if (prefix_match({b[7:0], 120'h0}, list[short_idx[k]].value, list[short_idx[k]].len) &&
              (best < 0 || list[short_idx[k]].len > list[short_idx[best]].len)) best = k;
        end
        if (best >= 0) begin
          img.l0_pfx[b].best_v = 1'b1;
          img.l0_pfx[b].best_res = PTR_W'(base + best);
        end
      end
    end

    for (int b = 0; b < 256; b++) begin
      if (deep[b].size() == 0) continue;
      row = alloc(img, trie_alloc_bank(1, ipv6), 1);
      trie_node(img, 1, row, deep[b]);
      img.l0_walk[b].child_v = 1'b1;
      img.l0_walk[b].child = PTR_W'(row);
    end
    return img;
  endfunction

  static function int l0_addr(bit version, bit ipv6, bit [VRF_W-1:0] vrf, bit [7:0] top);
    return int'({version, ipv6, vrf, top});
  endfunction

  // ===========================================================================
  // ACL decision tree
  // ===========================================================================

  static function int field_width(int field);
    case (field)
      AF_SRC, AF_DST:     return 128;
      AF_SPORT, AF_DPORT: return 16;
      AF_DSCP, AF_INPORT: return 6;
      AF_FLAGS:           return 2;
      default:            return 8;
    endcase
  endfunction

  static function bw_rc_mask8_t mask_field(bw_acl_rule_t r, int field);
    case (field)
      AF_PROTO:    return r.proto;
      AF_DSCP:     return r.dscp;
      AF_TCPFLAGS: return r.tcp_flags;
      AF_INPORT:   return r.inport;
      default:     return r.flags;
    endcase
  endfunction

  // can a key that this rule matches give the predicate this outcome
  static function bit may_reach(bw_acl_rule_t r, bw_pred_t p, bit outcome);
    bw_rc_addr_t  a;
    bw_rc_range_t g;
    bw_rc_mask8_t m;
    bit [7:0]     wmask;
    int           len;
    int           lo;
    int           hi;
    int           e;

    case (int'(p.field))
      AF_SRC, AF_DST: begin
        a = p.field == AF_SRC ? r.src : r.dst;
        if (!a.care) return 1'b1;
        len = int'(p.arg);
        if (outcome) return prefix_match(a.value, p.value, int'(a.len) < len ? int'(a.len) : len);
        return !(int'(a.len) >= len && prefix_match(a.value, p.value, len));
      end
      AF_SPORT, AF_DPORT: begin
        g = p.field == AF_SPORT ? r.sport : r.dport;
        if (!g.care) return 1'b1;
        lo = int'(p.value[15:0]);
        hi = p.op == PRED_RANGE ? int'(p.arg) : lo;
        if (outcome) return !(int'(g.hi) < lo || int'(g.lo) > hi);
        return !(int'(g.lo) >= lo && int'(g.hi) <= hi);
      end
      default: begin
        m = mask_field(r, int'(p.field));
        if (!m.care) return 1'b1;
        wmask = 8'((1 << field_width(int'(p.field))) - 1);
        e = int'(p.value[7:0]);
        if (outcome) return ((8'(e) ^ m.value) & m.mask & wmask) == 0;
        return !((m.mask & wmask) == wmask && ((m.value ^ 8'(e)) & wmask) == 0);
      end
    endcase
  endfunction

  function bit candidate(bw_acl_rule_t r, output bw_pred_t p);
    int fields[$];
    int field;
    int len;
    bw_rc_mask8_t m;

    p = '0;
    if (r.src.care && r.src.len != 0) fields.push_back(AF_SRC);
    // the destination is weighted twice
    if (r.dst.care && r.dst.len != 0) begin
      fields.push_back(AF_DST);
      fields.push_back(AF_DST);
    end
    if (r.sport.care) fields.push_back(AF_SPORT);
    if (r.dport.care) fields.push_back(AF_DPORT);
    for (int f = AF_PROTO; f <= AF_FLAGS; f++) begin
      m = mask_field(r, f);
      if (m.care && (m.mask & 8'((1 << field_width(f)) - 1)) == 8'((1 << field_width(f)) - 1))
        fields.push_back(f);
    end
    if (fields.size() == 0) return 1'b0;
    field = fields[rng.range(0, fields.size() - 1)];
    p.field = 4'(field);
    case (field)
      AF_SRC, AF_DST: begin
        len = field == AF_SRC ? int'(r.src.len) : int'(r.dst.len);
        len = rng.chance(40) ? len : rng.range(1, len);
        p.op = PRED_PREFIX;
        p.arg = 16'(len);
        p.value = prefix_bits(field == AF_SRC ? r.src.value : r.dst.value, len);
      end
      AF_SPORT, AF_DPORT: begin
        p.op = PRED_RANGE;
        p.value = 128'(field == AF_SPORT ? r.sport.lo : r.dport.lo);
        p.arg = field == AF_SPORT ? r.sport.hi : r.dport.hi;
        if (p.arg == p.value[15:0]) p.op = PRED_EXACT;
      end
      default: begin
        m = mask_field(r, field);
        p.op = PRED_EXACT;
        p.value = 128'(m.value & 8'((1 << field_width(field)) - 1));
      end
    endcase
    return 1'b1;
  endfunction

  function void split(int set[$], bw_pred_t p, output int yes[$], output int no[$]);
    yes.delete();
    no.delete();
    foreach (set[i]) begin
      if (may_reach(acl_rules[set[i]], p, 1'b1)) yes.push_back(set[i]);
      if (may_reach(acl_rules[set[i]], p, 1'b0)) no.push_back(set[i]);
    end
  endfunction

  static function string set_sig(int set[$]);
    string text;
    int    sorted[$];
    sorted = set;
    sorted.sort();
    text = "";
    foreach (sorted[i]) text = {text, $sformatf("%0d,", sorted[i])};
    return text;
  endfunction

  function bw_acl_ptr_t acl_leaf(int set[$]);
    bw_acl_ptr_t  ptr;
    string        sig;
    int           row;
    bw_acl_rule_t rule;

    ptr = '0;
    if (set.size() == 0) return ptr;
    sig = set_sig(set);
    if (leaf_memo.exists(sig)) begin
      row = leaf_memo[sig];
    end else begin
      row = alloc(acl_img, BK_ACL_LEAF0, 1);
      leaf_memo[sig] = row;
      acl_img.leaves++;
      acl_img.slots += set.size();
      for (int s = 0; s < ACL_SLOTS; s++) begin
        rule = s < set.size() ? acl_rules[set[s]] : bw_acl_rule_t'('0);
        write(int'(bk_acl_leaf(s)), row, WORD_W'(rule), 1);
      end
    end
    ptr.valid = 1'b1;
    ptr.leaf = 1'b1;
    ptr.idx = (PTR_W - 2)'(row);
    return ptr;
  endfunction

  function int pick_pred(int sets[$][$], int limit, output bw_pred_t best);
    bw_pred_t p;
    int       yes[$];
    int       no[$];
    int       score;
    int       best_score;
    int       worst;
    int       total;
    int       all[$];

    best_score = -1;
    best = '0;
    foreach (sets[s]) foreach (sets[s][i]) all.push_back(sets[s][i]);
    for (int tries = 0; tries < 32; tries++) begin
      if (!candidate(acl_rules[all[rng.range(0, all.size() - 1)]], p)) continue;
      worst = 0;
      total = 0;
      foreach (sets[s]) begin
        split(sets[s], p, yes, no);
        if (yes.size() > worst) worst = yes.size();
        if (no.size() > worst) worst = no.size();
        total += yes.size() + no.size();
      end
      if (worst >= limit) continue;
      score = worst * 4096 + total;
      if (best_score < 0 || score < best_score) begin
        best_score = score;
        best = p;
      end
    end
    return best_score < 0 ? -1 : best_score / 4096;
  endfunction

  // ---------------------------------------------------------------------------
  // Hash nodes
  // ---------------------------------------------------------------------------

  // the value a rule pins on a field, when it matches that value alone
  static function bit exact_value(bw_acl_rule_t r, int field, output bit [127:0] value);
    bw_rc_addr_t  a;
    bw_rc_range_t g;
    bw_rc_mask8_t m;
    bit [7:0]     wmask;
    value = '0;
    case (field)
      AF_SRC, AF_DST: begin
        a = field == AF_SRC ? r.src : r.dst;
        value = a.value;
        return a.care && int'(a.len) >= 128;
      end
      AF_SPORT, AF_DPORT: begin
        g = field == AF_SPORT ? r.sport : r.dport;
        value = 128'(g.lo);
        return g.care && g.lo == g.hi;
      end
      default: begin
        m = mask_field(r, field);
        wmask = 8'((1 << field_width(field)) - 1);
        value = 128'(m.value & wmask);
        return m.care && (m.mask & wmask) == wmask;
      end
    endcase
  endfunction

  // predicate that holds exactly on one value of a field
  static function bw_pred_t value_pred(int field, bit [127:0] value);
    bw_pred_t p;
    p = '0;
    p.field = 4'(field);
    p.value = value;
    if (field == AF_SRC || field == AF_DST) begin
      p.op = PRED_PREFIX;
      p.arg = 16'd128;
    end else begin
      p.op = PRED_EXACT;
      p.arg = value[15:0];
    end
    return p;
  endfunction

  // Row of a value in the hash bank (ACL section 2.4): the CRC of the value,
  // the seed, the mix of EM function 0, the mask and the base.
  static function bit [31:0] acl_hash(bit [31:0] seed, bit [127:0] value);
    logic [511:0] bits;
    bits = '0;
    bits[127:0] = value;
    return em_mix(0, crc32_bits(CRC_POLY_H0, 32'h0, bits, 128) ^ seed);
  endfunction

  static function int acl_hash_row(bw_acl_desc_t d, bit [127:0] value);
    longint mask;
    mask = (longint'(1) << int'(d.bits)) - 1;
    return int'((longint'(d.base) + (longint'(acl_hash(d.seed, value)) & mask)) &
                ((longint'(1) << BW_CFG_BUILD.acl_hash_aw) - 1));
  endfunction

  // A field on which at least four values are pinned and fewer rules are
  // loose than pinned; among several, the one with the fewest loose rules.
  function int hash_field(int set[$]);
    bit [127:0] values[$];
    bit [127:0] value;
    int         found[$];
    int         loose;
    int         best;
    int         best_loose;
    int         best_values;
    best = -1;
    best_loose = 0;
    best_values = 0;
    for (int f = AF_SRC; f <= AF_FLAGS; f++) begin
      values.delete();
      loose = 0;
      foreach (set[i]) begin
        if (!exact_value(acl_rules[set[i]], f, value)) begin
          loose++;
          continue;
        end
        found = values.find_first_index(x) with (x == value);
        if (found.size() == 0) values.push_back(value);
      end
      if (values.size() < 4 || loose >= set.size() - loose) continue;
      if (best < 0 || loose < best_loose || (loose == best_loose && values.size() > best_values)) begin
        best = f;
        best_loose = loose;
        best_values = values.size();
      end
    end
    return best;
  endfunction

  // lowest descriptor index of a level that the version being built leaves free
  function int free_desc(int level);
    for (int d = 0; d < (1 << BW_CFG_BUILD.acl_desc_aw); d++)
      if (!desc_taken[level].exists(d)) return d;
    return -1;
  endfunction

  // Hash node on a field. Each value gets its own row of a region of twice as
  // many rows as values, under the first seed that places every value; when
  // none of the seeds does, the best one is kept and the values that collide
  // stay out of the table, their rules joining the loose ones on child 0.
  function bw_acl_ptr_t acl_hash_node(int set[$], int level, int field);
    bw_acl_ptr_t  ptr;
    bw_acl_node_t node;
    bw_acl_desc_t desc;
    bw_acl_hash_t entry;
    bit [127:0]   values[$];
    int           members[$][$];
    int           loose[$];
    int           miss[$];
    int           part[$];
    int           rows[$];
    int           taken[int];
    int           found[$];
    bit [127:0]   value;
    bit [31:0]    seed;
    bit [31:0]    best_seed;
    int           best_collide;
    int           collide;
    int           bits;
    int           index;
    int           row;
    int           bank;

    // rules by pinned value
    foreach (set[i]) begin
      if (!exact_value(acl_rules[set[i]], field, value)) begin
        loose.push_back(set[i]);
        continue;
      end
      found = values.find_first_index(x) with (x == value);
      if (found.size() == 0) begin
        values.push_back(value);
        members.push_back(part);
        found.push_back(values.size() - 1);
      end
      members[found[0]].push_back(set[i]);
    end

    // seed search
    bits = $clog2(values.size()) + 1;
    desc = '0;
    desc.field = 4'(field);
    desc.bits = 5'(bits);
    best_seed = '0;
    best_collide = -1;
    for (int t = 0; t < hash_seed_tries; t++) begin
      seed = rng.next32();
      desc.seed = seed;
      taken.delete();
      collide = 0;
      foreach (values[v]) begin
        row = acl_hash_row(desc, values[v]);
        if (taken.exists(row)) collide++;
        taken[row] = 1;
      end
      if (best_collide < 0 || collide < best_collide) begin
        best_collide = collide;
        best_seed = seed;
      end
      if (collide == 0) break;
      acl_img.reseeds++;
    end

    bank = int'(bk_acl_hash(level));
    desc.seed = best_seed;
    desc.base = 16'(alloc(acl_img, bank, 1 << bits));
    taken.delete();
    miss = loose;
    foreach (values[v]) begin
      row = acl_hash_row(desc, values[v]);
      if (taken.exists(row)) begin
        foreach (members[v][m]) miss.push_back(members[v][m]);
        acl_img.left_out++;
        rows.push_back(-1);
        continue;
      end
      taken[row] = 1;
      rows.push_back(row);
    end

    // children: child 0 for a miss, an entry per placed value
    node = '0;
    node.kind = NODE_HASH;
    node.child[0] = acl_tree(miss, level + 1);
    index = alloc(acl_img, int'(bk_acl_node(level)), 1);
    for (int r = int'(desc.base); r < int'(desc.base) + (1 << bits); r++)
      if (!taken.exists(r)) write(bank, r, '0);
    foreach (values[v]) begin
      if (rows[v] < 0) continue;
      part = members[v];
      foreach (loose[i]) if (may_reach(acl_rules[loose[i]], value_pred(field, values[v]), 1'b1))
        part.push_back(loose[i]);
      entry = '0;
      entry.valid = 1'b1;
      entry.owner = PTR_W'(index);
      entry.value = values[v];
      entry.child = acl_tree(part, level + 1);
      write(bank, rows[v], WORD_W'(entry), 1);
    end
    write(int'(bk_acl_node(level)), index, WORD_W'(node), 1);
    acl_img.nodes[level]++;
    acl_img.hash_nodes[level]++;

    // descriptor of the version being built
    ptr = '0;
    ptr.valid = 1'b1;
    ptr.hash = 1'b1;
    ptr.desc = ACL_DESC_AW'(free_desc(level));
    ptr.idx = (PTR_W - 2)'(index);
    desc_taken[level][int'(ptr.desc)] = 1'b1;
    acl_img.desc_level.push_back(level);
    acl_img.desc_index.push_back(int'(ptr.desc));
    acl_img.desc_word.push_back(desc);
    return ptr;
  endfunction

  function bw_acl_ptr_t acl_tree(int set[$], int level);
    bw_acl_ptr_t  ptr;
    bw_acl_node_t node;
    bw_pred_t     p0;
    bw_pred_t     p1;
    int           sets[$][$];
    int           yes[$];
    int           no[$];
    int           parts[4][$];
    int           largest;
    string        sig;
    int           row;
    int           field;

    if (set.size() <= ACL_SLOTS) return acl_leaf(set);
    ptr = '0;
    if (level >= ACL_LEVELS) begin
      build_fail++;
      $error("builder: ACL table %0d needs more than %0d levels (%0d rules left)",
             acl_img.table_id, ACL_LEVELS, set.size());
      return ptr;
    end
    field = hash_field(set);
    if (field >= 0 && free_desc(level) >= 0) return acl_hash_node(set, level, field);

    sets.push_back(set);
    if (pick_pred(sets, set.size(), p0) < 0) begin
      build_fail++;
      $error("builder: ACL table %0d has %0d rules that no predicate separates",
             acl_img.table_id, set.size());
      return ptr;
    end
    split(set, p0, yes, no);
    largest = yes.size() > no.size() ? yes.size() : no.size();

    node = '0;
    sets.delete();
    sets.push_back(no);
    sets.push_back(yes);
    if (largest > ACL_SLOTS && pick_pred(sets, largest, p1) >= 0) begin
      node.kind = NODE_QUAD;
      node.pred0 = p0;
      node.pred1 = p1;
      split(no, p1, parts[1], parts[0]);
      split(yes, p1, parts[3], parts[2]);
      for (int c = 0; c < 4; c++) node.child[c] = acl_tree(parts[c], level + 1);
    end else begin
      node.kind = NODE_BIN;
      node.pred0 = p0;
      node.child[0] = acl_tree(no, level + 1);
      node.child[1] = acl_tree(yes, level + 1);
    end

    sig = $sformatf("%0d:%h", level, node);
    if (node_memo.exists(sig)) begin
      row = node_memo[sig];
    end else begin
      row = alloc(acl_img, int'(bk_acl_node(level)), 1);
      node_memo[sig] = row;
      acl_img.nodes[level]++;
      write(int'(bk_acl_node(level)), row, WORD_W'(node), 1);
    end
    ptr.valid = 1'b1;
    ptr.leaf = 1'b0;
    ptr.idx = (PTR_W - 2)'(row);
    return ptr;
  endfunction

  function bw_acl_image build_acl(int table_id, bw_acl_rule_t rules[$], string sig);
    int set[$];
    acl_img = new();
    acl_img.sig = sig;
    acl_img.table_id = table_id;
    acl_rules = rules;
    leaf_memo.delete();
    node_memo.delete();
    foreach (rules[i]) set.push_back(i);
    acl_img.root = acl_tree(set, 0);
    return acl_img;
  endfunction

  // ===========================================================================
  // Exact match
  // ===========================================================================

  static function bit [31:0] host_crc(bit [31:0] poly, bw_em_host_t h);
    logic [511:0] bits;
    bits = '0;
    bits[136:0] = {h.vrf, h.ipv6, h.dst};
    return crc32_bits(poly, CRC_INIT, bits, 137);
  endfunction

  static function bit [31:0] flow_crc(bit [31:0] poly, bw_em_flow_t f);
    logic [511:0] bits;
    bits = '0;
    bits[304:0] = {f.vrf, f.ipv6, f.src, f.dst, f.sport, f.dport, f.proto};
    return crc32_bits(poly, CRC_INIT, bits, 305);
  endfunction

  // function 0 and 1 for the host choices, 2 and 3 for the flow choices
  static function bit [31:0] em_mix(int function_id, bit [31:0] crc);
    bit [31:0] x;
    bit [31:0] moved;
    x = crc;
    for (int r = 0; r < EM_MIX_ROUNDS; r++) begin
      x ^= EM_MIX_KEY[EM_MIX_ROUNDS*function_id+r];
      for (int k = 0; k < 8; k++) x[4*k+:4] = EM_MIX_SBOX[x[4*k+:4]];
      moved = '0;
      moved[31] = x[31];
      for (int i = 0; i < 31; i++) moved[(8*i)%31] = x[i];
      x = moved;
    end
    return x;
  endfunction

  static function bit [EM_HASH_W-1:0] host_hash(int choice, bw_em_host_t h);
    bit [31:0] crc;
    crc = host_crc(choice == 0 ? CRC_POLY_H0 : CRC_POLY_H1, h);
    return EM_HASH_W'(em_mix(choice, crc));
  endfunction

  static function bit [EM_HASH_W-1:0] flow_hash(int choice, bw_em_flow_t f);
    bit [31:0] crc;
    crc = flow_crc(choice == 0 ? CRC_POLY_H0 : CRC_POLY_H1, f);
    return EM_HASH_W'(em_mix(2 + choice, crc));
  endfunction

  // CRCs and mixes of the vector file against these functions
  static function int em_vector_errors(string path);
    int          fd;
    int          count;
    int          errors;
    string       line;
    string       kind;
    int          vrf;
    int          ipv6;
    bit [127:0]  src;
    bit [127:0]  dst;
    int          sport;
    int          dport;
    int          proto;
    bit [31:0]   want[4];
    bit [31:0]   got[4];
    int          function_id;
    bw_em_host_t h;
    bw_em_flow_t f;
    bit          bad;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: EM hash vectors: %s not found", path);
      return 1;
    end
    count = 0;
    errors = 0;
    while (!$feof(fd)) begin
      if ($fgets(line, fd) == 0) break;
      if (line.len() < 4 || line[0] == "#") continue;
      if (line[line.len()-1] == "\n") line = line.substr(0, line.len() - 2);
      if ($sscanf(line, "%s", kind) != 1) continue;
      case (kind)
        "host": begin
          if ($sscanf(line, "%s %h %h %h %h %h %h %h", kind, vrf, ipv6, dst, want[0], want[1],
                      want[2], want[3]) != 8) begin
            errors++;
            $display("ERROR: EM hash vectors: unreadable line %s", line);
            continue;
          end
          h = '0;
          h.vrf = VRF_W'(vrf);
          h.ipv6 = ipv6[0];
          h.dst = dst;
          got[0] = host_crc(CRC_POLY_H0, h);
          got[1] = host_crc(CRC_POLY_H1, h);
          got[2] = em_mix(0, got[0]);
          got[3] = em_mix(1, got[1]);
          bad = got != want || host_hash(0, h) != want[2][EM_HASH_W-1:0] ||
                host_hash(1, h) != want[3][EM_HASH_W-1:0];
        end
        "flow": begin
          if ($sscanf(line, "%s %h %h %h %h %h %h %h %h %h %h %h", kind, vrf, ipv6, src, dst,
                      sport, dport, proto, want[0], want[1], want[2], want[3]) != 12) begin
            errors++;
            $display("ERROR: EM hash vectors: unreadable line %s", line);
            continue;
          end
          f = '0;
          f.vrf = VRF_W'(vrf);
          f.ipv6 = ipv6[0];
          f.src = src;
          f.dst = dst;
          f.sport = 16'(sport);
          f.dport = 16'(dport);
          f.proto = 8'(proto);
          got[0] = flow_crc(CRC_POLY_H0, f);
          got[1] = flow_crc(CRC_POLY_H1, f);
          got[2] = em_mix(2, got[0]);
          got[3] = em_mix(3, got[1]);
          bad = got != want || flow_hash(0, f) != want[2][EM_HASH_W-1:0] ||
                flow_hash(1, f) != want[3][EM_HASH_W-1:0];
        end
        "mix": begin
          if ($sscanf(line, "%s %h %h %h", kind, function_id, want[0], want[2]) != 4) begin
            errors++;
            $display("ERROR: EM hash vectors: unreadable line %s", line);
            continue;
          end
          got = '{want[0], 32'h0, em_mix(function_id, want[0]), 32'h0};
          bad = got[2] != want[2];
        end
        default: begin
          errors++;
          $display("ERROR: EM hash vectors: unknown line %s", line);
          continue;
        end
      endcase
      count++;
      if (bad) begin
        errors++;
        $display("ERROR: EM hash vectors: %s\n  computed CRC %h %h, mixed %h %h", line, got[0],
                 got[1], got[2], got[3]);
      end
    end
    $fclose(fd);
    if (count == 0) begin
      errors++;
      $display("ERROR: EM hash vectors: no vectors in %s", path);
    end
    $display("EM hash vectors: %0d checked, %0d disagree", count, errors);
    return errors;
  endfunction

  // place every entry of the next version with its live bit set, keeping
  // entries that the current version still uses untouched
  function void build_em(bit is_flow, bw_tables next, bit nv);
    int               banks[3];
    int               buckets;
    bit [WORD_W-1:0]  want[longint];
    longint           slot_key;
    bit [WORD_W-1:0]  word;
    bw_em_host_t      h;
    bw_em_flow_t      f;
    bit               placed[int];
    int               count;
    int               b0;
    int               b1;
    int               cand_bank[$];
    int               cand_addr[$];
    bit               done;

    banks[0] = is_flow ? BK_EM_F0 : BK_EM_H0;
    banks[1] = is_flow ? BK_EM_F1 : BK_EM_H1;
    banks[2] = is_flow ? BK_EM_FSTASH : BK_EM_HSTASH;
    buckets = is_flow ? (1 << BW_CFG_BUILD.em_flow_aw) : (1 << BW_CFG_BUILD.em_host_aw);
    count = is_flow ? next.flows.size() : next.hosts.size();

    // existing entries keep or drop their next-version bit
    for (int k = 0; k < 3; k++) begin
      for (int a = 0; a < bank_rows(banks[k]); a++) begin
        word = stored(banks[k], a);
        slot_key = key(banks[k], a);
        if (word == 0) continue;
        if (is_flow) begin
          f = bw_em_flow_t'(word[$bits(bw_em_flow_t)-1:0]);
          f.live[nv] = 1'b0;
          for (int i = 0; i < count; i++) begin
            if (!placed.exists(i) && next.flows[i][$bits(bw_em_flow_t)-3:0] == f[$bits(bw_em_flow_t)-3:0]) begin
              f.live[nv] = 1'b1;
              placed[i] = 1'b1;
              break;
            end
          end
          want[slot_key] = f.live == 0 ? '0 : WORD_W'(f);
        end else begin
          h = bw_em_host_t'(word[$bits(bw_em_host_t)-1:0]);
          h.live[nv] = 1'b0;
          for (int i = 0; i < count; i++) begin
            if (!placed.exists(i) && next.hosts[i][$bits(bw_em_host_t)-3:0] == h[$bits(bw_em_host_t)-3:0]) begin
              h.live[nv] = 1'b1;
              placed[i] = 1'b1;
              break;
            end
          end
          want[slot_key] = h.live == 0 ? '0 : WORD_W'(h);
        end
      end
    end

    // new entries into free ways, then the stash
    for (int i = 0; i < count; i++) begin
      if (placed.exists(i)) continue;
      if (is_flow) begin
        b0 = int'(flow_hash(0, next.flows[i])) & (buckets - 1);
        b1 = int'(flow_hash(1, next.flows[i])) & (buckets - 1);
      end else begin
        b0 = int'(host_hash(0, next.hosts[i])) & (buckets - 1);
        b1 = int'(host_hash(1, next.hosts[i])) & (buckets - 1);
      end
      cand_bank.delete();
      cand_addr.delete();
      for (int w = 0; w < EM_WAYS; w++) begin
        cand_bank.push_back(banks[0]);
        cand_addr.push_back(b0 * 4 + w);
        cand_bank.push_back(banks[1]);
        cand_addr.push_back(b1 * 4 + w);
      end
      for (int s = 0; s < bank_rows(banks[2]); s++) begin
        cand_bank.push_back(banks[2]);
        cand_addr.push_back(s);
      end
      done = 1'b0;
      foreach (cand_bank[c]) begin
        slot_key = key(cand_bank[c], cand_addr[c]);
        word = want.exists(slot_key) ? want[slot_key] : stored(cand_bank[c], cand_addr[c]);
        if (word != 0) continue;
        if (is_flow) begin
          f = next.flows[i];
          f.live = '0;
          f.live[nv] = 1'b1;
          want[slot_key] = WORD_W'(f);
        end else begin
          h = next.hosts[i];
          h.live = '0;
          h.live[nv] = 1'b1;
          want[slot_key] = WORD_W'(h);
        end
        done = 1'b1;
        break;
      end
      if (!done) begin
        build_fail++;
        $error("builder: no room for %s entry %0d", is_flow ? "flow" : "host", i);
      end
    end

    foreach (want[k]) write(int'(k >> 32), int'(k & 32'hFFFF_FFFF), want[k]);
  endfunction

  // ===========================================================================
  // Whole version
  // ===========================================================================

  static function string prefix_sig(bw_prefix_t list[$]);
    string text;
    text = "";
    foreach (list[i]) text = {text, $sformatf("%h/%0d>%h;", list[i].value, list[i].len, list[i].route)};
    return text;
  endfunction

  // write the next version and commit it; returns the epoch it becomes
  function int build(bw_tables next);
    bit            nv;
    int            next_epoch;
    bw_prefix_t    group_list[string][$];
    string         name;
    string         sig;
    bw_trie_image  trie;
    bw_acl_image   graph;
    bw_acl_ptr_t   roots[16];
    bit [WORD_W-1:0] l0_want[longint];
    bw_member_word_t word;
    int            addr;

    writes = 0;
    build_fail = 0;
    next_epoch = epoch + 1;
    nv = next_epoch[0];

    // tries, one per VRF and family
    foreach (next.prefixes[i]) begin
      name = $sformatf("%0d/%0d", next.prefixes[i].vrf, next.prefixes[i].ipv6);
      group_list[name].push_back(next.prefixes[i]);
    end
    foreach (group_list[n]) begin
      sig = {"lpm ", n, " ", prefix_sig(group_list[n])};
      if (tries.exists(sig)) begin
        trie = tries[sig];
      end else begin
        trie = build_trie(group_list[n][0].vrf, group_list[n][0].ipv6, group_list[n], sig);
        tries[sig] = trie;
      end
      trie.last_epoch = next_epoch;
      users[next_epoch].push_back(trie);
      // both words of every level-0 row that holds either
      for (int b = 0; b < 256; b++) begin
        if (trie.l0_walk[b] == 0 && trie.l0_pfx[b] == 0) continue;
        addr = l0_addr(nv, trie.ipv6, trie.vrf, 8'(b));
        l0_want[key(BK_LPM_L0, addr)] = WORD_W'(trie.l0_walk[b]);
        l0_want[key(BK_LPM_L0P, addr)] = WORD_W'(trie.l0_pfx[b]);
      end
    end

    // ACL graphs. The descriptor indexes of the graphs kept from the current
    // version are taken first, so that a new graph takes only indexes that no
    // other graph of the next version uses.
    foreach (desc_taken[level]) desc_taken[level].delete();
    for (int t = 0; t < 16; t++) begin
      if (next.acl[t].size() == 0) continue;
      sig = $sformatf("acl %0d %p", t, next.acl[t]);
      if (!graphs.exists(sig)) continue;
      foreach (graphs[sig].desc_level[i])
        desc_taken[graphs[sig].desc_level[i]][graphs[sig].desc_index[i]] = 1'b1;
    end
    for (int t = 0; t < 16; t++) begin
      roots[t] = '0;
      if (next.acl[t].size() == 0) continue;
      sig = $sformatf("acl %0d %p", t, next.acl[t]);
      if (graphs.exists(sig)) begin
        graph = graphs[sig];
      end else begin
        graph = build_acl(t, next.acl[t], sig);
        graphs[sig] = graph;
      end
      graph.last_epoch = next_epoch;
      users[next_epoch].push_back(graph);
      roots[t] = graph.root;
      foreach (graph.desc_level[i])
        write(int'(bk_acl_desc(graph.desc_level[i])),
              (int'(nv) << BW_CFG_BUILD.acl_desc_aw) | graph.desc_index[i],
              WORD_W'(graph.desc_word[i]));
    end
    retire(epoch, next_epoch);

    // version-addressed words
    for (int g = 0; g < int'(BW_CFG_BUILD.ecmp_groups); g++) begin
      for (int s = 0; s < bw_tables::member_stages(); s++) begin
        for (int k = 0; k < ECMP_PER_STAGE; k++) begin
          word[k] = bw_tables::member_present(s * ECMP_PER_STAGE + k) ?
                    next.member(g, s * ECMP_PER_STAGE + k) : bw_member_t'('0);
        end
        write(int'(bk_ecmp(s)), int'({nv, 10'(g)}), WORD_W'(word));
      end
    end
    for (int v = 0; v < 256; v++) write(BK_VRF, int'({nv, 8'(v)}), WORD_W'(next.vrf_word[v]));
    foreach (shadow[k]) begin
      if ((int'(k >> 32) == BK_LPM_L0 || int'(k >> 32) == BK_LPM_L0P) && ((k >> 17) & 1) == longint'(nv) &&
          !l0_want.exists(k))
        l0_want[k] = '0;
    end
    foreach (l0_want[k]) write(int'(k >> 32), int'(k & 32'hFFFF_FFFF), l0_want[k]);
    for (int t = 0; t < int'(BW_CFG_BUILD.acl_tables); t++)
      write(BK_ACL_ROOT, int'({nv, 4'(t)}), WORD_W'(roots[t]));
    for (int p = 0; p < int'(BW_CFG_BUILD.ports); p++)
      write(BK_PROFILE, int'({nv, 6'(p)}), WORD_W'(next.profile[p]));

    build_em(1'b0, next, nv);
    build_em(1'b1, next, nv);

    simple(OP_COMMIT);
    epoch = next_epoch;
    current = next;
    return next_epoch;
  endfunction

  // a rewrite of an old-version row and a read behind it, which returns once
  // the commit ahead of them has executed
  function void drain_probe();
    probe_addr = int'({~epoch[0], 6'd63});
    write(BK_PROFILE, probe_addr, stored(BK_PROFILE, probe_addr), 1);
    writes--;
    total_writes--;
    read(BK_PROFILE, probe_addr);
  endfunction

  // ===========================================================================
  // Words on a route lookup, for the ECC model
  // ===========================================================================

  // Words of a route lookup on the stored images, in walk order: the walk
  // and prefix words of level 0 and of every node on the path (only the
  // prefix word at the last stage of the family), then the result word of
  // the longest match. Which of them a header reads when some
  // are uncorrectable is left to lpm_reads.
  function void lpm_path(bit version, bw_route_key_t k, ref int banks[$], ref int rows[$]);
    bw_lpm_l0_walk_t l0_walk;
    bw_lpm_l0_pfx_t  l0_pfx;
    bw_lpm_walk_t    node;
    bw_lpm_pfx_t     held;
    int              addr;
    int              best;
    int              stride;
    int              stages;
    int              bit_index;
    bit              found;

    if (!k.valid) return;
    addr = l0_addr(version, k.ipv6, k.vrf, k.dst[127:120]);
    banks.push_back(BK_LPM_L0);
    rows.push_back(addr);
    banks.push_back(BK_LPM_L0P);
    rows.push_back(addr);
    l0_walk = bw_lpm_l0_walk_t'(stored(BK_LPM_L0, addr));
    l0_pfx = bw_lpm_l0_pfx_t'(stored(BK_LPM_L0P, addr));
    best = l0_pfx.best_v ? int'(l0_pfx.best_res) : -1;
    addr = int'(l0_walk.child);
    stages = trie_last_stage(k.ipv6);
    for (int s = 1; s <= stages && l0_walk.child_v; s++) begin
      node = '0;
      if (trie_has_walk(s, k.ipv6)) begin
        banks.push_back(trie_walk_bank(s, k.ipv6));
        rows.push_back(addr);
        node = bw_lpm_walk_t'(stored(trie_walk_bank(s, k.ipv6), addr));
      end
      banks.push_back(trie_pfx_bank(s, k.ipv6));
      rows.push_back(addr);
      held = bw_lpm_pfx_t'(stored(trie_pfx_bank(s, k.ipv6), addr));
      stride = int'(k.dst[127-8*s-:8]);
      found = 1'b0;
      for (int l = 7; l >= 0 && !found; l--) begin
        bit_index = (1 << l) - 1 + (stride >> (8 - l));
        if (held.int_bmp[bit_index]) begin
          found = 1'b1;
          best = int'(held.res_base);
          for (int b = 0; b < bit_index; b++) if (held.int_bmp[b]) best++;
        end
      end
      if (!node.ext_bmp[stride]) break;
      addr = int'(node.child_base);
      for (int v = 0; v < stride; v++) if (node.ext_bmp[v]) addr++;
    end
    if (best >= 0) begin
      banks.push_back(BK_LPM_RES);
      rows.push_back(best);
    end
  endfunction

  // The number of words of an lpm_path list that a header reads, given which
  // of them are uncorrectable: both words of every level up to the first
  // uncorrectable walk word, whose prefix word is read beside it, and the
  // result word only when no word read before it is uncorrectable.
  static function int lpm_reads(int banks[$], bit dbe[$]);
    bit any;
    any = 1'b0;
    foreach (banks[i]) begin
      if (banks[i] == BK_LPM_RES) return any ? i : i + 1;
      if (dbe[i]) any = 1'b1;
      if (dbe[i] && !is_lpm_pfx_bank(banks[i])) return i + 2;
    end
    return banks.size();
  endfunction
endclass
