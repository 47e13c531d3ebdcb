.. ============================================================================
.. em.rst : exact-match section of the specification
.. ============================================================================

==========================
Exact Match (em)
==========================

1. Design
=========

The exact-match unit holds the host table and the flow table. Each is a
two-choice cuckoo table with four-way buckets and a stash, and every header
looks up its host key in the host table and its flow key in the flow table in
parallel. The unit is a fixed pipeline that accepts one slot per cycle and
never stalls. Its result ``em_o`` is valid ``t_em(CFG) - t_lookup(CFG)``
cycles after ``keys_i``, one cycle before route selection takes the LPM
result of the same header, so the unit has no ``slot_o``. The LPM is keyed
one cycle before the EM (key build section 3), so this is
``lat_lpm(CFG) - 2``.

Each table (``bw_em_table``) is built from three storage blocks that are read
in the same cycle:

* choice bank 0, a ``bw_tbl_bank`` with one bucket a row,
* choice bank 1, a ``bw_tbl_bank`` with one bucket a row,
* the stash (``bw_em_stash``), a small array of flops searched in full.

A bucket row holds four entries as four columns of the bank (``COLS`` = 4), so
one entry is written without a read-modify-write of its neighbours. Every
entry, the stash entries included, is stored with its own SECDED check bits.

The entries of each block are registered and compared with the key by a
``bw_em_match`` of their own, the read and match stages of section 4,
which returns its match registers to the table's select stage. The table
keeps the key and version registers from which the three compares read,
the lookup flags and the select stage. The maintenance read returns of the
three blocks are merged by a ``bw_em_ret``.

The bank and stash sizes are listed below.

=============  ======  ========================  =============================
Table          Bank    Rows                      Address of an operation
=============  ======  ========================  =============================
Host choice 0  19      2^em_host_aw buckets      {bucket, way[1:0]}
Host choice 1  20      2^em_host_aw buckets      {bucket, way[1:0]}
Flow choice 0  21      2^em_flow_aw buckets      {bucket, way[1:0]}
Flow choice 1  22      2^em_flow_aw buckets      {bucket, way[1:0]}
Host stash     23      em_stash entries          Entry index
Flow stash     24      em_stash entries          Entry index
=============  ======  ========================  =============================

2. Ports
========

The ports are listed below. Every input is a registered output of key build.
Every output is registered except ``done_o`` and ``rd_ret_o``. ``done_o`` is
the maintenance flag of ``slot_i`` ANDed with each bank's mask bit in the same
cycle, and ``rd_ret_o`` is the OR of the bank return registers of both tables,
each gated with its valid bit, with no register after it.

===============  =====  ====================  ==========================================
Port             Dir    Type                  Description
===============  =====  ====================  ==========================================
``clk``          in     logic                 Clock
``rst_n``        in     logic                 Asynchronous reset, active low
``init_i``       in     ``bw_init_t``         Bank and stash clear after reset
``mop_i``        in     ``bw_mop_t``          Maintenance operation broadcast
``done_o``       out    logic [83:0]          Bank executes an operation this cycle
``rd_ret_o``     out    ``bw_rd_ret_t``       Maintenance read return, zero when idle
``ecc_evt_o``    out    ``bw_ecc_evt_t``      Corrected and uncorrectable bank reads
``slot_i``       in     ``bw_slot_t``         Slot entering the unit (at ``T_LOOKUP``)
``keys_i``       in     ``bw_keys_t``         Host and flow keys and their bucket hashes
``em_o``         out    ``bw_em_out_t``       Host and flow results, lat_lpm - 2 later
===============  =====  ====================  ==========================================

3. Entries and keys
===================

An entry is a ``bw_em_host_t`` or ``bw_em_flow_t`` word. It consists of two
live bits, the key fields and a ``bw_route_t``. The entry is visible in
version v when live[v] is set, so a table update is made hitless by writing
the new entry with only the next version's live bit and clearing the old
entry's bit after the commit.

The key fields are compared in the order in which they are packed in the
entry. They are listed below.

======  =====================================================  ======
Table   Key fields, most significant first                     Bits
======  =====================================================  ======
Host    vrf, ipv6, dst                                         137
Flow    vrf, ipv6, src, dst, sport, dport, proto               305
======  =====================================================  ======

Because the ipv6 bit is part of the key, an IPv4 address and an IPv6 address
with the same 128-bit value never match each other.

4. Lookup
=========

