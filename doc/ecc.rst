.. ============================================================================
.. ecc.rst : Bilgewater-ACL ECC unit
.. ============================================================================

=========================
Bilgewater-ACL ECC Unit
=========================

1. Design
=========

Every table word is stored with SECDED check bits (an extended Hamming code)
and corrected on the read path of its bank. The ECC unit ``bw_ecc`` holds what
is shared between the banks. It clears every table after reset, scrubs every
word in the background and keeps error counts and a log of failing words. It
contains three parts:

* the initialization sweep in ``bw_ecc``,
* the scrubber ``bw_ecc_scrub``,
* the error counters and log ``bw_ecc_log``.

2. Ports
========

The ports of ``bw_ecc`` are listed below. All are synchronous to ``clk``.

===================  =====  =========================================================
Port                 Dir    Description
===================  =====  =========================================================
init_o               out    Initialization active and the row being cleared
init_done_o          out    Initialization complete, high until the next reset
scrub_en_i           in     Scrubber enable (CTRL.scrub_en)
scrub_rd_o           out    Scrub read request, held until acknowledged
scrub_rd_ack_i       in     The update unit took the read
scrub_ret_i          in     Return of the scrub read with its sbe and dbe flags
scrub_wb_o           out    Write-back of a corrected word, held until answered
scrub_wb_ack_i       in     The write-back was bound to a slot
scrub_wb_cancel_i    in     The write-back was dropped because software wrote the word
scrub_pos_set_i      in     Set the walk position (a write to SCRUB_POS)
scrub_pos_i          in     New walk position {bank, address}
evt_i                in     Error events of the six table units
log_pop_i            in     Remove the oldest log entry
count_sel_i          in     Bank whose counts appear on count_o
count_o              out    {dbe count, sbe count} of the selected bank
status_o             out    Log head, log level, overflow flag, scrub passes and position
irq_o                out    One-cycle pulses for sbe, dbe and scrub_fixed
===================  =====  =========================================================

3. Initialization
=================

After reset every bank clears all of its RAM tiles in parallel.
``init_o.active`` is high from reset, and ``init_o.row`` (11 bits) counts
from 0 up to the initialization length less one, one row per cycle. Each
bank writes the all-zero word with valid check bits to that row of every
tile. A bank whose tiles are shallower than the sweep ignores the rows past
its tile depth. The all-zero data word has all-zero check bits, so the
cleared word decodes without error.

Initialization lasts one cycle per row of the deepest tile of any bank in
the build (``init_rows`` in ``bw_pkg``). The tile depth of a bank follows
from its rows, width and columns by the macro rule of the implementation
document, section 3, in the flop build as well as in the macro build, so
both builds take the same time. In every shipped build the LPM level-0 bank
(262,144 rows) is tiled in 2,048-row macros, which sets the length. The
lengths below were printed by ``make sram-map``, and ``ecc_unit_init``
(``make test``) checks the sweep of ``bw_ecc`` against the rule.

==============  ==========================
Build           Initialization (cycles)
==============  ==========================
BW_CFG_MIN      2,048
BW_CFG_DEFAULT  2,048
BW_CFG_MAX      2,048
==============  ==========================

``init_done_o`` rises in the cycle after the last row and stays high until
the next reset. Admission and maintenance slots wait for it.

4. Scrubber
===========

4.1 Operation
-------------

While ``scrub_en_i`` and ``init_done_o`` are high, the scrubber walks every
address of every bank that the configuration contains, in bank order and
then address order. It keeps one read outstanding. A read is requested on
``scrub_rd_o`` and held until ``scrub_rd_ack_i``, and the scrubber then waits
for ``scrub_ret_i``. A clean word or an uncorrectable word moves the walk on.
A correctable word is written back corrected through ``scrub_wb_o``, held
until ``scrub_wb_ack_i`` or ``scrub_wb_cancel_i``. A cancelled write-back is
dropped and the walk stays on the word, so the word is read again at once and
the repair is retried on its new content. After the last address of the last
bank, ``status_o.scrub_passes`` increments and the walk restarts at the first
bank.

Errors found by scrub reads are counted and logged through the error events of
the banks like any other read, so an uncorrectable word is only logged.
Clearing ``scrub_en_i`` stops the walk after the outstanding request completes,
and setting it again resumes where the walk stopped.

