// =============================================================================
// bw_tb_stim.svh : random tables and traffic aimed at them
// =============================================================================

// =============================================================================
// Table generator
// =============================================================================

class bw_table_gen;
  bw_rng rng;
  int    vrfs[$];
  int    rule_numbers[int];
  int    groups[$];

  function new(bw_rng rng);
    this.rng = rng;
    vrfs = '{0, 1, 7, 200};
  endfunction

  function bit [127:0] random_addr(bit ipv6);
    bit [127:0] value;
    value = rng.bits128();
    if (!ipv6) value[95:0] = '0;
    return value;
  endfunction

  // address inside a prefix
  function bit [127:0] addr_in(bit [127:0] prefix, int len, bit ipv6);
    bit [127:0] value;
    value = random_addr(ipv6);
    if (len <= 0) return value;
    return prefix_bits(prefix, len) | (value & ~(~(128'h0) << (128 - len)));
  endfunction

  function bw_route_t random_route();
    bw_route_t route;
    route.valid = 1'b1;
    route.is_group = groups.size() != 0 && rng.chance(30);
    route.id = route.is_group ? NH_W'(groups[rng.range(0, groups.size() - 1)])
                              : NH_W'(rng.range(1, 65535));
    return route;
  endfunction

  function int random_action();
    int pick;
    pick = rng.range(0, 99);
    if (pick < 55) return ACT_PERMIT;
    if (pick < 70) return ACT_DENY;
    if (pick < 78) return ACT_PUNT;
    if (pick < 88) return ACT_MIRROR;
    return ACT_REDIRECT;
  endfunction

  function void profiles(bw_tables t);
    for (int p = 0; p < 64; p++) begin
      t.profile[p] = '0;
      t.profile[p].vrf = VRF_W'(vrfs[p % vrfs.size()]);
      t.profile[p].inner_key = p % 8 == 7;
      t.profile[p].acl_en = p % 6 != 5;
      t.profile[p].acl_table = ACL_TBL_W'(p % 3);
      t.profile[p].exc_action = 3'(random_action());
      t.profile[p].def_action = rng.chance(70) ? 3'(ACT_PERMIT) : 3'(random_action());
      t.profile[p].def_qos = 3'(rng.range(0, 7));
      t.profile[p].def_nh = NH_W'(rng.range(1, 65535));
      t.profile[p].sym_hash = p % 4 == 1;
    end
  endfunction

  function void ecmp(bw_tables t, int count);
    int         group;
    int         members;
    int         index;
    bw_member_t entry;
    groups.delete();
    for (int g = 0; g < count; g++) begin
      group = rng.range(0, int'(BW_CFG_BUILD.ecmp_groups) - 1);
      groups.push_back(group);
      members = rng.range(1, int'(BW_CFG_BUILD.ecmp_members));
      for (int m = 0; m < members; m++) begin
        do index = rng.range(0, MEMBERS_MAX - 1); while (!bw_tables::member_present(index));
        entry.valid = !rng.chance(10);
        entry.nh = NH_W'(rng.range(1, 65535));
        entry.replica = 8'(rng.range(0, 3));
        if (m != 0 && rng.chance(25)) entry.nh = t.member(group, index == 0 ? 1 : 0).nh;
        t.set_member(group, index, entry);
      end
    end
  endfunction

  function bw_prefix_t random_prefix();
    bw_prefix_t p;
    p.vrf = VRF_W'(vrfs[rng.range(0, vrfs.size() - 1)]);
    p.ipv6 = rng.chance(30);
    if (p.ipv6) p.len = rng.chance(20) ? rng.range(0, 16) : rng.range(17, 127);
    else p.len = rng.chance(15) ? rng.range(0, 8) : rng.range(9, 31);
    p.value = prefix_bits(random_addr(p.ipv6), p.len);
    p.route = random_route();
    return p;
  endfunction

  function void prefixes(bw_tables t, int count);
    bit         seen[string];
    bw_prefix_t p;
    string      name;
    while (t.prefixes.size() < count) begin
      p = random_prefix();
      // nested prefixes under an existing one
      if (t.prefixes.size() != 0 && rng.chance(30)) begin
        p = t.prefixes[rng.range(0, t.prefixes.size() - 1)];
        p.len = p.len + rng.range(1, 8);
        if (p.len > (p.ipv6 ? 127 : 31)) continue;
        p.value = prefix_bits(addr_in(p.value, p.len - 1, p.ipv6), p.len);
        p.route = random_route();
      end
      name = $sformatf("%0d %0d %0d %h", p.vrf, p.ipv6, p.len, p.value);
      if (seen.exists(name)) continue;
      seen[name] = 1;
      t.prefixes.push_back(p);
    end
  endfunction

  function void hosts(bw_tables t, int count);
    bw_em_host_t h;
    bw_prefix_t  p;
    while (t.hosts.size() < count) begin
      h = '0;
      h.vrf = VRF_W'(vrfs[rng.range(0, vrfs.size() - 1)]);
      h.ipv6 = rng.chance(30);
      h.dst = random_addr(h.ipv6);
      if (t.prefixes.size() != 0 && rng.chance(50)) begin
        p = t.prefixes[rng.range(0, t.prefixes.size() - 1)];
        h.vrf = p.vrf;
        h.ipv6 = p.ipv6;
        h.dst = addr_in(p.value, p.len, p.ipv6);
      end
      h.route = random_route();
      if (bw_ref_model::host_search(t, h.vrf, h.ipv6, h.dst) < 0) t.hosts.push_back(h);
    end
  endfunction

  function bw_em_flow_t random_flow();
    bw_em_flow_t f;
    f = '0;
    f.vrf = VRF_W'(vrfs[rng.range(0, vrfs.size() - 1)]);
    f.ipv6 = rng.chance(30);
    f.src = random_addr(f.ipv6);
    f.dst = random_addr(f.ipv6);
    f.sport = 16'(rng.range(1024, 65535));
    f.dport = 16'(rng.chance(50) ? rng.range(1, 1023) : rng.range(1024, 65535));
    if (f.dport == 16'd4789) f.dport = 16'd4790;
    f.proto = rng.chance(60) ? 8'd6 : 8'd17;
    f.route = random_route();
    return f;
  endfunction

  function void flows(bw_tables t, int count);
    while (t.flows.size() < count) t.flows.push_back(random_flow());
  endfunction

  function bw_acl_rule_t random_rule(bw_tables t, bit open);
    bw_acl_rule_t r;
    bit           ipv6;
    int           number;
    bw_prefix_t   p;

    r = '0;
    r.valid = 1'b1;
    do number = rng.range(0, 4095); while (rule_numbers.exists(number));
    rule_numbers[number] = 1;
    r.rule = RULE_W'(number);
    r.action = 3'(random_action());
    r.qos = 3'(rng.range(0, 7));
    r.nh = NH_W'(rng.range(1, 65535));
    if (open) begin
      if (rng.chance(50)) begin
        r.proto.care = 1'b1;
        r.proto.value = rng.chance(50) ? 8'd6 : 8'd17;
        r.proto.mask = 8'hFF;
      end
      return r;
    end

    ipv6 = rng.chance(30);
    r.dst.care = 1'b1;
    r.dst.len = 8'(ipv6 ? rng.range(33, 96) : rng.range(12, 32));
    r.dst.value = prefix_bits(random_addr(ipv6), int'(r.dst.len));
    if (t.prefixes.size() != 0 && rng.chance(30)) begin
      p = t.prefixes[rng.range(0, t.prefixes.size() - 1)];
      if (p.ipv6 == ipv6) r.dst.value = prefix_bits(addr_in(p.value, p.len, ipv6), int'(r.dst.len));
    end
    if (rng.chance(30)) begin
      r.src.care = 1'b1;
      r.src.len = 8'(ipv6 ? rng.range(8, 64) : rng.range(4, 32));
      r.src.value = prefix_bits(random_addr(ipv6), int'(r.src.len));
    end
    if (rng.chance(40)) begin
      r.proto.care = 1'b1;
      r.proto.value = rng.chance(45) ? 8'd6 : rng.chance(70) ? 8'd17 : (ipv6 ? 8'd58 : 8'd1);
      r.proto.mask = 8'hFF;
    end
    if (rng.chance(40)) begin
      r.dport.care = 1'b1;
      r.dport.lo = 16'(rng.range(0, 2000));
      r.dport.hi = rng.chance(50) ? r.dport.lo : 16'(int'(r.dport.lo) + rng.range(1, 3000));
    end
    if (rng.chance(15)) begin
      r.sport.care = 1'b1;
      r.sport.lo = 16'(rng.range(1024, 40000));
      r.sport.hi = 16'(int'(r.sport.lo) + rng.range(0, 20000));
    end
    if (rng.chance(10)) begin
      r.dscp.care = 1'b1;
      r.dscp.value = 8'(rng.range(0, 63));
      r.dscp.mask = rng.chance(50) ? 8'h3F : 8'h38;
    end
    if (rng.chance(8)) begin
      r.tcp_flags.care = 1'b1;
      r.tcp_flags.value = 8'h02;
      r.tcp_flags.mask = 8'h12;
    end
    if (rng.chance(8)) begin
      r.inport.care = 1'b1;
      r.inport.value = 8'(rng.range(0, 63));
      r.inport.mask = rng.chance(50) ? 8'h3F : 8'h30;
    end
    if (rng.chance(40)) begin
      r.flags.care = 1'b1;
      r.flags.value = {6'h0, ipv6, rng.chance(20)};
      r.flags.mask = rng.chance(70) ? 8'h02 : 8'h03;
    end
    return r;
  endfunction

  function void acl(bw_tables t, int per_table, int tables = 3);
    rule_numbers.delete();
    for (int k = 0; k < tables; k++) begin
      t.acl[k].delete();
      for (int i = 0; i < per_table; i++) t.acl[k].push_back(random_rule(t, i < 2));
    end
  endfunction

  function void vrf_defaults(bw_tables t);
    foreach (vrfs[i]) begin
      t.vrf_word[vrfs[i]] = '0;
      if (i % 2 == 0) t.vrf_word[vrfs[i]].v4_default = random_route();
      if (i < 2) t.vrf_word[vrfs[i]].v6_default = random_route();
    end
  endfunction

  function bw_tables make(int n_prefix, int n_host, int n_flow, int n_rule, int n_group);
    bw_tables t;
    t = new();
    profiles(t);
    ecmp(t, n_group);
    vrf_defaults(t);
    prefixes(t, n_prefix);
    hosts(t, n_host);
    flows(t, n_flow);
    acl(t, n_rule);
    return t;
  endfunction

  // a small change: a few EM entries, one group member, one profile
  function bw_tables mutate(bw_tables base, int changes);
    bw_tables   t;
    int         index;
    bw_member_t entry;
    int         group;
    t = base.copy();
    for (int c = 0; c < changes; c++) begin
      case (rng.range(0, 4))
        0: if (t.hosts.size() != 0) t.hosts[rng.range(0, t.hosts.size() - 1)].route = random_route();
        1: if (t.flows.size() != 0) t.flows.delete(rng.range(0, t.flows.size() - 1));
        2: t.flows.push_back(random_flow());
        3: if (groups.size() != 0) begin
          group = groups[rng.range(0, groups.size() - 1)];
          do index = rng.range(0, MEMBERS_MAX - 1); while (!bw_tables::member_present(index));
          entry.valid = 1'b1;
          entry.nh = NH_W'(rng.range(1, 65535));
          entry.replica = '0;
          t.set_member(group, index, entry);
        end
        default: begin
          index = rng.range(0, 63);
          t.profile[index].def_qos = 3'(rng.range(0, 7));
        end
      endcase
    end
    return t;
  endfunction
endclass

// =============================================================================
// Traffic generator
// =============================================================================

class bw_traffic;
  bw_rng       rng;
  bw_table_gen tgen;
  bw_tables    t;
  int          fault_pct;
  int          vxlan_pct;
  int          frag_pct;
  int          long_pct;
  int          ext_pct;

  function new(bw_rng rng, bw_table_gen tgen);
    this.rng = rng;
    this.tgen = tgen;
    fault_pct = 8;
    vxlan_pct = 10;
    frag_pct = 5;
    long_pct = 10;
    ext_pct = 15;
  endfunction

  function int port_for_vrf(int vrf);
    int ports[$];
    for (int p = 0; p < 64; p++) if (t.profile[p].vrf == VRF_W'(vrf)) ports.push_back(p);
    if (ports.size() == 0) return rng.range(0, 63);
    return ports[rng.range(0, ports.size() - 1)];
  endfunction

  // addresses, ports and protocol of one flow
  function void fill(bw_hdr_spec s, int vrf);
    int         pick;
    bw_prefix_t p;
    bw_em_host_t h;
    bw_em_flow_t f;
    bw_acl_rule_t r;
    int         acl_table_id;

    s.ipv6 = rng.chance(30);
    s.src = tgen.random_addr(s.ipv6);
    s.dst = tgen.random_addr(s.ipv6);
    pick = rng.range(0, 99);
    if (pick < 30 && t.prefixes.size() != 0) begin
      p = t.prefixes[rng.range(0, t.prefixes.size() - 1)];
      if (vrf < 0 || p.vrf == VRF_W'(vrf)) begin
        s.ipv6 = p.ipv6;
        s.src = tgen.random_addr(s.ipv6);
        s.dst = tgen.addr_in(p.value, p.len, p.ipv6);
      end
    end else if (pick < 45 && t.hosts.size() != 0) begin
      h = t.hosts[rng.range(0, t.hosts.size() - 1)];
      if (vrf < 0 || h.vrf == VRF_W'(vrf)) begin
        s.ipv6 = h.ipv6;
        s.src = tgen.random_addr(s.ipv6);
        s.dst = h.dst;
      end
    end else if (pick < 60 && t.flows.size() != 0) begin
      f = t.flows[rng.range(0, t.flows.size() - 1)];
      if (vrf < 0 || f.vrf == VRF_W'(vrf)) begin
        s.ipv6 = f.ipv6;
        s.src = f.src;
        s.dst = f.dst;
        s.sport = f.sport;
        s.dport = f.dport;
        s.proto = f.proto;
        return;
      end
    end else if (pick < 85) begin
      acl_table_id = rng.range(0, 2);
      if (t.acl[acl_table_id].size() != 0) begin
        r = t.acl[acl_table_id][rng.range(0, t.acl[acl_table_id].size() - 1)];
        if (r.dst.care) begin
          s.ipv6 = r.dst.value[95:0] != 0 || r.dst.len > 32;
          s.dst = tgen.addr_in(r.dst.value, int'(r.dst.len), s.ipv6);
          s.src = tgen.random_addr(s.ipv6);
        end
        if (r.src.care) s.src = tgen.addr_in(r.src.value, int'(r.src.len), s.ipv6);
        s.proto = rng.chance(60) ? 8'd6 : 8'd17;
        if (r.proto.care) s.proto = r.proto.value;
        if (s.proto == 8'd1 && s.ipv6) s.proto = 8'd58;
        if (s.proto == 8'd58 && !s.ipv6) s.proto = 8'd1;
        s.sport = r.sport.care ? 16'(rng.range(int'(r.sport.lo), int'(r.sport.hi)))
                               : 16'(rng.range(1024, 65535));
        s.dport = r.dport.care ? 16'(rng.range(int'(r.dport.lo), int'(r.dport.hi)))
                               : 16'(rng.range(1, 65535));
        if (r.dscp.care) s.dscp = 6'(r.dscp.value);
        if (r.tcp_flags.care) s.tcp_flags = r.tcp_flags.value;
        if (s.dport == 16'd4789) s.dport = 16'd4790;
        return;
      end
    end
    pick = rng.range(0, 99);
    s.proto = pick < 45 ? 8'd6 : pick < 80 ? 8'd17 : pick < 92 ? (s.ipv6 ? 8'd58 : 8'd1) :
              pick < 95 ? 8'd59 : 8'd47;
    s.sport = 16'(rng.range(0, 65535));
    s.dport = 16'(rng.chance(50) ? rng.range(0, 2000) : rng.range(0, 65535));
    if (s.dport == 16'd4789) s.dport = 16'd4790;
    s.icmp_type = 8'(rng.range(0, 255));
    s.icmp_code = 8'(rng.range(0, 15));
  endfunction

  function void shape(bw_hdr_spec s, bit allow_long);
    int count;
    s.tags = rng.chance(70) ? 0 : rng.range(1, 2);
    s.dscp = 6'(rng.range(0, 63));
    s.ttl = 8'(rng.range(1, 255));
    s.tcp_flags = 8'(rng.range(0, 255));
    s.payload = rng.range(0, 40);
    if (!s.ipv6 && rng.chance(20)) s.opt_words = rng.range(1, 10);
    if (s.ipv6 && rng.chance(ext_pct)) begin
      count = rng.range(1, 4);
      for (int i = 0; i < count; i++) begin
        s.ext.push_back(i == 0 && rng.chance(40) ? 0 : (rng.chance(50) ? 60 : 43));
        s.ext_len.push_back(rng.range(0, 2));
      end
    end
    if (rng.chance(frag_pct)) begin
      s.frag_mf = rng.chance(50);
      s.frag_off = rng.chance(50) ? rng.range(1, 1000) : 0;
      if (!s.frag_mf && s.frag_off == 0) s.frag_off = rng.range(1, 100);
      if (s.ipv6) begin
        s.ext.push_back(44);
        s.ext_len.push_back(0);
      end
    end
    if (rng.chance(10)) s.pad = rng.range(1, 20);
    if (allow_long && rng.chance(long_pct)) begin
      s.payload += rng.range(40, 200);
      s.long_len = rng.range(129, 1500);
    end
  endfunction

  function bw_hdr_spec next(int port = -1);
    bw_hdr_spec s;
    int         vrf;
    s = new();
    s.port = port >= 0 ? port : rng.range(0, 63);
    vrf = int'(t.profile[s.port].vrf);
    if (rng.chance(70)) begin
      fill(s, -1);
    end else begin
      fill(s, vrf);
    end
    if (rng.chance(vxlan_pct) || (t.profile[s.port].inner_key && rng.chance(60))) begin
      s.inner = new();
      fill(s.inner, vrf);
      shape(s.inner, 1'b0);
      s.inner.ext.delete();
      s.inner.ext_len.delete();
      s.inner.frag_off = 0;
      s.inner.frag_mf = 0;
      s.inner.pad = 0;
      s.inner.port = s.port;
      s.vxlan = 1'b1;
      s.vni = 24'(rng.next32());
      s.ipv6 = rng.chance(20);
      s.src = tgen.random_addr(s.ipv6);
      s.dst = tgen.random_addr(s.ipv6);
      s.proto = 8'd17;
      s.sport = 16'(rng.range(1024, 65535));
      s.dport = 16'd4789;
      s.tags = rng.chance(70) ? 0 : rng.range(1, 2);
      s.ttl = 8'd64;
      return s;
    end
    shape(s, 1'b1);
    if (rng.chance(fault_pct)) s.fault = bw_fault_e'(rng.range(1, F_COUNT - 1));
    return s;
  endfunction
endclass
