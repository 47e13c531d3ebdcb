.. ============================================================================
.. interface.rst : Bilgewater-ACL interface specification
.. ============================================================================

==========================================
Bilgewater-ACL Interface Specification
==========================================

1. Design
=========

Bilgewater-ACL classifies one packet header per clock cycle. A header beat
enters on ``s_hdr``, is parsed, and is looked up in the route trie (LPM), the
exact-match host and flow tables (EM) and the ACL decision graph with its rule
buckets. Route resolution picks the route, ECMP picks a group member, final
resolution applies the ACL action and any exception, and the result leaves on
``m_res`` in admission order.

The block is one fixed-latency pipeline in one clock domain. Every cycle the
admission point issues one slot into the pipeline: a header, a maintenance
slot, or a bubble. Nothing inside the pipeline stalls, so every slot reaches
every table bank at a cycle fixed by the bank's position. Table writes and
reads by software travel in maintenance slots, which keeps every table
operation in admission order relative to the headers around it.

Every table exists in two versions. A header is stamped at admission with the
current epoch and uses the low epoch bit, its version, for every versioned
read. A commit command increments the epoch. Results are therefore exactly
those of a linear search of the tables of the stamped version.

The unit sections give the internal structure. This document gives what is
seen at the ports and registers.

2. Configurations
=================

One configuration struct, ``bw_cfg_t`` in ``bw_pkg``, holds every size. A
build selects it with ``+define+BW_CONFIG=<name>``. The three shipped builds
are listed below.

================================  ===========  ===============  ===========
Size                              BW_CFG_MIN   BW_CFG_DEFAULT   BW_CFG_MAX
================================  ===========  ===============  ===========
Ingress ports                     64           64               64
VRFs                              256          256              256
ACL tables                        16           16               16
ACL rules (rated)                 512          2,048            4,096
ACL node and hash rows            1,024        4,096            8,192
ACL hash descriptors per level    16           32               32
ACL leaf rows                     1,024        4,096            16,384
EM entries, host plus flow        1,024        8,192            16,384
EM buckets per choice bank        128          1,024            2,048
EM stash entries per table        4            4                4
ECMP groups                       1,024        1,024            1,024
ECMP members per group            4            16               32
LPM IPv4 node rows, stages 1-3    2K, 4K, 4K   16K, 32K, 32K    64K each
LPM IPv6 node rows, each stage    1,024        4,096            16,384
LPM result rows                   8,192        65,536           131,072
Result FIFO entries               128          128              128
Command queue words               64           64               64
Read-back queue words             32           32               32
================================  ===========  ===============  ===========

3. Ports
========

The ports of ``bw_top`` are listed below. Widths other than the header beat
are fixed for a build.

==================  ======  ======  ====================================================
Port                Dir     Width   Description
==================  ======  ======  ====================================================
clk                 in      1       Clock, 360 MHz
rst_n               in      1       Asynchronous reset, active low
s_hdr_tvalid        in      1       Header beat valid
s_hdr_tready        out     1       Header beat accepted
s_hdr_tdata         in      1024    Packet bytes 0 to 127, byte i in bits 8i+7:8i
s_hdr_tkeep         in      128     Byte i present when bit i is set
s_hdr_tlast         in      1       Ignored, every beat is one header
s_hdr_tuser         in      26      {mac_err[3:0], pkt_len[15:0], port[5:0]}
m_res_tvalid        out     1       Result valid
m_res_tready        in      1       Result accepted
m_res_tdata         out     128     Result struct (section 5)
m_res_tlast         out     1       Always 1
s_axi_*             in/out          AXI4 slave, 128-bit data, 16-bit address, 4-bit ID
s_axil_*            in/out          AXI4-Lite slave, 32-bit data, 12-bit address
irq                 out     1       Level, any enabled interrupt cause
==================  ======  ======  ====================================================

``pkt_len`` is the length of the whole packet in bytes. ``mac_err`` carries
the MAC's error flags, and any set bit is an exception.

4. Header admission and flow control
====================================

A header is accepted in a cycle in which ``s_hdr_tvalid`` and
``s_hdr_tready`` are both high. ``s_hdr_tready`` is high when
initialization is complete, admission is enabled (CTRL.admit_en), a
result-FIFO credit is free, and the cycle is not given to a maintenance slot.
``s_hdr_tready`` may depend on ``s_hdr_tvalid``.

