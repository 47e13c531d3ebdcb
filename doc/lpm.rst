.. ============================================================================
.. lpm.rst : LPM unit specification
.. ============================================================================

==========================================
Bilgewater-ACL LPM Unit
==========================================

1. Design
=========

``bw_lpm`` finds the longest prefix that covers a route key in a
VRF-aware tree-bitmap trie. The trie has a direct level 0 indexed by
{version, family, VRF, first address byte}, node stages of stride 8 and a
result array. IPv4 keys use node stages 1 to 3 (prefixes up to /31) and
IPv6 keys use stages 1 to 15 (up to /127). Host routes (/32 and /128) are
held in the EM tables, not in the trie.

Every level keeps each entry as two words at one row in two arrays of its
own, a walk word that steers the walk and a prefix word that names the
longest prefix held in the entry. Stages 1 to 3 have a walk array and a
prefix array for each family. The IPv6 arrays of those stages have the
geometry of stages 4 to 15, which hold IPv6 nodes only. The last stage of
each family (stage 3 for IPv4, stage 15) has a prefix array only, because
its walk words would have no children. Each array is a ``bw_tbl_bank`` of
its own, so the unit has 37 banks and a header reads at most one word from
each.

Two walks run side by side on every slot, one per family, and level 0 is
shared by both. The IPv4 walk covers level 0 and the IPv4 arrays of stages
1 to 3, and the IPv6 walk covers level 0, the IPv6 arrays of stages 1 to 3
and stages 4 to 15. A header walks only in the walk of its family, and
every slot passes both, so that each array sees at most one access a cycle
at a fixed offset from the slot's entry and maintenance slots reach every
array in slot order. Only walk words are on the serial chain of a walk.
The prefix match of each level is resolved beside the walk, and the best
match follows its walk a fixed number of cycles behind it. The IPv4 walk is
much shorter, so its best match and error state wait in a delay line, and
both walks meet in one fixed cycle at the result read.

The unit accepts one slot every cycle and never stalls. Its latency
LAT_LPM from ``slot_i`` and ``keys_i`` to ``slot_o`` and ``lpm_o`` follows
the access latencies of its banks and is fixed for each build (section 4).
Nodes and results are copy-on-write and only level 0 is version-addressed,
so a commit changes the trie a header sees by switching its level-0 rows.

The requirements ask for one SRAM bank per trie stage. Each stage here has
two to four arrays, which are banks of their own for maintenance,
scrubbing, the error log and read-back. All belong to that stage alone and
each is read at most once per lookup, so the walk keeps one access per
level and stage.

2. Ports
========

The ports are listed below. ``slot_o``, ``lpm_o`` and ``ecc_evt_o`` are
registers, and ``done_o`` and ``rd_ret_o`` gather the bank outputs.

=============  =====  ===================  ==================================================
Port           Dir    Type                 Description
=============  =====  ===================  ==================================================
clk            in     logic                Clock
rst_n          in     logic                Asynchronous reset, active low
init_i         in     bw_init_t            Bank clear after reset, to every bank
mop_i          in     mop_t                Maintenance operation broadcast
done_o         out    logic [83:0]         Bit b set in the cycle bank b executes an operation
rd_ret_o       out    rd_ret_t             Maintenance read return, zero when idle
ecc_evt_o      out    bw_ecc_evt_t         Corrected and uncorrectable errors of the 37 banks
slot_i         in     bw_slot_t            Slot entering the unit
keys_i         in     keys_t               Key bundle, only ``route_key`` is used
slot_o         out    bw_slot_t            ``slot_i`` delayed by LAT_LPM cycles
lpm_o          out    lpm_out_t            Lookup result of the slot on ``slot_o``
=============  =====  ===================  ==================================================

The type parameters default to ``bw_keys_t``, ``bw_lpm_out_t``,
``bw_mop_t`` and ``bw_rd_ret_t``, and ``CFG`` sets every depth.

3. Banks
========

The banks of the unit are listed below. Rows are 2 to the power of the
configuration field in the last column. A maintenance operation addresses
the bank row directly.

