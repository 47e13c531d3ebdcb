// =============================================================================
// bw_tb_hdr.svh : header generator and reference parser
// =============================================================================

// =============================================================================
// Header description
// =============================================================================

typedef enum int {
  F_NONE,
  F_MAC,
  F_KEEP,
  F_IHL,
  F_IPV4_LEN,
  F_IPV6_LEN,
  F_UDP_LEN,
  F_TCP_DOFF,
  F_EXT_LEN,
  F_EXT_CHAIN,
  F_ETYPE,
  F_IP_VER,
  F_TRUNC,
  F_PAD_L4,
  F_GARBAGE,
  F_COUNT
} bw_fault_e;

class bw_hdr_spec;
  int         tags;
  bit         ipv6;
  bit [127:0] src;
  bit [127:0] dst;
  bit [7:0]   proto;
  bit [15:0]  sport;
  bit [15:0]  dport;
  bit [5:0]   dscp;
  bit [7:0]   ttl;
  bit [7:0]   tcp_flags;
  bit [7:0]   icmp_type;
  bit [7:0]   icmp_code;
  int         opt_words;
  int         ext[$];
  int         ext_len[$];
  int         frag_off;
  bit         frag_mf;
  bit         frag_head_v;  // first payload bytes of a non-first fragment
  bit [31:0]  frag_head;
  int         payload;
  int         pad;
  int         long_len;     // pkt_len past the window, 0 for none
  bit         vxlan;
  bit [23:0]  vni;
  bw_hdr_spec inner;
  bw_fault_e  fault;
  bit [3:0]   mac_err;
  int         port;

  function new();
    tags      = 0;
    ipv6      = 0;
    src       = '0;
    dst       = '0;
    proto     = 8'd6;
    sport     = 16'd1024;
    dport     = 16'd80;
    dscp      = '0;
    ttl       = 8'd64;
    tcp_flags = 8'h10;
    icmp_type = 8'd8;
    icmp_code = 8'd0;
    opt_words = 0;
    frag_off  = 0;
    frag_mf   = 0;
    frag_head_v = 0;
    frag_head = '0;
    payload   = 0;
    pad       = 0;
    long_len  = 0;
    vxlan     = 0;
    vni       = '0;
    inner     = null;
    fault     = F_NONE;
    mac_err   = '0;
    port      = 0;
  endfunction

  function string describe();
    string text;
    text = $sformatf("port %0d tags %0d %s src %s dst %s proto %0d ports %0d/%0d",
                     port, tags, ipv6 ? "ipv6" : "ipv4", hex128(src), hex128(dst), proto,
                     sport, dport);
    if (opt_words != 0) text = {text, $sformatf(" opts %0d", opt_words)};
    if (ext.size() != 0) text = {text, $sformatf(" ext %p", ext)};
    if (frag_off != 0 || frag_mf) text = {text, $sformatf(" frag %0d mf %0d", frag_off, frag_mf)};
    if (long_len != 0) text = {text, $sformatf(" pkt_len %0d", long_len)};
    if (fault != F_NONE) text = {text, " fault ", fault.name()};
    if (vxlan && inner != null) text = {text, " vxlan{", inner.describe(), "}"};
    return text;
  endfunction
endclass

// one header as offered on s_hdr
class bw_hdr_item;
  bw_hdr_spec spec;
  bw_beat_t   beat;
  bw_parse_t  parse;       // reference parse
  int         present;
  int         serial;
endclass

// =============================================================================
// Header generator
// =============================================================================