The result FIFO holds 128 results and admission holds one credit per entry. A
credit is taken when a header is accepted and returned when its result is
accepted on ``m_res``. Backpressure on ``m_res`` therefore fills the FIFO and
stops admission. A result is never dropped or reordered. Every accepted header
produces exactly one result, in acceptance order.

A maintenance slot takes any cycle in which no header is accepted. It takes a
cycle from a waiting header only if no maintenance slot was issued in the
previous 15 cycles, so headers lose at most one cycle in 16.

The latency from the accepting handshake to ``m_res_tvalid``, with the result
FIFO empty and ``m_res_tready`` high, is the same for every header of a build
and is listed in the following table. It is ``t_final`` + 2 for the pipeline
points of ``bw_pkg``, which follow from the access latency of every table
bank.

==============  =======
Build           Latency
==============  =======
BW_CFG_MIN      55
BW_CFG_DEFAULT  56
BW_CFG_MAX      59
==============  =======

5. Result
=========

Each result is one ``bw_result_t`` in ``m_res_tdata``. The fields are listed
below from bit 0 upward.

===========  ========  =============================================================
Field        Bits      Meaning
===========  ========  =============================================================
port         5:0       Ingress port from tuser
action       8:6       0 permit, 1 deny, 2 punt, 3 mirror, 4 redirect
qos          11:9      QoS class
nh           27:12     Next hop
nh_v         28        Next hop valid
member       33:29     Selected ECMP member entry (stage times 8 plus slot)
group        43:34     ECMP group
ecmp_v       44        The route was an ECMP group
route_src    47:45     0 none, 1 flow override, 2 host route, 3 LPM, 4 VRF default
rule         59:48     Matched ACL rule number
rule_v       60        An ACL rule matched
ecc_bank     67:61     Bank of an uncorrectable table error (with exc = 16)
exc_inner    68        The applied exception came from the VXLAN inner headers
exc          73:69     Exception code (section 6), 0 for none
hash         105:74    Toeplitz hash
epoch        121:106   Epoch stamped at admission
rsvd         127:122   Zero
===========  ========  =============================================================

Final resolution applies these rules in order.

1. If any table word that the header read was uncorrectable (section 10), the
   action is punt, exc is 16 and ecc_bank names the lowest such bank. qos and
   every route and rule field are zero.
2. Else, if a parse exception is applied (section 6), the action is the
   profile's exception action, exc and exc_inner are set, qos is the profile's
   default QoS, and every route and rule field is zero.
3. Else the ACL gives the action and QoS of the lowest-numbered matching rule
   (rule_v set), or the profile's default action and QoS when no rule matches.
   The route fields come from route resolution and ECMP. A redirect sets nh to
   the rule's next hop (or the profile's default next hop when no rule
   matched) and nh_v. A permit or mirror with no valid next hop (no route, or
   an ECMP group with no valid member) becomes a punt.

port, hash and epoch are always set.

6. Exceptions
=============

The parser reports one code for the outer headers and one for the VXLAN inner
headers. Key build applies the outer code whenever it is nonzero, and applies
the inner code only when the port's profile selects the inner key and
``vxlan_v`` is set (a VXLAN header with the I flag). A header with an applied
exception makes no lookup, matches nothing, updates no rule counter and takes
the profile's exception action.
The codes are listed below. The checks that raise them are in the parser
section.

=====  =============  ==========================================================
Code   Name           Cause
=====  =============  ==========================================================
0      NONE           No exception
1      MAC            A MAC error flag in tuser
2      TRUNC          A needed header runs past the packet or the datagram
3      KEEP           tkeep not contiguous from byte 0 or not min(pkt_len, 128)
4      IHL            IPv4 IHL below 5
5      IPV4_LEN       IPv4 total length below the header, or past the packet
                      (outer) or the UDP payload (inner)
6      IPV6_LEN       IPv6 payload length past the packet (outer) or the UDP
                      payload (inner)
