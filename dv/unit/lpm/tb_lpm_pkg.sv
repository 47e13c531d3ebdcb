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

  // ===========================================================================
  // Route routes of one version, with the linear longest-prefix search
  // ===========================================================================

  class lpm_table;
    prefix_t         list          [$];
    bit      [127:0] masks         [$];
    int              where[string];

    // A second add of the same prefix replaces its route
    function void add(prefix_t p);
      string name;
      p.value = p.value & top_mask(p.len);
      name    = prefix_name(0, p);
      if (where.exists(name)) begin
        list[where[name]].route = p.route;
      end else begin
        where[name] = list.size();
        list.push_back(p);
        masks.push_back(top_mask(p.len));
      end
    endfunction

    function int longest(input bit [VRF_W-1:0] vrf, input bit ipv6, input bit [127:0] dst);
      int best;
      int best_len;
      best     = -1;
      best_len = -1;
      for (int i = 0; i < list.size(); i++) begin
        if (list[i].vrf == vrf && list[i].ipv6 == ipv6 && list[i].len > best_len
            && ((dst ^ list[i].value) & masks[i]) == '0) begin
          best     = i;
          best_len = list[i].len;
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
    int    node_depth       [LPM_STAGES+1];
    int    node_used        [LPM_STAGES+1];
    int    res_depth;
    int    res_used;
    int    l0_used;
    bit    keep_image;
    bit    overflow;
    word_t image            [           $];
    int    node_row[string];
    int    res_row[string];

    function new(input bw_cfg_t cfg, input bit keep);
      vrf_bits   = int'(cfg.vrf_bits);
      keep_image = keep;
      overflow   = 1'b0;
      for (int s = 1; s <= LPM_STAGES; s++) begin
        case (s)
          1:       node_depth[s] = 1 << cfg.lpm_n1_aw;
          2:       node_depth[s] = 1 << cfg.lpm_n2_aw;
          3:       node_depth[s] = 1 << cfg.lpm_n3_aw;
          default: node_depth[s] = 1 << cfg.lpm_deep_aw;
        endcase
        node_used[s] = 0;
      end
      node_depth[0] = 0;
      node_used[0]  = 0;
      res_depth     = 1 << cfg.lpm_res_aw;
      res_used      = 0;
      l0_used       = 0;
    endfunction

    function int alloc_node(input int stage, input int count);
      int first;
      first = node_used[stage];
      node_used[stage] += count;
      if (node_used[stage] > node_depth[stage]) overflow = 1'b1;
      return first;
    endfunction

    function int alloc_res(input int count);
      int first;
      first = res_used;
      res_used += count;
      if (res_used > res_depth) overflow = 1'b1;
      return first;
    endfunction

    function void emit(input int bank, input int addr, input bit [WORD_W-1:0] data);
      word_t w;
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
      int         short_list [$];
      int         by_top     [int][$];
      int         short_base;
      prefix_t    p;
      bw_lpm_l0_t entry;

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
        entry = '0;
        if (best >= 0) begin
          entry.best_v   = 1'b1;
          entry.best_res = PTR_W'(short_base + best);
        end
        if (by_top.exists(top)) begin
          int         row;
          bit [127:0] path;
          row           = alloc_node(1, 1);
          path          = '0;
          path[127-:8]  = 8'(top);
          entry.child_v = 1'b1;
          entry.child   = PTR_W'(row);
          build_node(version, routes, vrf, ipv6, 1, row, path, by_top[top]);
        end
        if (entry.best_v || entry.child_v) begin
          l0_used++;
          emit(int'(BK_LPM_L0), l0_row(vrf_bits, version, ipv6, vrf, 8'(top)), WORD_W'(entry));
        end
      end
    endfunction

    function void build_node(input int version, input lpm_table routes, input bit [VRF_W-1:0] vrf,
                             input bit ipv6, input int stage, input int row, input bit [127:0] path,
                             input int members[$]);
      bw_lpm_node_t         node;
      int                   owner    [255];
      int                   kids     [int] [$];
      int                   count;
      int                   base;
      int                   rank;
      prefix_t              p;
      bit           [  7:0] value;
      bit           [255:0] int_bits;

      node = '0;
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
          node.int_bmp[index] = 1'b1;
          owner[index]        = members[i];
        end else begin
          kids[int'(value)].push_back(members[i]);
        end
      end

      // Results in bit order
      count = 0;
      foreach (owner[b]) if (owner[b] >= 0) count++;
      base          = alloc_res(count);
      node.res_base = PTR_W'(base);
      rank          = 0;
      foreach (owner[b]) begin
        if (owner[b] >= 0) begin
          emit_result(version, routes.list[owner[b]], base + rank);
          rank++;
        end
      end

      // Children, contiguous in the next stage
      if (kids.num() > 0) begin
        if (stage >= (ipv6 ? LPM_STAGES : V4_STAGES))
          $fatal(1, "builder: child below the last stage");
        base            = alloc_node(stage + 1, kids.num());
        node.child_base = PTR_W'(base);
        rank            = 0;
        for (int v = 0; v < (1 << STRIDE); v++) begin
          if (kids.exists(v)) begin
            bit [127:0] child_path;
            child_path                           = path;
            child_path[127-STRIDE*stage-:STRIDE] = 8'(v);
            node.ext_bmp[v]                      = 1'b1;
            build_node(version, routes, vrf, ipv6, stage + 1, base + rank, child_path, kids[v]);
            rank++;
          end
        end
      end

      // Chunk counts
      int_bits = {1'b0, node.int_bmp};
      for (int c = 1; c < CHUNKS; c++) begin
        node.int_cnt[c] = node.int_cnt[c-1] + 8'($countones(int_bits[(c-1)*CHUNK+:CHUNK]));
        node.ext_cnt[c] = node.ext_cnt[c-1] + 8'($countones(node.ext_bmp[(c-1)*CHUNK+:CHUNK]));
      end

      emit(int'(bk_lpm_node(stage)), row, WORD_W'(node));
      if (keep_image) node_row[node_name(version, vrf, ipv6, stage, path)] = row;
    endfunction

    function void report(input string title);
      $display("%s", title);
      $display("  %-8s %10s %10s %7s", "bank", "rows used", "rows", "fill");
      $display("  %-8s %10d %10d %6.1f%%", "L0", l0_used, 1 << (vrf_bits + 10),
               100.0 * real'(l0_used) / real'(1 << (vrf_bits + 10)));
      for (int s = 1; s <= LPM_STAGES; s++) begin
        $display("  %-8s %10d %10d %6.1f%%", $sformatf("N%0d", s), node_used[s], node_depth[s],
                 100.0 * real'(node_used[s]) / real'(node_depth[s]));
      end
      $display("  %-8s %10d %10d %6.1f%%", "RES", res_used, res_depth,
               100.0 * real'(res_used) / real'(res_depth));
    endfunction
  endclass

endpackage
