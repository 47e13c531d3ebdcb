#!/usr/bin/env python3
# =============================================================================
# gen_parse_corpus.py : header parser corpus from scapy packets
# =============================================================================
"""Write parse_corpus.txt, parse_first_fragment.txt and
parse_fragment_random.txt for the bw_hdr_parse unit testbench.

Packets are built with scapy. The expected result of every header comes from
a reference walk that dissects each header with scapy and applies the region,
truncation, fragment and exception rules of the parser specification. Run from
anywhere; the corpus is written beside this script.
"""

import logging
import os
import random
import sys

logging.getLogger("scapy.runtime").setLevel(logging.ERROR)

from scapy.all import conf  # noqa: E402
from scapy.layers.inet import ICMP, IP, TCP, UDP  # noqa: E402
from scapy.layers.inet6 import (  # noqa: E402
    ICMPv6EchoRequest,
    ICMPv6Unknown,
    IPv6,
    IPv6ExtHdrDestOpt,
    IPv6ExtHdrFragment,
    IPv6ExtHdrHopByHop,
    IPv6ExtHdrRouting,
)
from scapy.layers.l2 import Dot1AD, Dot1Q, Dot3, Ether  # noqa: E402
from scapy.layers.vxlan import VXLAN  # noqa: E402
from scapy.packet import Raw  # noqa: E402

conf.verb = 0

# =============================================================================
# Result layout, as bw_pkg packs bw_fields_t (first field on top)
# =============================================================================

FIELDS = [
    ("dmac_v", 1), ("dmac", 48), ("smac_v", 1), ("smac", 48),
    ("vlan0_v", 1), ("vlan0_tci", 16), ("vlan1_v", 1), ("vlan1_tci", 16),
    ("etype_v", 1), ("etype", 16), ("ipv4", 1), ("ipv6", 1),
    ("src_v", 1), ("src", 128), ("dst_v", 1), ("dst", 128),
    ("proto_v", 1), ("proto", 8), ("dscp_v", 1), ("dscp", 6),
    ("ttl_v", 1), ("ttl", 8), ("frag_v", 1), ("is_frag", 1),
    ("frag_off", 13), ("frag_mf", 1), ("ext_count", 3),
    ("sport_v", 1), ("sport", 16), ("dport_v", 1), ("dport", 16),
    ("tcp_flags_v", 1), ("tcp_flags", 8),
    ("icmp_v", 1), ("icmp_type", 8), ("icmp_code", 8),
]
FIELDS_W = sum(w for _, w in FIELDS)

EXC_NONE, EXC_MAC, EXC_TRUNC, EXC_KEEP = 0, 1, 2, 3
EXC_IHL, EXC_IPV4_LEN, EXC_IPV6_LEN, EXC_UDP_LEN = 4, 5, 6, 7
EXC_TCP_DOFF, EXC_EXT_LEN, EXC_EXT_CHAIN, EXC_ETYPE = 8, 9, 10, 11
EXC_IP_VER = 12

WINDOW = 128
MAX_STEPS = 4 * 2
MAX_EXT = 4
NO_HOLE = 255
VXLAN_PORT = 4789
EXT_TYPES = (0, 43, 44, 60)


def new_fields():
    return {name: 0 for name, _ in FIELDS}


def pack_fields(fields):
    value = 0
    for name, width in FIELDS:
        assert 0 <= fields[name] < (1 << width), name
        value = (value << width) | fields[name]
    return value


# =============================================================================
# Reference walk
# =============================================================================


class Stop(Exception):
    """The walk ends at this header, with an exception code or none."""

    def __init__(self, exc):
        super().__init__(exc)
        self.exc = exc


def proto_kind(nh, ipv6, first):
    if nh == 6:
        return "tcp"
    if nh == 17:
        return "udp"
    if nh == 1 and not ipv6:
        return "icmp"
    if nh == 58 and ipv6:
        return "icmp"
    if ipv6 and nh == 0 and first:
        return "ext"
    if ipv6 and nh in (43, 60):
        return "ext"
    if ipv6 and nh == 44:
        return "frag"
    return None


def ext_class(nh):
    return {0: IPv6ExtHdrHopByHop, 43: IPv6ExtHdrRouting, 60: IPv6ExtHdrDestOpt}[nh]


def addr4(text):
    return int.from_bytes(bytes(int(x) for x in text.split(".")), "big") << 96


def addr6(text):
    import ipaddress
    return int(ipaddress.IPv6Address(text))


def mac(text):
    return int(text.replace(":", ""), 16)


def tci(tag):
    return (tag.prio << 13) | (tag.dei << 12) | tag.vlan