======  ============  ===================  ===================================  ====================
Bank    Name          Word                 Address                              Rows (log2)
======  ============  ===================  ===================================  ====================
2       LPM_L0        bw_lpm_l0_walk_t     {version, ipv6, vrf, dst[127:120]}   2 + vrf_bits + 8
3       LPM_N1        bw_lpm_walk_t        IPv4 node row                        lpm_n1_aw
4       LPM_N2        bw_lpm_walk_t        IPv4 node row                        lpm_n2_aw
6-16    LPM_N4-14     bw_lpm_walk_t        IPv6 node row                        lpm_deep_aw
18      LPM_RES       bw_lpm_res_word_t    result index                         lpm_res_aw
54      LPM_L0P       bw_lpm_l0_pfx_t      {version, ipv6, vrf, dst[127:120]}   2 + vrf_bits + 8
55      LPM_P1        bw_lpm_pfx_t         IPv4 node row                        lpm_n1_aw
56      LPM_P2        bw_lpm_pfx_t         IPv4 node row                        lpm_n2_aw
57      LPM_P3        bw_lpm_pfx_t         IPv4 node row                        lpm_n3_aw
58-69   LPM_P4-15     bw_lpm_pfx_t         IPv6 node row                        lpm_deep_aw
70-72   LPM_V6N1-3    bw_lpm_walk_t        IPv6 node row                        lpm_deep_aw
73-75   LPM_V6P1-3    bw_lpm_pfx_t         IPv6 node row                        lpm_deep_aw
======  ============  ===================  ===================================  ====================

The walk array and the prefix array of a level have the same rows, and an
entry of the level is the pair of words at one row. Banks LPM_L0, LPM_Nn
and LPM_V6Nn are the walk arrays, and LPM_L0P, LPM_Pn and LPM_V6Pn the
prefix arrays. Bank numbers 5 and 17 would be the IPv4 walk array of stage
3 and the walk array of stage 15. No build has them, so an operation that
names them reaches no array of the unit.

4. Pipeline
===========

4.1 Schedule
------------

Cycle 0 is the cycle in which a slot is on ``slot_i``. Every level of the
walk accesses its walk array and decodes the corrected word in the cycle in
which it leaves the bank. The word of a bank accessed in cycle t is on the
bank output in cycle t + LAT, where LAT is the access latency of that bank.
It comes from the SECDED decoder, or from the correction register of a bank
that has a correction stage. The slot, the key and the walk state travel
beside the read. In the decode cycle the address of the next stage is
formed and driven into both of its arrays, so the decode cycle of one level
is the access cycle of the next and the level latency D(w) of a walk array
is its LAT. The key selects are decoded in the cycle before the decode
cycle and registered.

The address of a node array is {rank bits, rank count, row}. The decode
drives the masked chunk of ``ext_bmp`` as the rank bits, a count of
``ext_cnt`` as the rank count and ``child_base`` as the row (section 6.2).
Each bank adds the count and the set rank bits to the row after its address
stages, so the add is not on the path of the decode. Level 0 drives stage 1
with a rank of zero, and maintenance operations carry a rank of zero.

The schedule of a walk array w with access cycle A(w) is given below.

===============================  =============  ===================================================
Cycle                            Bank accessed  Work
===============================  =============  ===================================================
A(w)                             w              Address from the key or the previous decode
A(w) + 1 to A(w) + LAT(w) - 1                   Address, read and correction stages, rank add
                                                after the address stages
A(w) + LAT(w) - 1                               Key selects decoded and registered
A(w) + LAT(w)                    next bank      Decode, next address
A(LPM_RES) + LAT(LPM_RES)                       Result word registered in the output registers
LAT_LPM                                         ``slot_o`` and ``lpm_o`` valid
===============================  =============  ===================================================

The IPv4 walk order is LPM_L0, LPM_N1, LPM_N2 and LPM_P3, and the IPv6
walk order LPM_L0, LPM_V6N1 to LPM_V6N3, LPM_N4 to LPM_N14 and LPM_P15.
A(LPM_L0) is 0, and the access cycle of a level of a family is the sum of
LAT over the walk arrays before it in that family's order. The last stage
of a family has no walk array, so its walk ends in its access cycle E(f)
and its walk level latency is 0. The decode before it drives only its
prefix array, with the rank add in that array.

The prefix array of a level is accessed in the same cycle as its walk array,
at the same address and under the same enable. Its word is registered and
decoded a cycle after it leaves the bank, or decoded in that cycle from the
correction register of a bank that has one. The level latency D(p) of a
prefix array p is therefore LAT(p) + 1, or LAT(p) with a correction stage
(``lpm_pfx_cycles``). The best match of family f follows its walk G(f)
cycles behind it, where the lag G(f) is the largest D(p) - D(w) over the
levels of that family, D(w) being 0 for its last stage (``lpm_lag``). The
match of a level is formed and merged into the best match in cycle A(w) +
D(w) + G(f), from the prefix word register when D(p) = D(w) + G(f) and from
a delay line otherwise.