7      UDP_LEN        UDP length below 8 or past the datagram
8      TCP_DOFF       TCP data offset below 5 or past the datagram
9      EXT_LEN        IPv6 extension header length past the datagram
10     EXT_CHAIN      A fifth IPv6 extension header in one chain
11     ETYPE          Ethertype after the tags is neither IPv4 nor IPv6
12     IP_VER         IP version nibble disagrees with the ethertype
16     ECC            Uncorrectable table word on the header's lookup path
=====  =============  ==========================================================

Fields past the parsed, present region are invalid, and a header that
continues past byte 128 is not an exception. Non-first fragments have invalid
L4 fields. An invalid field matches only a wildcard.

7. Lookups
==========

7.1 Profile and keys
--------------------

The port's profile (``bw_profile_t``, bank PROFILE at ``{version, port}``)
selects the VRF, the outer or inner key, the ACL table, the exception action,
the default ACL action, QoS and next hop, and the symmetric hash. The inner
headers are used when the profile's inner_key bit is set and ``vxlan_v`` is
set (a VXLAN header with the I flag). The VRF word (``bw_vrf_word_t``, bank VRF at ``{version, vrf}``) holds
a default route per family.

IPv4 addresses are placed in bits 127:96 of the 128-bit address fields, with
zeros below. The route key is {VRF, family, destination}, valid when the
destination is valid. The flow key is {VRF, family, source, destination,
source port, destination port, protocol}, valid when all five fields are
valid. Only TCP and UDP have valid ports.

The Toeplitz hash follows the Microsoft RSS definition over source address,
destination address, and for TCP and UDP source and destination port, with
the 40-byte key of the TOEPLITZ_KEY registers. A header with no IP layer
hashes to zero. With the profile's symmetric option the two addresses (and
with them the two ports) are swapped when the source address is greater than
the destination address, or equal with the source port greater, so both
directions of a flow hash alike.

7.2 Exact match
---------------

The host table holds host routes (/32 and /128) keyed on {VRF, family,
destination}, and the flow table holds flow overrides keyed on the flow key.
Each table is a two-choice cuckoo table with four-way buckets and a stash of
four entries. An entry (``bw_em_host_t``, ``bw_em_flow_t``) is visible in
version v when its live bit v is set. A lookup hits when a visible entry's
key equals the lookup key, family included. An invalid key misses.

Bucket choice c of a key is the low bits of a mixed CRC-32 over the key
fields packed MSB first, {vrf, ipv6, dst} (137 bits) for the host table and
{vrf, ipv6, src, dst, sport, dport, proto} (305 bits) for the flow table.
Choice 0 uses the polynomial 0x04C11DB7 and choice 1 uses 0x1EDC6F41, both
with the register preset to 0xFFFFFFFF, no reflection and no final
inversion. The CRC then passes a four-round bucket mix with constants of
its own for each table and choice, which the key build section defines in
full (section 7.2), so that software places entries as the block looks
them up. The
stash is searched with both choices. A key found twice with identical routes
is one hit.

7.3 Longest-prefix match
------------------------

The trie holds prefixes of length 0 to 31 (IPv4) and 0 to 127 (IPv6) per VRF.
The walk and the node format are given in the LPM section. A lookup returns
the route of the longest matching prefix of the stamped version, and misses
when the route key is invalid.

7.4 ACL
-------

The ACL key (``bw_acl_key_t``) has nine fields with a valid bit each:
source and destination address, source and destination port (ICMP type and
code for ICMP and ICMPv6), protocol, DSCP, TCP flags, ingress port, and flags
{ipv6, is_fragment}. The ACL is the rule list of the profile's ACL table. A
rule (``bw_acl_rule_t``) holds its number, a constraint per field, its action,
QoS class and redirect next hop. A constraint with care clear matches any
value, an invalid field included. A constraint with care set matches only a
valid field: an address field when its top len bits equal the rule's, a port
field when it lies in [lo, hi], and the other fields when (field & mask) equals
(value & mask). The result is the matching rule with the lowest number. The
graph that implements this search is given in the ACL section.

7.5 Route resolution and ECMP
-----------------------------

The route comes from the flow override if one hits, else the host route, else
the LPM, else the VRF default route of the header's family, else there is no
route. A route (``bw_route_t``) is either a next hop or an ECMP group.