def reference(window, pkt_len, mac_err, keep_count, keep_hole):
    """Expected parse result of one header beat."""
    res = {"outer": new_fields(), "inner": new_fields(), "vxlan_v": 0,
           "vni": 0, "outer_exc": EXC_NONE, "inner_exc": EXC_NONE, "steps": 0}
    present = min(pkt_len, WINDOW)
    if mac_err:
        res["outer_exc"] = EXC_MAC
        return res
    keep = (1 << keep_count) - 1
    if keep_hole != NO_HOLE:
        keep &= ~(1 << keep_hole)
    if keep != (1 << present) - 1:
        res["outer_exc"] = EXC_KEEP
        return res

    data = bytes(window[:present])
    # lim ends the bytes that may be walked, end is the region end that the
    # lengths are compared with. Behind an outer first fragment the UDP
    # length describes the whole datagram, so end passes lim there.
    walk = {"kind": "l2", "off": 0, "lim": pkt_len, "end": pkt_len, "inner": False,
            "first_more": False, "ext": 0, "nh": 0, "v4": False}

    def need(end):
        if end > walk["lim"]:
            raise Stop(EXC_TRUNC)
        if end > present:
            raise Stop(EXC_NONE)

    # zero tail so that scapy's optional fields never run out of bytes
    def head(off, size):
        return data[off:off + size] + bytes(64)

    def upper(got, nh, ipv6, first):
        kind = proto_kind(nh, ipv6, first)
        if kind is None or nh not in EXT_TYPES:
            got.update(proto_v=1, proto=nh)
        return kind

    while walk["kind"] is not None and res["steps"] < MAX_STEPS:
        res["steps"] += 1
        kind = walk["kind"]
        off = walk["off"]
        fields = res["inner"] if walk["inner"] else res["outer"]
        got = {}
        nxt = None
        try:
            if kind == "l2":
                need(off + 14)
                eth = Ether(data[off:off + 14])
                # scapy turns a type of 1500 or less into an 802.3 length
                etype = eth.len if isinstance(eth, Dot3) else eth.type
                size = 14
                tags = []
                if etype in (0x88A8, 0x8100):
                    need(off + 18)
                    tags.append(Dot1Q(data[off + 14:off + 18]))
                    etype = tags[0].type
                    size = 18
                    if etype == 0x8100:
                        need(off + 22)
                        tags.append(Dot1Q(data[off + 18:off + 22]))
                        etype = tags[1].type
                        size = 22
                if etype not in (0x0800, 0x86DD):
                    raise Stop(EXC_ETYPE)
                got.update(dmac_v=1, dmac=mac(eth.dst), smac_v=1, smac=mac(eth.src),
                           etype_v=1, etype=etype)
                if tags:
                    got.update(vlan0_v=1, vlan0_tci=tci(tags[0]))
                if len(tags) > 1:
                    got.update(vlan1_v=1, vlan1_tci=tci(tags[1]))
                nxt = "ipv4" if etype == 0x0800 else "ipv6"

            elif kind == "ipv4":
                need(off + 20)
                ip = IP(data[off:])
                if ip.version != 4:
                    raise Stop(EXC_IP_VER)
                if ip.ihl < 5:
                    raise Stop(EXC_IHL)
                if ip.len < ip.ihl * 4 or off + ip.len > walk["end"]:
                    raise Stop(EXC_IPV4_LEN)
                size = ip.ihl * 4
                need(off + size)
                mf = int(ip.flags.MF)
                got.update(ipv4=1, src_v=1, src=addr4(ip.src), dst_v=1, dst=addr4(ip.dst),
                           dscp_v=1, dscp=ip.tos >> 2, ttl_v=1, ttl=ip.ttl, frag_v=1,
                           is_frag=int(mf or ip.frag != 0), frag_off=ip.frag, frag_mf=mf,
                           ext_count=0, proto_v=1, proto=ip.proto)
                walk.update(lim=min(walk["lim"], off + ip.len), end=off + ip.len,
                            first_more=bool(mf and ip.frag == 0), ext=0, v4=True)
                nxt = None if ip.frag != 0 else proto_kind(ip.proto, False, False)

            elif kind == "ipv6":
                need(off + 40)
                ip = IPv6(data[off:off + 40])
                if ip.version != 6:
                    raise Stop(EXC_IP_VER)
                if off + 40 + ip.plen > walk["end"]:
                    raise Stop(EXC_IPV6_LEN)
                size = 40
                got.update(ipv6=1, src_v=1, src=addr6(ip.src), dst_v=1, dst=addr6(ip.dst),
                           dscp_v=1, dscp=ip.tc >> 2, ttl_v=1, ttl=ip.hlim, frag_v=1,
                           is_frag=0, frag_off=0, frag_mf=0, ext_count=0)
                walk.update(lim=min(walk["lim"], off + 40 + ip.plen), end=off + 40 + ip.plen,
                            first_more=False, ext=0, v4=False, nh=ip.nh)
                nxt = upper(got, ip.nh, True, True)

            elif kind in ("ext", "frag"):
                if walk["ext"] == MAX_EXT:
                    raise Stop(EXC_EXT_CHAIN)
                need(off + 8)
                if kind == "frag":
                    hdr = IPv6ExtHdrFragment(data[off:off + 8])
                    size = 8
                else:
                    hdr = ext_class(walk["nh"])(head(off, 8))
                    size = (hdr.len + 1) * 8
                    if off + size > walk["end"]:
                        raise Stop(EXC_EXT_LEN)
                    need(off + size)
                walk["ext"] += 1
                walk["nh"] = hdr.nh
                got["ext_count"] = walk["ext"]
                if kind == "frag":
                    got.update(is_frag=1, frag_off=hdr.offset, frag_mf=hdr.m)
                    walk["first_more"] = bool(hdr.offset == 0 and hdr.m)
                    if hdr.offset != 0:
                        if hdr.nh not in EXT_TYPES:
                            got.update(proto_v=1, proto=hdr.nh)
                        nxt = None
                    else:
                        nxt = upper(got, hdr.nh, True, False)
                else:
                    nxt = upper(got, hdr.nh, True, False)

            elif kind == "tcp":
                need(off + 20)
                tcp = TCP(data[off:off + 20])
                if tcp.dataofs < 5 or (not walk["first_more"]
                                       and off + 4 * tcp.dataofs > walk["end"]):
                    raise Stop(EXC_TCP_DOFF)
                size = 20
                got.update(sport_v=1, sport=tcp.sport, dport_v=1, dport=tcp.dport,
                           tcp_flags_v=1, tcp_flags=int(tcp.flags) & 0xFF)

            elif kind == "udp":
                need(off + 8)
                udp = UDP(data[off:off + 8])
                if udp.len < 8 or (not walk["first_more"] and off + udp.len > walk["end"]):
                    raise Stop(EXC_UDP_LEN)
                size = 8
                got.update(sport_v=1, sport=udp.sport, dport_v=1, dport=udp.dport)
                if not walk["inner"] and udp.dport == VXLAN_PORT:
                    walk["lim"] = min(walk["lim"], off + udp.len)
                    walk["end"] = off + udp.len
                    nxt = "vxlan"

            elif kind == "icmp":
                need(off + 4)
                if walk["v4"]:
                    icmp = ICMP(head(off, 4))
                else:
                    icmp = ICMPv6Unknown(head(off, 4))
                size = 4
                got.update(icmp_v=1, icmp_type=icmp.type, icmp_code=icmp.code)

            elif kind == "vxlan":
                need(off + 8)
                vx = VXLAN(data[off:off + 8])
                size = 8
                if int(vx.flags) & 0x08:
                    res["vxlan_v"] = 1
                    res["vni"] = vx.vni
                walk.update(inner=True, first_more=False)
                nxt = "l2"
            else:
                raise AssertionError(kind)
        except Stop as stop:
            if stop.exc != EXC_NONE:
                res["inner_exc" if walk["inner"] else "outer_exc"] = stop.exc
            break

        fields.update(got)
        walk["kind"] = nxt
        walk["off"] = off + size
    return res