The best match of family f is complete in cycle E(f) + G(f), and the walks
meet in the later of the two, M (``lpm_meet``). The best match, its errors
and the walk errors of the other walk wait M - E(f) - G(f) cycles in a delay
line (``lpm_meet_wait``), which is the IPv4 walk's at every build. In cycle M
the slot selects the walk of its family. The walk of the other family has
carried nothing for it, because level 0 passes its child, its match and its
errors only to the walk of the slot's family. The result array is accessed
in cycle M, and it always registers its word in the output registers, so
LAT_LPM is M + LAT(LPM_RES) + 1. ``lat_lpm`` in ``bw_pkg`` gives it from
the geometry of each bank, and ``bw_lpm`` checks at elaboration that its own
level latencies are those of ``bw_pkg`` and that its stages add up to
``lat_lpm``.

4.2 Latency of each build
-------------------------

The bank latencies come from ``tbl_lat`` in ``bw_pkg``, which adds the
address, read and correction stages of a bank to its one-cycle read. The
stages of the trie arrays follow the walk loops and the prefix arrays
placed at BW_CFG_MAX (section 6.1.6.4 of the implementation document) and
are given by ``lpm_array_stages``. The rule is listed in the following
table (A address, R read, E correction).

==========================  ==================================================
Array                       Stages
==========================  ==================================================
Walk, level 0               A1, and R1 from 64 tiles
Walk, stages 1 to 14        A1, or A1 R2 E1 from 256 macros
Prefix, every level         A1, or A1 R1 from 48 macros or 64 tiles, or A1 R3
                            E1 from 256 macros
==========================  ==================================================

Every trie array has the address stage, also where it is kept in flops,
because the rank add follows that register. Only the IPv4 arrays of stages 1
to 3 reach 256 macros, at BW_CFG_MAX. Their prefix arrays take a third read
stage, which the IPv4 walk pays from its spare cycles. With two read stages
the stage-1 prefix array missed by 468 ps from the last read register through
SECDED into the correction stage. The third read register can be placed
beside the decoder. The stage count has no placed figure yet. The result
array takes the stages of ``geometry_stages``.

The walk decode takes the child bit from the corrected walk word. The deep
walk loop met two cycles a level (+67 ps) with the child bit taken from the
raw bitmap and flipped where the syndrome names it, so the loop of the RTL
form, with SECDED of the whole word ahead of the child bit, has to be placed
before that figure applies to the unit.

The bank latencies LAT of each level are given below as walk array / prefix
array, with the banks that have a correction stage marked E, together with
the lags, the meeting cycle M and the unit latency. A dash marks an array
that is left out. The values are those of ``tbl_lat``, ``lpm_lag``,
``lpm_meet`` and ``lat_lpm`` for each build.

===============  =====  ==========  ==========  =========  ========  ========  =====  ====  ====  ==  =======
Build            L0     IPv4 N1/P1  IPv4 N2/P2  IPv4 P3    IPv6 1-3  N4-14     P15    RES   G     M   LAT_LPM
===============  =====  ==========  ==========  =========  ========  ========  =====  ====  ====  ==  =======
BW_CFG_MIN       3 / 3  2 / 2       2 / 2       - / 2      2 / 2     2 / 2     2      1     3, 3  34  36
BW_CFG_DEFAULT   3 / 3  2 / 3       2 / 3       - / 3      2 / 2     2 / 2     2      1     4, 3  34  36
BW_CFG_MAX       3 / 3  5 E / 6 E   5 E / 6 E   - / 6 E    2 / 3     2 / 3     3      2     6, 4  35  38
===============  =====  ==========  ==========  =========  ========  ========  =====  ====  ====  ==  =======

G lists the IPv4 lag and then the IPv6 lag. At BW_CFG_MAX the IPv4 best
match is complete in cycle 19 and waits 16 cycles for the IPv6 walk.