``status_o.scrub_pos`` holds the bank and address of the word being scrubbed,
or of the next word while the scrubber is idle. A pulse on
``scrub_pos_set_i`` loads ``scrub_pos_i`` when the current word is finished,
and a position outside the banks of the configuration loads address 0 of the
first bank. The SCRUB_POS register drives both, so software can place the
scrubber on a word (see the register map, section 3.6).

4.2 Bank depths
---------------

The depth of each bank, in operation addresses, is given below. A bank with
depth zero is absent and is skipped, and the numbers 84 to 127 name no bank.
The walk arrays 5 and 17 are absent in every build. The scrubber takes its
depths from ``bank_op_depth`` of ``bw_pkg``, which follows the same table.

======================  ========  ==========================================================
Bank                    Ids       Depth
======================  ========  ==========================================================
PROFILE                 0         2 x ports
VRF                     1         2 x 2^vrf_bits
LPM_L0                  2         2^(2 + vrf_bits + 8)
LPM IPv4 node 1, 2      3, 4      2^lpm_n1_aw, 2^lpm_n2_aw
LPM IPv4 node 3         5         0
LPM node 4 to 14        6 to 16   2^lpm_deep_aw
LPM node 15             17        0
LPM_RES                 18        2^lpm_res_aw
EM host choice          19, 20    4 x 2^em_host_aw (address {bucket, way})
EM flow choice          21, 22    4 x 2^em_flow_aw (address {bucket, way})
EM stashes              23, 24    em_stash
ACL_ROOT                25        2 x acl_tables
ACL node                26 to 33  2^acl_node_aw
ACL hash                34 to 41  2^acl_hash_aw
ACL leaf                42 to 49  2^acl_leaf_aw
ECMP stage s            50 + s    2 x ecmp_groups for s below ceil(ecmp_members / 8), else 0
LPM_L0P                 54        2^(2 + vrf_bits + 8)
LPM IPv4 prefix 1 to 3  55 to 57  2^lpm_n1_aw, 2^lpm_n2_aw, 2^lpm_n3_aw
LPM prefix 4 to 15      58 to 69  2^lpm_deep_aw
LPM IPv6 node 1 to 3    70 to 72  2^lpm_deep_aw
LPM IPv6 prefix 1 to 3  73 to 75  2^lpm_deep_aw
ACL descriptor          76 to 83  2 x 2^acl_desc_aw (address {version, desc})
======================  ========  ==========================================================

The words in one pass are listed below for the shipped builds.

==============  ================
Build           Words per pass
==============  ================
BW_CFG_MIN      608,168
BW_CFG_DEFAULT  959,656
BW_CFG_MAX      1,762,472
==============  ================

4.3 Read return and walk cadence
--------------------------------

Admission issues the maintenance slot of a scrub read in some cycle g. The
slot reaches bank b in cycle g + A(b), the access cycle of the bank, and the
bank returns the word LAT(b) + 1 cycles after its access (section 6.2). The
update unit registers the return once more, so ``scrub_ret_i`` is valid in
cycle g + R(b), with

::

    R(b) = A(b) + LAT(b) + 2

The access cycles follow from the pipeline points of ``bw_pkg`` and the
bank latencies of the build. They are counted from the cycle in which the
slot is issued, as the pipeline points are counted from the cycle in which
a header is accepted, and are listed in the following table. D(b) is the
level latency of a trie walk bank (its LAT, LPM section 4.1), and a(k)
and h(k) are the node and hash read cycles of the ACL walk with t = t_key
(ACL section 3.2). The two walks of the trie share level 0, so the IPv4 and
IPv6 arrays of stage 1 are accessed in the same cycle.

=====================  ====================================================================
Bank                   A(b)
=====================  ====================================================================
PROFILE                LAT_ADMIT (1)
VRF                    LAT_ADMIT + LAT(PROFILE) + 1
LPM_L0                 t_lpm
LPM walk array         t_lpm + the sum of D over the walk arrays of its family before it
LPM prefix array       A of the walk array of its level and family (57, 69: as if it existed)
LPM_RES                t_lpm + lat_lpm - LAT(LPM_RES) - 1
EM choice and stashes  t_lookup, the stashes with LAT 1
ACL_ROOT               t_key
ACL_NODEk, ACL_HASHk   a(k), h(k)
ACL_DESCk              a(k), beside the node read
ACL_LEAFj              t_bucket
ECMP stage s           t_ecmp
=====================  ====================================================================