# =============================================================================
# Packet builders
# =============================================================================

MAC_A = "02:00:00:00:00:0a"
MAC_B = "02:00:00:00:00:0b"


def eth(tags=0, rng=None, etype=None):
    rng = rng or random.Random(1)
    dst = "02:%02x:%02x:%02x:%02x:%02x" % tuple(rng.randrange(256) for _ in range(5))
    src = "06:%02x:%02x:%02x:%02x:%02x" % tuple(rng.randrange(256) for _ in range(5))
    layer = Ether(dst=dst, src=src) if etype is None else Ether(dst=dst, src=src, type=etype)
    if tags >= 1:
        first = Dot1AD if (tags == 2 and rng.random() < 0.7) else Dot1Q
        layer = layer / first(prio=rng.randrange(8), dei=rng.randrange(2), vlan=rng.randrange(4096))
    if tags >= 2:
        layer = layer / Dot1Q(prio=rng.randrange(8), dei=rng.randrange(2), vlan=rng.randrange(4096))
    return layer


def ip4(rng, **kw):
    args = dict(src="%d.%d.%d.%d" % tuple(rng.randrange(256) for _ in range(4)),
                dst="%d.%d.%d.%d" % tuple(rng.randrange(256) for _ in range(4)),
                tos=rng.randrange(256), ttl=rng.randrange(1, 256), id=rng.randrange(65536))
    args.update(kw)
    return IP(**args)


def ip6(rng, **kw):
    def rand_addr():
        return ":".join("%x" % rng.randrange(65536) for _ in range(8))
    args = dict(src=rand_addr(), dst=rand_addr(), tc=rng.randrange(256),
                hlim=rng.randrange(1, 256), fl=rng.randrange(1 << 20))
    args.update(kw)
    return IPv6(**args)


def l4(kind, rng, v6=False, dport=None, payload=8):
    body = Raw(bytes(rng.randrange(256) for _ in range(payload)))
    if kind == "tcp":
        flags = rng.randrange(256)
        return TCP(sport=rng.randrange(65536), dport=dport or rng.randrange(65536),
                   flags=flags, seq=rng.randrange(1 << 32)) / body
    if kind == "udp":
        return UDP(sport=rng.randrange(65536), dport=dport or rng.randrange(1, 4000)) / body
    if kind == "icmp":
        if v6:
            return ICMPv6EchoRequest(id=rng.randrange(65536)) / body
        return ICMP(type=rng.choice([0, 3, 8, 11]), code=rng.randrange(4)) / body
    return Raw(bytes(rng.randrange(256) for _ in range(payload + 8)))


def ext_chain(names, rng):
    layers = []
    for name in names:
        if name == "hbh":
            layers.append(IPv6ExtHdrHopByHop())
        elif name == "rt":
            layers.append(IPv6ExtHdrRouting(addresses=[]))
        elif name == "dst":
            layers.append(IPv6ExtHdrDestOpt())
        elif name == "frag":
            layers.append(IPv6ExtHdrFragment(id=rng.randrange(1 << 32)))
        elif name == "dst_long":
            from scapy.layers.inet6 import PadN
            layers.append(IPv6ExtHdrDestOpt(options=[PadN(optdata=b"\0" * 20)]))
    return layers


def stack(*layers):
    pkt = layers[0]
    for layer in layers[1:]:
        pkt = pkt / layer
    return pkt


def offsets(pkt):
    """Byte offset of every layer, by class name, first occurrence."""
    result = []
    total = len(bytes(pkt))
    layer = pkt
    while layer is not None and not isinstance(layer, type(None)):
        result.append((layer.__class__.__name__, total - len(bytes(layer))))
        layer = layer.payload if layer.payload else None
    return result


def find(pkt, name, nth=0):
    hits = [off for cls, off in offsets(pkt) if cls == name]
    return hits[nth]


# =============================================================================
# Corpus
# =============================================================================