The stage test build (``+define+BW_STAGE_TEST``) gives every bank that
``geometry_stages`` leaves without a stage the stages of ``test_stages``,
the trie arrays of BW_CFG_MIN included, so that simulation sees walk arrays
with no stage, two address stages or a read stage, prefix arrays slower
than their walk arrays by different amounts, and stages on the IPv4 arrays
and the IPv6 arrays of stages 1 to 3. The latencies of that build are given
below, walk array / prefix array. The deep arrays not listed have LAT 1,
and LPM_L0, LPM_L0P keep the stages of the rule.

========================  =========================================================
Levels                    LAT
========================  =========================================================
L0                        3 / 3
IPv4 N1, N2, P3           1 / 4 E, 3 / 4, - / 4 E
IPv6 V6N1, V6N2, V6N3     3 / 3 E, 3 / 5, 4 E / 1
N5, RES                   2 / 1, 3 E
========================  =========================================================

The lags are 4 (IPv4) and 3 (IPv6), the IPv4 best match is complete in
cycle 11 and the IPv6 best match in cycle 28, which is M, and LAT_LPM is 32.

4.3 Maintenance
---------------

A maintenance slot executes its operation for bank b in the access cycle
A(b), in which ``done_o`` bit b is set, and a maintenance read returns on
``rd_ret_o`` in cycle A(b) + LAT(b) + 1. Only banks whose mask bit is set in
the slot execute. A header never drives a bank in the cycle a maintenance
slot does, because a slot is one or the other. A bank selects between
lookup and operation ahead of its address stages, so lookups and
operations take effect in the order of their access cycles. A lookup in
the slot before a write reads the old word and a lookup in the slot after
it reads the new word.

The read returns of the 37 banks are merged without priority. Banks sit at
different depths, so reads bound in different slots could return in the
same cycle. This is avoided because only one maintenance read is in flight
in the whole block (Table Update, section 5.2). A return enters the merge
only while its valid bit is set. The merge is split in five bit slices of
160 bits (``bw_lpm_ret``), each of which takes the valid bits of all 37
returns, so that no layout design of the unit receives every bank's whole
return (section 6.2 of the implementation document). The slices have no
register, so a return still leaves in cycle A(b) + LAT(b) + 1.

5. Level 0
==========

The level-0 row of a key is {version, ipv6, vrf[vrf_bits-1:0],
dst[127:120]}, with the slot version at the top. The walk word (LPM_L0) and
the prefix word (LPM_L0P) of the row have the fields below.

=========  =========  ======  ====================================================
Word       Field      Bits    Meaning
=========  =========  ======  ====================================================
walk       child_v    1       A stage-1 node exists for this first byte
walk       child      20      Stage-1 node row
prefix     best_v     1       A prefix of length 0 to 8 covers this row
prefix     best_res   20      Result index of the longest such prefix
=========  =========  ======  ====================================================

Prefixes of length 0 to 8 are expanded over the 256 rows of their VRF and
family, and every row names the longest one that covers it. A prefix of
length 8 is held only in level 0.

6. Node format and walk
=======================

6.1 Node words
--------------

A node of stage s belongs to one path of 8s address bits and holds the
prefixes of lengths 8s to 8s + 7 on that path. It is stored as a walk word
and a prefix word at the same row of the two arrays of its stage and family
(LPM_Ns and LPM_Ps for IPv4, LPM_V6Ns and LPM_V6Ps for IPv6 at stages 1 to
3, LPM_Ns and LPM_Ps for IPv6 at stages 4 to 15), with the fields below. A
node of the last stage of its family has no walk word.

=======  ==========  ======  ===========================================================
Word     Field       Bits    Meaning
=======  ==========  ======  ===========================================================
walk     ext_bmp     256     Stride values that have a child node
walk     ext_cnt     8 x 8   ext_cnt[c] is the number of set ext_bmp bits below bit 32c
walk     child_base  20      Row of the first child in stage s + 1
prefix   int_bmp     255     Prefixes held in this node
prefix   int_cnt     8 x 8   int_cnt[c] is the number of set int_bmp bits below bit 32c
prefix   res_base    20      Result index of the first prefix of this node
=======  ==========  ======  ===========================================================

A prefix of length 8s + l (l = 0 to 7) whose bits after the path are the
l-bit value p sets int_bmp bit 2^l - 1 + p. Bit 0 is therefore the prefix of
length exactly 8s, bits 1 and 2 the two prefixes one bit longer, and bits 127
to 254 the prefixes of length 8s + 7. Bit 0 of a stage-1 node would be a /8,
which is held in level 0, so software leaves it clear.

