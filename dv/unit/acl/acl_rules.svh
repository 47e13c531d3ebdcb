// =============================================================================
// acl_rules.svh : ACL rule-set generator, key generator and linear model
// =============================================================================

// =============================================================================
// Linear first-priority model
// =============================================================================

function automatic bit acl_prefix_equal(bit [127:0] a, bit [127:0] b, int len);
  if (len <= 0) return 1'b1;
  if (len >= 128) return a == b;
  return (a >> (128 - len)) == (b >> (128 - len));
endfunction

function automatic bit acl_addr_ok(bw_pkg::bw_rc_addr_t rc, bit valid, bit [127:0] field);
  if (!rc.care) return 1'b1;
  return valid && acl_prefix_equal(field, rc.value, int'(rc.len));
endfunction

function automatic bit acl_range_ok(bw_pkg::bw_rc_range_t rc, bit valid, bit [15:0] field);
  if (!rc.care) return 1'b1;
  return valid && rc.lo <= field && field <= rc.hi;
endfunction

function automatic bit acl_mask_ok(bw_pkg::bw_rc_mask8_t rc, bit valid, bit [7:0] field, int width);
  bit [7:0] keep;
  if (!rc.care) return 1'b1;
  keep = 8'((1 << width) - 1);
  return valid && ((field & rc.mask & keep) == (rc.value & rc.mask & keep));
endfunction

function automatic bit acl_rule_matches(bw_pkg::bw_acl_rule_t r, bw_pkg::bw_acl_key_t k);
  /* verilator no_inline_task */
  if (!r.valid) return 1'b0;
  return acl_addr_ok(r.src, k.v[bw_pkg::AF_SRC], k.src) &&
         acl_addr_ok(r.dst, k.v[bw_pkg::AF_DST], k.dst) &&
         acl_range_ok(r.sport, k.v[bw_pkg::AF_SPORT], k.sport) &&
         acl_range_ok(r.dport, k.v[bw_pkg::AF_DPORT], k.dport) &&
         acl_mask_ok(r.proto, k.v[bw_pkg::AF_PROTO], k.proto, 8) &&
         acl_mask_ok(r.dscp, k.v[bw_pkg::AF_DSCP], 8'(k.dscp), 6) &&
         acl_mask_ok(r.tcp_flags, k.v[bw_pkg::AF_TCPFLAGS], k.tcp_flags, 8) &&
         acl_mask_ok(r.inport, k.v[bw_pkg::AF_INPORT], 8'(k.inport), 6) &&
         acl_mask_ok(r.flags, k.v[bw_pkg::AF_FLAGS], 8'(k.flags), 2);
endfunction

// =============================================================================
// Rule-set and key generator
// =============================================================================

class acl_rule_gen;
  bw_rng    rng;
  bit [127:0] v4_base[$];      // /8 bases, address in bits 127:96
  bit [127:0] v6_base[$];      // /32 bases
  bit [127:0] pool[$];         // prefixes rules are drawn from
  int         pool_len[$];
  int         common_ports[$] = '{22, 23, 25, 53, 80, 110, 123, 143, 161, 179, 443, 445,
                                   993, 995, 3306, 5432, 6379, 8080, 8443, 9000};

  function new(bw_rng source);
    rng = source;
  endfunction

  function bit [127:0] random_below(bit [127:0] prefix, int len);
    bit [127:0] low;
    if (len >= 128) return prefix;
    low = rng.bits128() >> len;
    if (len == 0) return rng.bits128();
    return ((prefix >> (128 - len)) << (128 - len)) | low;
  endfunction

  // A hierarchy of prefixes: /8 to /32 under a few IPv4 bases, /32 to /128
  // under a few IPv6 bases. Host bits of IPv4 entries stay zero.
  function void make_pool(int bases);
    bit [127:0] p;
    pool.delete();
    pool_len.delete();
    for (int b = 0; b < bases; b++) begin
      p = 128'(rng.range(1, 223)) << 120;
      v4_base.push_back(p);
      pool.push_back(p);
      pool_len.push_back(8);
      for (int s = 0; s < 6; s++) begin
        bit [127:0] p16;
        p16 = p | (128'(rng.range(0, 255)) << 112);
        pool.push_back(p16);
        pool_len.push_back(16);
        for (int t = 0; t < 5; t++) begin
          bit [127:0] p24;
          p24 = p16 | (128'(rng.range(0, 255)) << 104);
          pool.push_back(p24);
          pool_len.push_back(24);
          for (int h = 0; h < 3; h++) begin
            pool.push_back(p24 | (128'(rng.range(1, 254)) << 96));
            pool_len.push_back(32);
          end
          if (rng.chance(30)) begin
            pool.push_back(p24 | (128'(rng.range(0, 15)) << 100));
            pool_len.push_back(28);
          end
        end
      end
    end
    for (int b = 0; b < (bases + 1) / 2; b++) begin
      p = {16'h2001, 16'(rng.next32()), 96'b0};
      v6_base.push_back(p);
      pool.push_back(p);
      pool_len.push_back(32);
      for (int s = 0; s < 4; s++) begin
        bit [127:0] p48;
        p48 = p | (128'(rng.next32() & 32'hFFFF) << 80);
        pool.push_back(p48);
        pool_len.push_back(48);
        for (int t = 0; t < 3; t++) begin
          bit [127:0] p64;
          p64 = p48 | (128'(rng.next32() & 32'hFFFF) << 64);
          pool.push_back(p64);
          pool_len.push_back(64);
          pool.push_back(random_below(p64, 64));
          pool_len.push_back(128);
        end
      end
    end
  endfunction

  function bw_pkg::bw_rc_addr_t pick_addr(int wildcard_percent);
    bw_pkg::bw_rc_addr_t rc;
    int i;
    rc = '0;
    if (rng.chance(wildcard_percent)) return rc;
    i = rng.range(0, pool.size() - 1);
    rc.care  = 1'b1;
    rc.len   = 8'(pool_len[i]);
    rc.value = pool[i];
    return rc;
  endfunction

  function bw_pkg::bw_rc_range_t pick_port(int wildcard_percent, int exact_percent);
    bw_pkg::bw_rc_range_t rc;
    int lo;
    rc = '0;
    if (rng.chance(wildcard_percent)) return rc;
    rc.care = 1'b1;
    if (rng.chance(exact_percent)) begin
      lo = rng.chance(70) ? common_ports[rng.range(0, common_ports.size() - 1)] :
                            rng.range(1024, 65535);
      rc.lo = 16'(lo);
      rc.hi = 16'(lo);
    end else begin
      case (rng.range(0, 3))
        0: begin
          rc.lo = 16'd0;
          rc.hi = 16'd1023;
        end
        1: begin
          rc.lo = 16'd1024;
          rc.hi = 16'd65535;
        end
        default: begin
          lo    = rng.range(0, 60000);
          rc.lo = 16'(lo);
          rc.hi = 16'(lo + rng.range(1, 4000));
          if (int'(rc.hi) < lo) rc.hi = 16'hFFFF;
        end
      endcase
    end
    return rc;
  endfunction

  function bw_pkg::bw_rc_mask8_t pick_mask(int care_percent, bit [7:0] value, bit [7:0] mask);
    bw_pkg::bw_rc_mask8_t rc;
    rc = '0;
    if (!rng.chance(care_percent)) return rc;
    rc.care  = 1'b1;
    rc.value = value;
    rc.mask  = mask;
    return rc;
  endfunction

  function bw_pkg::bw_acl_rule_t random_rule(int number);
    bw_pkg::bw_acl_rule_t r;
    int proto_pick;
    r        = '0;
    r.valid  = 1'b1;
    r.rule   = bw_pkg::RULE_W'(number);
    r.action = 3'(rng.range(0, 4));
    r.qos    = 3'(rng.range(0, 7));
    r.nh     = 16'(rng.next32());
    r.dst    = pick_addr(3);
    r.src    = pick_addr(r.dst.care && r.dst.len >= 16 ? 25 : 0);
    r.sport  = pick_port(75, 40);
    r.dport  = pick_port(25, 65);
    proto_pick = rng.range(0, 99);
    if (proto_pick < 45) r.proto = pick_mask(100, 8'd6, 8'hFF);
    else if (proto_pick < 75) r.proto = pick_mask(100, 8'd17, 8'hFF);
    else if (proto_pick < 85) r.proto = pick_mask(100, 8'(rng.range(0, 255)), 8'hFF);
    // ICMP has no ports, so its rules carry none
    else if (proto_pick < 90) begin
      r.proto = pick_mask(100, 8'd1, 8'hFF);
      r.sport = '0;
      r.dport = '0;
    end
    r.dscp      = pick_mask(10, 8'(rng.range(0, 63)), rng.chance(50) ? 8'h3F : 8'h38);
    r.tcp_flags = pick_mask(8, 8'h02, 8'h12);
    r.inport    = pick_mask(10, 8'(rng.range(0, 63)), rng.chance(50) ? 8'h3F : 8'h30);
    r.flags     = pick_mask(12, 8'(rng.range(0, 3)), 8'(rng.range(1, 3)));
    return r;
  endfunction

  function void make_rules(ref bw_pkg::bw_acl_rule_t rules[$], input int count);
    rules.delete();
    for (int i = 0; i < count; i++) rules.push_back(random_rule(i));
  endfunction

  // -------------------------------------------------------------------------
  // Keys
  // -------------------------------------------------------------------------

  function bit [127:0] addr_in(bw_pkg::bw_rc_addr_t rc, bit edge_case);
    bit [127:0] a;
    int len;
    if (!rc.care) return pool[rng.range(0, pool.size() - 1)] | (128'(rng.range(1, 254)) << 96);
    len = int'(rc.len) > 128 ? 128 : int'(rc.len);
    a = random_below(rc.value, len);
    if (edge_case && len < 128) begin
      case (rng.range(0, 3))
        0: a = (len == 0) ? '0 : (rc.value >> (128 - len)) << (128 - len);
        1: a = (len == 0) ? '1 : ((rc.value >> (128 - len)) << (128 - len)) | ('1 >> len);
        2: if (len > 0) a = a ^ (128'(1) << (128 - len));  // just outside the block
        default: ;
      endcase
    end
    return a;
  endfunction

  function bit [15:0] port_in(bw_pkg::bw_rc_range_t rc, bit edge_case);
    if (!rc.care) return rng.chance(50) ? 16'(common_ports[rng.range(0, common_ports.size() - 1)]) :
                                          16'(rng.next32());
    if (edge_case) begin
      case (rng.range(0, 3))
        0: return rc.lo;
        1: return rc.hi;
        2: return rc.lo - 16'd1;
        default: return rc.hi + 16'd1;
      endcase
    end
    return 16'(rng.range(int'(rc.lo), int'(rc.hi)));
  endfunction

  function bit [7:0] masked_in(bw_pkg::bw_rc_mask8_t rc, bit edge_case);
    bit [7:0] v;
    v = 8'(rng.next32());
    if (rc.care && !(edge_case && rng.chance(30))) v = (v & ~rc.mask) | (rc.value & rc.mask);
    return v;
  endfunction

  // a key aimed at a rule, at its boundaries when edge_case is set
  function bw_pkg::bw_acl_key_t key_for(bw_pkg::bw_acl_rule_t r, bit edge_case);
    bw_pkg::bw_acl_key_t k;
    bit [7:0] flags;
    k           = '0;
    k.v         = '1;
    k.src       = addr_in(r.src, edge_case && rng.chance(40));
    k.dst       = addr_in(r.dst, edge_case && rng.chance(40));
    k.sport     = port_in(r.sport, edge_case && rng.chance(40));
    k.dport     = port_in(r.dport, edge_case && rng.chance(40));
    k.proto     = masked_in(r.proto, edge_case);
    k.dscp      = 6'(masked_in(r.dscp, edge_case));
    k.tcp_flags = masked_in(r.tcp_flags, edge_case);
    k.inport    = 6'(masked_in(r.inport, edge_case));
    flags       = masked_in(r.flags, edge_case);
    k.flags     = flags[1:0];
    return k;
  endfunction

  // Non-first fragment: no L4 fields, only port wildcards can match.
  function bw_pkg::bw_acl_key_t fragment_of(bw_pkg::bw_acl_key_t k);
    k.v[bw_pkg::AF_SPORT]    = 1'b0;
    k.v[bw_pkg::AF_DPORT]    = 1'b0;
    k.v[bw_pkg::AF_TCPFLAGS] = 1'b0;
    k.sport                  = '0;
    k.dport                  = '0;
    k.tcp_flags              = '0;
    k.flags[0]               = 1'b1;
    return k;
  endfunction

  function bw_pkg::bw_acl_key_t drop_fields(bw_pkg::bw_acl_key_t k);
    for (int f = 0; f < bw_pkg::ACL_FIELDS; f++) begin
      if (rng.chance(25)) k.v[f] = 1'b0;
    end
    return k;
  endfunction
endclass
