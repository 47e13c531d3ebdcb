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
table, one node per level until the pointer becomes a leaf or invalid, at
most one hash entry per hash node, and the eight rule words of its leaf.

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
idx    18    Row in the leaf banks or in the next level's node bank
=====  ====  ==============================================================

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
             value[w-1:0], with l = min(arg, w). l = 0 is always true
PRED_RANGE   value[15:0] <= field <= arg, for fields of at most 16 bits.
             Always false on SRC and DST
PRED_EXACT   field == value[w-1:0]
===========  ==============================================================

2.4 Hash node and entry
-----------------------

A hash node looks up the field pred0.field of the key (zero-extended to 128
bits, value v) in the hash bank of its level (ACL_HASH0 to ACL_HASH7). The
pred0 operation, value and arg are not used. The row read is

::

    crc = crc32_bits(CRC_POLY_H0, hash_seed, v, 128)
    row = (hash_base + (crc & (2^hash_bits - 1))) mod 2^acl_hash_aw

where crc32_bits is the bw_pkg function (polynomial 0x04C11DB7, MSB first,
the 32-bit seed as the initial register, no reflection, no final
inversion). The entry (``bw_acl_hash_t``) hits when valid is set, owner
equals the node's own row (the idx of the pointer that reached it,
zero-extended to 20 bits) and value equals v. A hit continues at the entry's
child and a miss at child[0]. When the field is invalid, no entry is read
and the walk continues at child[0].

Because of the owner check, hash nodes of one level may share rows. The
graph compiler gives each hash node its own region.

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
                            len 0 always matches and len above 128
                            compares all 128 bits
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

=========  ==========  ==========
Word       Data bits   Code bits
=========  ==========  ==========
Root       20          26
Node       439         449
Hash       169         178
Rule       460         470
=========  ==========  ==========

The bank depths and the total storage of each build are given below. There
are eight node, eight hash and eight leaf banks.

=======  ============  ============  ============  =========  =========  =========
Build    Node rows     Hash rows     Leaf rows     Node       Hash       Leaf
=======  ============  ============  ============  =========  =========  =========
MIN      1,024         1,024         1,024         3.68 Mb    1.46 Mb    3.85 Mb
DEFAULT  4,096         4,096         4,096         14.71 Mb   5.83 Mb    15.40 Mb
MAX      8,192         8,192         16,384        29.43 Mb   11.67 Mb   61.60 Mb
=======  ============  ============  ============  =========  =========  =========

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
L_R of the root bank, L_N(k) and L_H(k) of the node and hash banks of level
k, and L_L of the leaf banks. The eight leaf banks are read in one cycle and
have the same geometry, so they share one latency. The bucket checks this when
simulation starts.

Only the cycles between an access and its corrected word grow with L. The
lookup state that travels beside an access (slot, key, pointer, error and
the read flags) is delayed by exactly L cycles, and every other stage keeps
its cycle. The unit latencies are therefore

::

    LAT_ACL_WALK   = L_R + 2 + sum over k = 0..7 of (L_N(k) + L_H(k) + 2)
    LAT_ACL_BUCKET = L_L + 5

which ``lat_acl_walk`` and ``lat_acl_bucket`` compute from the bank
geometry. ``bw_acl_walk`` and ``bw_acl_bucket`` stop when simulation starts if
their own stage counts differ from these functions.

The walk starts at T_KEY (cycle 11), beside the parse result, because the
root read needs only the profile word. The keys follow at T_LOOKUP and join
at the level-0 node read (section 3.2). The ACL result is therefore ready at

::

    T_ACL_DONE = T_KEY + LAT_ACL_WALK + LAT_ACL_BUCKET

and the ACL part of the block latency is T_ACL_DONE + 2.

The latencies of each build are given below. The stage test build
(``+define+BW_STAGE_TEST``) gives the root bank one address stage (L_R = 2),
the level-1 node bank one address and one read stage (L_N(1) = 3), the
level-2 hash bank two read stages (L_H(2) = 3) and every leaf bank one read
stage and the correction register (L_L = 3). The other ACL banks of that
build have L = 1.