ext_bmp bit v is set when some prefix of length 8(s + 1) or more continues
the path with the byte v. The children of a node are stored at consecutive
rows of stage s + 1 in increasing order of v, starting at child_base. The
results of a node are stored at consecutive result indexes in increasing
int_bmp bit order, starting at res_base. The counts are written by software
and are not checked. int_cnt[0] and ext_cnt[0] are zero.

The whole child block of a node of stage s, rows child_base to child_base +
n - 1 for n children, must lie inside one aligned block of T(s + 1) rows of
the arrays of stage s + 1 of its family. T follows the macro tile of those
arrays. A function of ``bw_pkg`` gives it from the rows and the word width
of the array, as the smaller of the rows and ``sram_tile_depth`` of the
coded word. The walk array and the prefix array of a stage have tiles of the same
rows, which ``bw_lpm_stage`` checks at elaboration, so T is that of the
prefix array, which every stage has. The walk adds the rank of a child to
the low log2 T bits of child_base only, so a block that crossed a tile
boundary would wrap to the start of its tile. The hardware does not check
the rule. Result blocks are not affected.

T and the rows of each node stage are given below as T / rows. A stage-1
node is a single row named by its level-0 word, so the rule binds the child
blocks in stages 2 to 15. The stage test build has the tiles of BW_CFG_MIN.

===============  ===============  ===============  ===============
Build            IPv4 stage 1     IPv4 stages 2-3  IPv6 stages 1-15
===============  ===============  ===============  ===============
BW_CFG_MIN       2,048 / 2,048    2,048 / 4,096    256 / 1,024
BW_CFG_DEFAULT   2,048 / 16,384   2,048 / 32,768   2,048 / 4,096
BW_CFG_MAX       2,048 / 65,536   2,048 / 65,536   2,048 / 16,384
===============  ===============  ===============  ===============

6.2 Walk
--------

Stage s uses the stride value v = dst[127 - 8s -: 8]. The walk through the
node is as follows.

1. If ext_bmp[v] of the walk word is set, the walk continues at row
   child_base + ext_cnt[v >> 5] + the number of set ext_bmp bits of chunk
   v >> 5 below v in stage s + 1. The sum is formed in the low log2 T(s + 1)
   bits and the bits above are those of child_base, with no carry into
   them (section 6.1). Otherwise the walk ends and later stages pass the
   slot on without a read.
2. For l = 7 down to 0, the candidate bit is i = 2^l - 1 + (v >> (8 - l)).
   The first candidate whose int_bmp bit of the prefix word is set is the
   longest prefix of this node. Its result index is res_base +
   int_cnt[i >> 5] + the number of set int_bmp bits of chunk i >> 5 below i.
   It replaces the best index found at level 0 or an earlier stage.
3. An IPv4 walk ends at stage 3 and an IPv6 walk at stage 15. Those stages
   have no walk word, so only step 2 applies there.

A level reads its prefix word exactly when it reads its walk word. Level 0
reads both words of its row for every header with a valid route key, and
stage s reads both words of the row that the walk reached.

The row of step 1 is formed by the banks of stage s + 1 (section 4.1),
which add the count and the set bits below v after their address stage,
beside each tile group.

Result indexes are formed in 20 bits and the result bank uses the low
address bits. Software must keep every child and result inside the
configured depth, because the hardware does not check it.

The candidate bits and the child bit depend on the key only, so their
positions, chunk selects and below-masks are decoded in the cycle before the
decode cycle and registered beside the word. In the decode cycle of a prefix
word the counts of all eight candidates are formed at once and the longest
hit selects one of them.

7. Result and errors
====================

After the best match of stage 15 is known, the result word at the best index
is read. The output fields are given below.

=========  ================================================================
Field      Value
=========  ================================================================
hit        A best index was found, no word that the header read was
           uncorrectable, and the result word has its valid bit set
route      The result word when hit is set, zero otherwise
err.dbe    A word that the header read was uncorrectable
err.bank   The bank of such a word by the rule below, zero when err.dbe is
           clear
=========  ================================================================

