// =============================================================================
// tb_model_check.sv : reference model against published and corpus values
// =============================================================================

module tb_model_check;

  import bw_pkg::*;
  import bw_tb_pkg::*;

  localparam string CORPORA[2] = '{
      "dv/tests/cases/parse_corpus.txt",
      "dv/tests/cases/parse_first_fragment.txt"
  };

  // ===========================================================================
  // Image walks, written from the LPM, EM and ACL sections
  // ===========================================================================

  function automatic bit [127:0] field_value(bw_acl_key_t k, int field, output bit valid);
    valid = k.v[field];
    case (field)
      AF_SRC:      return k.src;
      AF_DST:      return k.dst;
      AF_SPORT:    return 128'(k.sport);
      AF_DPORT:    return 128'(k.dport);
      AF_PROTO:    return 128'(k.proto);
      AF_DSCP:     return 128'(k.dscp);
      AF_TCPFLAGS: return 128'(k.tcp_flags);
      AF_INPORT:   return 128'(k.inport);
      default:     return 128'(k.flags);
    endcase
  endfunction

  function automatic bit pred_eval(bw_pred_t p, bw_acl_key_t k);
    bit         valid;
    bit [127:0] value;
    int         width;
    int         len;
    value = field_value(k, int'(p.field), valid);
    width = bw_builder::field_width(int'(p.field));
    if (!valid) return 1'b0;
    case (int'(p.op))
      PRED_PREFIX: begin
        len = int'(p.arg);
        return prefix_match(value << (128 - width), p.value << (128 - width), len);
      end
      PRED_RANGE: return value[15:0] >= p.value[15:0] && value[15:0] <= p.arg;
      default: begin
        if (width == 128) return value == p.value;
        return (value & ~(~128'h0 << width)) == (p.value & ~(~128'h0 << width));
      end
    endcase
  endfunction

  // Hash node: descriptor at {version, desc}, entry at the mixed row, miss
  // child child[0] (ACL section 2.4)
  function automatic bw_acl_ptr_t hash_child(bw_builder b, bit version, int level, bw_acl_ptr_t ptr,
                                             bw_acl_node_t node, bw_acl_key_t k);
    bw_acl_desc_t desc;
    bw_acl_hash_t entry;
    bit [127:0]   value;
    bit           valid;
    if (!ptr.hash) return node.child[0];
    desc = bw_acl_desc_t'(b.stored(int'(bk_acl_desc(level)),
                                   (int'(version) << BW_CFG_BUILD.acl_desc_aw) | int'(ptr.desc)));
    if (int'(desc.field) >= ACL_FIELDS) return node.child[0];
    value = field_value(k, int'(desc.field), valid);
    if (!valid) return node.child[0];
    entry = bw_acl_hash_t'(b.stored(int'(bk_acl_hash(level)), bw_builder::acl_hash_row(desc, value)));
    if (entry.valid && entry.owner == PTR_W'(ptr.idx) && entry.value == value) return entry.child;
    return node.child[0];
  endfunction

  function automatic int acl_walk(bw_builder b, bit version, int table_id, bw_acl_key_t k);
    bw_acl_ptr_t  ptr;
    bw_acl_node_t node;
    bw_acl_rule_t rule;
    int           best;
    int           index;
    ptr = bw_acl_ptr_t'(b.stored(BK_ACL_ROOT, int'({version, 4'(table_id)})));
    for (int level = 0; level < ACL_LEVELS && ptr.valid && !ptr.leaf; level++) begin
      node = bw_acl_node_t'(b.stored(int'(bk_acl_node(level)), int'(ptr.idx)));
      if (int'(node.kind) == NODE_HASH) begin
        ptr = hash_child(b, version, level, ptr, node, k);
        continue;
      end
      index = int'(node.kind) == NODE_QUAD ? 2 * int'(pred_eval(node.pred0, k)) + int'(pred_eval(node.pred1, k))
                                           : int'(pred_eval(node.pred0, k));
      ptr = node.child[index];
    end
    if (!ptr.valid || !ptr.leaf) return -1;
    best = -1;
    for (int s = 0; s < ACL_SLOTS; s++) begin
      rule = bw_acl_rule_t'(b.stored(int'(bk_acl_leaf(s)), int'(ptr.idx)));
      if (bw_ref_model::acl_rule_match(rule, k) && (best < 0 || int'(rule.rule) < best)) best = int'(rule.rule);
    end
    return best;
  endfunction

  function automatic int host_walk(bw_builder b, bit version, bw_em_host_t key);
    int          buckets;
    int          banks[3];
    int          rows[$];
    bw_em_host_t entry;
    buckets = 1 << BW_CFG_BUILD.em_host_aw;
    banks = '{BK_EM_H0, BK_EM_H1, BK_EM_HSTASH};
    for (int c = 0; c < 2; c++) begin
      int bucket;
      bucket = int'(bw_builder::host_hash(c, key)) & (buckets - 1);
      for (int w = 0; w < 4; w++) begin
        entry = bw_em_host_t'(b.stored(banks[c], bucket * 4 + w));
        if (entry.live[version] && entry.vrf == key.vrf && entry.ipv6 == key.ipv6 && entry.dst == key.dst)
          return int'(entry.route.id);
      end
    end
    for (int s = 0; s < int'(BW_CFG_BUILD.em_stash); s++) begin
      entry = bw_em_host_t'(b.stored(BK_EM_HSTASH, s));
      if (entry.live[version] && entry.vrf == key.vrf && entry.ipv6 == key.ipv6 && entry.dst == key.dst)
        return int'(entry.route.id);
    end
    return -1;
  endfunction

  task automatic image_check(output int errors);
    bw_rng         rng;
    bw_builder     b;
    bw_table_gen   tgen;
    bw_traffic     traffic;
    bw_tables      t;
    bw_hdr_spec    s;
    bw_route_key_t rk;
    bw_acl_key_t   k;
    bw_em_host_t   h;
    bw_lpm_res_word_t word;
    bit            v;
    int            banks[$];
    int            rows[$];
    int            want;
    int            got;
    int            checked;

    errors = 0;
    checked = 0;
    rng = new(64'd99);
    b = new(rng);
    tgen = new(rng);
    traffic = new(rng, tgen);
    for (int round = 0; round < 3; round++) begin
      t = round == 0 ? tgen.make(300, 200, 100, 120, 20) : tgen.mutate(t, 30);
      if (round == 2) t.acl[0] = t.acl[1];
      $display("tb_model_check: round %0d tables made", round);
      $fflush();
      void'(b.build(t));
      $display("tb_model_check: round %0d image built, %0d writes", round, b.writes);
      $fflush();
      b.reclaim(b.epoch - 1);
      traffic.t = t;
      v = b.epoch[0];
      for (int i = 0; i < 3000; i++) begin
        s = traffic.next();
        rk.valid = 1'b1;
        rk.ipv6 = s.ipv6;
        rk.vrf = t.profile[s.port].vrf;
        rk.dst = s.dst;
        banks.delete();
        rows.delete();
        b.lpm_path(v, rk, banks, rows);
        want = bw_ref_model::lpm_search(t, rk.vrf, rk.ipv6, rk.dst);
        got = banks[banks.size() - 1] == BK_LPM_RES ? rows[rows.size() - 1] : -1;
        word = got >= 0 ? bw_lpm_res_word_t'(b.stored(BK_LPM_RES, got)) : '0;
        if ((want < 0) != (got < 0) || (want >= 0 && word != t.prefixes[want].route)) begin
          errors++;
          if (errors < 10) $display("ERROR: trie image vrf %0d %h: result row %0d, model prefix %0d", rk.vrf, rk.dst, got, want);
        end
        h = '0;
        h.vrf = rk.vrf;
        h.ipv6 = rk.ipv6;
        h.dst = rk.dst;
        want = bw_ref_model::host_search(t, h.vrf, h.ipv6, h.dst);
        got = host_walk(b, v, h);
        if ((want < 0) != (got < 0) || (want >= 0 && got != int'(t.hosts[want].route.id))) begin
          errors++;
          if (errors < 10) $display("ERROR: host image %h: %0d, model %0d", h.dst, got, want);
        end
        k = bw_ref_model::acl_key(bw_ref_parser::parse(traffic.tgen == null ? '0 : make_beat(rng, s)).outer, s.port);
        for (int tb = 0; tb < 3; tb++) begin
          want = bw_ref_model::acl_search(t, tb, k);
          want = want >= 0 ? int'(t.acl[tb][want].rule) : -1;
          got = acl_walk(b, v, tb, k);
          if (want != got) begin
            errors++;
            if (errors < 10) $display("ERROR: ACL image table %0d: rule %0d, model %0d", tb, got, want);
          end
        end
        checked++;
      end
    end
    $display("tb_model_check: %0d lookups walked through the built images, %0d errors", checked, errors);
  endtask

  function automatic bw_beat_t make_beat(bw_rng rng, bw_hdr_spec s);
    bw_hdr_gen  gen;
    bw_hdr_item item;
    gen = new(rng);
    item = gen.make(s);
    return item.beat;
  endfunction

  initial begin
    int         fd;
    int         count;
    int         errors;
    int         port;
    int         pkt_len;
    int         mac_err;
    int         keep_count;
    int         keep_hole;
    int         outer_exc;
    int         inner_exc;
    int         steps;
    int         vxlan_v;
    bit [1023:0] data;
    bit [23:0]  vni;
    bw_fields_t outer;
    bw_fields_t inner;
    string      name;
    string      line;
    bw_beat_t   beat;
    bw_parse_t  got;

    count = 0;
    errors = 0;
    foreach (CORPORA[c]) begin
      fd = $fopen(CORPORA[c], "r");
      if (fd == 0) $fatal(1, "parser corpus %s not found", CORPORA[c]);
      while (!$feof(fd)) begin
        if ($fgets(line, fd) == 0) break;
        if (line.len() < 10 || line[0] == "#") continue;
        if ($sscanf(line, "%d %d %d %d %d %h %d %d %d %d %h %h %h %s", port, pkt_len, mac_err,
                    keep_count, keep_hole, data, outer_exc, inner_exc, steps, vxlan_v, vni, outer,
                    inner, name) != 14) continue;
        beat = '0;
        beat.data = data;
        for (int i = 0; i < 128; i++) beat.keep[i] = i < keep_count && i != keep_hole;
        beat.user.port = PORT_W'(port);
        beat.user.pkt_len = PKT_LEN_W'(pkt_len);
        beat.user.mac_err = MAC_ERR_W'(mac_err);
        got = bw_ref_parser::parse(beat);
        count++;

        // compare what the reference model uses for results
        if (got.outer_exc != EXC_W'(outer_exc) ||
            (outer_exc == 0 && (got.vxlan_v != vxlan_v[0] || got.outer != outer)) ||
            (outer_exc == 0 && vxlan_v != 0 &&
             (got.inner_exc != EXC_W'(inner_exc) || (inner_exc == 0 && got.inner != inner)))) begin
          errors++;
          if (errors <= 20) begin
            $display("ERROR: %s: exc %0d/%0d expected %0d/%0d, vxlan %0d expected %0d", name,
                     got.outer_exc, got.inner_exc, outer_exc, inner_exc, got.vxlan_v, vxlan_v);
            if (got.outer != outer) $display("  outer %h\n  want  %h", got.outer, outer);
            if (got.inner != inner && vxlan_v != 0) $display("  inner %h\n  want  %h", got.inner, inner);
          end
        end
      end
      $fclose(fd);
    end
    $display("tb_model_check: %0d corpus headers, %0d disagree with the reference parser", count,
             errors);
    if (errors != 0) $fatal(1, "reference parser disagrees with the corpus");
    // Microsoft RSS verification suite, IPv4 entries with and without ports
    begin
      bw_ref_model model;
      bw_fields_t  f;
      bit [31:0]   hash;
      model = new();
      f = '0;
      f.ipv4 = 1'b1;
      f.src = 128'h4209_95BB << 96;
      f.dst = 128'hA18E_6450 << 96;
      f.proto_v = 1'b1;
      f.proto = 8'd6;
      f.sport_v = 1'b1;
      f.sport = 16'd2794;
      f.dport_v = 1'b1;
      f.dport = 16'd1766;
      hash = model.flow_hash(f, 1'b0);
      if (hash != 32'h51CC_C178) begin
        errors++;
        $display("ERROR: Toeplitz with ports %h, expected 51ccc178", hash);
      end
      f.sport_v = 1'b0;
      f.dport_v = 1'b0;
      hash = model.flow_hash(f, 1'b0);
      if (hash != 32'h323E_8FC2) begin
        errors++;
        $display("ERROR: Toeplitz without ports %h, expected 323e8fc2", hash);
      end
    end
    if (errors != 0) $fatal(1, "reference model disagrees with the published hash values");
    $fflush();
    if (bw_builder::em_vector_errors("dv/tests/cases/em_hash_vectors.txt") != 0)
      $fatal(1, "EM bucket hashes disagree with the vectors");
    image_check(errors);
    if (errors != 0) $fatal(1, "table images disagree with the linear searches");
    $display("TEST PASSED");
    $finish;
  end

endmodule