An ECMP group lists up to 32 member entries (``bw_member_t``), eight in each
member bank. The score of an entry is computed from the Toeplitz hash, the
entry's next hop and its replica number by the substitution and
bit-permutation network given in ECMP Member Selection, section 3.

The valid entry with the highest score is selected. Ties go to the smaller
{next hop, replica}, and then to the lower member index. Weighting is done by
listing one next hop with several replica numbers.

8. Table banks
==============

8.1 Banks
---------

Every table word is stored with SECDED check bits. A bank is named by a
7-bit number. The banks, their words and their rows are listed below, and
section 8.2 gives the layout of each word.

======  ==============  ==================  ===========================  ================
Bank    Name            Word                Rows (address)               Versioning
======  ==============  ==================  ===========================  ================
0       PROFILE         bw_profile_t        2 x ports {v, port}          Version address
1       VRF             bw_vrf_word_t       2 x 2^8 {v, vrf}             Version address
2       LPM_L0          bw_lpm_l0_walk_t    2^18 {v, ipv6, vrf, dst8}    Version address
3, 4    LPM_N1, N2      bw_lpm_walk_t       per configuration            Copy on write
5       none            absent              0                            none
6-16    LPM_N4..N14     bw_lpm_walk_t       per configuration            Copy on write
17      none            absent              0                            none
18      LPM_RES         bw_route_t          per configuration            Copy on write
19, 20  EM_H0, EM_H1    bw_em_host_t        buckets x 4 {bucket, way}    Live bits
21, 22  EM_F0, EM_F1    bw_em_flow_t        buckets x 4 {bucket, way}    Live bits
23      EM_HSTASH       bw_em_host_t        4                            Live bits
24      EM_FSTASH       bw_em_flow_t        4                            Live bits
25      ACL_ROOT        bw_acl_ptr_t        2 x 16 {v, table}            Version address
26-33   ACL_NODE0..7    bw_acl_node_t       per configuration            Copy on write
34-41   ACL_HASH0..7    bw_acl_hash_t       per configuration            Copy on write
42-49   ACL_LEAF0..7    bw_acl_rule_t       per configuration            Copy on write
50-53   ECMP0..3        bw_member_word_t    2 x 1,024 {v, group}         Version address
54      LPM_L0P         bw_lpm_l0_pfx_t     2^18 {v, ipv6, vrf, dst8}    Version address
55-69   LPM_P1..P15     bw_lpm_pfx_t        per configuration            Copy on write
70-72   LPM_V6N1..V6N3  bw_lpm_walk_t       2^lpm_deep_aw                Copy on write
73-75   LPM_V6P1..V6P3  bw_lpm_pfx_t        2^lpm_deep_aw                Copy on write
76-83   ACL_DESC0..7    bw_acl_desc_t       2 x 2^acl_desc_aw {v, desc}  Version address
======  ==============  ==================  ===========================  ================

Only the ECMP banks needed for the configuration's member count exist
(ceil(members / 8)). Banks 54 to 69 are the trie prefix arrays of level 0
and stages 1 to 15, and each has the rows of the walk array of its level
(LPM section 3). Stages 1 to 3 hold IPv4 nodes in banks 3, 4 and 55 to 57
and IPv6 nodes in banks 70 to 75, and stages 4 to 15 hold IPv6 nodes only.
Banks 5 and 17, the walk arrays of the last stage of each family, are left
out, and so the IPv4 stage-3 and the stage-15 nodes have a prefix word only.
Numbers 84 to 126 name no bank, and 127 (``BK_NONE``) stands for no bank
inside the block. A command that names an absent bank is refused, and the
scrubber skips it. Software writes the version that is not current, and
writes copy-on-write words only into free space. The children of a trie
node must lie inside one aligned tile of the arrays of their stage and
family (LPM section 6.1).

8.2 Word formats
----------------

Each word is a packed struct of ``bw_pkg``. Its layout is the same in every
build, because every field width is a constant of ``bw_pkg`` (a descriptor
index has the 5 bits of the largest build). A word of n data bits is written
and read back as ceil(n / 128) data words (Table Update, section 4.1). The
words and their sizes are listed below.