R(b) in the shipped builds is given below, from the functions of
``bw_pkg`` (``lpm_access_cycle`` and ``lpm_meet`` for the trie) and the
level period of the ACL section, max(L_N + 2, L_D + L_H + 2). The IPv6 rows
give R for the walk and prefix arrays of stage k of that family, which are
LPM_V6N1 to V6N3 and LPM_V6P1 to V6P3 for k up to 3 and LPM_Nk and LPM_Pk
above. The ACL rows give R for level k.

=====================  ==============  ==============  ==============
Bank                   BW_CFG_MIN      BW_CFG_DEFAULT  BW_CFG_MAX
=====================  ==============  ==============  ==============
PROFILE                4               4               4
VRF                    6               6               6
LPM_L0, LPM_L0P        17              17              17
IPv4 LPM_N1, N2        19, 21          19, 21          22, 27
IPv4 LPM_P1, P2, P3    19, 21, 23      20, 22, 24      23, 28, 33
IPv6 walk, stage k     17 + 2k         17 + 2k         17 + 2k
IPv6 prefix, stage k   17 + 2k         17 + 2k         18 + 2k
LPM_RES                49              49              51
EM choice and stashes  16              16              16
ACL_ROOT               14              14              14
ACL_NODEk, ACL_DESCk   16 + 4k         16 + 4k         16 + 4k
ACL_HASHk              18 + 4k         18 + 4k         18 + 4k
ACL_LEAFj              50              50              52
ECMP stage s           51              51              53
=====================  ==============  ==============  ==============

The scrubber requests the next read two cycles after a clean return, and a
write-back one cycle after a correctable return. The update unit binds a
request in its own cycle unless a command operation is bound in that cycle,
another read is in flight, or the bank already has an operation in the
pending slot or no free entry in its FIFO, and it asks for the slot from the
next cycle. A read of the bank of a write-back is therefore bound only after
the slot of the write-back has been issued.

At full header load admission issues a requested slot 16 cycles after the
previous slot, or at once when the previous slot is older (interface
specification, section 4). With no commands only the scrubber asks for
slots, which gives the intervals below.

=====================================================  ====================================
Interval at full header load, no commands              Cycles
=====================================================  ====================================
Slot of a clean word of bank b to the next slot        max(16, R(b) + 3)
Slot of a repaired word of bank b to the next slot     max(16, R(b) + 2) + 16
``scrub_pos`` on word w, after word w - 1, both clean  max(16, R(w - 1) + 3) + R(w) - R(w - 1)
=====================================================  ====================================

A clean word of PROFILE or VRF thus takes 16 cycles and one of LPM_L0 or
LPM_L0P 20 cycles in every shipped build.

With commands arriving at one per 16 cycles, the slots of commands come
between those of the scrubber, and a bound read is only known to have its
slot within 16 cycles. A clean word of bank b then takes at most R(b) + 18
cycles from one read request to the next, and a repaired word at most
R(b) + 34. ``scrub_pos`` stays on a word for at most R(b) + 18 cycles, 15
more when the word before it was repaired and 1 more when the word itself
is repaired. Each command can add the delay listed below to these bounds.

=====================================================  ====================================
Command                                                Delay (cycles)
=====================================================  ====================================
WRITE to another bank                                  1
WRITE to the bank of the word                          17
WRITE to the word while its write-back is due          17 + R(b) + 34, the repair is retried
READ of bank b                                         16 + R(b) + 1
MOVE out of bank b                                     16 + R(b) + 3, and 17 for each of its
                                                       two writes to the bank of the word
COMMIT, MARK, NOP                                      0
=====================================================  ====================================

When every slot carries a command, slots are exactly 16 cycles apart and a
clean word takes 16 x ceil((R(b) + 3) / 16) cycles, two slots for an
LPM_L0 or LPM_L0P word.

5. Error counters and log
=========================

5.1 Error events
----------------

Each of the six table units reports one event per cycle on ``evt_i``, as
source 0 (key build), 1 (LPM), 2 (EM), 3 (ACL walk), 4 (ACL bucket) or 5
(ECMP). An event holds a correctable mask and an uncorrectable mask, with one
bit per bank, and names one bank and one address. Uncorrectable errors are
named before correctable ones at every level, as listed below.

