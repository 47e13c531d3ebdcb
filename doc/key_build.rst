.. ============================================================================
.. key_build.rst : key build section of the specification
.. ============================================================================

==========================
Key Build (key_build)
==========================

1. Design
=========

Key build turns the parse result of every header into the lookup keys of the
LPM, EM and ACL units, the Toeplitz hash and the metadata that travels beside
the lookups to final resolution. It is a fixed pipeline that accepts one slot
per cycle and never stalls. ``lat_key`` is 2 in every build, so ``slot_o`` is
``slot_i`` delayed by exactly 2 cycles.

Two tables are held in the unit. The port profile (``bw_profile_t``, bank
PROFILE) is read at row {version, port}, and its corrected vrf field then
addresses the VRF word (``bw_vrf_word_t``, bank VRF) at row {version, vrf}.
Both banks hold two rows per entry, one per version, so a header reads only
words of its own version. The profile depends only on the ingress port, and
the port and version are known at admission. Both reads are therefore made
while the header is parsed, from the admitted slot on ``adm_slot_i``, and
the two words wait in a delay line for the parse result.

The LPM reads only the route key, which needs no hash. It is given out on
``lpm_key_o`` one cycle after the parse result, a cycle before the full keys
on ``keys_o``. The ACL walk reads its root word with the table of the
profile, so the profile word is given out on ``profile_o`` beside the parse
result, two cycles before the keys.

The profile decides whether the keys use the outer or the VXLAN inner fields.
The inner fields are selected when the profile's inner_key bit is set and
``vxlan_v`` is set (a VXLAN header with the I flag). In what follows, sel
names the selected field set.

2. Ports
========

The ports are listed below. Every input is a registered output of the
previous unit. Every output is registered except ``done_o`` and ``rd_ret_o``.
``done_o`` is the maintenance flag of the slot at each bank ANDed with the
bank's mask bit in the same cycle (``adm_slot_i`` at the profile bank), and
``rd_ret_o`` selects the valid one of the two bank return registers, with no
register after it.

===============  =====  ====================  ==========================================
Port             Dir    Type                  Description
===============  =====  ====================  ==========================================
``clk``          in     logic                 Clock
``rst_n``        in     logic                 Asynchronous reset, active low
``init_i``       in     ``bw_init_t``         Bank clear after reset
``mop_i``        in     ``bw_mop_t``          Maintenance operation broadcast
``done_o``       out    logic [83:0]          Bank executes an operation this cycle
``rd_ret_o``     out    ``bw_rd_ret_t``       Maintenance read return, zero when idle
``ecc_evt_o``    out    ``bw_ecc_evt_t``      Corrected and uncorrectable bank reads
``tkey_i``       in     logic [319:0]         Toeplitz key, key byte k in bits 8k+7:8k
``adm_slot_i``   in     ``bw_slot_t``         Slot leaving admission
``adm_port_i``   in     logic [5:0]           Ingress port, with ``adm_slot_i``
``epoch_i``      in     logic [15:0]          Epoch stamped at admission, with ``slot_i``
``slot_i``       in     ``bw_slot_t``         ``adm_slot_i`` ``LAT_PARSE`` cycles later
``parse_i``      in     ``bw_parse_t``        Parse result, with ``slot_i``
``profile_o``    out    ``bw_profile_t``      Profile word, with ``slot_i``
``lpm_slot_o``   out    ``bw_slot_t``         ``slot_i`` 1 cycle later (at ``t_lpm``)
``lpm_key_o``    out    ``bw_route_key_t``    Route key, valid with ``lpm_slot_o.hdr``
``slot_o``       out    ``bw_slot_t``         ``slot_i`` 2 cycles later (at ``t_lookup``)
``keys_o``       out    ``bw_keys_t``         Keys and metadata, valid with ``slot_o.hdr``
===============  =====  ====================  ==========================================

Every valid bit of ``keys_o`` and ``lpm_key_o`` is low beside a slot that is
not a header.

3. Pipeline
===========

The table reads are timed from admission. Cycle A is the cycle in which
``adm_slot_i`` is valid, and the bank latencies P and V are ``tbl_lat`` of the
PROFILE and VRF banks with their geometry. The events are listed below.

=============  ==============================================================
Cycle          Event
=============  ==============================================================
A              Profile bank accessed, or its maintenance operation executes
A + P          Profile word corrected and registered
A + P + 1      VRF bank accessed, or its maintenance operation executes
A + P + 1 + V  VRF word corrected, then both words held until the parse
               result
=============  ==============================================================

P and V are 1 in the shipped builds. With ``BW_STAGE_TEST`` they are 2 and 3,
which the 10 parse cycles still cover. Elaboration stops if P + V + 2 exceeds
``LAT_PARSE``.