==================  =========  =========  ==========
Word                Data bits  Code bits  Data words
==================  =========  =========  ==========
bw_profile_t        40         47         1
bw_vrf_word_t       36         43         1
bw_route_t          18         24         1
bw_lpm_l0_walk_t    21         27         1
bw_lpm_l0_pfx_t     21         27         1
bw_lpm_walk_t       340        350        3
bw_lpm_pfx_t        339        349        3
bw_em_host_t        157        166        2
bw_em_flow_t        325        335        3
bw_acl_ptr_t        26         32         1
bw_acl_node_t       406        416        4
bw_acl_hash_t       175        184        2
bw_acl_rule_t       460        470        4
bw_member_word_t    200        209        2
bw_acl_desc_t       57         64         1
==================  =========  =========  ==========

The check bits never cross the command port. A bank forms them from the data
bits of a write, and a read returns the corrected data bits. In the RAM a
word of n data bits is held as the code word {overall parity, r check bits,
data}, with the data in bits n-1:0 and r the least value for which
2^r >= n + r + 1.

In the tables below the fields run from the most significant down, and Bits
gives the position in the word. The profile word is laid out as follows.

==========  =====  =====  ===================================================
Field       Bits   Width  Meaning
==========  =====  =====  ===================================================
vrf         39:32  8      VRF of the port
inner_key   31     1      Key on the VXLAN inner headers (section 7.1)
acl_en      30     1      Look up the ACL
acl_table   29:26  4      ACL table
exc_action  25:23  3      Action for an applied exception
def_action  22:20  3      Action when no rule matches
def_qos     19:17  3      QoS class when no rule matches or on an exception
def_nh      16:1   16     Next hop of a default redirect
sym_hash    0      1      Symmetric Toeplitz hash
==========  =====  =====  ===================================================

A route is the word of LPM_RES and a field of the VRF word and of both EM
entries. It is laid out as follows.

==========  =====  =====  ===================================================
Field       Bits   Width  Meaning
==========  =====  =====  ===================================================
valid       17     1      Route present
is_group    16     1      id names an ECMP group, else a next hop
id          15:0   16     Next hop, or the group in bits 9:0
==========  =====  =====  ===================================================

The VRF word holds two routes, as listed below.

==========  =====  =====  ===================================================
Field       Bits   Width  Meaning
==========  =====  =====  ===================================================
v4_default  35:18  18     IPv4 default route
v6_default  17:0   18     IPv6 default route
==========  =====  =====  ===================================================

The meaning of the trie fields is given in the LPM section (sections 5 and
6.1). ext_cnt[c] sits in bits 8c+27:8c+20, and so does int_cnt[c]. The trie
words are laid out as follows.

================  ==========  ======  =====
Word              Field       Bits    Width
================  ==========  ======  =====
bw_lpm_l0_walk_t  child_v     20      1
bw_lpm_l0_walk_t  child       19:0    20
bw_lpm_l0_pfx_t   best_v      20      1
bw_lpm_l0_pfx_t   best_res    19:0    20
bw_lpm_walk_t     ext_bmp     339:84  256
bw_lpm_walk_t     ext_cnt     83:20   64
bw_lpm_walk_t     child_base  19:0    20
bw_lpm_pfx_t      int_bmp     338:84  255
bw_lpm_pfx_t      int_cnt     83:20   64
bw_lpm_pfx_t      res_base    19:0    20
================  ==========  ======  =====

The EM host entry is laid out as follows.

==========  =======  =====  =================================================
Field       Bits     Width  Meaning
==========  =======  =====  =================================================
live        156:155  2      Visible in version v when live[v] is set
vrf         154:147  8      VRF
ipv6        146      1      Family
dst         145:18   128    Destination, IPv4 in bits 127:96 of the field
route       17:0     18     Route
==========  =======  =====  =================================================

The EM flow entry is laid out as follows.

==========  =======  =====  =================================================
Field       Bits     Width  Meaning
==========  =======  =====  =================================================
live        324:323  2      Visible in version v when live[v] is set
vrf         322:315  8      VRF
ipv6        314      1      Family
src         313:186  128    Source, IPv4 in bits 127:96 of the field
dst         185:58   128    Destination, as src
sport       57:42    16     Source port
dport       41:26    16     Destination port
proto       25:18    8      Protocol
route       17:0     18     Route
==========  =======  =====  =================================================

The ACL pointer, the word of ACL_ROOT and a field of the node and hash
words, is laid out as follows.