A table is looked up when the slot is a header and the table's key is valid.
An invalid key reads nothing, misses and reports no error. The bucket of
choice 0 is ``host_h0`` (``flow_h0``) masked to the low em_host_aw
(em_flow_aw) bits, and the bucket of choice 1 is ``host_h1`` (``flow_h1``)
masked the same way. Key build computes each hash as a CRC-32 of the key
followed by a non-linear bucket mix (key build, section 7.2), so keys that
differ in a few bits still spread over the buckets.

An entry hits when it is visible in the header's version, it was read without
an uncorrectable error, and every key field equals the key. A key found in
several places (which happens between the two writes of a move) is reported
as one hit. When the routes of those places differ, the first in the order
below is returned:

1. choice 0, ways 0 to 3,
2. choice 1, ways 0 to 3,
3. stash, entries 0 to em_stash - 1.

The cycles of the pipeline are counted from the cycle in which ``keys_i`` is
valid. A choice bank returns its corrected bucket L cycles after its access,
where L is its bank latency (``tbl_lat``, one cycle for a bank without access
stages). Both tables wait for the slower of the two, W = max(L host, L
flow), so the host and flow results of a header leave together. The work of
each cycle is listed below.

===========  ==============================================================
Cycle        Work
===========  ==============================================================
0            Both choice banks accessed, or the maintenance operations
             bound to the slot execute. Stash words read
1 to W       Bank address and read stages. SECDED correction of eight
             bucket entries in cycle L, of every stash entry in cycle 1.
             Stash words, key and version wait until cycle W
W + 1        Key compare, low and high halves of the key in separate flops,
             live bit of the header's version
W + 2        Halves joined, priority select, per-source error flags
W + 3 to     Result delay line
lat_lpm - 3
lat_lpm - 2  ``em_o`` valid
===========  ==============================================================

The key compare is split in two because the flow key is over 300 bits wide.
The entries enter the read register of their ``bw_em_match`` at the end of
cycle W, beside the table's key and version registers, and the compare of
cycle W + 1 is registered in the ``bw_em_match`` as well.
The stash is decoded straight from its flops in cycle 1. A header and a
maintenance write are never in the same slot, so the stash words seen in
cycle 1 are those of cycle 0. A write bound to a later slot passes the bank's
address stages behind the header, so it is never seen by the header, in the
banks as in the stash.

5. Errors and maintenance
=========================

A maintenance slot with a bank's bit set in ``slot.mask`` executes that
bank's queued operation in cycle 0, and ``done_o`` has the bank's bit set in
the same cycle. The stash takes operations like a bank. A write replaces one
entry (one column of a bucket row, or one stash entry). A read, scrub read or
move read returns the corrected entry on ``rd_ret_o`` L + 1 cycles later (two
for the stash).

An uncorrectable error in any of the four entries of a bucket that a header
read, or in any stash entry of a table it searched, sets ``em_o.err.dbe``.
``em_o.err.bank`` names the lowest such bank. An entry with an uncorrectable
error never hits. A correctable error is corrected and only reported on
``ecc_evt_o``, which is valid L + 2 cycles after the access (three for the
stash). Events of different lookups can then meet in one cycle, each bank
keeping its own bit, and the event names one bank by the same rule. The event's bank
and address follow the rule of the ECC section (section 5.1), so a bucket
read with a correctable way 0 and an uncorrectable way 2 names way 2.

6. Verification
===============

The unit testbench ``dv/unit/em/tb_em.sv`` contains a cuckoo placer that
inserts random host and flow keys into the two choices and the stash by
random-walk displacement, and writes every changed entry through ``mop_i``
with maintenance slots. Every lookup result, bank error event and read return
is compared with a linear search of all stored entries. Its cases are listed
below.

==================  ========================================================
Case                Content
==================  ========================================================
Fill                60 percent of the choice capacity, live bits in one or
                    both versions, then random lookups and near misses
Stash               Thirteen keys on one bucket pair
Family              IPv4 10.0.0.1 zero-extended and IPv6 ::a00:1 in one VRF
                    with the same buckets
Moves               Copy and delete, with the same or a different route,
                    into the other choice or the stash
Updates             Live bit changes, deletes and inserts under traffic
Invalid keys        Known keys with the valid bit clear
ECC                 Single and double flips through the SRAM backdoor and
                    in the stash, check-bit double flips, maintenance reads
Named error         A correctable way 0 and an uncorrectable way 2 of one
                    bucket, a correctable H0 and an uncorrectable H1 word,
                    a correctable stash entry 0 and an uncorrectable entry 1,
                    each checked against the bank and address of the rule
==================  ========================================================