class Corpus:
    def __init__(self):
        self.lines = []
        self.names = set()

    def add(self, name, raw, pkt_len=None, mac_err=0, keep_count=None, keep_hole=NO_HOLE,
            port=None):
        raw = bytes(raw)
        if pkt_len is None:
            pkt_len = len(raw)
        present = min(pkt_len, WINDOW)
        window = bytearray(raw[:WINDOW].ljust(WINDOW, b"\0"))
        for i in range(min(len(raw), WINDOW), WINDOW):
            window[i] = 0
        if keep_count is None:
            keep_count = present
        if port is None:
            port = len(self.lines) % 64
        base = name
        serial = 1
        while name in self.names:
            serial += 1
            name = "%s_%d" % (base, serial)
        self.names.add(name)
        res = reference(window, pkt_len, mac_err, keep_count, keep_hole)
        data_hex = window[::-1].hex()
        self.lines.append(
            "%d %d %d %d %d %s %d %d %d %d %06x %0*x %0*x %s" % (
                port, pkt_len, mac_err, keep_count, keep_hole, data_hex,
                res["outer_exc"], res["inner_exc"], res["steps"], res["vxlan_v"], res["vni"],
                (FIELDS_W + 3) // 4, pack_fields(res["outer"]),
                (FIELDS_W + 3) // 4, pack_fields(res["inner"]), name))
        return res


def set_byte(raw, index, value):
    raw = bytearray(raw)
    raw[index] = value & 0xFF
    return bytes(raw)


def set_word(raw, index, value):
    raw = bytearray(raw)
    raw[index:index + 2] = (value & 0xFFFF).to_bytes(2, "big")
    return bytes(raw)


def fit_lengths(raw, cut, l3, v6, udp=None):
    """Rewrite IP (and UDP) lengths so the datagram ends at cut."""
    if v6 and cut >= l3 + 40:
        raw = set_word(raw, l3 + 4, cut - l3 - 40)
    elif not v6 and cut >= l3 + 4:
        raw = set_word(raw, l3 + 2, cut - l3)
    if udp is not None and cut >= udp + 6:
        raw = set_word(raw, udp + 4, cut - udp)
    return raw[:cut]


def build(corpus):
    rng = random.Random(20240611)

    # valid traffic, every combination
    for tags in (0, 1, 2):
        for l3 in ("v4", "v4opt", "v6"):
            for kind in ("tcp", "udp", "icmp", "other", "nonext"):
                for copy in range(3):
                    r = random.Random(repr((tags, l3, kind, copy)))
                    v6 = l3 == "v6"
                    if v6:
                        nh = {"tcp": 6, "udp": 17, "icmp": 58, "other": 47, "nonext": 59}[kind]
                        net = ip6(r, nh=nh)
                    else:
                        proto = {"tcp": 6, "udp": 17, "icmp": 1, "other": 47, "nonext": 59}[kind]
                        opts = b"\x01" * (4 * r.randrange(1, 11)) if l3 == "v4opt" else b""
                        net = ip4(r, proto=proto, options=opts) if opts else ip4(r, proto=proto)
                    pkt = stack(eth(tags, r), net, l4(kind, r, v6))
                    corpus.add("valid_t%d_%s_%s" % (tags, l3, kind), pkt)

    # cross-family ICMP numbers are other protocols
    corpus.add("ipv6_proto1_other", stack(eth(0, rng), ip6(rng, nh=1), Raw(b"\x08\x00" * 8)))
    corpus.add("ipv4_proto58_other", stack(eth(0, rng), ip4(rng, proto=58), Raw(b"\x80\x00" * 8)))

    # IPv6 extension chains, 0 to 4 headers
    chains = [[], ["hbh"], ["rt"], ["dst"], ["frag"], ["hbh", "rt"], ["hbh", "dst", "rt"],
              ["rt", "frag", "dst"], ["hbh", "rt", "frag", "dst"], ["hbh", "dst", "rt", "dst"],
              ["dst_long", "rt"], ["rt", "rt", "rt", "rt"]]
    for chain in chains:
        for kind in ("tcp", "udp", "icmp", "other"):
            pkt = stack(eth(rng.randrange(3), rng), ip6(rng), *ext_chain(chain, rng),
                        l4(kind, rng, True))
            corpus.add("v6_ext%d_%s_%s" % (len(chain), "_".join(chain) or "none", kind), pkt)

    # hop-by-hop later in the chain is an upper-layer number
    corpus.add("v6_hbh_not_first", stack(eth(0, rng), ip6(rng), IPv6ExtHdrDestOpt(nh=0),
                                         Raw(b"\0" * 16)))

    # QinQ, IPv6, four extension headers and TCP
    corpus.add("qinq_v6_ext4_tcp", stack(eth(2, rng), ip6(rng),
                                         *ext_chain(["hbh", "rt", "frag", "dst"], rng),
                                         l4("tcp", rng, True)))

    # five extension headers
    for chain in (["hbh", "rt", "dst", "rt", "dst"], ["rt", "rt", "rt", "rt", "rt"],
                  ["hbh", "frag", "frag", "rt", "frag"]):
        corpus.add("v6_ext_chain5", stack(eth(0, rng), ip6(rng), *ext_chain(chain, rng),
                                          l4("tcp", rng, True)))

    # VXLAN, outer and inner families, inner L4
    for outer in ("v4", "v6", "v6ext"):
        for inner in ("v4", "v6"):
            for kind in ("tcp", "udp", "icmp", "other"):
                for flags in (0x08, 0x00):
                    if flags == 0 and kind != "tcp":
                        continue
                    r = random.Random(repr((outer, inner, kind, flags)))
                    if outer == "v4":
                        net = [ip4(r)]
                    elif outer == "v6":
                        net = [ip6(r)]
                    else:
                        net = [ip6(r)] + ext_chain(["hbh"], r)
                    inner_net = ip4(r) if inner == "v4" else ip6(r)
                    if kind == "other":
                        inner_net.setfieldval("proto" if inner == "v4" else "nh", 132)
                    pkt = stack(eth(r.randrange(3), r), *net,
                                UDP(sport=r.randrange(65536), dport=VXLAN_PORT),
                                VXLAN(flags=flags, vni=r.randrange(1 << 24)),
                                eth(r.randrange(3), r), inner_net,
                                l4(kind, r, inner == "v6", payload=4))
                    corpus.add("vxlan_%s_%s_%s_f%02x" % (outer, inner, kind, flags), pkt)

    # QinQ, VXLAN over IPv4, inner TCP
    corpus.add("qinq_vxlan_v4_tcp", stack(eth(2, rng), ip4(rng), UDP(dport=VXLAN_PORT),
                                          VXLAN(vni=0xABCDEF), eth(0, rng), ip4(rng),
                                          l4("tcp", rng)))

    # budget: the inner TCP would be the ninth step
    corpus.add("budget_inner_l4_step9", stack(eth(0, rng), ip4(rng), UDP(dport=VXLAN_PORT),
                                              VXLAN(vni=7), eth(0, rng), ip6(rng),
                                              *ext_chain(["hbh", "dst"], rng),
                                              l4("tcp", rng, True, payload=0)))
    corpus.add("budget_vxlan_step8", stack(eth(0, rng), ip6(rng),
                                           *ext_chain(["hbh", "rt", "dst", "rt"], rng),
                                           UDP(dport=VXLAN_PORT), VXLAN(vni=9), eth(0, rng),
                                           ip4(rng), l4("udp", rng)))

    # truncation at every header boundary, packet ending inside the window
    bases = [
        ("eth_v4_tcp", stack(eth(0, rng), ip4(rng), l4("tcp", rng, payload=0)), False, None),
        ("qinq_v6_ext_udp", stack(eth(2, rng), ip6(rng), *ext_chain(["hbh", "frag"], rng),
                                  l4("udp", rng, True, payload=0)), True, None),
        ("dot1q_v4opt_icmp", stack(eth(1, rng), ip4(rng, options=b"\x01" * 8),
                                   l4("icmp", rng, payload=0)), False, None),
        ("vxlan_v4_v6_tcp", stack(eth(0, rng), ip4(rng), UDP(dport=VXLAN_PORT), VXLAN(vni=5),
                                  eth(1, rng), ip6(rng), l4("tcp", rng, True, payload=0)),
         False, 34),
    ]
    for name, pkt, v6, udp in bases:
        raw = bytes(pkt)
        l3 = find(pkt, "IPv6" if v6 else "IP")
        for cut in range(0, len(raw) + 1):
            if cut == len(raw) or cut % 2 == 0 or name == "eth_v4_tcp":
                corpus.add("trunc_raw_%s_%d" % (name, cut), raw[:cut])
                corpus.add("trunc_fit_%s_%d" % (name, cut), fit_lengths(raw, cut, l3, v6, udp))

    # bad IHL, version and lengths
    base = bytes(stack(eth(0, rng), ip4(rng), l4("udp", rng)))
    for ihl in range(0, 5):
        corpus.add("bad_ihl_%d" % ihl, set_byte(base, 14, 0x40 | ihl))
    corpus.add("ihl_past_total", set_word(base, 16, 18))
    corpus.add("v4_total_below_ihl", set_word(set_byte(base, 14, 0x46), 16, 20))
    corpus.add("v4_total_past_pkt", set_word(base, 16, len(base) - 14 + 1))
    corpus.add("v4_version6", set_byte(base, 14, 0x65))
    base6 = bytes(stack(eth(0, rng), ip6(rng), l4("tcp", rng, True)))
    corpus.add("v6_version4", set_byte(base6, 14, 0x45))
    corpus.add("v6_payload_past_pkt", set_word(base6, 18, len(base6) - 54 + 1))
    corpus.add("udp_len_below_8", set_word(base, 38, 7))
    corpus.add("udp_len_zero", set_word(base, 38, 0))
    corpus.add("udp_len_past_datagram", set_word(base, 38, len(base) - 34 + 1))
    tcp4 = bytes(stack(eth(0, rng), ip4(rng), l4("tcp", rng, payload=4)))
    for doff in (0, 4, 5, 6, 15):
        corpus.add("tcp_doff_%d" % doff, set_byte(tcp4, 46, (doff << 4) | (tcp4[46] & 0xF)))
    ext = stack(eth(0, rng), ip6(rng), IPv6ExtHdrDestOpt(), l4("udp", rng, True, payload=0))
    raw = bytes(ext)
    corpus.add("ext_len_past_datagram", set_byte(raw, 55, 3))
    corpus.add("ext_len_at_datagram", set_byte(set_word(raw, 18, 32), 55, 3)[:54 + 32])
    corpus.add("ext_fixed_past_datagram", set_word(raw, 18, 4)[:58])

    # unknown ethertypes and tag order
    for etype in (0x0806, 0x88CC, 0x8847, 0x0000, 0xFFFF):
        corpus.add("etype_%04x" % etype, stack(eth(0, rng, etype=etype), Raw(b"\0" * 40)))
    corpus.add("etype_third_tag", stack(eth(2, rng), Dot1Q(vlan=3), ip4(rng), l4("udp", rng)))
    corpus.add("etype_stag_second", stack(eth(0, rng), Dot1Q(vlan=3), Dot1AD(vlan=4), ip4(rng),
                                          l4("udp", rng)))
    corpus.add("etype_ctag_ctag", stack(Ether(dst=MAC_A, src=MAC_B), Dot1Q(vlan=1),
                                        Dot1Q(vlan=2), ip4(rng), l4("tcp", rng)))

    # MAC errors and keep
    good = bytes(stack(eth(1, rng), ip4(rng), l4("tcp", rng)))
    for bit in range(4):
        corpus.add("mac_err_bit%d" % bit, good, mac_err=1 << bit)
    corpus.add("mac_err_and_keep", good, mac_err=0xF, keep_count=3)
    corpus.add("keep_short", good, keep_count=len(good) - 1)
    corpus.add("keep_long", good, keep_count=len(good) + 1)
    corpus.add("keep_hole", good, keep_hole=20)
    corpus.add("keep_hole_last", good, keep_hole=len(good) - 1)
    corpus.add("keep_zero", good, keep_count=0)
    long_pkt = bytes(stack(eth(0, rng), ip4(rng), l4("udp", rng, payload=200)))
    corpus.add("keep_long_pkt_short", long_pkt, keep_count=100)
    corpus.add("keep_long_pkt_full", long_pkt)
    corpus.add("empty_packet", b"", pkt_len=0)

    # padding after a short IPv4 datagram
    for proto, tail in ((1, bytes(ICMP(type=8))), (17, bytes(UDP(dport=VXLAN_PORT, len=24)))):
        pkt = stack(eth(0, rng), ip4(rng, proto=proto, len=20), Raw(tail + b"\0" * 26))
        corpus.add("padding_proto%d" % proto, pkt)
    pkt = stack(eth(0, rng), ip4(rng, len=28), l4("udp", rng, payload=0), Raw(b"\0" * 18))
    corpus.add("padding_after_udp", pkt)

    # IPv4 fragments
    for kind in ("tcp", "udp", "icmp"):
        first = stack(eth(0, rng), ip4(rng, flags="MF", frag=0), l4(kind, rng))
        corpus.add("v4_first_frag_%s" % kind, first)
        for off in (1, 185, 8191):
            corpus.add("v4_nonfirst_frag_%s_%d" % (kind, off),
                       stack(eth(0, rng), ip4(rng, flags="MF", frag=off, proto=6 if kind == "tcp"
                                              else 17 if kind == "udp" else 1),
                             Raw(bytes(24))))
        corpus.add("v4_last_frag_%s" % kind,
                   stack(eth(0, rng), ip4(rng, flags=0, frag=100, proto=17), Raw(bytes(24))))
    pkt = stack(eth(0, rng), ip4(rng, flags="MF", frag=0), UDP(sport=1, dport=53, len=1400),
                Raw(bytes(16)))
    corpus.add("v4_first_frag_udp_len_past_fragment", pkt)
    pkt = stack(eth(0, rng), ip4(rng, flags="MF", frag=0),
                TCP(dataofs=15, flags="S"))
    corpus.add("v4_first_frag_tcp_doff_past_fragment", pkt)
    pkt = stack(eth(0, rng), ip4(rng, flags=0, frag=0), UDP(sport=1, dport=53, len=1400),
                Raw(bytes(16)))
    corpus.add("v4_unfragmented_udp_len_past", pkt)
    pkt = stack(eth(0, rng), ip4(rng, flags="MF", frag=0), UDP(dport=VXLAN_PORT, len=1400),
                VXLAN(vni=11), eth(0, rng), ip4(rng), l4("tcp", rng))
    corpus.add("v4_first_frag_vxlan", pkt)

    # IPv6 fragments
    for off, more in ((0, 1), (0, 0), (1, 1), (100, 0)):
        for nh_name in ("udp", "tcp", "dst", "icmp"):
            nh = {"udp": 17, "tcp": 6, "dst": 60, "icmp": 58}[nh_name]
            frag = IPv6ExtHdrFragment(offset=off, m=more, nh=nh, id=rng.randrange(1 << 30))
            if nh_name == "dst":
                tail = [IPv6ExtHdrDestOpt(), l4("udp", rng, True)]
            else:
                tail = [l4(nh_name, rng, True)]
            if nh_name == "udp" and off == 0 and more:
                tail = [UDP(dport=53, len=3000), Raw(bytes(8))]
            corpus.add("v6_frag_o%d_m%d_%s" % (off, more, nh_name),
                       stack(eth(0, rng), ip6(rng), frag, *tail))
    corpus.add("v6_nonfirst_frag_then_hbh", stack(eth(0, rng), ip6(rng),
                                                  IPv6ExtHdrFragment(offset=8, nh=0),
                                                  Raw(bytes(16))))

    # VXLAN with bad inner headers
    def vxlan_pkt(inner_layers, udp_len=None, r=rng):
        udp = UDP(dport=VXLAN_PORT) if udp_len is None else UDP(dport=VXLAN_PORT, len=udp_len)
        return stack(eth(0, r), ip4(r), udp, VXLAN(vni=r.randrange(1 << 24)), *inner_layers)

    corpus.add("vxlan_inner_etype", vxlan_pkt([eth(0, rng, etype=0x0806), Raw(bytes(40))]))
    raw = bytes(vxlan_pkt([eth(0, rng), ip4(rng), l4("tcp", rng)]))
    corpus.add("vxlan_inner_ihl3", set_byte(raw, 64, 0x43))
    corpus.add("vxlan_inner_version", set_byte(raw, 64, 0x65))
    corpus.add("vxlan_inner_total_past_udp", set_word(raw, 66, len(raw) - 64 + 1))
    corpus.add("vxlan_inner_tcp_doff", set_byte(raw, 84 + 12, 0x30))
    raw = bytes(vxlan_pkt([eth(0, rng), ip4(rng), l4("udp", rng)]))
    corpus.add("vxlan_inner_udp_len", set_word(raw, 84 + 4, 4))
    corpus.add("vxlan_inner_trunc_udp_len", vxlan_pkt([eth(0, rng), ip4(rng), l4("tcp", rng)],
                                                       udp_len=8 + 8 + 14 + 10))
    corpus.add("vxlan_header_past_udp", vxlan_pkt([eth(0, rng), ip4(rng)], udp_len=12))
    corpus.add("vxlan_inner_l2_past_udp", vxlan_pkt([eth(0, rng), ip4(rng)], udp_len=20))
    raw = bytes(vxlan_pkt([eth(0, rng), ip6(rng), IPv6ExtHdrDestOpt(), l4("udp", rng, True)]))
    corpus.add("vxlan_inner_ext_len", set_byte(raw, 104 + 1, 6))
    corpus.add("vxlan_inner_udp_vxlan_port", vxlan_pkt([eth(0, rng), ip4(rng),
                                                        UDP(dport=VXLAN_PORT), VXLAN(vni=1),
                                                        Raw(bytes(20))]))

    # headers continuing past byte 128
    def long(layers, extra=300):
        return stack(*layers, Raw(bytes(rng.randrange(256) for _ in range(extra))))

    pkt = long([eth(0, rng), ip6(rng), IPv6ExtHdrHopByHop(), IPv6ExtHdrDestOpt(),
                IPv6ExtHdrRouting(addresses=["::1", "::2"]), IPv6ExtHdrDestOpt(),
                l4("tcp", rng, True)])
    corpus.add("long_v6_upper_past_128", pkt)
    pkt = long([eth(0, rng), ip6(rng), IPv6ExtHdrHopByHop(), IPv6ExtHdrRouting(
        addresses=["::%x" % i for i in range(1, 7)]), l4("tcp", rng, True)])
    corpus.add("long_v6_ext_across_128", pkt)
    pkt = long([eth(0, rng), ip6(rng), IPv6ExtHdrRouting(addresses=["::1", "::2", "::3",
                                                                    "::4"]),
                IPv6ExtHdrDestOpt(), l4("udp", rng, True)])
    corpus.add("long_v6_udp_across_128", pkt)
    for tags in range(3):
        for words in range(0, 11):
            pkt = long([eth(tags, rng), ip4(rng, options=b"\x01" * 4 * words) if words
                        else ip4(rng), UDP(dport=VXLAN_PORT), VXLAN(vni=3), eth(1, rng),
                        ip6(rng), l4("tcp", rng, True)])
            raw = bytes(pkt)
            udp = find(pkt, "UDP")
            raw = set_word(raw, udp + 4, len(raw) - udp)
            raw = set_word(raw, find(pkt, "IP") + 2, len(raw) - find(pkt, "IP"))
            corpus.add("long_vxlan_inner_across_128_t%d_o%d" % (tags, words), raw)
    pkt = long([eth(0, rng), ip4(rng), l4("tcp", rng)], extra=1400)
    corpus.add("long_v4_tcp_1500", pkt)
    raw = bytes(long([eth(0, rng), ip6(rng), IPv6ExtHdrDestOpt(), l4("udp", rng, True)]))
    corpus.add("long_ext_len_past_datagram", set_byte(set_word(raw, 18, 100), 55, 20))
    corpus.add("long_ext_len_past_128", set_byte(raw, 55, 20))

    # random valid mixes
    for index in range(150):
        r = random.Random(1000 + index)
        tags = r.randrange(3)
        if r.random() < 0.5:
            net = [ip4(r, options=b"\x01" * 4 * r.randrange(0, 3))] if r.random() < 0.3 \
                else [ip4(r)]
            v6 = False
        else:
            names = [r.choice(["rt", "dst", "frag"]) for _ in range(r.randrange(0, 4))]
            if names and r.random() < 0.5:
                names[0] = "hbh"
            net = [ip6(r), *ext_chain(names, r)]
            v6 = True
        kind = r.choice(["tcp", "udp", "icmp", "other", "vxlan"])
        if kind == "vxlan":
            inner_v6 = r.random() < 0.5
            tail = [UDP(sport=r.randrange(65536), dport=VXLAN_PORT),
                    VXLAN(vni=r.randrange(1 << 24)), eth(r.randrange(3), r),
                    ip6(r) if inner_v6 else ip4(r),
                    l4(r.choice(["tcp", "udp", "icmp"]), r, inner_v6)]
        else:
            tail = [l4(kind, r, v6, payload=r.randrange(0, 64))]
        pkt = stack(eth(tags, r), *net, *tail)
        corpus.add("mix_%03d" % index, pkt, port=r.randrange(64))


# =============================================================================
# VXLAN in outer first fragments
# =============================================================================

WHOLE_UDP = 1408
FRAG_ID = 0x5A5A0001
INNER_HEAD = 8 + 8 + 14


def fragment_tunnel(seed, outer, inner, kind, first=True, udp_len=WHOLE_UDP, excess=0,
                    payload=6, doff=5):
    """VXLAN behind an outer first fragment whose UDP length and inner lengths
    describe the whole datagram, or the unfragmented twin with every length
    taken from the bytes. excess is added to the inner IP length."""
    r = random.Random(seed)
    if outer == "v4":
        net = [ip4(r, flags="MF" if first else 0, frag=0)]
    else:
        net = [ip6(r)]
        if first:
            net.append(IPv6ExtHdrFragment(offset=0, m=1, id=FRAG_ID))
    udp = UDP(sport=r.randrange(1024, 65536), dport=VXLAN_PORT)
    vxlan = VXLAN(flags=0x08, vni=r.randrange(1 << 24))
    inner_net = ip4(r) if inner == "v4" else ip6(r)
    body = Raw(bytes(r.randrange(256) for _ in range(payload)))
    if kind == "tcp":
        upper = TCP(sport=r.randrange(1024, 65536), dport=r.choice([80, 443, 8080]),
                    flags=r.randrange(256), seq=r.randrange(1 << 32), dataofs=doff)
    else:
        upper = UDP(sport=r.randrange(1024, 65536), dport=r.choice([53, 123, 4000]))
    if first:
        udp.len = udp_len
        total = udp_len - INNER_HEAD + excess
        if inner == "v4":
            inner_net.len = total
            l3_payload = total - 20
        else:
            inner_net.plen = total - 40
            l3_payload = total - 40
        if kind == "udp":
            upper.len = l3_payload
    return stack(eth(0, r), *net, udp, vxlan, eth(0, r), inner_net, upper, body)


def build_first_fragment(corpus):
    for outer in ("v4", "v6"):
        for inner in ("v4", "v6"):
            for kind in ("tcp", "udp"):
                name = "ffrag_vxlan_%s_%s_%s" % (outer, inner, kind)
                seed = repr((outer, inner, kind))
                corpus.add(name, fragment_tunnel(seed, outer, inner, kind))
                corpus.add(name + "_twin", fragment_tunnel(seed, outer, inner, kind, first=False))
                # the inner IPv6 base header of these crosses byte 128
                if outer == "v6" and inner == "v6":
                    continue

                # inner IP length one past the UDP payload end, or well short of it
                corpus.add(name + "_inner_past_udp",
                           fragment_tunnel(seed, outer, inner, kind, excess=1))
                corpus.add(name + "_inner_short",
                           fragment_tunnel(seed, outer, inner, kind, excess=-600))

                # trailing bytes after the fragment, a copy of its inner headers
                raw = bytes(fragment_tunnel(seed, outer, inner, kind))
                l3 = 14 + (20 if outer == "v4" else 48)
                inner_l3 = l3 + 8 + 8 + 14
                corpus.add(name + "_padded", raw + raw[inner_l3:inner_l3 + 16])

                # the fragment ends inside the inner L4 header, its rest trails
                inner_l4 = inner_l3 + (20 if inner == "v4" else 40)
                cut = inner_l4 + 6
                if outer == "v4":
                    corpus.add(name + "_cut_l4", set_word(raw, 14 + 2, cut - 14))
                else:
                    corpus.add(name + "_cut_l4", set_word(raw, 14 + 4, cut - 54))

    # inner TCP options past this fragment, UDP length short of the inner
    # headers, and windows of long first fragments
    seed = repr(("v4", "v4", "tcp", 15))
    corpus.add("ffrag_vxlan_v4_v4_tcp_doff15",
               fragment_tunnel(seed, "v4", "v4", "tcp", doff=15))
    corpus.add("ffrag_vxlan_v4_v4_tcp_udp_short",
               fragment_tunnel(seed, "v4", "v4", "tcp", udp_len=INNER_HEAD + 10))
    for outer in ("v4", "v6"):
        for inner in ("v4", "v6"):
            seed = repr((outer, inner, "long"))
            corpus.add("ffrag_vxlan_%s_%s_tcp_long" % (outer, inner),
                       fragment_tunnel(seed, outer, inner, "tcp", payload=400))


# =============================================================================
# Random fragments around VXLAN
# =============================================================================

RANDOM_FRAGMENT_SEED = "fragment_edges_first"
RANDOM_FRAGMENT_COUNT = 800
PAD_KINDS = ("mark", "copy", "random")


def random_fragment(r, index):
    """A VXLAN tunnel in a first, middle, last or whole outer datagram, with
    random UDP and inner IP lengths, the outer datagram cut short and
    followed by padding, or continued past the window. Returns the name, the
    bytes and pkt_len."""
    outer = r.choice(["v4", "v6"])
    inner = r.choice(["v4", "v6"])
    kind = r.choice(["tcp", "tcp", "udp", "udp", "icmp"])
    place = r.choice(["first", "first", "first", "middle", "last", "whole"])
    tags = r.choice([0, 0, 1, 2])
    inner_tags = r.choice([0, 0, 1])
    more = place in ("first", "middle")
    offset = 0 if place in ("first", "whole") else r.randrange(1, 8192)

    # outer network layers, IPv6 with up to one option header and one or two
    # fragment headers, of which the last decides
    if outer == "v4":
        net = [ip4(r, flags="MF" if more else 0, frag=offset)]
    else:
        net = [ip6(r)]
        if r.random() < 0.3:
            net.append(IPv6ExtHdrDestOpt())
        if r.random() < 0.2:
            net.append(IPv6ExtHdrFragment(offset=r.choice([0, r.randrange(1, 8192)]),
                                          m=r.randrange(2), id=r.randrange(1 << 32)))
        net.append(IPv6ExtHdrFragment(offset=offset, m=int(more), id=r.randrange(1 << 32)))
    dport = VXLAN_PORT if r.random() < 0.9 else r.randrange(1, 4000)
    udp = UDP(sport=r.randrange(1024, 65536), dport=dport)
    vxlan = VXLAN(flags=0x08 if r.random() < 0.9 else 0x00, vni=r.randrange(1 << 24))
    inner_net = ip4(r) if inner == "v4" else ip6(r)
    upper = l4(kind, r, inner == "v6", payload=r.randrange(0, 24))
    pkt = stack(eth(tags, r), *net, udp, vxlan, eth(inner_tags, r), inner_net, upper)
    raw = bytes(pkt)
    l3 = 14 + 4 * tags
    udp_off = find(pkt, "UDP")
    inner_l3 = udp_off + 8 + 8 + 14 + 4 * inner_tags
    inner_l4 = inner_l3 + (20 if inner == "v4" else 40)

    # UDP payload end: the whole datagram, this frame, or short of it
    udp_kind = r.choice(["whole", "whole", "frame", "short"])
    if udp_kind == "whole":
        udp_end = len(raw) + 8 * r.randrange(1, 200)
    elif udp_kind == "frame":
        udp_end = len(raw)
    else:
        udp_end = r.randrange(udp_off + 4, len(raw))
    raw = set_word(raw, udp_off + 4, udp_end - udp_off)

    # inner IP and UDP lengths up to the UDP payload end, some past it
    excess = r.choice([0, 0, 0, 1, r.randrange(2, 64), -r.randrange(1, 30)])
    inner_end = udp_end + excess
    if inner_end - inner_l3 >= 40:
        if inner == "v4":
            raw = set_word(raw, inner_l3 + 2, inner_end - inner_l3)
        else:
            raw = set_word(raw, inner_l3 + 4, inner_end - inner_l3 - 40)
        if kind == "udp" and r.random() < 0.8:
            raw = set_word(raw, inner_l4 + 4, inner_end - inner_l4 + r.choice([0, 0, 0, 1]))

    # outer datagram end: this frame, cut short and padded, or long
    end_kind = r.choice(["frame", "cut", "cut", "cut", "long"])
    pkt_len = len(raw)
    if end_kind == "cut":
        stop = r.randrange(udp_off, min(len(raw), WINDOW - 1) + 1)
        count = r.randrange(0, WINDOW + 8 - stop)
        pad = r.choice(PAD_KINDS)
        if pad == "mark":
            tail = bytes(0xA0 + i % 16 for i in range(count))
        elif pad == "copy":
            tail = (raw[inner_l3:] + bytes(count))[:count]
        else:
            tail = bytes(r.randrange(1, 256) for _ in range(count))
        raw = raw[:stop] + tail
        pkt_len = len(raw)
    elif end_kind == "long":
        stop = pkt_len = r.randrange(WINDOW + 1, 1600)
        raw = raw + bytes(r.randrange(256) for _ in range(max(0, WINDOW - len(raw))))
    else:
        stop = len(raw)
        end_kind = "frame"
    if outer == "v4":
        raw = set_word(raw, l3 + 2, stop - l3)
    else:
        raw = set_word(raw, l3 + 4, stop - l3 - 40)
    name = "rfrag_%03d_%s_%s_%s_%s_udp_%s_%s" % (index, outer, place, inner, kind, udp_kind,
                                                 end_kind)
    return name, raw, pkt_len


def build_fragment_random(corpus):
    r = random.Random(RANDOM_FRAGMENT_SEED)
    codes = {}
    for index in range(RANDOM_FRAGMENT_COUNT):
        name, raw, pkt_len = random_fragment(r, index)
        res = corpus.add(name, raw, pkt_len=pkt_len, port=r.randrange(64))
        key = (res["outer_exc"], res["inner_exc"])
        codes[key] = codes.get(key, 0) + 1
    print("random fragments by (outer, inner) code: %s" % dict(sorted(codes.items())))


def write(corpus, name):
    path = os.path.join(os.path.dirname(os.path.abspath(__file__)), name)
    with open(path, "w") as handle:
        handle.write("# port pkt_len mac_err keep_count keep_hole data(byte 127 first) "
                     "outer_exc inner_exc steps vxlan_v vni outer_fields inner_fields name\n")
        for line in corpus.lines:
            handle.write(line + "\n")
    print("%d headers written to %s" % (len(corpus.lines), path))


def main():
    corpus = Corpus()
    build(corpus)
    write(corpus, "parse_corpus.txt")
    fragments = Corpus()
    build_first_fragment(fragments)
    write(fragments, "parse_first_fragment.txt")
    randoms = Corpus()
    build_fragment_random(randoms)
    write(randoms, "parse_fragment_random.txt")
    return 0


if __name__ == "__main__":
    sys.exit(main())