==========  =====  =====  ===================================================
Field       Bits   Width  Meaning
==========  =====  =====  ===================================================
valid       25     1      Pointer in use
leaf        24     1      idx names a leaf, else a node of the next level
hash        23     1      The node is a hash node with descriptor desc
desc        22:18  5      Descriptor index, below 2^acl_desc_aw (16 at
                          BW_CFG_MIN, 32 at BW_CFG_DEFAULT and BW_CFG_MAX)
idx         17:0   18     Leaf row, or node row of the next level
==========  =====  =====  ===================================================

The ACL node is laid out as follows.

==========  =======  =====  =================================================
Field       Bits     Width  Meaning
==========  =======  =====  =================================================
kind        405:404  2      Node kind (ACL section 2.2)
pred0       403:254  150    Predicate 0
pred1       253:104  150    Predicate 1
child[3]    103:78   26     Pointer
child[2]    77:52    26     Pointer
child[1]    51:26    26     Pointer
child[0]    25:0     26     Pointer
==========  =======  =====  =================================================

A predicate is laid out as follows, with bits counted from its own bit 0.

==========  =======  =====  =================================================
Field       Bits     Width  Meaning
==========  =======  =====  =================================================
field       149:146  4      Key field (ACL section 2.3)
op          145:144  2      Operation
value       143:16   128    Value, right-aligned for a narrow field
arg         15:0     16     Prefix length or range upper bound
==========  =======  =====  =================================================

The ACL hash entry is laid out as follows.

==========  =======  =====  =================================================
Field       Bits     Width  Meaning
==========  =======  =====  =================================================
valid       174      1      Entry in use
owner       173:154  20     Node row of the owning hash node
value       153:26   128    Key field value
child       25:0     26     Pointer taken on a hit
==========  =======  =====  =================================================

The ACL rule is laid out as follows.

==========  =======  =====  =================================================
Field       Bits     Width  Meaning
==========  =======  =====  =================================================
valid       459      1      Rule present
rule        458:447  12     Rule number
action      446:444  3      Action
qos         443:441  3      QoS class
nh          440:425  16     Redirect next hop
src         424:288  137    ``bw_rc_addr_t``
dst         287:151  137    ``bw_rc_addr_t``
sport       150:118  33     ``bw_rc_range_t``
dport       117:85   33     ``bw_rc_range_t``
proto       84:68    17     ``bw_rc_mask8_t``
dscp        67:51    17     ``bw_rc_mask8_t``, low 6 bits used
tcp_flags   50:34    17     ``bw_rc_mask8_t``
inport      33:17    17     ``bw_rc_mask8_t``, low 6 bits used
flags       16:0     17     ``bw_rc_mask8_t``, low 2 bits used
==========  =======  =====  =================================================

The constraint sub-fields are listed below, with bits counted from the
constraint's own bit 0.

=================  =======  =======  =====
Constraint         Field    Bits     Width
=================  =======  =======  =====
``bw_rc_addr_t``   care     136      1
``bw_rc_addr_t``   len      135:128  8
``bw_rc_addr_t``   value    127:0    128
``bw_rc_range_t``  care     32       1
``bw_rc_range_t``  lo       31:16    16
``bw_rc_range_t``  hi       15:0     16
``bw_rc_mask8_t``  care     16       1
``bw_rc_mask8_t``  value    15:8     8
``bw_rc_mask8_t``  mask     7:0      8
=================  =======  =======  =====

A member word of bank ECMP0 + k holds the member entries 8k to 8k + 7 of
its group, entry 8k + j in bits 25j+24:25j. An entry is laid out as follows,
with bits counted from its own bit 0.

==========  =======  =====  =================================================
Field       Bits     Width  Meaning
==========  =======  =====  =================================================
valid       24       1      Entry in use
nh          23:8     16     Next hop
replica     7:0      8      Replica number
==========  =======  =====  =================================================

The ACL hash descriptor is laid out as follows.

==========  =======  =====  =================================================
Field       Bits     Width  Meaning
==========  =======  =====  =================================================
field       56:53    4      Key field looked up
bits        52:48    5      log2 of the rows of the node's region
base        47:32    16     First row of the region
seed        31:0     32     Seed of the row hash
==========  =======  =====  =================================================