==========================  ============  ==============  ==========
Build                       LAT_ACL_WALK  LAT_ACL_BUCKET  T_ACL_DONE
==========================  ============  ==============  ==========
MIN, DEFAULT                35            7               53
MAX                         43            9               63
MIN with BW_STAGE_TEST      40            8               59
==========================  ============  ==============  ==========

At BW_CFG_MIN and BW_CFG_DEFAULT every ACL bank but the leaf banks has
L = 1. The leaf banks (8 macros at BW_CFG_MIN, 26 at BW_CFG_DEFAULT) have no
read stage and take the correction register (L_L = 2), because their word
and flags would otherwise leave the bank's layout straight from SECDED in
the cycle of the macro read, a path that missed the period by 406 ps at
BW_CFG_MIN (section 7 of the implementation document). The ACL result is
then ready in the cycle of the ECMP result at BW_CFG_MIN and two cycles
ahead of it at BW_CFG_DEFAULT, so the block latency does not change. At BW_CFG_MAX the
node banks (48 macros) take one address stage (L_N = 2) by the stage rule of
section 6.1.4 of the implementation document. The leaf banks (104 macros)
take one address stage and two read stages (L_L = 4), one read stage more
than the rule gives, because the read through the mux across tile groups
and SECDED does not meet the period in one cycle (same section). The ACL
result of that build is still ready ten cycles before the ECMP result, so
the extra cycle does not reach the block latency.

3.2 Walk
--------

The cycles of ``bw_acl_walk`` are given below relative to the cycle t in
which slot_i and profile_i are valid (T_KEY). keys_i is valid in cycle
t + 2 (T_LOOKUP), after the exception check of the key build. Level k starts
its node read in cycle a(k) and its hash read in cycle h(k), with
a(0) = t + L_R + 1, h(k) = a(k) + L_N(k) + 1 and
a(k + 1) = h(k) + L_H(k) + 1. With every L equal to 1, a level takes four
cycles.

==================  ============================================================
Cycle               Work
==================  ============================================================
t                   Root read at {version, acl_table} of profile_i when
                    the slot is a header and acl_en is set
t+L_R               Root word corrected and registered
a(0)                acl_valid and the key join, delayed L_R - 1 cycles
                    from keys_i. Level 0 node read
a(k)                Level k node read at its idx
a(k)+L_N(k)         Node word corrected and registered. Key-field CRC terms
                    formed
h(k)                Predicates evaluated, hash row computed, hash bank read
h(k)+L_H(k)         Hash entry corrected and registered
a(k+1)              Entry compare and child select. Level k+1 node read
a(8)                Level 7 child select into the output register
a(8)+1              walk_o and slot_o valid, t + LAT_ACL_WALK
==================  ============================================================

The root is read before the key build has checked the parse exceptions, so a
header with acl_en set and acl_valid clear reads its root word. At a(0) such
a header gets an invalid pointer and no error, and the root bank events of
its read are dropped, so it reads no further word and reports nothing. A
maintenance read of the root always reports its events.

A level reads its node bank only for a header whose pointer is valid and not
a leaf, and its hash bank only for a hash node on a valid field. Leaf and
invalid pointers pass through the remaining levels unchanged.

A maintenance slot travels with the lookups, so it executes its operation in
bank b in the cycle of that bank's lookup access, listed below. A header
whose slot is ahead of the maintenance slot therefore reads the old word in
every bank, and a header behind it reads the new word.

=================  ============================================================
Bank               Access cycle
=================  ============================================================
ACL_ROOT           t
ACL_NODEk          a(k)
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

An uncorrectable word ends the lookup there. A damaged root, node or hash
entry makes the pointer invalid, so the header reads no further word of the
walk and has no leaf. err carries dbe and the bank of that word.

All eight rule words of a leaf are read and checked, empty slots included.
A damaged rule word takes no part in the select, and err is set with the
lowest leaf bank that returned a damaged word. Because the walk banks are
numbered below the leaf banks, a walk error is never replaced. The header is
punted whatever the select found.