A header reads its level-0 words, both words of each node on its path and,
when a best index was found and no word it read was uncorrectable, its
result word. The walk enable of the next level does not wait for the
uncorrectable flag of a walk word. The decode uses the data bits of an
uncorrectable word as they were read, and when they continue the walk,
the next stage reads both of its words at the row decoded from them. That
stage then ends the walk, so no level beyond it is read. The words read one
level past an uncorrectable walk word are reads like any other, and their
errors are reported on ``ecc_evt_o``. Their contents do not reach
``lpm_o``.

An uncorrectable prefix word does not stop the walk, but it punts the
header even when a deeper level then replaces that level's match. err.bank
names the walk bank of the shallowest uncorrectable walk word when the walk
met one, and otherwise the prefix bank of the shallowest level with an
uncorrectable prefix word. hit is then clear. The IPv6 arrays of stages 1 to
3 have higher numbers than the deeper arrays, so the bank number does not
give the order. A single-bit error is corrected and reported only on
``ecc_evt_o``.

A slot that is not a header, or a header whose route key is invalid, reads
no bank and leaves with hit and err.dbe clear.

``ecc_evt_o`` is registered one cycle after the bank error outputs, which
follow the access cycle by LAT + 1 cycles. Its bank and address follow the rule
of the ECC section (section 5.1). The address of a lookup of a node array is
its row after the rank add.

8. Table building
=================

Software builds each version of a VRF's table as follows. Nodes of the two
families never share an array in stages 1 to 3. An IPv4 node of stage s
takes a row of LPM_Ns and LPM_Ps (LPM_P3 alone at stage 3), an IPv6 node of
stages 1 to 3 a row of LPM_V6Ns and LPM_V6Ps, and an IPv6 node of stage 4 to
15 a row of LPM_Ns and LPM_Ps (LPM_P15 alone at stage 15). The family is an
address bit of level 0, so a level-0 child names a row of its own family's
stage-1 arrays. A node never moves between families.

1. Write every prefix of length 0 to 8 to its own result word and set
   best_v and best_res in the prefix words of the 256 level-0 rows it covers,
   keeping the longest prefix of each row.
2. For every first byte with a longer prefix, allocate a stage-1 node in the
   arrays of the family and set child_v and child in the walk word of its
   level-0 row.
3. For every node, allocate its children as one block inside one aligned
   block of T rows of the next stage of its family (section 6.1) and its
   results as one block in the result array, and fill the counts.
4. Write both words of every new node (the prefix word alone in the last
   stage of the family) and the new results into free rows, then write both
   words of the level-0 rows of the version that is not current, and commit.

The two words of a node can be written in one maintenance slot or in two,
in either order, because neither is reachable before the commit that
publishes its parent. Neither word is rewritten while a published parent
points to the node. Rows that held the previous version's nodes and results
can be reused after the drain that follows the next commit.

9. Sizing
=========

The node and result depths of BW_CFG_MAX were checked with the testbench
builder (test ``lpm_sizing_max``) on one random table of 32,768 IPv4 and
8,192 IPv6 prefixes with uniformly random addresses. Two length mixes were
built. The uniform mix draws every length from /0 to /31 or /127 with equal
weight. The mixed table has 60 percent /24, 25 percent /17 to /23, 10 percent
/9 to /16 and 5 percent /25 to /31 for IPv4, and 50 percent /48, 25 percent
/32 to /47, 15 percent /49 to /64 and 10 percent /65 to /127 for IPv6. The
builder counts the rows written in the walk array and in the prefix array of
each level, and both arrays of every level use the same rows. For a node
stage the count is the highest row written plus one, so it includes the rows
that the tile rule of section 6.1 leaves free below a tile boundary. The
rows used are given below. The last stage of each family has a prefix array
only.

=====================  ===========  ===============  ===============
Banks                  Rows         Uniform lengths  Mixed lengths
=====================  ===========  ===============  ===============
LPM_L0, LPM_L0P        262,144      512              512
LPM_N1, LPM_P1         65,536       256              256
LPM_N2, LPM_P2         65,536       20,707           24,751
LPM_P3                 65,536       12,203           21,458
LPM_V6N1, LPM_V6P1     16,384       256              256
LPM_V6N2, LPM_V6P2     16,384       7,144            7,801
LPM_V6N3, LPM_V6P3     16,384       6,994            8,187
LPM_N4, LPM_P4         16,384       6,477            8,192
LPM_N5, LPM_P5         16,384       5,930            7,220
LPM_N6, LPM_P6         16,384       5,396            6,229
LPM_N7, LPM_P7         16,384       4,856            1,553
LPM_N8, LPM_P8         16,384       4,321            921
LPM_N9, LPM_P9         16,384       3,773            756
LPM_N10, LPM_P10       16,384       3,198            664
LPM_N11, LPM_P11       16,384       2,721            557
LPM_N12, LPM_P12       16,384       2,160            455
LPM_N13, LPM_P13       16,384       1,622            344
LPM_N14, LPM_P14       16,384       1,075            226
LPM_P15                16,384       541              116
LPM_RES                131,072      40,960           40,960
=====================  ===========  ===============  ===============