9. Commands, commits and drain
==============================

9.1 Command port
----------------

Software writes 128-bit command words to the command window of the AXI4
slave and reads results from the read-back window. The command words, the
opcodes, the read-back format, the error codes and the AXI responses are given
in the update section. The opcodes are write table word, read table word,
commit, sequence marker, move (EM relocation) and no-operation. Commands
execute strictly in queue order.

9.2 Maintenance slots
---------------------

A table operation names one bank, one address and, for a write, one word.
When the update unit issues a maintenance slot it binds up to one operation
per bank to it, at most one of them a read, and only one read is in flight in
the whole block. Each bank executes its operation in the cycle in which the
slot passes it. A header admitted before the slot therefore sees the old word
in every bank, and a header admitted after the slot sees the new word.

9.3 Commit and drain
--------------------

A commit increments the epoch in one cycle. Headers admitted after it carry
the new epoch, and operations queued before it are in slots ahead of those
headers. The previous version then drains until no admitted header carries it.
While a drain is pending, a further commit waits at the head of the queue,
because headers in flight still carry the version bit of the next epoch.
Writes, moves and reads proceed. An operation queued after a commit is placed
behind every header admitted before it, so software can write the version
that is not current as soon as the commit is queued. Drain completion sets
STATUS.drain_pending low, increments DRAIN_COUNT and raises the drain
interrupt cause. Copy-on-write rows that only the old version used can be
reused from then on.

An EM move copies an entry to its new place and then deletes the original, as
two writes in order. A lookup between the two finds the key in both places
with identical data and reports one hit. No lookup finds neither.

10. ECC and initialization
==========================

A single-bit error in a table word is corrected on the read path and logged.
An uncorrectable word read by a header's lookup punts that header with code
16 and the bank number. The words that a header reads are: its profile and
VRF words, and, for each valid key, the two LPM level-0 words, both words of
the trie nodes on its path and its result word, both EM buckets of each valid EM key with the
stashes, the ACL root, the nodes, hash descriptors and hash entries on its
path and the eight rule words of its leaf, and for an ECMP route the member
words of its group.
A header with an applied exception reads only its profile and VRF words.

After reset every bank is cleared in parallel to the all-zero word with valid
check bits, while ``s_hdr_tready`` is low. Initialization takes 2,048 cycles
in every shipped build, because its length is set by the deepest RAM tile.
Commands are accepted during initialization and executed afterwards.

A background scrubber, enabled by CTRL.scrub_en, reads every word of every
bank in maintenance slots and writes back the corrected word of a correctable
error. A write-back is cancelled when software wrote the same word after the
scrub read, and the repair is retried at once on the new content. The return
delay of a scrub read and the time per word at full header load are given in
section 4.3 of the ECC unit section.

11. Reset
=========

``rst_n`` resets the whole block, which has one clock domain. The reset is
asserted asynchronously and released through a two-stage synchronizer. While
reset is asserted and for two cycles after its release, no port accepts a
transfer: ``s_hdr_tready``, ``s_axi_awready``, ``s_axi_wready``,
``s_axi_arready`` and ``s_axil_*ready`` are low and ``m_res_tvalid`` is low.
A reset in mid-traffic discards every header and result in flight and every
queued command. Every table word is cleared by the initialization that
follows, and the epoch returns to 0.

12. Registers
=============

The registers are given in the register section. Software sees them through
``sw/bw_regs.h``, which also gives the bank numbers of section 8 and the
bank count that CONFIG6 reports.

13. Where requests meet
=======================

The outcome is defined wherever two requests meet on one address or
resource.

* A header and a table write to a word it reads: the header sees the old word
  when it was admitted before the maintenance slot, and the new word otherwise.
* A header and a commit: the header uses the version current at its admission.
* Two commands: they execute in queue order. Two writes to one word in one
  slot are impossible, because a slot carries one operation per bank.
* A scrub write-back and a software write to the same word: the software
  write wins. The scrub write-back is cancelled if the software write was
  bound after the scrub read.
* Two results: they leave in admission order.
* A rule counter increment and a software snapshot of the same counter: the
  snapshot is taken in a cycle with no increment and includes every earlier
  increment.
* An EM lookup during a move: one hit (section 9.3).