A single-bit error is corrected and reported only through ecc_evt_o. A bank
raises its event L + 1 cycles after the access, and the unit registers the
events of its banks into one ecc_evt_o, which names the bank and address given
by the rule of the ECC section (section 5.1). Banks with different latencies
can raise events in one cycle. The event carries a bit per bank, so none is
lost, and only the named bank is chosen among them.

The read returns of the banks are merged by OR into ``rd_ret_o``, L + 1
cycles after the access. This relies on the rule that only one maintenance
read is in flight in the whole block (interface section 9.2). Two returns
therefore never meet in one cycle, even from banks of different latency.

The merge is made in three bit slices of 267 bits, the last one padded
with zeros, and each slice is a module of its own. ``bw_acl_walk_ret`` takes
the root bank and the eight levels of the walk, and ``bw_acl_bucket_ret``
the eight leaf banks. The slices hold no register, so ``rd_ret_o`` is valid
in the same cycle as from a single merge. They are split for the layout,
where one merge of every bank's full return would give a design more than
7,000 port bits (implementation section 6.2).

5. Updates
==========

Node, hash and leaf words are written copy-on-write. Software builds a new
graph in rows that no version uses, sharing unchanged nodes and leaves, and
then writes the root of the version that is not current. The root write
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

In the hash index cycle the key-field CRC terms come from registers, so the
path is the 32-input parity of the seed term, a 9-way select, the mask and a
13-bit add into the hash bank address. The 128-bit entry compare is made
from registers in the child-select cycle, ahead of the next node address.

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
  ones becomes a hash node when that is cheaper. Colliding values stay out
  of the table and their rules join child[0].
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
                                       node with fragments, a hash node on
                                       each of levels 1 to 7, writes between
                                       two lookups
acl_unit_stages_min        MIN         As rules512 in the stage test build
acl_unit_directed_stages   MIN         As directed in the stage test build
=========================  ==========  =========================================

The testbench drives keys_i two cycles after slot_i and profile_i, as the
key build does. Random traffic aims at rule boundaries (block edges, range
ends and the values just outside) and includes non-first fragments, invalid
fields, headers without an ACL lookup (half of them with acl_en set) and
headers on an empty table. Double-bit errors are injected through the
``bw_sim_pkg`` backdoor into a root, node, hash and leaf word on a lookup
path, and single-bit errors into a node and a leaf word. Two lookups with
acl_en set and acl_valid clear are first sent through each damaged word,
and they must raise no event. The second version replaces about 4 % of the rules and is loaded
while version-0 traffic runs. Random graphs rarely contain hash nodes, so
hash entries are checked by the port table of the directed test. The same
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

The second version of the 512-rule set writes 77 new leaves and that of the
2,048-rule set 812, so two versions of 2,048 rules take 2,413 of the 4,096
leaf rows. The 512-rule test at BW_CFG_MIN builds the same graphs and takes
254 of 1,024 rows.

The leaf rows taken by the four 4,096-rule tests are given below. Both
versions of every seed use all eight levels. Rebuilt subtrees are those of
the retry rule in section 7.1, and the rows of their failed attempts are
counted.

=====  ==============  ==============  ===========  =================
Seed   Version 0 rows  Version 1 rows  Both         Subtrees rebuilt
=====  ==============  ==============  ===========  =================
1      5,268           2,334           7,602        0 and 3
2      4,701           2,326           7,027        0 and 6
3      4,714           2,413           7,127        3 and 6
4      4,849           3,020           7,869        0 and 24
=====  ==============  ==============  ===========  =================

Replication grows with the rule count. A rule with a wildcard destination
(3 % of the random rules) is copied into every destination region, and a
rule with a wildcard source into every source split below its destination.
An update of 4 % of the rules writes 2,300 to 3,000 leaves, because each
changed rule leaves or enters every leaf that holds it. The largest pair of
versions takes 7,869 rows, 96 % of 8,192, which leaves no margin for other
rule sets, so the leaf banks of BW_CFG_MAX hold 16,384 rows (section 2.6).
