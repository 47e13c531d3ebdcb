.. ============================================================================
.. hdr_parse.rst : header parser section of the specification
.. ============================================================================

==========================
Header Parser (hdr_parse)
==========================

1. Design
=========

The header parser walks the 128-byte header window of every header slot and
returns the outer and VXLAN inner fields of ``bw_parse_t`` with one exception
code for each. It is a fixed pipeline of ``LAT_PARSE`` = 10 register stages
that accepts one slot per cycle and never stalls. Maintenance slots and
bubbles pass through unchanged beside the headers, and ``slot_o`` is
``slot_i`` delayed by exactly 10 cycles.

The walk has at most eight steps, one per stage. Each step decodes the header
that starts at byte 0 of its window, checks it, writes its fields, and shifts
the window left by the header size so that the next header starts at byte 0
of the next stage. Every header size is even, so the shift is a barrel shifter
over byte pairs with one 2:1 level per size bit. No step selects bytes at a
variable offset in any other way.

The stages are listed below.

=======  ==================  =================================================
Stage    Module              Work
=======  ==================  =================================================
0        ``bw_hdr_entry``    MAC error and keep checks, window register
1 to 8   ``bw_hdr_step``     One walk step each (step 1 is always the outer L2)
9        ``bw_hdr_result``   Result register
=======  ==================  =================================================

``bw_hdr_parse`` connects the stages and holds the slot delay line.

A step can only see headers that start at or beyond the lowest offset its
step number allows (14 bytes for step 2, 34 for step 3, then 42, 50, 64, 84
and 94). Stage s therefore keeps only the window bytes below 128 minus that
offset.

2. Ports
========

The ports are listed below. The unit has no table bank and no configuration
dependence.

=============  =====  ===================  ====================================
Port           Dir    Type                 Description
=============  =====  ===================  ====================================
``clk``        in     logic                Clock
``rst_n``      in     logic                Asynchronous reset, active low
``slot_i``     in     ``bw_slot_t``        Slot entering the unit
``beat_i``     in     ``bw_beat_t``        Header window, keep and tuser
``slot_o``     out    ``bw_slot_t``        ``slot_i`` 10 cycles later
``parse_o``    out    ``bw_parse_t``       Result, valid with ``slot_o.hdr``
=============  =====  ===================  ====================================

Only header slots update ``parse_o``. Its content beside any other slot is
undefined.

3. Walk
=======

3.1 Headers
-----------

Each step takes one header. The L2 step takes Ethernet II with up to two
tags. The first tag has TPID 0x88A8 or 0x8100, and a second tag (TPID 0x8100
only) may follow the first. The ethertype after the tags selects IPv4
(0x0800) or IPv6 (0x86DD).

The header kinds and the bytes each must have present are listed below.

===================  ==================================  ======================
Header               Entered on                          Size in bytes
===================  ==================================  ======================
Ethernet and tags    Walk start, VXLAN                   14, plus 4 per tag
IPv4                 Ethertype 0x0800                    IHL x 4 (20 checked
                                                         first)
IPv6                 Ethertype 0x86DD                    40
Hop-by-hop           Next header 0, directly after IPv6  (len + 1) x 8 (8
                                                         checked first)
Routing, dest. opts  Next header 43 or 60 after IPv6     (len + 1) x 8 (8
                     or an extension header              checked first)
Fragment             Next header 44, same places         8
TCP                  Protocol 6                          20
UDP                  Protocol 17                         8
ICMP                 Protocol 1 after IPv4               4
ICMPv6               Next header 58 after IPv6           4
VXLAN                Outer UDP destination port 4789     8
===================  ==================================  ======================

After VXLAN the walk continues with the inner Ethernet, inner IP and inner L4
under the same rules. There is no VXLAN inside VXLAN. An IPv4 header with a
nonzero fragment offset ends the walk. Any other protocol number ends the walk
with ``proto`` valid and the L4 fields invalid, without exception. Next
header 59 is such a number, and so is next header 0 anywhere but directly
after the IPv6 base header.

3.2 Step budget
---------------

