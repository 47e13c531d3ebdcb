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
the decision-graph classifier of the FlexPath NP dissertation (section 4.2,
the Heterogeneous Decision Graph Algorithm, with its survey of multi-field
classification in section 2.3). The hardware walks one graph level per four
cycles (``bw_acl_walk``) and then compares the eight rules of the leaf in
parallel (``bw_acl_bucket``). Software is free to build any graph. The
hardware result is correct whenever every rule that can match a key reaching
a leaf is stored in that leaf.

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

3. Pipeline
===========

3.1 Walk
--------

``bw_acl_walk`` has a latency of 32 cycles (LAT_ACL_WALK). Its cycles are
given below relative to the cycle t in which slot_i and keys_i are valid.
Levels 1 to 6 each take four cycles. Levels 0 and 7 index the hash bank in
the node read cycle and take three, so that the root read and the output
register fit.

=============  ===============================================================
Cycle          Work
=============  ===============================================================
t              Root read at {version, acl_table} when acl_valid
t+1            Root word corrected. Level 0 node read at its idx
t+2            Level 0 node corrected, hash row computed, hash bank read
t+3            Level 0 hash entry corrected, predicates evaluated
t+4            Level 0 entry compare and child select. Level 1 node read
t+5 to t+7     Level 1 node corrected, predicates and hash read, entry
               corrected
t+4k           Level k-1 child select and level k node read (k = 1 to 7)
t+29           Level 7 node corrected, hash row computed, hash bank read
t+30           Level 7 entry corrected, predicates evaluated
t+31           Level 7 child select into the output register
t+32           walk_o and slot_o valid
=============  ===============================================================

A level reads its node bank only for a header whose pointer is valid and not
a leaf, and its hash bank only for a hash node on a valid field. Leaf and
invalid pointers pass through the remaining levels unchanged.

The node and hash banks of level k are accessed at fixed cycles, so a
maintenance slot executes its operation in bank b in the cycle listed below.

=================  ============================================================
Bank               Access cycle
=================  ============================================================
ACL_ROOT           t
ACL_NODE0          t+1
ACL_HASH0          t+2
ACL_NODEk          t+4k for k = 1 to 7
ACL_HASHk          t+4k+2 for k = 1 to 6
ACL_HASH7          t+29
ACL_LEAFj          t+32 (cycle 0 of the bucket)
=================  ============================================================

3.2 Bucket
----------

``bw_acl_bucket`` has a latency of 6 cycles (LAT_ACL_BUCKET). Its stages are
given below relative to the cycle u in which walk_i is valid.

=======  =====================================================================
Cycle    Work
=======  =====================================================================
u        Eight leaf banks read at the leaf row when leaf_v
u+1      Rule words corrected
u+2      Field compares, nine per slot
u+3      Slot match and first round of the select (8 to 4)
u+4      Second round (4 to 2)
u+5      Final round into the output register
u+6      acl_o valid
=======  =====================================================================

4. Errors
=========

An uncorrectable word ends the lookup there. A damaged root, node or hash
entry makes the pointer invalid, so the header reads no further word of the
walk and has no leaf. err carries dbe and the bank of that word. A damaged
rule word takes no part in the select, and err names the lowest leaf bank
with a damaged word unless the walk already reported one. A single-bit error
is corrected and reported only through ecc_evt_o. Every bank event is
reported on ecc_evt_o two cycles after the access, with the address of the
lowest erring bank of the cycle.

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

Levels 0 and 7 compute the hash row from the node word in its read cycle.
The path is the node bank output, SECDED correction, the seed term of the
CRC (a 32-input parity per bit), a 9-way select of the key-field CRC terms,
the mask and a 13-bit add into the hash bank address. The key-field CRC
terms depend on the key alone and are formed in parallel with the read. No
level compares 128 bits in a cycle with an SRAM read.

7. Verification
===============

The unit testbench (``dv/unit/acl/tb_acl.sv``) drives both modules and
checks every lookup against a linear first-priority search of the rule list.
The graph compiler of the testbench (``acl_graph.svh``) follows the rules
below.

* A node splits its rule set on the predicate that minimizes the larger
  child. Candidates are address blocks at lengths 1 to 32 and 40 to 128,
  port-range boundaries, common exact ports and exact values of the masked
  fields. A rule goes to every branch on which it can match.
* Two binary levels merge into a quaternary node when a second predicate
  makes every child smaller.
* A field with at least four exact values and fewer loose rules than exact
  ones becomes a hash node when that lowers the larger child. Colliding
  values stay out of the table and their rules join child[0].
* A set of at most eight rules becomes a leaf. Identical leaves and nodes of
  one level are stored once, also across versions.

The tests are listed below. Each line of ``dv/tests.list`` gives the seed.

====================  ==========  =========================================
Test                  Build       Content
====================  ==========  =========================================
acl_unit_rules512     DEFAULT     512 random rules, traffic, errors, update
acl_unit_directed     DEFAULT     Eight-level graph, full leaf, tied rule
                                  numbers, hash node with fragments
====================  ==========  =========================================

Random traffic aims at rule boundaries (block edges, range ends and the
values just outside) and includes non-first fragments, invalid fields,
headers without an ACL lookup and headers on an empty table. Double-bit
errors are injected through the ``bw_sim_pkg`` backdoor into a root, node,
hash and leaf word on a lookup path, and single-bit errors into a node and a
leaf word. The second version replaces about 4 % of the rules and is loaded
while version-0 traffic runs.
