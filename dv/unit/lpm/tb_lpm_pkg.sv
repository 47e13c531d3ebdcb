// =============================================================================
// tb_lpm_pkg.sv : LPM route tables, linear search and trie builder
// =============================================================================

package tb_lpm_pkg;

  import bw_pkg::*;

  localparam int STRIDE = 8;
  localparam int V4_LAST = 31;
  localparam int V6_LAST = 127;
  localparam int V4_STAGES = 3;
  localparam int CHUNK = 32;
  localparam int CHUNKS = 8;

  typedef struct {
    bit [VRF_W-1:0] vrf;
    bit             ipv6;
    int             len;
    bit [127:0]     value;
    bw_route_t      route;
  } prefix_t;

  typedef struct {
    int              bank;
    int              addr;
    bit [WORD_W-1:0] data;
  } word_t;

  function automatic bit [127:0] top_mask(input int len);
    bit [127:0] mask;
    mask = '0;
    for (int i = 0; i < len; i++) begin
      mask[127-i] = 1'b1;
    end
    return mask;
  endfunction

  // trie level that holds a prefix of this length
  function automatic int level_of_len(input int len);
    return (len <= STRIDE) ? 0 : len / STRIDE;
  endfunction

  function automatic string prefix_name(input int version, input prefix_t p);
    return $sformatf("%0d/%0d/%0d/%0d/%032h", version, p.vrf, p.ipv6, p.len, p.value);
  endfunction

  function automatic string node_name(input int version, input bit [VRF_W-1:0] vrf, input bit ipv6,
                                      input int stage, input bit [127:0] path);
    return $sformatf("%0d/%0d/%0d/%0d/%032h", version, vrf, ipv6, stage, path);
  endfunction

  function automatic int l0_row(input int vrf_bits, input int version, input bit ipv6,
                                input bit [VRF_W-1:0] vrf, input bit [7:0] top);
    int row;
    row = version;
    row = (row << 1) | int'(ipv6);
    row = (row << vrf_bits) | (int'(vrf) & ((1 << vrf_bits) - 1));
    row = (row << STRIDE) | int'(top);
    return row;
  endfunction

  // last stage of a family, which has a prefix array only
  function automatic int last_stage(input bit ipv6);
    return ipv6 ? LPM_STAGES : V4_STAGES;
  endfunction

  // Rows of one macro tile of the arrays of a node stage, the span that the
  // rank add of a walk reaches from child_base. The prefix array is taken,
  // because the last stage of a family has no walk array.
  function automatic int stage_tile_rows(input bw_cfg_t cfg, input int stage, input bit ipv6);
    int bank;
    bank = int'(bk_lpm_pfx(stage, ipv6));
    return lpm_tile_rows(bank_ram_rows(cfg, bank), bank_width(BANK_W'(bank)));
  endfunction

  // ===========================================================================
  // Route routes of one version, with the linear longest-prefix search
  // ===========================================================================

  class lpm_table;
    prefix_t         list          [$];
    bit      [127:0] masks         [$];
    int              where[string];

    // Indexes of the prefixes of one {VRF, family}, with their values and
    // lengths, so that the search reads no whole entry
    int              members[int]      [$];
    bit      [127:0] values        [$];
    int              lens          [$];

    // A second add of the same prefix replaces its route
    function void add(prefix_t p);
      string name;
      p.value = p.value & top_mask(p.len);
      name    = prefix_name(0, p);
      if (where.exists(name)) begin
        list[where[name]].route = p.route;
      end else begin
        where[name] = list.size();
        members[(int'(p.vrf)<<1)|int'(p.ipv6)].push_back(list.size());
        list.push_back(p);
        masks.push_back(top_mask(p.len));
        values.push_back(p.value);
        lens.push_back(p.len);
      end
    endfunction

    // The search can leave out lengths from limit up, as a walk does that
    // stops at an empty walk word, and the lengths of the levels in skip,
    // whose prefix words are empty.
    function int longest(input bit [VRF_W-1:0] vrf, input bit ipv6, input bit [127:0] dst,
                         input int limit = 129, input bit [LPM_STAGES:0] skip = '0);
      int best;
      int best_len;
      int group;
      int i;
      int index    [$];
      best     = -1;
      best_len = -1;
      group    = (int'(vrf) << 1) | int'(ipv6);
      if (!members.exists(group)) return best;
      index = members[group];
      foreach (index[k]) begin
        i = index[k];
        if (lens[i] > best_len && lens[i] < limit && !skip[level_of_len(lens[i])] &&
            ((dst ^ values[i]) & masks[i]) == '0) begin
          best     = i;
          best_len = lens[i];
        end
      end
      return best;
    endfunction
  endclass

  // ===========================================================================
  // Trie image builder
  // ===========================================================================

  class lpm_builder;
    int    vrf_bits;
    int    node_depth       [2][LPM_STAGES+1];
    int    tile_rows        [2][LPM_STAGES+1];
    int    node_used        [2][LPM_STAGES+1];
    int    res_depth;
    int    res_used;
    int    l0_used;
    int    rows_top[int];
    int    rows_written[int];
    bit    keep_image;
    bit    overflow;
    word_t image            [           $];
    int    node_row[string];
    int    res_row[string];

    // Rows chosen by the test, by node name: the row of a stage-1 node, the
    // first row of the child block and of the result block of a node
    int    row_at[string];
    int    kids_at[string];
    int    res_at[string];
    bit    taken[int][int];

    function new(input bw_cfg_t cfg, input bit keep);
      vrf_bits   = int'(cfg.vrf_bits);
      keep_image = keep;
      overflow   = 1'b0;
      // IPv6 nodes of every stage have the deep geometry
      for (int f = 0; f < 2; f++) begin
        for (int s = 0; s <= LPM_STAGES; s++) begin
          node_depth[f][s] = 0;
          tile_rows[f][s]  = 0;
          node_used[f][s]  = 0;
          if (s == 0 || s > last_stage(1'(f))) continue;
          node_depth[f][s] = bank_ram_rows(cfg, int'(bk_lpm_pfx(s, 1'(f))));
          tile_rows[f][s]  = stage_tile_rows(cfg, s, 1'(f));
        end
      end
      res_depth = 1 << cfg.lpm_res_aw;
      res_used  = 0;
      l0_used   = 0;
    endfunction

    // Rows are tracked only for images that are kept, so that the sizing
    // builds stay fast
    function bit rows_free(input int bank, input int first, input int count);
      if (!keep_image || !taken.exists(bank)) return 1'b1;
      for (int r = first; r < first + count; r++) begin
        if (taken[bank].exists(r)) return 1'b0;
      end
      return 1'b1;
    endfunction

    function void claim(input int bank, input int first, input int count, input int depth);
      if (first < 0 || first + count > depth) overflow = 1'b1;
      if (!keep_image) return;
      for (int r = first; r < first + count; r++) begin
        if (taken.exists(bank) && taken[bank].exists(r))
          $fatal(1, "builder: bank %0d row %0d is used twice", bank, r);
        taken[bank][r] = 1'b1;
      end
    endfunction

    function bit in_tile(input int stage, input bit ipv6, input int first, input int count);
      return first % tile_rows[ipv6][stage] + count <= tile_rows[ipv6][stage];
    endfunction

    // Blocks are allocated upwards in the stage's arrays of the family, each
    // inside one tile, and step over rows the test has placed. Rows are
    // claimed in the prefix array, which every stage has.
    function int alloc_node(input int stage, input bit ipv6, input int count);
      int first;
      int bank;
      bank  = int'(bk_lpm_pfx(stage, ipv6));
      first = node_used[ipv6][stage];
      while (!in_tile(stage, ipv6, first, count) || !rows_free(bank, first, count)) begin
        if (!in_tile(stage, ipv6, first, count))
          first += tile_rows[ipv6][stage] - first % tile_rows[ipv6][stage];
        else first++;
      end
      node_used[ipv6][stage] = first + count;
      if (node_used[ipv6][stage] > node_depth[ipv6][stage]) overflow = 1'b1;
      claim(bank, first, count, node_depth[ipv6][stage]);
      return first;
    endfunction

    function int alloc_res(input int count);
      int first;
      first = res_used;
      while (!rows_free(int'(BK_LPM_RES), first, count)) first++;
      res_used = first + count;
      if (res_used > res_depth) overflow = 1'b1;
      claim(int'(BK_LPM_RES), first, count, res_depth);
      return first;
    endfunction

    // A stage-1 node by its own name, a child block by the parent's name
    function int place_node(input int stage, input bit ipv6, input int count, input string name);
      int first;
      if (stage == 1 ? !row_at.exists(name) : !kids_at.exists(name))
        return alloc_node(stage, ipv6, count);
      first = (stage == 1) ? row_at[name] : kids_at[name];
      if (!in_tile(stage, ipv6, first, count))
        $fatal(1, "builder: block of %0d rows at stage %0d row %0d crosses a tile", count, stage,
               first);
      claim(int'(bk_lpm_pfx(stage, ipv6)), first, count, node_depth[ipv6][stage]);
      return first;
    endfunction

    function int place_res(input int count, input string name);
      if (!res_at.exists(name)) return alloc_res(count);
      claim(int'(BK_LPM_RES), res_at[name], count, res_depth);
      return res_at[name];
    endfunction

    // Rows are counted in both arrays of a level for the sizing report, also
    // when the image is not kept
    function void emit(input int bank, input int addr, input bit [WORD_W-1:0] data);
      word_t w;
      if (!rows_top.exists(bank) || addr + 1 > rows_top[bank]) rows_top[bank] = addr + 1;
      rows_written[bank] = rows_written.exists(bank) ? rows_written[bank] + 1 : 1;
      if (!keep_image) return;
      w.bank = bank;
      w.addr = addr;
      w.data = data;
      image.push_back(w);
    endfunction

    function void emit_result(input int version, input prefix_t p, input int row);
      emit(int'(BK_LPM_RES), row, WORD_W'(p.route));
      if (keep_image) res_row[prefix_name(version, p)] = row;
    endfunction

    // Every (VRF, family) of the routes gets its own 256 level-0 rows
    function void build(input int version, input lpm_table routes);
      int groups[int][$];
      foreach (routes.list[i]) begin
        groups[(int'(routes.list[i].vrf)<<1)|int'(routes.list[i].ipv6)].push_back(i);
      end
      foreach (groups[g]) begin
        build_root(version, routes, VRF_W'(g >> 1), g[0], groups[g]);
      end
    endfunction

    function void build_root(input int version, input lpm_table routes, input bit [VRF_W-1:0] vrf,
                             input bit ipv6, input int members[$]);
      int              short_list [$];
      int              by_top     [int][$];
      int              short_base;
      int              row;
      prefix_t         p;
      bw_lpm_l0_walk_t walk;
      bw_lpm_l0_pfx_t  best_word;

      foreach (members[i]) begin
        p = routes.list[members[i]];
        if (p.len <= STRIDE) short_list.push_back(members[i]);
        else by_top[int'(p.value[127-:STRIDE])].push_back(members[i]);
      end

      short_base = alloc_res(short_list.size());
      foreach (short_list[k]) begin
        emit_result(version, routes.list[short_list[k]], short_base + k);
      end

      for (int top = 0; top < (1 << STRIDE); top++) begin
        int best;
        int best_len;
        best     = -1;
        best_len = -1;
        foreach (short_list[k]) begin
          p = routes.list[short_list[k]];
          if (p.len > best_len && ((top ^ int'(p.value[127-:STRIDE])) >> (STRIDE - p.len)) == 0) begin
            best     = k;
            best_len = p.len;
          end
        end
        walk      = '0;
        best_word = '0;
        if (best >= 0) begin
          best_word.best_v   = 1'b1;
          best_word.best_res = PTR_W'(short_base + best);
        end
        if (by_top.exists(top)) begin
          bit [127:0] path;
          path         = '0;
          path[127-:8] = 8'(top);
          row          = place_node(1, ipv6, 1, node_name(version, vrf, ipv6, 1, path));
          walk.child_v = 1'b1;
          walk.child   = PTR_W'(row);
          build_node(version, routes, vrf, ipv6, 1, row, path, by_top[top]);
        end

        // both words of a row that holds either
        if (best_word.best_v || walk.child_v) begin
          l0_used++;
          row = l0_row(vrf_bits, version, ipv6, vrf, 8'(top));
          emit(int'(BK_LPM_L0), row, WORD_W'(walk));
          emit(int'(BK_LPM_L0P), row, WORD_W'(best_word));
        end
      end
    endfunction

    function void build_node(input int version, input lpm_table routes, input bit [VRF_W-1:0] vrf,
                             input bit ipv6, input int stage, input int row, input bit [127:0] path,
                             input int members[$]);
      bw_lpm_walk_t         walk;
      bw_lpm_pfx_t          held;
      int                   owner    [255];
      int                   kids     [int] [$];
      int                   count;
      int                   base;
      int                   rank;
      prefix_t              p;
      bit           [  7:0] value;
      bit           [255:0] int_bits;
      string                name;

      walk = '0;
      held = '0;
      name = node_name(version, vrf, ipv6, stage, path);
      foreach (owner[b]) owner[b] = -1;

      foreach (members[i]) begin
        p     = routes.list[members[i]];
        value = p.value[127-STRIDE*stage-:STRIDE];
        if (p.len < STRIDE * (stage + 1)) begin
          int rel;
          int index;
          rel   = p.len - STRIDE * stage;
          index = (1 << rel) - 1 + (int'(value) >> (STRIDE - rel));
          if (rel < 0 || owner[index] >= 0)
            $fatal(1, "builder: bad prefix %s", prefix_name(version, p));
          held.int_bmp[index] = 1'b1;
          owner[index]        = members[i];
        end else begin
          kids[int'(value)].push_back(members[i]);
        end
      end

      // Results in bit order
      count = 0;
      foreach (owner[b]) if (owner[b] >= 0) count++;
      base          = place_res(count, name);
      held.res_base = PTR_W'(base);
      rank          = 0;
      foreach (owner[b]) begin
        if (owner[b] >= 0) begin
          emit_result(version, routes.list[owner[b]], base + rank);
          rank++;
        end
      end

      // Children, contiguous in the next stage
      if (kids.num() > 0) begin
        if (stage >= last_stage(ipv6)) $fatal(1, "builder: child below the last stage");
        base            = place_node(stage + 1, ipv6, kids.num(), name);
        walk.child_base = PTR_W'(base);
        rank            = 0;
        for (int v = 0; v < (1 << STRIDE); v++) begin
          if (kids.exists(v)) begin
            bit [127:0] child_path;
            child_path                           = path;
            child_path[127-STRIDE*stage-:STRIDE] = 8'(v);
            walk.ext_bmp[v]                      = 1'b1;
            build_node(version, routes, vrf, ipv6, stage + 1, base + rank, child_path, kids[v]);
            rank++;
          end
        end
      end

      // Chunk counts
      int_bits = {1'b0, held.int_bmp};
      for (int c = 1; c < CHUNKS; c++) begin
        held.int_cnt[c] = held.int_cnt[c-1] + 8'($countones(int_bits[(c-1)*CHUNK+:CHUNK]));
        walk.ext_cnt[c] = walk.ext_cnt[c-1] + 8'($countones(walk.ext_bmp[(c-1)*CHUNK+:CHUNK]));
      end

      // walk word and prefix word at one row of the stage, the prefix word
      // alone in the last stage of the family
      if (stage < last_stage(ipv6)) emit(int'(bk_lpm_node(stage, ipv6)), row, WORD_W'(walk));
      emit(int'(bk_lpm_pfx(stage, ipv6)), row, WORD_W'(held));
      if (keep_image) node_row[name] = row;
    endfunction

    function int rows_of(input int bank, input bit top);
      if (top) return rows_top.exists(bank) ? rows_top[bank] : 0;
      return rows_written.exists(bank) ? rows_written[bank] : 0;
    endfunction

    // Rows of the walk and the prefix array of every level of both
    // families, from the words written to each. A level uses the same rows
    // in both arrays, so a difference is returned as a failure. The last
    // stage of a family has no walk array.
    function bit report(input string title);
      int walk_rows;
      int pfx_rows;
      int depth;
      bit same;
      same = 1'b1;
      $display("%s", title);
      $display("  %-8s %6s %6s %6s %10s %10s %10s %7s", "level", "family", "walk", "prefix",
               "walk rows", "pfx rows", "rows", "fill");
      for (int f = 0; f < 2; f++) begin
        for (int s = (f == 0) ? 0 : 1; s <= last_stage(1'(f)); s++) begin
          bit walk_present;
          walk_present = s < last_stage(1'(f));
          walk_rows    = walk_present ? rows_of(lpm_walk_bank(s, 1'(f)), s > 0) : 0;
          pfx_rows     = rows_of(lpm_pfx_bank(s, 1'(f)), s > 0);
          depth        = (s == 0) ? 1 << (vrf_bits + 10) : node_depth[f][s];
          if (walk_present && walk_rows != pfx_rows) same = 1'b0;
          $display("  %-8s %6s %6s %6d %10s %10d %10d %6.1f%%",
                   (s == 0) ? "L0" : $sformatf("N%0d", s), (s == 0) ? "both" : f ? "IPv6" : "IPv4",
                   walk_present ? $sformatf("%0d", lpm_walk_bank(s, 1'(f))) : "none",
                   lpm_pfx_bank(s, 1'(f)), walk_present ? $sformatf("%0d", walk_rows) : "-",
                   pfx_rows, depth, 100.0 * real'(pfx_rows) / real'(depth));
        end
      end
      $display("  %-8s %6s %6d %6s %10d %10s %10d %6.1f%%", "RES", "both", int'(BK_LPM_RES), "",
               res_used, "", res_depth, 100.0 * real'(res_used) / real'(res_depth));
      return same;
    endfunction
  endclass

  // ===========================================================================
  // Directed nodes for the decode edges, and the lookups that visit them
  // ===========================================================================

  typedef enum int {
    INT_LAYER,
    INT_CHAIN,
    INT_FULL,
    INT_DENSE,
    INT_SPARSE
  } int_kind_t;

  typedef enum int {
    EXT_NONE,
    EXT_ALL,
    EXT_EDGE,
    EXT_ALT_EVEN,
    EXT_ALT_ODD,
    EXT_RANDOM
  } ext_kind_t;

  typedef struct {
    bw_route_key_t key;
    int            stage;
    ext_kind_t     ext_kind;
  } probe_key_t;

  // A child block placed against a walk tile boundary: the parent's path
  // and stage, and the first and last child byte and row
  typedef struct {
    bit [VRF_W-1:0] vrf;
    bit             ipv6;
    int             stage;
    bit [127:0]     path;
    int             first_byte;
    int             last_byte;
    int             first_row;
    int             last_row;
    bit             at_start;
  } tile_block_t;

  class lpm_edge_plan;
    lpm_table               routes;
    lpm_builder             builder;
    probe_key_t             keys    [$];
    tile_block_t            blocks  [$];
    bit         [VRF_W-1:0] vrf;
    int                     next_id;

    function new(input lpm_builder target, input bit [VRF_W-1:0] first_vrf);
      routes  = new();
      builder = target;
      vrf     = first_vrf;
      next_id = 1;
    endfunction

    // Every route is valid and has its own next hop, so a wrong result row
    // can never return the expected route
    function void add(input bit ipv6, input int len, input bit [127:0] value);
      prefix_t p;
      p.vrf            = vrf;
      p.ipv6           = ipv6;
      p.len            = len;
      p.value          = value;
      p.route.valid    = 1'b1;
      p.route.is_group = 1'($urandom());
      p.route.id       = NH_W'(next_id);
      next_id++;
      routes.add(p);
    endfunction

    function bit [254:0] int_positions(input int_kind_t kind, input int len);
      bit [254:0] bits;
      int         pick;
      bits = '0;
      case (kind)
        INT_LAYER: begin
          for (int p = 0; p < (1 << len); p++) bits[(1<<len)-1+p] = 1'b1;
        end
        INT_CHAIN: begin
          pick = $urandom_range(255);
          for (int l = 0; l < STRIDE; l++) bits[(1<<l)-1+(pick>>(STRIDE-l))] = 1'b1;
        end
        INT_FULL: bits = '1;
        INT_DENSE: begin
          foreach (bits[i]) bits[i] = 1'($urandom());
        end
        default: begin
          repeat (6) bits[$urandom_range(254)] = 1'b1;
        end
      endcase
      return bits;
    endfunction

    // Edge bits are the first and last of a 32-bit chunk
    function bit [255:0] ext_positions(input ext_kind_t kind);
      bit [255:0] bits;
      int         chunk;
      bit         edge_bit;
      for (int v = 0; v < 256; v++) begin
        chunk    = v / CHUNK;
        edge_bit = (v % CHUNK == 0) || (v % CHUNK == CHUNK - 1);
        case (kind)
          EXT_ALL:      bits[v] = 1'b1;
          EXT_EDGE:     bits[v] = edge_bit;
          EXT_ALT_EVEN: bits[v] = (chunk % 2 == 0) || edge_bit;
          EXT_ALT_ODD:  bits[v] = (chunk % 2 == 1) || edge_bit;
          EXT_RANDOM:   bits[v] = 1'($urandom());
          default:      bits[v] = 1'b0;
        endcase
      end
      return bits;
    endfunction

    function void lookups(input bit ipv6, input int stage, input bit [127:0] path,
                          input ext_kind_t ext_kind);
      probe_key_t probe;
      probe.stage     = stage;
      probe.ext_kind  = ext_kind;
      probe.key.valid = 1'b1;
      probe.key.vrf   = vrf;
      probe.key.ipv6  = ipv6;
      for (int v = 0; v < 256; v++) begin
        probe.key.dst = path |
            ({$urandom(), $urandom(), $urandom(), $urandom()} & ~top_mask(STRIDE * (stage + 1)));
        probe.key.dst[127-STRIDE*stage-:STRIDE] = 8'(v);
        if (!ipv6) probe.key.dst[95:0] = '0;
        keys.push_back(probe);
      end
    endfunction

    // A node of the given kinds at stage, with its children one stage down
    function void node(input bit ipv6, input int stage, input bit [127:0] path,
                       input int_kind_t int_kind, input int len, input ext_kind_t ext_kind);
      bit [254:0] held;
      bit [255:0] kids;
      bit [127:0] value;
      int         l;

      held = int_positions(int_kind, len);
      for (int i = 0; i < 255; i++) begin
        if (held[i]) begin
          l                               = $clog2(i + 2) - 1;
          value                           = path;
          value[127-STRIDE*stage-:STRIDE] = 8'((i + 1 - (1 << l)) << (STRIDE - l));
          add(ipv6, STRIDE * stage + l, value);
        end
      end

      // A child holds the prefix of its whole path, or one prefix of random
      // length that only some lookups match
      kids = ext_positions(ext_kind);
      for (int v = 0; v < 256; v++) begin
        if (kids[v]) begin
          value                           = path;
          value[127-STRIDE*stage-:STRIDE] = 8'(v);
          l                               = 0;
          if (ext_kind == EXT_RANDOM) begin
            l                                   = $urandom_range(STRIDE - 1);
            value[127-STRIDE*(stage+1)-:STRIDE] = 8'($urandom());
          end
          add(ipv6, STRIDE * (stage + 1) + l, value);
        end
      end

      lookups(ipv6, stage, path, ext_kind);
      if (ext_kind == EXT_RANDOM) lookups(ipv6, stage, path, ext_kind);
    endfunction

    // One VRF per family and stage: a trunk with a prefix at every stage
    // above, and one probe node per kind below it at distinct bytes. The
    // eight layer nodes are built only with layers set. The full node's
    // results start res_gap rows below the top of the result array (zero
    // leaves them to the allocator).
    function void group(input bit ipv6, input int stage, input int res_gap, input bit layers);
      bit    [127:0] trunk;
      bit    [127:0] path;
      bit    [  7:0] bytes [256];
      int            n;
      int            last;
      string         name;

      last  = last_stage(ipv6);
      trunk = trunk_path(ipv6, stage);
      foreach (bytes[b]) bytes[b] = 8'(b);
      bytes.shuffle();

      n = 0;
      for (int k = 0; k < 17; k++) begin
        int_kind_t int_kind;
        ext_kind_t ext_kind;
        int        len;
        if (k >= 12 && stage == last) break;
        if (k < 8 && !layers) continue;
        int_kind = INT_LAYER;
        len      = k;
        ext_kind = EXT_NONE;
        case (k)
          8:       int_kind = INT_CHAIN;
          9:       int_kind = INT_FULL;
          10:      int_kind = INT_DENSE;
          11:      int_kind = INT_SPARSE;
          12: begin
            int_kind = INT_SPARSE;
            ext_kind = EXT_ALL;
          end
          13: begin
            len      = 5;
            ext_kind = EXT_EDGE;
          end
          14: begin
            int_kind = INT_SPARSE;
            ext_kind = EXT_ALT_EVEN;
          end
          15: begin
            len      = 4;
            ext_kind = EXT_ALT_ODD;
          end
          16: begin
            int_kind = INT_DENSE;
            ext_kind = EXT_RANDOM;
          end
          default: ;
        endcase
        path                               = trunk;
        path[127-STRIDE*(stage-1)-:STRIDE] = bytes[n++];
        name                               = node_name(0, vrf, ipv6, stage, path);

        // Blocks at the top of a bank and either side of its middle row. A
        // child block may not cross a walk tile, and the middle row starts
        // one in every bank that has more than one.
        if (int_kind == INT_FULL && res_gap > 0) builder.res_at[name] = builder.res_depth - res_gap;
        if (int_kind == INT_FULL && stage == 1)
          builder.row_at[name] = builder.node_depth[ipv6][1] - 1;
        if (ext_kind == EXT_ALL) builder.kids_at[name] = builder.node_depth[ipv6][stage+1] - 256;
        if (ext_kind == EXT_EDGE)
          builder.kids_at[name] = builder.node_depth[ipv6][stage+1] / 2 - 2 * CHUNKS;
        if (ext_kind == EXT_ALT_EVEN)
          builder.kids_at[name] = builder.node_depth[ipv6][stage+1] / 2;

        node(ipv6, stage, path, int_kind, len, ext_kind);
      end
      vrf++;
    endfunction

    // IPv4 probes at stages 2 and 3 and IPv6 probes at stages 1, 3, 14 and
    // 15, so that children land in N2, N3, N4 and N15
    function void make();
      group(1'b0, 2, 0, 1'b0);
      group(1'b0, 3, 1024 + 128, 1'b1);
      group(1'b1, 1, 0, 1'b0);
      group(1'b1, 3, 0, 1'b0);
      group(1'b1, 14, 512 + 100, 1'b0);
      group(1'b1, 15, 255, 1'b1);
    endfunction

    // Trunk down to a node of stage-1 and one prefix on it at every stage
    // above, as in group
    function bit [127:0] trunk_path(input bit ipv6, input int stage);
      bit [127:0] trunk;
      trunk = {$urandom(), $urandom(), $urandom(), $urandom()} & top_mask(STRIDE * (stage - 1));
      add(ipv6, $urandom_range(STRIDE), trunk);
      for (int s = 1; s < stage; s++) add(ipv6, STRIDE * s + $urandom_range(STRIDE - 1), trunk);
      return trunk;
    endfunction

    function void note_block(input bit ipv6, input int stage, input bit [127:0] path,
                             input ext_kind_t ext_kind, input int first_row, input bit at_start);
      tile_block_t block;
      bit [255:0]  kids;
      int          count;
      kids             = ext_positions(ext_kind);
      count            = $countones(kids);
      block.vrf        = vrf;
      block.ipv6       = ipv6;
      block.stage      = stage;
      block.path       = path;
      block.first_byte = -1;
      block.last_byte  = -1;
      for (int v = 0; v < 256; v++) begin
        if (kids[v] && block.first_byte < 0) block.first_byte = v;
        if (kids[v]) block.last_byte = v;
      end
      block.first_row  = first_row;
      block.last_row   = first_row + count - 1;
      block.at_start   = at_start;
      blocks.push_back(block);
      builder.kids_at[node_name(0, vrf, ipv6, stage, path)] = first_row;
    endfunction

    // Two nodes of a stage whose child blocks meet at the first row of walk
    // tile k of the next stage: one ends on the last row of tile k - 1 and
    // the other starts on the first row of tile k. With k equal to the tile
    // count, only the block ending on the last row of the bank is built.
    // Every stride value of both nodes is looked up twice.
    function void tile_group(input bit ipv6, input int stage, input int k);
      bit [127:0] trunk;
      bit [127:0] path;
      int         tile;
      int         edge_row;
      bit [7:0]   first;
      bit [7:0]   second;

      tile     = builder.tile_rows[ipv6][stage+1];
      edge_row = k * tile;
      trunk    = trunk_path(ipv6, stage);
      first    = 8'($urandom());
      second   = first + 8'($urandom_range(1, 255));

      path                               = trunk;
      path[127-STRIDE*(stage-1)-:STRIDE] = first;
      note_block(ipv6, stage, path, EXT_EDGE, edge_row - 2 * CHUNKS, 1'b0);
      node(ipv6, stage, path, INT_SPARSE, 0, EXT_EDGE);
      lookups(ipv6, stage, path, EXT_EDGE);

      if (edge_row < builder.node_depth[ipv6][stage+1]) begin
        path                               = trunk;
        path[127-STRIDE*(stage-1)-:STRIDE] = second;
        note_block(ipv6, stage, path, EXT_ALT_ODD, edge_row, 1'b1);
        node(ipv6, stage, path, INT_SPARSE, 0, EXT_ALT_ODD);
        lookups(ipv6, stage, path, EXT_ALT_ODD);
      end
      vrf++;
    endfunction

    // Every node stage with children, in both families, at the middle tile
    // boundary of the child stage's arrays. Arrays of a single tile are left
    // out.
    function void make_tiles();
      int tiles;
      for (int f = 0; f < 2; f++) begin
        for (int stage = 1; stage < last_stage(1'(f)); stage++) begin
          tiles = builder.node_depth[f][stage+1] / builder.tile_rows[f][stage+1];
          if (tiles < 2) continue;
          tile_group(1'(f), stage, tiles / 2);
        end
      end
    endfunction
  endclass

endpackage
