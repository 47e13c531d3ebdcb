.. ============================================================================
.. ecmp.rst : ECMP member selection section of the specification
.. ============================================================================

================================
ECMP Member Selection (ecmp)
================================

1. Design
=========

The ECMP unit turns the route chosen by route resolution into a next hop. A
route that names a next hop passes through. A route that names an ECMP group
reads the group's member entries and selects one of them by highest-random-
weight hashing of the header's Toeplitz hash. The unit is a fixed pipeline of
``lat_ecmp(CFG)`` register stages that accepts one slot per cycle and never
stalls. ``slot_o`` is ``slot_i`` delayed by exactly ``lat_ecmp(CFG)`` cycles,
which section 5 gives for each build.

A group holds up to 32 member entries (``bw_member_t``), eight to a member
bank word (``bw_member_word_t``). Stage k of a group lives in bank ECMP0 + k
at row {version, group}. The configuration builds S = ceil(members / 8) banks,
so 1, 2 or 4. When the member count is below eight, only the first members
slots of the word are used and the rest are ignored.

Every member is scored independently of its position, and the valid member
with the highest score is selected. Removing a next hop therefore moves only
the flows that had selected it, and listing one next hop with several replica
numbers gives it a proportionally larger share of the flows.

2. Ports
========

The ports are listed below. Every output is registered except ``done_o`` and
``rd_ret_o``. ``done_o`` is the maintenance flag of ``slot_i`` ANDed with the
bank's mask bit in the same cycle, and ``rd_ret_o`` is the OR of the bank
return registers, each gated with its valid bit, with no register after it.
Every input is a registered output of the previous unit except ``route_i``,
which route selection forms from its registers and the LPM output registers
by a two-input select in the access cycle (Route Selection and Final
Resolution, section 3).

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
``slot_i``       in     ``bw_slot_t``         Slot entering the unit (at ``T_ECMP``)
``route_i``      in     ``bw_route_sel_t``    Route, route source and header error
``hash_i``       in     logic [31:0]          Toeplitz hash of the header
``slot_o``       out    ``bw_slot_t``         ``slot_i`` ``lat_ecmp(CFG)`` cycles later
``ecmp_o``       out    ``bw_ecmp_out_t``     Result, valid with ``slot_o.hdr``
===============  =====  ====================  ==========================================

``ecmp_o`` is zero beside any slot that is not a header.

3. Member score
===============

The score of a member is a 32-bit value computed from the hash h, the
member's next hop nh and its replica number r by eight rounds of a
substitution and bit-permutation network. The member key and the rounds are
given below, where rotl is a left rotation of a 32-bit value and i is the
round number from 0 to 7.