Both tables fit. The fullest arrays for the mixed table are LPM_V6N3,
LPM_N4 and their prefix arrays at 50 percent, because every IPv6 prefix of
/32 or longer has a stage-4 node of its own, and LPM_N2 at 38 percent. An
IPv6 level holds at most 8,192 nodes of a version, half of the deep arrays.
Random addresses share few paths, so these tables are close to the worst
case for node count. A routing table with real address clustering uses
fewer nodes. Copy-on-write needs free rows for the nodes and results that
change between commits, which is the margin left in each array.

10. Verification
================

The unit testbench ``dv/unit/lpm/tb_lpm.sv`` builds trie images with its
own builder (``tb_lpm_pkg.sv``), which allocates the nodes of each family
by section 8, writes the words of every node and of every level-0 row
through ``mop_i`` in maintenance slots, and checks every
output against a linear longest-prefix search of the prefix list. It honors
MOP_FIFO_DEPTH per bank and checks ``done_o`` and ``rd_ret_o`` against the
access cycles of section 4, which it forms from the bank latencies of the
build and compares with ``lat_lpm`` and ``lpm_lag``. It also predicts the
words that every lookup and maintenance read takes from a damaged bank and
checks ``ecc_evt_o`` in every cycle by the rule of section 7. The tests are
listed below.

========================  ==============  ==========================================
Test                      Configuration   Content
========================  ==============  ==========================================
lpm_walk_min              BW_CFG_MIN      Two versions, two VRFs, both families
lpm_walk_min_b            BW_CFG_MIN      As above with another seed
lpm_walk_default          BW_CFG_DEFAULT  As above at the default depths
lpm_decode_edges_min      BW_CFG_MIN      Directed nodes for the stage decode
lpm_decode_edges_default  BW_CFG_DEFAULT  As above at the default depths
lpm_decode_edges_max      BW_CFG_MAX      As above at the largest depths
lpm_walk_max              BW_CFG_MAX      Walk test at the largest depths
lpm_walk_stage_min        BW_CFG_MIN      Walk test with the stage test banks
lpm_walk_stage_long       BW_CFG_MIN      As above, another seed, 40,000 lookups
lpm_decode_edges_stage    BW_CFG_MIN      Decode edges with the stage test banks
lpm_flight_max            BW_CFG_MAX      Flips between lookups in flight
lpm_flight_stage          BW_CFG_MIN      As above with the stage test banks
lpm_prefix_dbe_min        BW_CFG_MIN      Uncorrectable prefix words above a match
lpm_prefix_dbe_stage      BW_CFG_MIN      As above with the stage test banks
lpm_split_write_min       BW_CFG_MIN      The two words of a row in two slots
lpm_split_write_stage     BW_CFG_MIN      As above with the stage test banks
lpm_readback_min          BW_CFG_MIN      Every written word read back
lpm_readback_stage        BW_CFG_MIN      As above with the stage test banks
lpm_tile_edges_min        BW_CFG_MIN      Child blocks against tile boundaries     
lpm_tile_edges_max        BW_CFG_MAX      As above at the largest depths
lpm_late_read_min         BW_CFG_MIN      Reads one level past an uncorrectable walk word
lpm_late_read_stage       BW_CFG_MIN      As above with the stage test banks
lpm_late_read_max         BW_CFG_MAX      As above at the largest depths
lpm_mixed_min             BW_CFG_MIN      Families alternating, writes between them
lpm_mixed_stage           BW_CFG_MIN      As above with the stage test banks
lpm_mixed_max             BW_CFG_MAX      As above at the largest depths
lpm_flight_min            BW_CFG_MIN      Flips in flight and commits, every array
lpm_sizing_max            (builder only)  Section 9
========================  ==============  ==========================================

In the stage test build the walk and prefix arrays of several levels of
both families have different stages, and the best matches follow the walks
by 4 and 3 cycles.