==========  ================================================================
Level       Named
==========  ================================================================
Entry       A lookup that reads several entries of a bank (the four ways of
            an EM bucket, the stash) names the bank's lowest-numbered
            uncorrectable entry. Only when no entry is uncorrectable does it
            name the lowest-numbered correctable entry.
Bank        A unit names its lowest-numbered bank with an uncorrectable
            error, else its lowest-numbered bank with a correctable error,
            together with the address that this bank names.
Log         The log takes the lowest-numbered source with an uncorrectable
            error, else the lowest-numbered source with a correctable error
            (section 5.3).
==========  ================================================================

A maintenance read, scrub read or move read names the word it reads, with
that word's own kind of error.

5.2 Counters
------------

Every bank of the build has a 16-bit correctable count and a 16-bit
uncorrectable count, which saturate at 65,535 and are cleared by reset only.
A bank with depth zero (section 4.2) has no counters and reads zero, and no
unit reports an error in it. A bank sets at most
one bit in each mask per cycle, so it counts at most one correctable and one
uncorrectable error per cycle however many entries of one read were in
error. A read that finds both kinds in one bank counts one of each.

5.3 Log
-------

The log holds up to 16 entries of {dbe, bank, address}, oldest first. One
entry can enter per cycle. It is taken from the lowest-numbered source with
an uncorrectable error in that cycle or, when no source has one, from the
lowest-numbered source with a correctable error. The entry carries that
source's named bank and address, and dbe is set when the source has an
uncorrectable error. The other banks of that source and every other source
reporting in the same cycle are counted but not logged.

The log remembers the last 8 {dbe, bank, address} entries that entered it.
An error whose kind, bank and address equal a remembered entry is counted and
not logged again, which keeps one failing word from filling the log. A word
first logged as correctable is logged again when it is found uncorrectable.

An entry that finds the log full is lost and sets ``status_o.overflow``,
which stays set until the next pop. A lost entry is not remembered, so the
next error at the same word is offered to the log again.

While the log is empty, every field of ``status_o.head`` reads zero.

5.4 Interrupt pulses
--------------------

``irq_o.sbe`` and ``irq_o.dbe`` pulse three cycles after a cycle with any
correctable or uncorrectable event. ``irq_o.scrub_fixed`` pulses two cycles
after an acknowledged write-back. The register block turns the pulses into
sticky interrupt causes.

6. Table banks
==============

6.1 Access
----------

Every table is held in ``bw_tbl_bank`` instances. A bank stores each word
with its check bits in a ``bw_sram_1rw`` and takes one access per cycle,
either a lookup (``lk_en_i``) or the head of its operation FIFO in a
maintenance slot (``mnt_go_i``). The choice between the two is made before
any register, so an operation and a lookup take the same path to the RAM and
execute in the order of their access cycles. A write in access cycle t is
seen by a lookup accessed in cycle t + 1 and not by one accessed in cycle
t - 1, whatever the stages of the bank.

The head of the operation queue is a register in front of the FIFO. It takes
the next operation in the cycle its predecessor leaves, or an operation
pushed into an empty queue directly, so an operation reaches the head in the
cycle after its push, as through the FIFO alone. A bank in macros with
several columns keeps one copy of the head's check bits for each column, and
each copy drives the write data of its column's macros.

6.2 Access stages
-----------------

A large bank spreads its macros over more than a millimetre, so its address
cannot reach every macro, and its read data cannot cross the tile read mux
and the decoder, within one cycle. Each bank therefore has up to three kinds
of register stage, fixed at elaboration from its geometry by ``tbl_stages``
in ``bw_pkg``. A bank kept in flops has none. The stages are listed in the
following table.

=================  ======  ===================================================
Stage              Count   Position
=================  ======  ===================================================
Address            0 to 2  Address, enables, write data and row clear, between
                           the bank and the RAM array
Read               0 to 2  Read data, between the RAM array and the decoder
Correction         0 or 1  Corrected word and flags, after the decoder
=================  ======  ===================================================

The bank latency LAT is 1 + address + read + correction stages
(``tbl_lat``). The timing of the bank outputs, counted from the access cycle,
is listed in the following table.

=============================================  ========
Output                                         Cycle
=============================================  ========
``done_o`` (the FIFO head is popped)           0
``rdata_o``, ``sbe_o``, ``dbe_o``              LAT
``rd_ret_o``                                   LAT + 1
``err_sbe_o``, ``err_dbe_o``, ``err_addr_o``   LAT + 1
=============================================  ========