The walk stops after eight steps. A legal header that would need a ninth step
is not an exception, and the fields it would have supplied stay invalid.
QinQ with IPv6, four extension headers and TCP takes seven steps, and QinQ
with VXLAN over IPv4 and inner TCP takes seven. ``steps`` counts every step
that examined a header, including one that raised an exception or found its
header cut off. A MAC or keep exception leaves it at 0.

4. Fields
=========

Each field of ``bw_fields_t`` has a valid bit. A field is valid only when its
header was walked without exception and lies inside the parsed, present
region. A header that raises an exception or is cut off supplies no field,
and the fields of earlier headers stay valid. Every field whose valid bit is
clear reads as zero.

The field sources are listed below.

================  =============================================================
Field             Source
================  =============================================================
``dmac, smac``    Ethernet destination and source address
``vlan0_tci``     TCI of the first tag
``vlan1_tci``     TCI of the second tag
``etype``         Ethertype after the tags
``ipv4, ipv6``    The IPv4 or IPv6 base header was walked
``src, dst``      IP addresses, IPv4 in bits 127:96 with zeros below
``proto``         IPv4 protocol, or the first IPv6 next header that is not an
                  extension header, valid when the header that holds it was
                  walked
``dscp``          TOS bits 7:2, or traffic class bits 7:2
``ttl``           TTL, or hop limit
``frag_v``        Set whenever an IP base header was walked
``is_frag``       IPv4 MF or nonzero offset, or an IPv6 fragment header walked
``frag_off``      IPv4 fragment offset, or that of the fragment header
``frag_mf``       IPv4 MF, or the M flag of the fragment header
``ext_count``     IPv6 extension headers walked in this chain
``sport, dport``  TCP or UDP ports
``tcp_flags``     TCP byte 13
``icmp_type``     ICMP or ICMPv6 type and code (``icmp_v``)
================  =============================================================

``vxlan_v`` is set and ``vni`` holds bytes 4 to 6 of the VXLAN header when its
I flag (0x08 in byte 0) is set. The inner walk proceeds whether or not the
flag is set. ``port`` and ``pkt_len`` are copied from tuser.

5. Region and truncation
========================

P is the number of bytes marked by keep, which must equal min(pkt_len, 128).
The walk keeps two ends, both ``pkt_len`` at the start: the read end, past
which no byte is read, and the region end, against which a length field is
checked. An IP header lowers both to its datagram end (the L3 offset plus the
total length for IPv4, or plus 40 and the payload length for IPv6) when that
is smaller. An outer UDP header that leads to VXLAN sets the region end to
the UDP payload end (the UDP offset plus the UDP length) and lowers the read
end to it when that is smaller. The inner walk inherits both ends. The two
ends differ only under an outer first fragment with more to follow (section
7), because elsewhere the UDP payload end never lies past the datagram end.

Every header is tested in two parts, first the fixed part that holds its
length fields and then its full size.

1. If the part ends past the read end, the exception is TRUNC (EXT_LEN for
   the full size of an extension header).
2. Else, if the part ends past P, the walk stops without exception and the
   header and everything after it stay invalid. This can only happen when the
   packet continues past byte 128, because the read end never exceeds P
   otherwise.

Ethernet padding after a short IPv4 datagram is therefore never parsed. A
transport header placed in the padding crosses the datagram end and raises
TRUNC.

6. Exceptions
=============

``outer_exc`` holds the first exception of the outer walk and ``inner_exc``
the first of the inner walk. An exception ends the walk, so an outer exception
leaves the inner walk unstarted. MAC and KEEP are checked before the walk,
MAC first.

Inside one header the checks run in this order: the extension chain limit,
the fixed part against the read end and P, the header contents, the full
size against the read end and P, and last the ethertype. The codes and the checks
that raise them are listed below.

=====  =============  =========================================================
Code   Name           Check
=====  =============  =========================================================
1      MAC            Any tuser ``mac_err`` bit set
2      TRUNC          A header crosses the read end (section 5)
3      KEEP           keep is not 2^P - 1 with P = min(pkt_len, 128)
4      IHL            IPv4 IHL below 5
5      IPV4_LEN       Total length below IHL x 4, or L3 offset plus total
                      length past the enclosing region end