Each walk test holds prefixes of every length on a shared address, random
prefixes half of which overlap, and routes with the valid bit clear. It
loads version 1 while version 0 is looked up, reads both arrays of every
level back at rows that hold a node, corrects single-bit errors on lookup
paths, and injects a double-bit error into a level-0 word, the last word of
a path, a node walk word and a prefix word on a lookup path through the
``bw_sim_pkg`` backdoor. Invalid keys, non-header slots and keys of other
VRFs are mixed in throughout.

On every walk and prefix array with a latency above 1, and on the arrays of
stage 2 of both families, a walk test also clears a word on the path of a key and later
writes it back. Each write is bound in a maintenance slot between two
lookups of that key in the adjacent slots. The reference gives the first
lookup the result of the old word and the second that of the new word. A
cleared walk word ends the walk after its level, and a cleared prefix word
takes the prefixes of its level out. The key is chosen so that the two
results differ.

The flight tests damage a word on the path of one key with a double-bit
flip and repair it 3 cycles later, while lookups of that key enter in
every cycle, on every walk and prefix array with a latency above 1, on the
IPv6 arrays of stages 1 to 3 and on the result array. A flip acts on the
array at the end of its cycle, and a lookup reads the array at the end of
cycle A(b) plus the address stages of the bank, so exactly 3 lookups must
report the bank, each with its error event. A single-bit flip of the same
word for 3 cycles must then give exactly 3 correctable events and no error.
The flight tests end with four commits while both walks are in flight: IPv4
and IPv6 lookups that reach deep levels alternate in every slot, version 0
for one unit latency and version 1 for the next.

The mixed tests give every slot without a maintenance operation a header
and alternate the family of the headers. Version 1 is loaded between them,
so that maintenance slots write the stage 1 to 3 arrays of both families,
and then a quarter of the live words of those arrays are written again with
their own data under the same traffic. The test fails when an array of
stages 1 to 3 takes no write in either phase.

The prefix error tests damage the prefix word of a level above the longest
match of a key with two bits, the deepest walk word of its path and the
result word with one bit each. Every lookup of the key must report the
prefix bank without a hit, the walk word its correctable error, and the
result word no event. In every fourth round a walk word below the damaged
prefix word takes the double-bit flip instead, and its bank is reported. In
every other such round it lies just above the level of the match, so that
the lookups read the flipped prefix word of that level one level past the
damaged walk word, and the test fails when none of them does.

The late read tests make a walk word on the path of a key uncorrectable.
In four rounds of five it is written with ``mop.poison`` set and data bits
that the test chose: the word as built, another child row, another count or
bitmap bit below the key's stride value, or a cleared child bit for it. In
the fifth, two of its code bits are flipped through the backdoor. The
SECDED decoder passes the data bits of a word with two errors unchanged,
and the data bits are the low bits of the code word, so the reference knows
the data bits in every round. It decodes them by section 6.2 and reads the
words of the next level at the decoded row, with their error events. One or
both of those words are damaged with one or two bits, and each of 8
lookups of the key must report them, or report nothing from that level when
the data bits end the walk. Keys that share the path down to the damaged
word then look up the other stride values of its node. Each test runs 24
rounds and fails when fewer than half of them read a damaged word late,
none of them ends the walk, or none flips the bits.

The split write tests write the results of version 1 and the prefix words
of the last stages, and then each node and level-0 row as its two words,
each alone in a maintenance slot between lookups of version 0, walk word
first for every other row. After the first
word of every eighth row the other array is read at that row and must hold
its earlier word. Version 1 is looked up once every row is written.

The decode edge tests look up every stride value in nodes that make each
int_bmp bit the longest match, in nodes with all 256 children, none, or
children at the first and last bit of every chunk, and in blocks placed at
the top of their banks and on either side of the middle row, down to stage 3
for IPv4 and stage 15 for IPv6.

The tile edge tests place, for every node stage s + 1 of each family whose
arrays have more than one tile, one child block of 16 children that ends on
the last row of a tile and one of 136 children that starts on the first row
of the next tile (section 6.1), at the middle tile boundary of the arrays. Each child
holds the prefix of its whole path, and every stride value of both parents
is looked up twice, so the first and the last child of every block are
reached. The testbench checks from the built image that each block sits at
its boundary and from the linear search that lookups end on its first and
last child.