The key cycles are counted from the cycle in which ``slot_i`` is valid. The
work of each cycle is listed below.

=====  =====================================================================
Cycle  Work
=====  =====================================================================
0      Field set and applied exception selected, keys and default route
       formed. Source and destination compared for the symmetric hash.
       Hash inputs formed and reduced to partial sums over 64-bit chunks
1      ``lpm_key_o`` and ``lpm_slot_o`` valid. Partial sums folded into
       the CRCs and the bucket mix applied
2      ``keys_o`` and ``slot_o`` valid
=====  =====================================================================

The longest path in the unit runs in cycle 0 from the parse result through
the 128-bit comparison of the symmetric hash and the field select into the
Toeplitz partial sums. Both field sets are compared in parallel, so only a
2:1 select follows the comparison.

4. Applied exception
====================

The outer exception code is applied whenever it is nonzero. Otherwise the
inner code is applied when the inner fields are selected and the code is
nonzero, and ``meta.exc_inner`` is set. A header with an applied exception
has every key valid bit low, ``acl_valid`` low and an invalid default route,
so it reads nothing downstream and moves no rule counter. Like every header,
it still reads its profile and VRF words.

5. Keys
=======

The route key and the host key are equal. The route, flow and ACL keys are
formed as listed below. Every valid bit also requires a header slot and no
applied exception.

==================  =============================================================
Output              Value
==================  =============================================================
route_key.valid     sel.dst_v and (sel.ipv4 or sel.ipv6)
route_key           {profile.vrf, sel.ipv6, sel.dst}
flow_key.valid      sel.src_v, sel.dst_v, sel.sport_v, sel.dport_v and sel.proto_v
flow_key            {profile.vrf, sel.ipv6, sel.src, sel.dst, sel.sport,
                    sel.dport, sel.proto}
acl_valid           profile.acl_en
acl_table           profile.acl_table
==================  =============================================================

The ACL key fields and their valid bits are listed below. IPv4 addresses sit
in bits 127:96 with zeros below, as the parser delivers them.