class bw_hdr_gen;
  bw_rng rng;

  function new(bw_rng rng);
    this.rng = rng;
  endfunction

  // ---------------------------------------------------------------------------
  // Layer builders
  // ---------------------------------------------------------------------------

  function bw_bytes_t build_l4(bw_hdr_spec s);
    bw_bytes_t q;
    bw_bytes_t body;
    int        length;
    int        doff;
    bit        first_more;

    if (!s.ipv6 && s.frag_off != 0) begin
      if (s.frag_head_v) put32(q, s.frag_head);
      put_random(q, rng, s.payload + 8);
      return q;
    end
    foreach (s.ext[i]) begin
      if (s.ext[i] == 44 && s.frag_off != 0) begin
        put_random(q, rng, s.payload + 8);
        return q;
      end
    end
    first_more = s.frag_mf && s.frag_off == 0;

    case (s.proto)
      8'd6: begin
        doff = 5;
        if (s.fault == F_TCP_DOFF) doff = rng.chance(50) ? rng.range(0, 4) : 15;
        put16(q, s.sport);
        put16(q, s.dport);
        put32(q, rng.next32());
        put32(q, rng.next32());
        put8(q, doff << 4);
        put8(q, s.tcp_flags);
        put16(q, 16'hFFFF);
        put16(q, 0);
        put16(q, 0);
        put_random(q, rng, s.payload);
      end
      8'd17: begin
        if (s.vxlan && s.inner != null) begin
          put8(body, 8'h08);
          put8(body, 0);
          put16(body, 0);
          put8(body, s.vni[23:16]);
          put16(body, s.vni[15:0]);
          put8(body, 0);
          append(body, build_frame(s.inner));
        end else begin
          put_random(body, rng, s.payload);
        end
        length = 8 + body.size();
        if (first_more) length += 8 * rng.range(1, 8);
        if (s.fault == F_UDP_LEN) length = rng.chance(50) ? rng.range(0, 7) : length + rng.range(1, 40);
        put16(q, s.sport);
        put16(q, s.dport);
        put16(q, length);
        put16(q, 0);
        append(q, body);
      end
      8'd1, 8'd58: begin
        put8(q, s.icmp_type);
        put8(q, s.icmp_code);
        put16(q, 0);
        put32(q, rng.next32());
        put_random(q, rng, s.payload);
      end
      8'd59: ;
      default: put_random(q, rng, s.payload);
    endcase
    return q;
  endfunction

  function bw_bytes_t build_ip(bw_hdr_spec s);
    bw_bytes_t q;
    bw_bytes_t l4;
    bw_bytes_t ext;
    int        ihl;
    int        total;
    int        next;
    int        version;

    l4 = build_l4(s);

    if (!s.ipv6) begin
      ihl = 5 + s.opt_words;
      total = ihl * 4 + l4.size();
      if (s.fault == F_IPV4_LEN) total = rng.chance(50) ? ihl * 4 - rng.range(1, 8) : total + rng.range(60, 400);
      if (s.fault == F_PAD_L4) total = ihl * 4;
      version = s.fault == F_IP_VER ? 6 : 4;
      put8(q, (version << 4) | (s.fault == F_IHL ? rng.range(0, 4) : ihl));
      put8(q, int'(s.dscp) << 2);
      put16(q, total);
      put16(q, rng.range(0, 65535));
      put16(q, (int'(s.frag_mf) << 13) | (s.frag_off & 16'h1FFF));
      put8(q, s.ttl);
      put8(q, s.proto);
      put16(q, 0);
      put_addr(q, s.src, 1'b0);
      put_addr(q, s.dst, 1'b0);
      repeat (s.opt_words) put32(q, 32'h0101_0101);
    end else begin
      foreach (s.ext[i]) begin
        next = i + 1 < s.ext.size() ? s.ext[i+1] : s.proto;
        if (s.ext[i] == 44) begin
          put8(ext, next);
          put8(ext, 0);
          put16(ext, (s.frag_off << 3) | int'(s.frag_mf));
          put32(ext, rng.next32());
        end else begin
          put8(ext, next);
          put8(ext, s.ext_len[i]);
          repeat (6 + 8 * s.ext_len[i]) put8(ext, 0);
        end
      end
      total = ext.size() + l4.size();
      if (s.fault == F_IPV6_LEN) total += rng.range(200, 2000);
      version = s.fault == F_IP_VER ? 4 : 6;
      put8(q, (version << 4) | int'(s.dscp[5:2]));
      put8(q, int'(s.dscp[1:0]) << 6);
      put16(q, 0);
      put16(q, total);
      put8(q, s.ext.size() != 0 ? s.ext[0] : s.proto);
      put8(q, s.ttl);
      put_addr(q, s.src, 1'b1);
      put_addr(q, s.dst, 1'b1);
      append(q, ext);
    end
    append(q, l4);
    return q;
  endfunction

  function bw_bytes_t build_frame(bw_hdr_spec s);
    bw_bytes_t q;
    int        etype;

    put32(q, rng.next32());
    put16(q, rng.range(0, 65535));
    put32(q, rng.next32());
    put16(q, rng.range(0, 65535));
    if (s.tags >= 1) begin
      put16(q, s.tags == 2 ? 16'h88A8 : 16'h8100);
      put16(q, rng.range(0, 65535));
    end
    if (s.tags == 2) begin
      put16(q, 16'h8100);
      put16(q, rng.range(0, 65535));
    end
    etype = s.ipv6 ? 16'h86DD : 16'h0800;
    if (s.fault == F_ETYPE) etype = rng.chance(50) ? 16'h0806 : 16'h88CC;
    put16(q, etype);
    append(q, build_ip(s));
    return q;
  endfunction

  // ---------------------------------------------------------------------------
  // Beat
  // ---------------------------------------------------------------------------

  function bw_hdr_item make(bw_hdr_spec s);
    bw_hdr_item item;
    bw_bytes_t  q;
    int         pkt_len;
    int         present;
    int         keep_count;

    item = new();
    item.spec = s;
    if (s.fault == F_GARBAGE) begin
      put_random(q, rng, rng.range(1, 160));
    end else begin
      q = build_frame(s);
      repeat (s.pad) put8(q, 0);
    end
    pkt_len = q.size();
    if (s.fault == F_TRUNC && q.size() > 1) begin
      pkt_len = rng.range(1, q.size() < 128 ? q.size() - 1 : 127);
    end
    if (s.long_len > pkt_len && pkt_len >= 128) pkt_len = s.long_len;
    if (s.long_len > 128 && pkt_len < 128) pkt_len = s.long_len;
    present = pkt_len < 128 ? pkt_len : 128;

    item.beat = '0;
    for (int i = 0; i < 128; i++) begin
      item.beat.data[8*i+:8] = i < q.size() && i < pkt_len ? q[i] : 8'(rng.next32());
    end
    keep_count = present;
    if (s.fault == F_KEEP) keep_count = present > 1 ? present - rng.range(1, 2) : present + 1;
    for (int i = 0; i < 128; i++) item.beat.keep[i] = i < keep_count;
    if (s.fault == F_KEEP && rng.chance(30) && present > 4) begin
      item.beat.keep = '0;
      for (int i = 0; i < present; i++) item.beat.keep[i] = 1'b1;
      item.beat.keep[rng.range(1, present - 2)] = 1'b0;
    end
    if (s.fault == F_GARBAGE && rng.chance(50)) item.beat.keep = {rng.bits128()};
    item.beat.user.mac_err = s.fault == F_MAC ? 4'(rng.range(1, 15)) : s.mac_err;
    item.beat.user.pkt_len = PKT_LEN_W'(pkt_len);
    item.beat.user.port = PORT_W'(s.port);
    item.present = present;
    item.parse = bw_ref_parser::parse(item.beat);
    return item;
  endfunction
endclass

// =============================================================================
// Reference parser
// =============================================================================

class bw_ref_parser;
  byte unsigned data[128];
  int           present;
  int           pkt_len;
  int           steps;
  int           exc;
  bit           vxlan;
  bit           vxlan_flag;
  bit [23:0]    vni;
  int           inner_off;
  int           inner_limit;
  int           inner_end;

  localparam int BIG = 1 << 30;

  static function bw_parse_t parse(bw_beat_t beat);
    bw_ref_parser walker;
    bw_parse_t    result;
    bit [127:0]   expect_keep;
    int           count;
    int           want;
    bw_fields_t   fields;

    walker = new();
    result = '0;
    result.port = beat.user.port;
    result.pkt_len = beat.user.pkt_len;
    count = 0;
    for (int i = 0; i < 128; i++) begin
      walker.data[i] = beat.data[8*i+:8];
      if (beat.keep[i]) count++;
    end
    want = beat.user.pkt_len < 128 ? int'(beat.user.pkt_len) : 128;
    expect_keep = '0;
    for (int i = 0; i < 128; i++) expect_keep[i] = i < count;
    walker.present = count;
    walker.pkt_len = int'(beat.user.pkt_len);
    walker.steps = 0;

    if (beat.user.mac_err != 0) begin
      result.outer_exc = EXC_MAC;
      return result;
    end
    if (beat.keep != expect_keep || count != want) begin
      result.outer_exc = EXC_KEEP;
      return result;
    end

    walker.exc = 0;
    walker.vxlan = 0;
    walker.walk_frame(0, BIG, walker.pkt_len, fields);
    result.outer = fields;
    result.outer_exc = EXC_W'(walker.exc);
    if (walker.exc == 0 && walker.vxlan) begin
      result.vxlan_v = walker.vxlan_flag;
      result.vni = walker.vxlan_flag ? walker.vni : '0;
      walker.exc = 0;
      walker.walk_frame(walker.inner_off, walker.inner_limit, walker.inner_end, fields);
      result.inner = fields;
      result.inner_exc = EXC_W'(walker.exc);
    end
    result.steps = 4'(walker.steps);
    return result;
  endfunction

  function int b8(int i);
    return i < present && i < 128 ? int'(data[i]) : 0;
  endfunction

  function int b16(int i);
    return (b8(i) << 8) | b8(i + 1);
  endfunction

  function bit [127:0] addr(int i, bit ipv6);
    bit [127:0] value;
    value = '0;
    for (int k = 0; k < (ipv6 ? 16 : 4); k++) value[127-8*k-:8] = 8'(b8(i + k));
    return value;
  endfunction

  // header [off, off + size) against the limit and the present bytes; 1 ends the walk
  function bit need(int off, int size, int limit);
    if (off + size > limit) begin
      exc = EXC_TRUNC;
      return 1'b1;
    end
    if (off + size > present) begin
      if (pkt_len <= 128) exc = EXC_TRUNC;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit out_of_steps();
    if (steps >= 8) return 1'b1;
    steps++;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // One Ethernet frame and what follows
  // ---------------------------------------------------------------------------

  // A walk carries two ends. Headers must lie below limit, the end of the
  // bytes that belong to this packet, while the IP lengths are compared with
  // region_end. The two differ only behind an outer first fragment, whose UDP
  // length describes the whole datagram (Header Parser sections 6 and 7).
  function void walk_frame(int off, int limit, int region_end, ref bw_fields_t f);
    int etype;
    int size;

    f = '0;
    if (out_of_steps()) return;
    if (need(off, 14, limit)) return;
    size = 14;
    etype = b16(off + 12);
    if (etype == 16'h88A8 || etype == 16'h8100) begin
      if (need(off, 18, limit)) return;
      f.vlan0_v = 1'b1;
      f.vlan0_tci = 16'(b16(off + 14));
      etype = b16(off + 16);
      size = 18;
      if (etype == 16'h8100) begin
        if (need(off, 22, limit)) return;
        f.vlan1_v = 1'b1;
        f.vlan1_tci = 16'(b16(off + 18));
        etype = b16(off + 20);
        size = 22;
      end
    end
    f.dmac_v = 1'b1;
    f.smac_v = 1'b1;
    for (int k = 0; k < 6; k++) begin
      f.dmac[47-8*k-:8] = 8'(b8(off + k));
      f.smac[47-8*k-:8] = 8'(b8(off + 6 + k));
    end
    f.etype_v = 1'b1;
    f.etype = 16'(etype);
    off += size;

    if (etype == 16'h0800) walk_ipv4(off, limit, region_end, f);
    else if (etype == 16'h86DD) walk_ipv6(off, limit, region_end, f);
    else exc = EXC_ETYPE;
  endfunction

  function void walk_ipv4(int off, int limit, int region_end, ref bw_fields_t f);
    int ihl;
    int total;
    int frag_word;
    int dgram_end;
    int walk_end;

    if (out_of_steps()) return;
    if (need(off, 20, limit)) return;
    if ((b8(off) >> 4) != 4) begin
      exc = EXC_IP_VER;
      return;
    end
    ihl = b8(off) & 15;
    if (ihl < 5) begin
      exc = EXC_IHL;
      return;
    end
    total = b16(off + 2);
    if (total < ihl * 4 || off + total > region_end) begin
      exc = EXC_IPV4_LEN;
      return;
    end
    dgram_end = off + total;
    walk_end = dgram_end < limit ? dgram_end : limit;
    if (need(off, ihl * 4, walk_end)) return;

    f.ipv4 = 1'b1;
    f.src_v = 1'b1;
    f.src = addr(off + 12, 1'b0);
    f.dst_v = 1'b1;
    f.dst = addr(off + 16, 1'b0);
    f.proto_v = 1'b1;
    f.proto = 8'(b8(off + 9));
    f.dscp_v = 1'b1;
    f.dscp = 6'(b8(off + 1) >> 2);
    f.ttl_v = 1'b1;
    f.ttl = 8'(b8(off + 8));
    frag_word = b16(off + 6);
    f.frag_v = 1'b1;
    f.frag_mf = frag_word[13];
    f.frag_off = 13'(frag_word);
    f.is_frag = f.frag_mf || f.frag_off != 0;
    if (f.frag_off != 0) return;

    walk_l4(off + ihl * 4, walk_end, dgram_end, int'(f.proto), f.frag_mf, f);
  endfunction

  function void walk_ipv6(int off, int limit, int region_end, ref bw_fields_t f);
    int payload;
    int dgram_end;
    int walk_end;
    int next;
    int count;
    int size;
    int frag_word;
    bit first_more;

    if (out_of_steps()) return;
    if (need(off, 40, limit)) return;
    if ((b8(off) >> 4) != 6) begin
      exc = EXC_IP_VER;
      return;
    end
    payload = b16(off + 4);
    if (off + 40 + payload > region_end) begin
      exc = EXC_IPV6_LEN;
      return;
    end
    dgram_end = off + 40 + payload;
    walk_end = dgram_end < limit ? dgram_end : limit;

    f.ipv6 = 1'b1;
    f.src_v = 1'b1;
    f.src = addr(off + 8, 1'b1);
    f.dst_v = 1'b1;
    f.dst = addr(off + 24, 1'b1);
    f.dscp_v = 1'b1;
    f.dscp = 6'(b16(off) >> 6);
    f.ttl_v = 1'b1;
    f.ttl = 8'(b8(off + 7));
    f.frag_v = 1'b1;
    next = b8(off + 6);
    off += 40;

    // extension chain
    count = 0;
    first_more = 1'b0;
    while ((next == 0 && count == 0) || next == 43 || next == 44 || next == 60) begin
      if (count == 4) begin
        exc = EXC_EXT_CHAIN;
        return;
      end
      if (out_of_steps()) return;
      if (need(off, 8, walk_end)) return;
      if (next == 44) begin
        frag_word = b16(off + 2);
        count++;
        f.ext_count = 3'(count);
        f.is_frag = 1'b1;
        f.frag_off = 13'(frag_word >> 3);
        f.frag_mf = frag_word[0];
        next = b8(off);
        if (f.frag_off != 0) begin
          f.proto_v = !(next == 0 || next == 43 || next == 44 || next == 60);
          f.proto = f.proto_v ? 8'(next) : 8'h00;
          return;
        end
        first_more = f.frag_mf;
        off += 8;
      end else begin
        size = (b8(off + 1) + 1) * 8;
        if (off + size > dgram_end) begin
          exc = EXC_EXT_LEN;
          return;
        end
        if (need(off, size, walk_end)) return;
        next = b8(off);
        off += size;
        count++;
        f.ext_count = 3'(count);
      end
    end
    f.proto_v = 1'b1;
    f.proto = 8'(next);

    walk_l4(off, walk_end, dgram_end, next, first_more, f);
  endfunction

  function void walk_l4(int off, int limit, int dgram_end, int proto, bit first_more,
                        ref bw_fields_t f);
    int doff;
    int length;
    int udp_end;

    if (proto == 6) begin
      if (out_of_steps()) return;
      if (need(off, 20, limit)) return;
      doff = b8(off + 12) >> 4;
      if (doff < 5 || (!first_more && off + 4 * doff > dgram_end)) begin
        exc = EXC_TCP_DOFF;
        return;
      end
      f.sport_v = 1'b1;
      f.sport = 16'(b16(off));
      f.dport_v = 1'b1;
      f.dport = 16'(b16(off + 2));
      f.tcp_flags_v = 1'b1;
      f.tcp_flags = 8'(b8(off + 13));
    end else if (proto == 17) begin
      if (out_of_steps()) return;
      if (need(off, 8, limit)) return;
      length = b16(off + 4);
      if (length < 8 || (!first_more && off + length > dgram_end)) begin
        exc = EXC_UDP_LEN;
        return;
      end
      f.sport_v = 1'b1;
      f.sport = 16'(b16(off));
      f.dport_v = 1'b1;
      f.dport = 16'(b16(off + 2));
      // the inner walk never enters VXLAN again
      if (!vxlan && f.dport == 16'd4789) begin
        udp_end = off + length;
        if (out_of_steps()) return;
        if (need(off + 8, 8, udp_end < limit ? udp_end : limit)) return;
        vxlan = 1'b1;
        vxlan_flag = (b8(off + 8) & 8'h08) != 0;
        vni = 24'({b16(off + 12), b8(off + 14)});
        inner_off = off + 16;
        inner_limit = udp_end < limit ? udp_end : limit;
        inner_end = udp_end;
      end
    end else if ((proto == 1 && f.ipv4) || (proto == 58 && f.ipv6)) begin
      if (out_of_steps()) return;
      if (need(off, 4, limit)) return;
      f.icmp_v = 1'b1;
      f.icmp_type = 8'(b8(off));
      f.icmp_code = 8'(b8(off + 1));
    end
  endfunction
endclass