The flop build and the macro build have the same latency. The stage counts
follow the macro count of the bank (``geometry_stages``), except that an ACL
leaf bank with a read stage takes a second one and an ACL leaf bank in
macros without a read stage takes the correction stage
(``acl_leaf_stages``), and that the walk and prefix arrays of the trie take the stages of ``lpm_array_stages``
in every build (LPM section 4.2). The other banks that have stages in the
shipped builds are listed in the following table. Every other bank has LAT
= 1, the ACL node banks too since the hash parameters moved out of the node
word into the descriptor banks, which are kept in flops.

==============  ==========================  ======  =======  ====  ==========  ===
Build           Banks (ids)                 Macros  Address  Read  Correction  LAT
==============  ==========================  ======  =======  ====  ==========  ===
BW_CFG_MIN      ACL leaf banks (42 to 49)   8       0        0     1           2
BW_CFG_DEFAULT  ACL leaf banks (42 to 49)   26      0        0     1           2
BW_CFG_MAX      LPM_RES (18)                64      0        1     0           2
BW_CFG_MAX      ACL leaf banks (42 to 49)   104     1        2     0           4
==============  ==========================  ======  =======  ====  ==========  ===

The rule and the placed figures it rests on are given in section 6.1.4 of
the implementation document.

6.3 Stage structure
-------------------

In the macro build the tiles of a bank are cut into groups of
2^ceil(log2(tiles) / 2) tiles, about the square root of the tile count. Each
group has its own copy of every address stage, which drives only the macros
of that group and is meant to be placed beside them. The copies carry ``keep`` on their processes so that
synthesis does not merge them. The first read stage muxes the tiles of each
group and registers the result beside the group. The mux across groups
follows, steered by a one-hot copy of the group read flags for each macro
column, and a second read stage registers its output. A bank with address
stages and no read stage reads through the single tile mux of section 3.1 of
the implementation document. In the flop build the same number of registers
is placed before and after the flop array.

The row clear of the initialization passes the address stages together with
the accesses, so the array sees the clears and the first lookups after
``init_done_o`` in their order at the bank ports. The sweep keeps its length
(section 3) and reaches the array of a bank as many cycles late as the bank
has address stages. The backdoor flips of ``bw_sim_pkg`` act on the array
in the cycle of the request, so a testbench lets the accesses in flight reach
the array first.

With ``BW_STAGE_TEST`` defined, ``test_stages`` gives chosen small banks one
or two stages of each kind, and bank 126, which no unit uses, every stage at
once. This build runs the bank and unit testbenches with stages that the
shipped geometries do not yet produce.

6.4 Rank address
----------------

A trie walk forms the row of a child as a base plus a count plus the
number of set bits of a rank bitmap. ``bw_tbl_bank`` and ``bw_sram_1rw`` can
take these three terms and do the add themselves, after the address stages,
so that the add is placed beside each tile group. The two parameters that
enable it are listed in the following table. With both at their defaults the
bank is a plain bank.

===============  =======  ====================================================
Parameter        Default  Meaning
===============  =======  ====================================================
``RANK_CNT_W``   0        Width of the rank count
``RANK_BITS_W``  0        Width of the rank bits. A value above 0 enables the
                          rank address
===============  =======  ====================================================

With ``RANK_BITS_W`` above 0 the lookup address (``lk_addr_i`` of the bank,
``addr`` of the wrapper) is {rank bits, rank count, row}, with the row in
the low AW bits. Let T be the smaller of 2^AW and the rows of one macro tile,
``sram_tile_depth(DEPTH, WIDTH, COLS)`` of the wrapper, where the bank passes
WIDTH = COLS x ``secded_w(DATA_W)``. The row accessed keeps the bits of row
at and above log2(T), and its low log2(T) bits are (row + count +
popcount(rank bits)) mod T. A sum past the end of the tile therefore wraps
to the start of the same tile, and software keeps the children of a node
inside one tile. The rule is the same in the flop build and the macro build
and for every number of stages, and the latency does not change.

Maintenance operations address their rows directly and carry no rank. When a
lookup read finds an error, ``err_addr_o`` names the row after the add. The
walk and prefix arrays of trie stages 1 to 15 set ``RANK_CNT_W`` to 8 and
``RANK_BITS_W`` to 32 (LPM section 6.2).
