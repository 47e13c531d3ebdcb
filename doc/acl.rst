.. ============================================================================
.. acl.rst : ACL decision graph and rule buckets
.. ============================================================================

==============================
ACL Decision Graph and Buckets
==============================

1. Design
=========

The ACL finds the lowest-numbered rule of the header's ACL table that
matches the ACL key. Software compiles the rule list into a decision graph
of at most eight levels whose leaves hold up to eight rules each, following
the decision-graph classifier of the dissertation "A Network Processor
Architecture with Application-Optimized Reconfigurable Processing Paths
(FlexPath NP)" (section 4.2,
the Heterogeneous Decision Graph Algorithm, with its survey of multi-field
classification in section 2.3). The hardware walks the graph one level after
the other (``bw_acl_walk``) and then compares the eight rules of the leaf in
parallel (``bw_acl_bucket``). Software is free to build any graph. The
hardware result is correct whenever every rule stored in a leaf belongs to
the table and, for every key that reaches the leaf, the lowest-numbered rule
of the table that matches the key is stored there.

A header takes exactly one path. It reads the root word of its version and
table, one node per level until the pointer becomes a leaf or invalid, the
descriptor and at most one hash entry of each hash node, and the eight rule
words of its leaf.

2. Words
========

2.1 Pointer
-----------

A pointer (``bw_acl_ptr_t``) is used by the root, node children and hash
entries. Its fields are given below.

=====  ====  ==============================================================
Field  Bits  Meaning
=====  ====  ==============================================================
valid  1     Pointer in use. An invalid pointer ends the walk with no leaf
leaf   1     idx names a leaf row, else a node of the next level
hash   1     The node is a hash node whose descriptor is desc
desc   5     Descriptor index in the next level's descriptor bank, below
             2^acl_desc_aw
idx    18    Row in the leaf banks or in the next level's node bank
=====  ====  ==============================================================

A pointer to a hash node carries the node's descriptor index, so that the
level can read the descriptor and form the hash row while the node word is
read (section 3.2). hash and desc are ignored in a leaf pointer.

The root bank (ACL_ROOT, 2 x 16 rows) holds one pointer per version and
table at address {version, acl_table}. The root pointer names a level-0 node
or a leaf. A child of a level-k node names a node of level k + 1, a leaf, or
nothing. A node pointer still present after level 7 is treated as no leaf.

2.2 Node
--------

A node (``bw_acl_node_t``) is stored in the node bank of its level
(ACL_NODE0 to ACL_NODE7) at row idx. The node kinds are listed below.

=====  =========  ===========================================================
Kind   Name       Next pointer
=====  =========  ===========================================================
0      NODE_BIN   child[p0]
1      NODE_QUAD  child[{p0, p1}], p0 being the high index bit
2      NODE_HASH  entry child on a hash hit, child[0] on a miss
3      (none)     invalid pointer
=====  =========  ===========================================================

p0 and p1 are the values of the predicates pred0 and pred1 on the key. A
binary node ignores pred1 and children 2 and 3.

2.3 Predicate
-------------

A predicate (``bw_pred_t``) tests one key field. The field ids are those of
``bw_acl_field_e`` and their widths w are given below. Narrow fields are
right-aligned in the 128-bit value.

=====  ===========  =====  ============================================
Id     Field        w      Note
=====  ===========  =====  ============================================
0      SRC          128    IPv4 in bits 127:96, zero below
1      DST          128    As SRC
2      SPORT        16     ICMP type for ICMP and ICMPv6
3      DPORT        16     ICMP code for ICMP and ICMPv6
4      PROTO        8
5      DSCP         6
6      TCPFLAGS     8
7      INPORT       6
8      FLAGS        2      {ipv6, is_frag}
=====  ===========  =====  ============================================

The operations are listed below. A predicate on an invalid field, on a field
id above 8, or with operation 3 is false.

===========  ==============================================================
Operation    True when
===========  ==============================================================
PRED_PREFIX  The top l bits of the field equal the top l bits of
             value[w-1:0], with l = min(arg, w). l = 0 is true on any
             valid field