6      IPV6_LEN       L3 offset plus 40 plus payload length past the
                      enclosing region end
7      UDP_LEN        UDP length below 8, or UDP offset plus UDP length past
                      the datagram end
8      TCP_DOFF       Data offset below 5, or TCP offset plus 4 x data offset
                      past the datagram end
9      EXT_LEN        Extension header (len + 1) x 8 past the read end
10     EXT_CHAIN      A fifth extension header in one chain
11     ETYPE          Ethertype after the tags neither 0x0800 nor 0x86DD
12     IP_VER         IP version nibble disagrees with the ethertype
=====  =============  =========================================================

The enclosing region end of the outer IP header is ``pkt_len``, and that of
the inner IP header is the UDP payload end. IP_VER is checked before IHL, and
IHL before the IPv4 lengths.

7. Fragments
============

An IPv4 first fragment (MF set, offset 0) and an IPv6 fragment header with
offset 0 and M set mark the rest of that datagram as a first fragment with
more to follow. With several fragment headers in one chain, the last one
walked decides. The UDP length and TCP data offset of a first fragment are
not compared with the datagram end, because they describe the whole
datagram. The UDP minimum length and the TCP minimum data offset are still
checked, and VXLAN is still parsed.

Under an outer first fragment with more to follow, the inner IP length
(IPv4 total length, IPv6 payload length) is compared with the outer UDP
payload end, and an inner IP header whose length runs past it raises
IPV4_LEN or IPV6_LEN. The inner L4 lengths are compared with the inner IP
datagram end. The read end stays at the datagram end of this fragment
(section 5), so bytes after it never supply a field.

An IPv4 fragment with a nonzero offset ends the walk after the IPv4 header.
``proto`` stays valid, the L4 fields are invalid, and no L4 or VXLAN check is
made. An IPv6 fragment header with a nonzero offset also ends the walk.
``proto`` is then its next header, valid only when that is not an extension
header type (0, 43, 44 or 60).

8. Verification
===============

The unit testbench ``dv/unit/hdr_parse/tb_hdr_parse.sv`` drives one header
per cycle with random bubbles and maintenance slots between them. The bytes
of the window that are neither marked by keep nor below ``pkt_len`` are
filled with random values. The tests are listed below.

==============================  =================================================
Test                            Check
==============================  =================================================
``hdr_parse_corpus``            Every field, valid bit, code and step count of the
                                corpus after exactly 10 cycles
``hdr_parse_corpus_seed2``      The same, four passes in a different order
``hdr_parse_stress_bytes``      Random and mutated headers, structural invariants
``hdr_parse_stress_long``       The same, 200,000 header pairs
``hdr_parse_vxlan_fragment``    The fragment corpus, VXLAN behind outer first
                                fragments (section 7)
``hdr_parse_fragment_random``   The random fragment corpus, VXLAN in first,
                                middle, last and whole outer datagrams with
                                random lengths, cut short and padded
==============================  =================================================

The corpus ``dv/tests/cases/parse_corpus.txt``, the fragment corpus
``dv/tests/cases/parse_first_fragment.txt`` and the random fragment corpus
``dv/tests/cases/parse_fragment_random.txt`` (seed ``fragment_edges_first``)
are written by ``dv/tests/cases/gen_parse_corpus.py`` (``make corpus``). It
builds the packets with scapy and computes the expected result with a
reference walk that dissects each header with scapy and applies sections 3
to 7. Each line holds
port, ``pkt_len``, ``mac_err``, the keep count, a keep hole (255 for none),
the window (byte 127 first), both codes, the step count, ``vxlan_v``,
``vni``, the packed outer and inner ``bw_fields_t`` and a case name.

The stress tests send every header twice with different bytes outside the
packet and require identical results. They also check that a MAC or keep
error is reported with no field, that no field is valid with fewer present
bytes than its shortest possible position needs, that inner results only
follow VXLAN and no outer exception, and that ``slot_o`` and the tuser copy
arrive exactly 10 cycles after the input.