=========  ==================================  ==========================
Field      Value                               Valid bit
=========  ==================================  ==========================
src        sel.src                             sel.src_v
dst        sel.dst                             sel.dst_v
sport      {8'h00, icmp_type} when icmp_v,     1 when icmp_v,
           else sel.sport                      else sel.sport_v
dport      {8'h00, icmp_code} when icmp_v,     1 when icmp_v,
           else sel.dport                      else sel.dport_v
proto      sel.proto                           sel.proto_v
dscp       sel.dscp                            sel.dscp_v
tcp_flags  sel.tcp_flags                       sel.tcp_flags_v
inport     parse.port                          1
flags      {sel.ipv6, sel.is_frag}             sel.ipv4 or sel.ipv6
=========  ==================================  ==========================

6. Metadata
===========

The fields of ``keys_o.meta`` are listed below.

============  ================================================================
Field         Value
============  ================================================================
port          parse.port
epoch         ``epoch_i``
exc           Applied exception code (section 4), 0 for none
exc_inner     The inner code was applied
kb_dbe        The profile word or the VRF word was uncorrectable
kb_dbe_bank   0 (PROFILE) when the profile word was uncorrectable, else 1 (VRF)
exc_action    profile.exc_action
def_action    profile.def_action
def_qos       profile.def_qos
def_nh        profile.def_nh
vrf_default   v4_default of the VRF word for IPv4, v6_default for IPv6, zero
              when the header has no IP layer or an applied exception
hash          Toeplitz hash (section 7)
============  ================================================================

7. Hashes
=========

7.1 Toeplitz hash
-----------------

The hash follows the Microsoft RSS definition with the key on ``tkey_i``. The
input bytes depend on the selected fields as listed below. Ports are included
when sel.sport_v, sel.dport_v and sel.proto_v are set and the protocol is TCP
(6) or UDP (17).

=====================  ================================  ===========
Fields                 Input bytes                       Length
=====================  ================================  ===========
IPv4 with ports        src, dst, sport, dport            12
IPv4 without ports     src, dst                          8
IPv6 with ports        src, dst, sport, dport            36
IPv6 without ports     src, dst                          32
No IP layer            none, hash is 0                   0
=====================  ================================  ===========

With the profile's sym_hash bit set, src is exchanged with dst and sport with
dport before hashing when src is greater than dst as unsigned 128-bit values,
or when they are equal and sport is greater than dport. Both directions of a
flow then hash alike.

The hash is a 288-input, 32-output AND-XOR network. Cycle 0 reduces each
64-bit chunk of the input to a partial sum, and cycle 1 folds the five
partial sums.

7.2 EM bucket hashes
--------------------

Each choice of each EM table has its own index function, a CRC-32 of the
key followed by a non-linear bucket mix. A CRC alone is linear over GF(2),
so keys that differ in a few bits, such as the hosts of one subnet or the
flows of one host, would fall on a coset of a small subspace of bucket
indexes. The mix removes that structure.

The CRC is ``crc32_bits`` of ``bw_pkg`` (MSB first, no reflection, no final
inversion, preset CRC_INIT = 0xFFFFFFFF) over the key fields packed MSB
first, {vrf, ipv6, dst} (137 bits) for the host table and {vrf, ipv6, src,
dst, sport, dport, proto} (305 bits) for the flow table. Choice 0 uses
CRC_POLY_H0 (0x04C11DB7) and choice 1 uses CRC_POLY_H1 (0x1EDC6F41). The
fields are the key fields, whether the key is valid or not.

The bucket mix of function f takes the 32-bit CRC x through four rounds.
Round r (0 to 3) computes, in this order:

1. x = x XOR K[4f + r],
2. each nibble x[4k+3:4k] (k = 0 to 7) replaced by S[nibble],
3. each bit i of x (i = 0 to 30) moved to bit (8i mod 31), bit 31 kept.

The S-box S is the 4-bit S-box of the PRESENT block cipher, listed below
for inputs 0 to F in hexadecimal. The round constants K[0] to K[15] are the
first sixteen 32-bit words of the fractional part of pi.

=====  =====================================================================
Table  Values
=====  =====================================================================
S      C 5 6 B 9 0 A D 3 E F 8 4 7 1 2
K      243F6A88 85A308D3 13198A2E 03707344 A4093822 299F31D0 082EFA98
       EC4E6C89 452821E6 38D01377 BE5466CF 34E90C6C C0AC29B7 C97C50DD
       3F84D5B5 B5470917
=====  =====================================================================

The four hashes use the functions in the following table. Each is the low
16 bits of the mixed CRC, and the EM unit masks it to its bucket count.

=========  ==========  ========
Hash       Polynomial  Function
=========  ==========  ========
host_h0    H0          0
host_h1    H1          1
flow_h0    H0          2
flow_h1    H1          3
=========  ==========  ========

Each CRC output bit is a fixed XOR of input bits plus a constant from the
preset. The unit computes the XOR masks at elaboration by running the shift
register on bit masks, and reduces them in the same two cycles as the
Toeplitz hash. The mix follows the fold in cycle 1. Its round-key XOR
reduces to inverters and its bit move to wiring, which leaves four layers of
4-input S-box functions, about sixteen gate levels after the three XOR
levels that fold the five flow partial sums.

8. Errors and maintenance
=========================

Maintenance slots travel with the headers, so each bank executes its
operations and lookups in admission order. A slot with the PROFILE bit set in
``slot.mask`` executes the profile bank's queued operation in cycle A, where
the headers read the profile. One with the VRF bit set executes the VRF
bank's operation in cycle A + P + 1. ``done_o`` has the bank's bit set in the
cycle of execution. A maintenance read returns on ``rd_ret_o`` the bank
latency plus one cycle after its access. A bank drives its return fields while its return is not
valid, so the unit forwards only the valid return.

An uncorrectable profile word sets ``meta.kb_dbe`` with bank 0, and the rest
of the keys are then undefined. An uncorrectable VRF word sets it with bank 1,
even for a header whose default route is not used. Final resolution punts
both. A correctable
error is corrected and only reported on ``ecc_evt_o``, which is valid the
bank latency plus two cycles after the access and names a bank and its row by the rule of the ECC
section (section 5.1).

9. Verification
===============

The unit testbench ``dv/unit/key_build/tb_key_build.sv`` writes both tables
through ``mop_i`` and maintenance slots. It presents every slot at admission
and again, with its parse result, ``LAT_PARSE`` cycles later. It checks that
``lpm_key_o`` and ``keys_o`` leave at their fixed offsets and compares them
with a model that computes the Toeplitz hash byte by byte, the CRCs bit by bit and
the bucket mix round by round. Its cases are listed below.

==============  ==========================================================
Case            Content
==============  ==========================================================
rss             The IPv4 and IPv6 vectors of the Microsoft RSS
                verification suite, with and without ports, and the
                symmetric option in both directions
mix             The model's mix of each function on six words, and the
                four hashes of five host and flow keys, against values
                printed by ``dv/unit/key_build/mix_vectors.py``
random          Random parse results of both versions between random
                maintenance writes and reads of both banks, with inner and
                outer selection, exceptions, ICMP and equal addresses
random_key      As random, with a random Toeplitz key
random_stage    As random with ``BW_STAGE_TEST``, so the profile and VRF
                reads take 2 and 3 cycles
ecc             Single and double flips through the SRAM backdoor in the
                profile and VRF words, including headers with an
                exception or no IP layer
==============  ==========================================================