PRED_RANGE   value[15:0] <= field <= arg, for fields of at most 16 bits.
             Always false on SRC and DST
PRED_EXACT   field == value[w-1:0]
===========  ==============================================================

2.4 Hash node, descriptor and entry
-----------------------------------

A hash node looks up one key field in the hash bank of its level
(ACL_HASH0 to ACL_HASH7). Its hash parameters are not in the node word but
in its descriptor (``bw_acl_desc_t``), stored in the descriptor bank of its
level (ACL_DESC0 to ACL_DESC7) at address {version, desc}, where version is
the header's version and desc comes from the pointer that reached the node.
The descriptor fields are given below.

=====  ====  ==============================================================
Field  Bits  Meaning
=====  ====  ==============================================================
field  4     Key field looked up (``bw_acl_field_e``)
bits   5     log2 of the rows of the node's region
base   16    First row of the region, low acl_hash_aw bits used
seed   32    Seed of the row hash
=====  ====  ==============================================================

With v the key field zero-extended to 128 bits, the row read is

::

    crc = crc32_bits(CRC_POLY_H0, 32'h0, v, 128)
    x   = crc ^ seed
    row = (base + (mix0(x) & (2^bits - 1))) mod 2^acl_hash_aw

crc32_bits is the ``bw_pkg`` function (polynomial 0x04C11DB7, MSB first, no
reflection, no final inversion), here with a zero initial register. mix0 is
function 0 of the four-round EM bucket mix (``bw_key_mix``). Each round XORs
the round key, replaces each of the eight nibbles through the PRESENT S-box
(C, 5, 6, B, 9, 0, A, D, 3, E, F, 8, 4, 7, 1, 2 for inputs 0 to 15) and moves
bit i to bit (8 i) mod 31, bit 31 staying in place. The round keys are
0x243F6A88, 0x85A308D3, 0x13198A2E and 0x03707344.

The row is non-linear in the seed and the value, so values that share a row
under one seed are spread again by another. A CRC with the seed as its
initial register, the row of the earlier design, is affine in both, and a
collision found under one seed holds under every seed.

The entry (``bw_acl_hash_t``) hits when valid is set, owner equals the node's
own row (the idx of the pointer that reached it, zero-extended to 20 bits)
and value equals v. A hit continues at the entry's child and a miss at
child[0]. When the descriptor's field is invalid in the key, or its id is
above 8, no entry is read and the walk continues at child[0]. The pred0 and
pred1 words of a hash node are not used.

The node kind decides the child, and the pointer's hash flag decides which
words are read. Software sets hash in every pointer to a hash node and in no
other, and then the two agree. When they do not, the hardware behaves as
listed below.

==========================  ================================================
Case                        Behaviour
==========================  ================================================
NODE_HASH, hash clear       No descriptor or entry is read. The walk
                            continues at child[0]
NODE_BIN or NODE_QUAD,      The descriptor and, for a valid field, an entry
hash set                    are read and checked, and the predicates select
                            the child as usual
==========================  ================================================

Because of the owner check, hash nodes of one level may share rows. The
graph compiler gives each hash node its own region. A descriptor belongs to
the version half in which it is written, so a hash node shared by both
versions has the same descriptor at the same index in both halves, and it is
written before the root that first reaches the node in that version.

2.5 Rule
--------

A leaf occupies one row of each of the eight leaf banks (ACL_LEAF0 to
ACL_LEAF7). Slot j is the rule word (``bw_acl_rule_t``) in bank j. A slot
with valid clear is empty. A rule matches when valid is set and every field
constraint matches. A constraint with care clear matches any value, an
invalid field included. A constraint with care set needs the field valid,
and then its test is the one given below.

==========================  ==============================================
Constraint                  Test with care set
==========================  ==============================================
src, dst (bw_rc_addr_t)     The top len bits of field and value are equal.
                            len 0 matches any valid field, and len above
                            128 compares all 128 bits
sport, dport (range)        lo <= field <= hi
proto, tcp_flags (mask8)    (field & mask) == (value & mask)
dscp, inport (mask8)        As proto over the low 6 bits
flags (mask8)               As proto over the low 2 bits
==========================  ==============================================

Among the matching slots the lowest rule number wins. Two slots with one
rule number resolve to the lower slot. The output then carries the winner's
rule, action, qos and nh with hit set. With no match, hit is clear and the
other fields are zero, and final resolution applies the profile default.

2.6 Banks
---------

Every bank stores its word with a SECDED code of secded_w(k) bits for k
data bits. The word widths are given below.

==========  ==========  ==========
Word        Data bits   Code bits
==========  ==========  ==========
Root        26          32
Node        406         416
Hash        175         184
Descriptor  57          64
Rule        460         470
==========  ==========  ==========

The bank depths and the total storage of each build are given below. There
are eight node, eight hash, eight descriptor and eight leaf banks.

=======  ==========  ==========  ==========  ========  ========  ========  ==========
Build    Node rows   Hash rows   Leaf rows   Node      Hash      Leaf      Descriptor
=======  ==========  ==========  ==========  ========  ========  ========  ==========
MIN      1,024       1,024       1,024       3.41 Mb   1.51 Mb   3.85 Mb   0.016 Mb
DEFAULT  4,096       4,096       4,096       13.63 Mb  6.03 Mb   15.40 Mb  0.033 Mb
MAX      8,192       8,192       16,384      27.26 Mb  12.06 Mb  61.60 Mb  0.033 Mb
=======  ==========  ==========  ==========  ========  ========  ========  ==========

A descriptor bank holds 2 x 2^acl_desc_aw rows (32 at BW_CFG_MIN, 64 at
BW_CFG_DEFAULT and BW_CFG_MAX), at most 4,096 bits with its code, so the RAM
wrapper keeps it in flops.

The leaf banks of BW_CFG_MAX hold 16,384 rows (acl_leaf_aw = 14), twice the
node rows, so that two versions of 4,096 rules fit while an update is
loaded. The growth from 8,192 rows costs 30.80 Mb of leaf storage
(8 x 8,192 x 470 bits). The root bank holds 32 rows in every build.

3. Pipeline
===========

3.1 Bank latencies
------------------

Every bank has an access latency L fixed at elaboration by its geometry
(``tbl_lat`` in ``bw_pkg``). A lookup or maintenance operation that accesses
the bank in cycle t has its corrected word in cycle t + L. L is 1 for a bank
without address, read or correction stages. The latencies used below are
L_R of the root bank, L_N(k), L_D(k) and L_H(k) of the node, descriptor and
hash banks of level k, and L_L of the leaf banks. The eight leaf banks are
read in one cycle and have the same geometry, so they share one latency.
The bucket checks this when simulation starts.

Only the cycles between an access and its corrected word grow with L. The
lookup state that travels beside an access (slot, key, pointer, error and
the read flags) is delayed by exactly L cycles, and every other stage keeps
its cycle. A level takes the longer of its node path and its hash path,
so the unit latencies are

::

    P(k)           = max(L_N(k) + 2, L_D(k) + L_H(k) + 2)
    LAT_ACL_WALK   = L_R + 2 + sum over k = 0..7 of P(k)
    LAT_ACL_BUCKET = L_L + 5

which ``acl_level_cycles``, ``lat_acl_walk`` and ``lat_acl_bucket`` compute
from the bank geometry. ``bw_acl_level``, ``bw_acl_walk`` and
``bw_acl_bucket`` stop when simulation starts if their own stage counts
differ from these functions.

The walk starts at T_KEY (cycle 11), beside the parse result, because the
root read needs only the profile word. The keys follow at T_LOOKUP and join
at the level-0 node read (section 3.2). The ACL result is therefore ready at

::

    T_ACL_DONE = T_KEY + LAT_ACL_WALK + LAT_ACL_BUCKET

and the ACL part of the block latency (``lat_acl_branch``) is
T_ACL_DONE + 2. It must stay within the block limit of 64 cycles
(``LAT_BLOCK_LIMIT``) at every build by itself, whatever the LPM and ECMP
take, and ``bw_acl_walk`` stops at elaboration when it does not.

The latencies of each build are given below. The stage test build
(``+define+BW_STAGE_TEST``) gives the root bank one address stage (L_R = 2),
the level-1 node bank one address and one read stage (L_N(1) = 3), the
level-2 hash bank two read stages (L_H(2) = 3) and every leaf bank one read
stage and the correction register (L_L = 3). The other ACL banks of that
build have L = 1, so P(1) = 5 and P(2) = 6.

==========================  ============  ==============  ==========  ========
Build                       LAT_ACL_WALK  LAT_ACL_BUCKET  T_ACL_DONE  ACL part
==========================  ============  ==============  ==========  ========
MIN, DEFAULT                35            7               53          55
MAX                         35            9               55          57
MIN with BW_STAGE_TEST      39            8               58          60
==========================  ============  ==============  ==========  ========

Every node, descriptor and hash bank of the shipped builds has L = 1, and
every level takes four cycles. The descriptor banks are flops. At
BW_CFG_MAX the node bank (416-bit code words, 8,192 rows) is 44 macros of
2,048 x 39 bits, below the 48 macros from which the stage rule of section
6.1.4 of the implementation document adds an address stage. A level keeps
four cycles with L_N up to 2, so such a stage would cost no latency. The
leaf banks (104 macros) take one address stage and two read stages
(L_L = 4), one read stage more than the rule gives, because the read
through the mux across tile groups and SECDED does not meet the period in
one cycle (same section).

At BW_CFG_MIN and BW_CFG_DEFAULT the leaf banks (8 macros at BW_CFG_MIN, 26
at BW_CFG_DEFAULT) have no read stage and take the correction register
(L_L = 2), because their word and flags would otherwise leave the bank's
layout straight from SECDED in the cycle of the macro read, a path that
missed the period by 406 ps at BW_CFG_MIN (section 7 of the implementation
document). The ACL result is then ready in the cycle of the ECMP result at
BW_CFG_MIN and one cycle ahead of it at BW_CFG_DEFAULT, so the block latency
does not change.

3.2 Walk
--------

The cycles of ``bw_acl_walk`` are given below relative to the cycle t in
which slot_i and profile_i are valid (T_KEY). keys_i is valid in cycle
t + 2 (T_LOOKUP), after the exception check of the key build. Level k reads
its node and its descriptor in cycle a(k) and its hash bank in cycle h(k),
with a(0) = t + L_R + 1, a(k + 1) = a(k) + P(k) and
h(k) = a(k + 1) - L_H(k) - 1. The hash row is registered in cycle
a(k) + L_D(k) + 1 and waits in registers until h(k) when the node path is
the longer one.

==================  ============================================================
Cycle               Work
==================  ============================================================
t                   Root read at {version, acl_table} of profile_i when
                    the slot is a header and acl_en is set
t+L_R               Root word corrected and registered
a(0)                acl_valid and the key join, delayed L_R - 1 cycles
                    from keys_i. Level 0 node read
a(k)                Level k node read at idx, and descriptor read at
                    {version, desc} when the pointer has hash set. CRCs of
                    the nine key fields registered
a(k)+L_D(k)         Descriptor corrected. CRC of its field selected, seed
                    XOR, mix, mask and base add. Row and read flag
                    registered
a(k)+L_N(k)         Node word corrected and registered
a(k)+L_N(k)+1       Predicates evaluated and registered
h(k)                Hash bank read at the row
h(k)+L_H(k)         Hash entry corrected and registered
a(k+1)              Entry compare and child select. Level k+1 node and
                    descriptor read
a(8)                Level 7 child select into the output register
a(8)+1              walk_o and slot_o valid, t + LAT_ACL_WALK
==================  ============================================================

The root is read before the key build has checked the parse exceptions, so a
header with acl_en set and acl_valid clear reads its root word. At a(0) such
a header gets an invalid pointer and no error, and the root bank events of
its read are dropped, so it reads no further word and reports nothing. A
maintenance read of the root always reports its events.

A level reads its node bank only for a header whose pointer is valid and not
a leaf, its descriptor bank only when that pointer also has hash set, and
its hash bank only when the descriptor is intact and names a valid field of
the key. Leaf and invalid pointers pass through the remaining levels
unchanged.

A maintenance slot travels with the lookups, so it executes its operation in
bank b in the cycle of that bank's lookup access, listed below. A header
whose slot is ahead of the maintenance slot therefore reads the old word in
every bank, and a header behind it reads the new word.

=================  ============================================================
Bank               Access cycle
=================  ============================================================
ACL_ROOT           t
ACL_NODEk          a(k)
ACL_DESCk          a(k)
ACL_HASHk          h(k)
ACL_LEAFj          t + LAT_ACL_WALK (cycle u of the bucket)
=================  ============================================================

The ACL result is needed only at final resolution, so the top delays
``acl_o`` by T_FINAL - T_ACL_DONE cycles.

3.3 Bucket
----------

The stages of ``bw_acl_bucket`` are given below relative to the cycle u in
which walk_i is valid.

=========  =====================================================================
Cycle      Work
=========  =====================================================================
u          Eight leaf banks read at the leaf row when leaf_v
u+L_L      Rule words corrected
u+L_L+1    Field compares, nine per slot
u+L_L+2    Slot match and first round of the select (8 to 4)
u+L_L+3    Second round (4 to 2)
u+L_L+4    Final round into the output register
u+L_L+5    acl_o valid, u + LAT_ACL_BUCKET
=========  =====================================================================

The rule register, the field compares and the slot match of one slot form a
module of their own (``bw_acl_match``), the same for all eight slots. The key
delay from u to the compare cycle, with the key register that all eight
slots share, forms the module ``bw_acl_bucket_key``. The three select rounds
remain in the unit.

4. Errors
=========

An uncorrectable word ends the lookup there. A damaged root, node,
descriptor or hash entry makes the pointer invalid, so the header reads no
further word of the walk and has no leaf. err carries dbe and the bank of
that word, and final resolution punts the header with the code of an
uncorrectable word (interface section 10). Every word a lookup reads is
checked, also a descriptor or an entry that the node kind then ignores
(section 2.4). Within one level a damaged descriptor stops the hash read,
and when the node word and the descriptor are both damaged, err names the
lower bank, the node bank.

All eight rule words of a leaf are read and checked, empty slots included.
A damaged rule word takes no part in the select, and err is set with the
lowest leaf bank that returned a damaged word. Because the walk banks are
numbered below the leaf banks, a walk error is never replaced. The header is
punted whatever the select found.

A single-bit error is corrected and reported only through ecc_evt_o. A
corrected descriptor forms the row, so a single flip in the seed or the
field never reads a wrong row. A bank
raises its event L + 1 cycles after the access, and the unit registers the
events of its banks into one ecc_evt_o, which names the bank and address given
by the rule of the ECC section (section 5.1). Banks with different latencies
can raise events in one cycle. The event carries a bit per bank, so none is
lost, and only the named bank is chosen among them.

The read returns of the banks are merged by OR into ``rd_ret_o``, L + 1
cycles after the access. This relies on the rule that only one maintenance
read is in flight in the whole block (interface section 9.2). Two returns
therefore never meet in one cycle, even from banks of different latency.

The merge is made in three bit slices, the last one padded with zeros, and
each slice is a module of its own. ``bw_acl_walk_ret`` takes the root bank
and the eight levels of the walk (node, descriptor and hash banks), and ``bw_acl_bucket_ret``
the eight leaf banks. The slices hold no register, so ``rd_ret_o`` is valid
in the same cycle as from a single merge. They are split for the layout,
where one merge of every bank's full return would give a design more than
7,000 port bits (implementation section 6.2).

5. Updates
==========

Node, hash and leaf words are written copy-on-write. Software builds a new
graph in rows that no version uses, sharing unchanged nodes and leaves,
writes the descriptor of every hash node that the new graph reaches into the
half of the version that is not current, and then writes that version's
root. The root write
must be issued after every word of the new graph, so that any header
admitted after the root's maintenance slot finds every word in place.

The banks are written through maintenance operations. At most
MOP_FIFO_DEPTH operations may wait in the FIFO of one bank.

6. Timing exceptions
====================

No corrected bank word drives a bank address in the same cycle. The root
word is corrected and registered before its idx addresses the level-0 node
bank, and every later node address comes from the child select of the level
above, whose inputs are registers. acl_valid comes from the output register
of the key build and clears only the valid bit of the level-0 pointer, so
it meets the node read enable through one AND gate and the level-0 address
is still taken from the pointer register.

In the row cycle the corrected descriptor selects one of the nine key-field
CRCs, which were registered in the access cycle, so the path is the SECDED
correction of the 64-bit descriptor code out of its flops, a 9-way select,
the seed XOR, the four mix rounds (key inverters, eight 4-input S-box
functions and wiring each), the mask and a 13-bit add into the row
register. The row register alone drives the hash bank address. The 128-bit
entry compare is made from registers in the child-select cycle, ahead of
the next node and descriptor addresses.

7. Verification
===============

7.1 Testbench
-------------

The unit testbench (``dv/unit/acl/tb_acl.sv``) drives both modules and
checks every lookup against a linear first-priority search of the rule list.
The graph compiler of the testbench (``acl_graph.svh``) follows the rules
below.

* A set of at most eight rules becomes a leaf. A larger set takes the
  binary, quaternary or hash node of lowest estimated cost. A rule goes to
  every branch on which it can match.
* The cost of a child of m rules is one leaf when m is at most 8. Otherwise
  it is m (1 + 0.25 s + 3 e) slots, where s = log2(m / 8) and e is the
  amount by which 1.5 s exceeds the number of levels left. A steep term is
  added for sets larger than 8 x 2^(levels left).
* Candidate predicates are, per address field and length (1 to 32 and 40 to
  128), the block nearest to half the set and the most common block. Port
  range boundaries, common exact ports and the exact values of the masked
  fields are added, and for sets of at most 64 rules the address blocks and
  port ranges of every rule.
* The second predicate of a quaternary node is searched under the three
  cheapest first predicates. On level 7 the search goes on until all four
  children fit in a leaf.
* A field with at least four exact values and fewer loose rules than exact
  ones becomes a hash node when that is cheaper and its level has a free
  descriptor index. The region of m values has 2^(ceil(log2 m) + 2) rows.
  Seeds are tried in a fixed sequence, at most 256 of them, until every
  value has a row of its own. When none fits, the seed that places the most
  rules is kept, and the colliding values stay out of the table and their
  rules join child[0].
* Each hash node keeps one descriptor index of its level for the whole run,
  so a level holds at most 2^acl_desc_aw hash nodes over both versions, and
  a level with no index left takes a node of another kind. Before a root is
  written, the descriptor of every hash node that it reaches is written into
  that version's half, unless the same word is already there.
* Every position of the graph has a region, the box of key values that the
  predicates on its path allow. A rule that matches no key of the region is
  dropped there, and so is a rule whose keys in the region all match a rule
  of a lower number (sets above 256 rules are checked only against the
  first rule that covers the whole region).
* Any two rule sets of one build may share a leaf while the union of their
  rules has at most eight, because a rule left out of a set cannot win on a
  key that reaches it. A new set goes to the leaf of this build that it
  overlaps most. Identical leaves and nodes of one level are stored once,
  also across versions.
* A subtree that leaves more than eight rules after level 7 is built again
  with the reach limit lowered by 20 % and then by 40 %. The rows of the
  failed attempt stay unused.
* An update of a table follows the splits of its previous build. A set
  with no changed rule in an unchanged region keeps its subtree, and a set
  that an older leaf still holds with unchanged rules keeps that leaf. Only
  the leaves and paths that the changed rules touch are written. A split
  that no longer divides its set, or that leaves a level-7 child above
  eight rules, is searched again.

The tests are listed below. Each line of ``dv/tests.list`` gives the seed.

=========================  ==========  =========================================
Test                       Build       Content
=========================  ==========  =========================================
acl_unit_rules512          DEFAULT     512 random rules, traffic, errors, update
acl_unit_rules2048         DEFAULT     2,048 random rules, as rules512
acl_unit_rules4096         MAX         4,096 random rules, as rules512
acl_unit_rules4096_seed2   MAX         As rules4096 on seed 2
acl_unit_rules4096_seed3   MAX         As rules4096 on seed 3
acl_unit_rules4096_seed4   MAX         As rules4096 on seed 4
acl_unit_rules512_min      MIN         512 random rules, as rules512
acl_unit_directed          DEFAULT     Eight-level graph, double-bit error in
                                       each rule slot of a leaf and in two at
                                       once, full leaf, tied rule numbers, hash
                                       node with fragments and single and
                                       double flips in its descriptor, a hash
                                       node on each of levels 1 to 7, writes
                                       between two lookups, hash flag and node
                                       kind disagreement
acl_unit_directed_seed3    DEFAULT     As directed on seed 3
acl_unit_directed_seed4    DEFAULT     As directed on seed 4
acl_unit_stages_min        MIN         As rules512 in the stage test build
acl_unit_directed_stages   MIN         As directed in the stage test build
acl_unit_hash_sets         DEFAULT     Seed search on structured value sets
                                       with the mixed and the affine row, a
                                       strided port table as a hash node, and
                                       flips in its descriptor
=========================  ==========  =========================================

The testbench drives keys_i two cycles after slot_i and profile_i, as the
key build does. Random traffic aims at rule boundaries (block edges, range
ends and the values just outside) and includes non-first fragments, invalid
fields, headers without an ACL lookup (half of them with acl_en set) and
headers on an empty table. Double-bit errors are injected through the
``bw_sim_pkg`` backdoor into a root, node, hash, descriptor and leaf word
on a lookup path, and single-bit errors into a node, descriptor and leaf
word. Two lookups with acl_en set and acl_valid clear are first sent through
each damaged word, and they must raise no event. Then the key of the
damaged path and traffic keys follow, one in four on that path, and every
result is checked against the model, which stops a walk at the first damaged
word it reads. A single flip must leave every lookup right and raise a
correctable event, and a double flip must punt the lookups through it with
the damaged bank and raise an uncorrectable event naming its row. The
second version replaces about 4 % of the rules and is loaded while
version-0 traffic runs. Random graphs rarely contain hash nodes, so hash
entries and descriptors are checked by the port table of the directed test,
whose hash node is the root, so every lookup reads its descriptor, and by
the strided port table of the hash_sets test. The same
test places one hash node on each of levels 1 to 7 under a chain of
destination prefixes that are peeled off one per level, and sends keys that
hit its entries, miss them, and lack the port.

The directed test then builds a path of a root, a level-0 node, a level-1
node and a hash node on level 2 that leads to a leaf. A leaf word, the hash
entry, the level-1 node and the root are written in turn, each in the
maintenance slot between two headers of one key in adjacent slots. The
header ahead of the slot must get the result of the old word and the header
behind it the result of the new word, both taken from the model, and the two
results must differ. In the stage test build every one of these banks has
stages (section 3.1).

Tables 13 to 15 of the directed test reach one hash node through a pointer
with hash set, the same node through a pointer without it, and a binary
node on the destination port through a pointer with hash set and the hash
node's descriptor. Keys with the port of the hash entry, another port and no
port are checked against the model, and the second table must always take
the miss child (section 2.4).

7.2 Build statistics
--------------------

The first versions built by the tests on seed 1 are summarized below.
Replication is the number of rule slots divided by the number of rules.

=======  =======  ===================================  ======  ======  ===========
Rules    Build    Nodes per level 0 to 7               Leaves  Slots   Replication
=======  =======  ===================================  ======  ======  ===========
512      DEFAULT  1, 4, 9, 18, 40, 63, 39, 5           177     1,327   2.59
2,048    DEFAULT  1, 4, 16, 56, 124, 254, 499, 591     1,601   12,105  5.91
4,096    MAX      1, 4, 16, 63, 226, 612, 1398, 2311   5,268   40,096  9.79
=======  =======  ===================================  ======  ======  ===========

The second version of the 512-rule set writes 69 new leaves and that of the
2,048-rule set 747, so two versions of 2,048 rules take 2,348 of the 4,096
leaf rows. The 512-rule test at BW_CFG_MIN builds the same graphs and takes
246 of 1,024 rows. Random rules give no hash node, so these builds have
none.

The leaf rows taken by the four 4,096-rule tests are given below. Both
versions of every seed use all eight levels. Rebuilt subtrees are those of
the retry rule in section 7.1, and the rows of their failed attempts are
counted.

=====  ==============  ==============  ===========  =================
Seed   Version 0 rows  Version 1 rows  Both         Subtrees rebuilt
=====  ==============  ==============  ===========  =================
1      5,268           1,818           7,086        0 and 3
2      4,701           2,266           6,967        0 and 3
3      4,714           2,119           6,833        3 and 0
4      4,849           2,359           7,208        0 and 3
=====  ==============  ==============  ===========  =================

Replication grows with the rule count. A rule with a wildcard destination
(3 % of the random rules) is copied into every destination region, and a
rule with a wildcard source into every source split below its destination.
An update of 4 % of the rules writes 1,800 to 2,400 leaves, because each
changed rule leaves or enters every leaf that holds it. The largest pair of
versions takes 7,208 rows, 88 % of 8,192, which leaves little margin for
other rule sets, so the leaf banks of BW_CFG_MAX hold 16,384 rows
(section 2.6).

7.3 Structured value sets
-------------------------

``acl_unit_hash_sets`` runs the seed search of the compiler on the value
sets below, once with the row of section 2.4 and once with the affine row
of the earlier design (a CRC with the seed as its initial register), on the
region the compiler would give (2^(ceil(log2 m) + 2) rows) and the same 256
seeds. The affine row lives only in the testbench. For each set the test
also counts the colliding pairs of the affine row under two seeds, and they
must be equal. Every set must fit with the mix, and at least one set must
fit only with the mix. The results of seed 7 are given below, as the first
attempt that gives every value a row of its own.

===================================  ======  ====  ===========  ====================
Set                                  Values  Rows  Mixed row    Affine row
===================================  ======  ====  ===========  ====================
Ports 1024 to 1039                   16      64    attempt 8    attempt 0
Ports 8080 to 8103                   24      128   attempt 14   attempt 0
Ports 20000 to 20019                 20      128   attempt 1    attempt 0
Ports 49152 to 49175                 24      128   attempt 0    attempt 0
Hosts .1 to .30 of 10.1.2.0/24       30      128   attempt 22   attempt 0
Hosts .33 to .62 of 192.168.7.0/24   30      128   attempt 5    attempt 0
Ports 80 + 512 k, k = 0 to 23        24      128   attempt 0    none, 8 pairs collide
Ports 1024 + 512 k, k = 0 to 19      20      128   attempt 1    none, 4 pairs collide
Ports 5000 + 512 k, k = 0 to 15      16      64    attempt 11   none, 1 pair collides
Ports 32768 + 512 k, k = 0 to 23     24      128   attempt 8    none, 8 pairs collide
===================================  ======  ====  ===========  ====================

A block of consecutive ports or the consecutive hosts of a subnet span few
enough value bits that the affine row, a linear map on them, keeps them
apart in a region four times their number, and the first seed fits. Ports
at a stride of 512 differ only in bits 9 and up, on which the low row bits
of the CRC are linearly dependent, so the affine row puts pairs of values in
one row under every seed and the compiler could only leave them out of the
table. The mixed row fits every set by attempt 22. The test then builds the first strided set as a rule table, whose
root becomes a hash node with all 24 values in the table, checks 400
lookups against the rule list, and flips one and then two bits of the
node's descriptor under lookups (section 7.1).