::

    k     = {nh[15:0], r[7:0], 8'h00}
    x     = h
    x     = P(S(x ^ rotl(k, 8 * (i % 4)) ^ C[i]))     for i = 0 to 7
    score = x

S replaces each of the eight nibbles x[4n+3:4n] by its entry in the 4-bit
S-box of the PRESENT block cipher (Bogdanov et al., CHES 2007), which is
listed below.

=======  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===
Input    0    1    2    3    4    5    6    7    8    9    A    B    C    D    E    F
Output   C    5    6    B    9    0    A    D    3    E    F    8    4    7    1    2
=======  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===

P moves bit b of nibble n (bit 4n + b) to bit 8b + n, so the four outputs of
every S-box feed four different S-boxes of the next round. The round
constants C[0] to C[7] are the first eight round constants of SHA-256
(FIPS 180-4, section 4.2.2) and are listed below.

=====  ================  =====  ================
i      C[i]              i      C[i]
=====  ================  =====  ================
0      ``32'h428A2F98``  4      ``32'h3956C25B``
1      ``32'h71374491``  5      ``32'h59F111F1``
2      ``32'hB5C0FBCF``  6      ``32'h923F82A4``
3      ``32'hE9B5DBA5``  7      ``32'hAB1C5ED5``
=====  ================  =====  ================

The network is chosen so that every bit of h, nh and r changes every score
bit with a probability close to one half, and the scores of different members
of one hash behave as independent uniform values. This holds for replicas of one next hop as well,
so a next hop listed on k of n valid entries takes k/n of the flows.

A member takes part when its valid bit is set, its stage is below S, its slot
is below min(8, members), and its word was read without an uncorrectable
error. Among those members the highest score wins. Equal scores go to the
smaller {nh, r}, and a member listed twice goes to the lower member index
(stage times 8 plus slot).

4. Result
=========

The fields of ``ecmp_o`` are set as listed below. A route is a group when its
valid and is_group bits are both set.

===========  =========================================  =======================
Field        Group route                                Any other route
===========  =========================================  =======================
src          ``route_i.src``                            ``route_i.src``
ecmp_v       1                                          0
group        ``route_i.route.id[9:0]``                  0
member       Index of the selected member, else 0       0
nh_v         A member was selected                      ``route_i.route.valid``
nh           nh of the selected member, else 0          ``route_i.route.id``
err          Merged header error (section 6)            ``route_i.err``
===========  =========================================  =======================

5. Pipeline
===========

The cycles are counted from the cycle in which ``slot_i`` is valid. L is the
latency of the member banks, from an access to its corrected word, and is
the largest ``tbl_lat`` of the built member banks. The banks have one
geometry, so their latencies are equal, and elaboration stops when they are
not. T is the number of cycles of the maximum tree. The work of each cycle
is listed below.

====================  ========================================================
Cycle                 Work
====================  ========================================================
0                     All member banks accessed at {version, group}, or the
                      maintenance operations bound to the slot execute
1 to L - 1            Bank access stages, when L is above 1
L                     Corrected words from the banks, member valid bits
L + 1                 Score rounds 0 to 3
L + 2                 Score rounds 4 to 7, ranked as {score, ~{nh, r}}
L + 3 to L + 1 + T    Two pairwise maximum levels a cycle, when T is above 1
L + 2 + T             Last one or two maximum levels, result fields and header
                      error
L + 3 + T             ``ecmp_o`` and ``slot_o`` valid
====================  ========================================================

``lat_ecmp(CFG)`` is therefore L + 3 + T. A round is one XOR and one S-box,
because its key rotation, constant and bit permutation are wiring, so four
rounds fit in one cycle. A pairwise level is one 56-bit comparison of ranks
and a select, and the tree is cut into cycles of two levels. The tree never
shares a cycle with the bank read or with the score rounds.

The tree has one leaf for each member slot of the built banks, S times
min(8, members), rounded up to a power of two of at least 2. Its depth is
the base-2 logarithm of the leaf count, and T is half the depth rounded up.
Leaves past the built slots are constant and removed by synthesis. At every
level the left input holds the lower member indices and keeps a full tie,
which gives the index rule of section 3 without a separate comparison.

The latency of each shipped build is listed below. The stage test build
(``+define+BW_STAGE_TEST``) adds one address stage to every member bank.

======================  =======  ======  =====  ===  ===  =================
Build                   Members  Leaves  Depth  T    L    ``lat_ecmp(CFG)``
======================  =======  ======  =====  ===  ===  =================
BW_CFG_MIN              4        4       2      1    1    5
BW_CFG_DEFAULT          16       16      4      2    1    6
BW_CFG_MAX              32       32      5      3    1    7
BW_CFG_MIN, stage test  4        4       2      1    2    6
BW_CFG_MAX, stage test  32       32      5      3    2    8
======================  =======  ======  =====  ===  ===  =================

6. Errors and maintenance
=========================

The member banks are ``bw_tbl_bank`` instances with one 200-bit word a row.
A maintenance slot with a bank's bit set in ``slot.mask`` executes that bank's
queued operation in cycle 0, and ``done_o`` has the bank's bit set in the
same cycle. Every member bank with its bit set executes in that one cycle,
so each bank executes operations and lookups in the order of their slots.
A maintenance read returns on ``rd_ret_o`` L + 1 cycles after the access.
The update unit keeps one maintenance read in flight in the whole block, so
at most one member bank returns a read in a cycle, and the returns are
merged by OR.

An uncorrectable error in a member word read for a group route removes the
eight members of that word from the selection and is reported in
``ecmp_o.err``. When ``route_i.err`` already holds an error, the lower of the
two bank numbers is reported. A correctable error is corrected and only
reported on ``ecc_evt_o``, which is valid L + 2 cycles after the access and
names a bank and its row by the rule of the ECC section (section 5.1). The
banks read by one lookup report in the same cycle, in one event.

7. Verification
===============

The unit testbench ``dv/unit/ecmp/tb_ecmp.sv`` is built once per
configuration with ``+define+BW_CONFIG`` and compares every result, bank error
event and read return against a model that computes the score of section 3
directly. It expects results ``lat_ecmp(CFG)`` cycles after their slot, and
read returns and error events at the cycles of section 6, with L taken from
``tbl_lat`` of the member banks. The stage test build runs it at BW_CFG_MIN
and BW_CFG_MAX with L = 2. Its cases are listed below.

==================  ========================================================
Case                Content
==================  ========================================================
Random groups       Groups of random size, with invalid entries, weighted
                    next hops and an empty group, in both versions
Member limit        Every slot of every word valid, only the configured
                    members may win
Removal             One next hop removed in the other version, and only
                    flows that had selected it may move
Ties                Two entries with one score found by search, and one entry
                    listed twice
Shares              20,000 random hashes against each of three full groups:
                    distinct next hops, one next hop on the first three
                    entries and distinct ones on the rest, and replicas of
                    one next hop
ECC                 Single and double flips through the SRAM backdoor, scrub
                    reads, upstream errors with random bank numbers
==================  ========================================================

In the share cases every entry must take 1/n of the hashes, where n is the
configured member count. The counts of the n entries must pass a chi-square
test against the uniform distribution at 1 percent significance with n - 1
degrees of freedom. The critical value is computed with the Wilson-Hilferty
approximation, which lies at most 0.03 above the exact value at 3 to 31
degrees of freedom. Every single count must also lie within 4 standard
deviations of its binomial mean.
