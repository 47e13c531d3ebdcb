.. ============================================================================
.. design_review.rst : design review findings and their coverage
.. ============================================================================

==========================
Design Review Findings
==========================

1. Method
=========

The architecture was reviewed before design work, from the requirements
and the architecture alone. The review worked concrete cases through it
(operations meeting on one state, full queues, errors and resets in
mid-operation) and recomputed its budgets. A second reading of the
architecture against the requirements found further cases. Findings 28
and 29 came with the move of the walk's rank add beside the macro tiles of
the walk arrays, and findings 30 to 33 with the family arrays of trie
stages 1 to 3 and the shorter ACL level. Each finding that held is
listed below with its severity, the fix now in the design and the test or
run that covers it.

2. Findings
===========

The findings are listed in the table below. A test named in the last column
is a line of ``dv/tests.list``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The scrubber reads a word with a single-bit error, software then moves
       or rewrites the word, and the scrub write-back restores the old word.
       A moved EM entry stays live twice, or a new trie node is lost.
     - High
     - The update unit records the scrub in flight and cancels its
       write-back when a write to the same word was bound after the scrub
       read. The repair is retried at once on the new content.
     - update_unit_seed1, top_scrub_race, Murphi pipeline model
       (``make model``)
   * - 2
     - With one in-order maintenance queue per unit, a bottom-up trie path
       write on idle input puts a word into the wrong bank or loses it, and
       back-to-back slots overflow a small queue.
     - High
     - Slots carry a bank mask. Operations are bound at issue into per-bank
       FIFOs guarded by per-bank credits.
     - top_bulk_load, update_unit_seed1
   * - 3
     - A VXLAN header with a bad inner IPv4 IHL is wrong on either an
       outer-key or an inner-key port, because the parser cannot know the
       profile.
     - High
     - The parser reports outer and inner exception codes separately. Key
       build applies the inner code only for inner-key profiles.
     - top_vxlan_inner_exc, key_build_random_seed1
   * - 4
     - A non-first UDP fragment uses payload bytes as ports in the flow key,
       and a destination past byte 128 is used in the host and LPM keys.
     - High
     - Every lookup key carries a valid bit. The flow lookup misses on any
       invalid 5-tuple field, and the host and LPM lookups miss on an invalid
       destination.
     - top_fragment_flow (a flow override whose ports equal the payload
       bytes of non-first fragments), top_ipv6_past_window (ports past byte
       128 against a port rule), hdr_parse_corpus (inner IPv6 headers
       across byte 128, their destination left invalid), key_build_random_seed1 (no route key
       without a valid destination), em_min_seed1 and lpm_walk_min (misses
       on invalid keys), top_random_min, top_random_default,
       top_random_max, top_dst_past_window (inner IPv6 destinations ending at
       byte 136 or 140 on inner-key ports through the whole block, beside
       destinations inside the window, against a host route, a prefix, an
       IPv6 default route and ACL rules)
   * - 5
     - At full input load every maintenance slot carries one write, so the
       scrubber never runs and moves or read-backs lower the write rate.
     - High
     - One slot carries up to one operation per bank. The scrubber uses the
       read place of slots that commands leave free.
     - top_throughput_commits, top_throughput, top_throughput_max (write
       rate, and the scrubber's walk and longest stay against a bound from
       the slot cadence and the commands of the window), update_unit_seed1
       (one operation per bank in a slot)
   * - 6
     - A drain after each commit held every write for about 59 cycles, and
       with a commit every eight writes the write rate fell to 68 percent of
       one per 16 cycles.
     - High
     - During a drain only a commit waits. Writes to every bank proceed.
     - top_throughput, top_throughput_commits, update_unit_seed2
   * - 7
     - EM tables sized at full load cannot insert near 95 percent load, and
       hitless modify and copy-first moves need a free slot.
     - High
     - Each table holds its rated entries in at most 80 percent of its
       slots, with a stash in flops. A non-linear mix follows the bucket
       CRC, so keys that differ in a few bits still reach every bucket.
     - em_default_seed3 (60 percent of the choice capacity),
       top_em_capacity_min, top_em_capacity_default and
       top_em_capacity_max_rated (rated load with moves under lookups),
       top_em_capacity_min_spread_host80 (spread keys at 80 percent host,
       rated load placed, host table first full at 1,009 of 1,028 slots),
       make em-seeds (rated load placed in all 160 runs)
   * - 8
     - QinQ with IPv6, four extension headers and TCP, or QinQ with VXLAN
       over IPv4 and TCP, needs nine walk steps if each tag is a step.
     - Medium-high
     - The L2 step takes Ethernet and both tags. A header that needs a ninth
       step leaves its remaining fields invalid without an exception.
     - hdr_parse_corpus, top_long_chains, top_deep_walk (a second inner
       extension header at step 8, its upper-layer header left for a ninth)
   * - 9
     - A one-word-per-cycle initialization sweep of level 0 holds
       ``s_hdr_tready`` low for 262,144 cycles after every reset.
     - Medium
     - Initialization clears every tile of a bank in parallel, so it lasts
       one tile depth (2,048 cycles with the deepest tiles).
     - ecc_unit_init, top_reset, top_reset_default, top_reset_max
   * - 10
     - Back-to-back hits on one rule lose a count, software counter reads
       find no free port under load, and a 48-bit value can tear.
     - Medium
     - In-flight increments are forwarded, snapshots are taken in a cycle
       with no increment, and the two halves are read from the snapshot.
     - csr_stats_unit, csr_stats_unit_seed2, top_rule_snap
   * - 11
     - The exact-match keys lacked the address family, so the IPv6 address
       ::a00:1 hit the IPv4 host route 10.0.0.1 of the same VRF.
     - High
     - The family bit is part of the host and flow keys, the stored entries
       and the comparison.
     - top_em_family, em_min_seed1, top_random_min, top_random_default,
       top_random_max
   * - 12
     - Maintenance reads in different slots could return in one cycle or in
       reverse order, because banks sit at different pipeline depths.
     - High
     - Only one maintenance read is in flight in the whole block, scrubber
       and move reads included.
     - update_unit_seed3, top_bulk_load, Murphi pipeline model (``make
       model``)
   * - 13
     - The UDP length check rejected a legal first fragment, whose UDP length
       covers the whole datagram.
     - Medium
     - For a first fragment with more fragments to follow the UDP length is
       not compared with the end of the packet. The minimum-length check
       stays.
     - hdr_parse_corpus
   * - 14
     - Ethernet padding after a short IPv4 datagram was parsed as an ICMP
       header or as VXLAN.
     - High
     - The parsed region ends at the earliest of the present end, the
       datagram end and the UDP payload end. A header that crosses the
       datagram end is a truncation.
     - hdr_parse_corpus
   * - 15
     - After an IPv6 fragment header with a nonzero offset the walk read
       payload bytes as a further extension header or as an upper-layer
       header.
     - High
     - The walk stops at a fragment header with a nonzero offset, and
       everything after it is invalid.
     - hdr_parse_corpus
   * - 16
     - An EM move of an uncorrectable entry re-encoded the damaged word, so
       the copy became a valid wrong entry.
     - High
     - A move whose read is uncorrectable writes the copy with check bits
       that decode as uncorrectable, and then deletes the original.
     - update_unit_seed1 (the copy written poisoned), tbl_bank_unit (a
       poisoned write reads back uncorrectable)
   * - 17
     - The member score mixed the hash with {next hop, replica} through two
       adds, rotations and XORs, so the scores of replicas of one next hop
       rose and fell together. A next hop on three of four entries took
       57.5 percent of the flows instead of 75 percent, and the model used
       the same score, so no test noticed.
     - High
     - The score is an eight-round substitution and bit-permutation network
       keyed by the member (ECMP Member Selection, section 3), four rounds a
       cycle in the same 9 cycles. The unit test checks every entry's share
       with a chi-square test, and top_ecmp_weighted checks the weighted
       share.
     - ecmp_members4_seed1, ecmp_members16_seed2, ecmp_members32_seed3,
       top_ecmp_weighted
   * - 18
     - Banks deep enough to need address, read or SECDED stages lengthen
       the lookups that read them, and a build could exceed 64 cycles from
       acceptance to ``m_res_tvalid``.
     - High
     - The stages of each bank are fixed at elaboration by its geometry and
       the unit latencies follow from them, so each build is one
       fixed-latency pipeline with its own latency.
     - top_latency, top_latency_default, top_latency_max,
       make lpm-stage (placed level-0 bank and LPM stage)
   * - 19
     - Holding every write after a commit until the previous version has
       drained keeps it behind the old headers in the deeper banks, but
       lowers the write rate below one per 16 cycles when commits are
       frequent.
     - High
     - Only a further commit waits for a drain. A write bound after a
       commit is placed in a slot behind every header of the previous
       version, which is enough in every bank.
     - top_throughput_commit_writes
   * - 20
     - Maintenance reads of banks with different access latencies could
       return in one cycle, or a read of a shallow bank could overtake an
       earlier read of a deep one.
     - High
     - Only one maintenance read is in flight in the whole block, so its
       return never meets another, whatever the latency of its bank.
     - top_readback_mixed_max
   * - 21
     - A maintenance write that passes fewer stages than the lookups of its
       bank reaches the RAM ahead of a header admitted before it, and that
       header reads the new word.
     - High
     - A maintenance operation passes the same address stages as the
       lookup of its slot, so every bank executes operations and lookups in
       admission order.
     - top_stage_write_between_lookups, top_random_stages,
       top_ecc_trie_stages
   * - 22
     - Under full header load with an empty command queue no maintenance
       slot is issued, so the scrubber stops.
     - Medium
     - The scrubber requests its own maintenance slots, and admission
       grants a requested slot within 16 cycles at any load.
     - top_scrub_full_load
   * - 23
     - A deep prefix array with one read stage more than its walk array
       would, under the rule that banks read in one stage share the largest
       latency, raise all twelve deep walk arrays by a cycle.
     - Medium
     - The walk and prefix arrays of a level are exempt from the shared
       latency rule. The best match follows the walk by one lag of the
       build, and every level's match is delayed to it. An assertion checks
       that each delayed match belongs to its own lookup.
     - lpm_walk_stage_min, lpm_walk_stage_long, top_random_stages
   * - 24
     - If the deep walk loop needs three cycles, the twelve deep stages add
       twelve cycles, and an earlier level 0 cannot pay for them, because an
       inner destination can be parsed in walk step 8.
     - Medium
     - The loops of the deep, stage-1 and level-0 walk arrays are placed
       alone at BW_CFG_MAX before their stage counts are set (implementation
       section 6.1.6). The deep loop closes at two cycles only with the
       rank add beside each tile group (implementation section 6.1.6.3),
       and the loop of stages 1 to 3 keeps five cycles.
     - make walk-place (the deep loop at two cycles with the rank add
       beside each tile group)
   * - 25
     - A double-bit error in the prefix word of a level whose match a
       deeper level replaces could be dropped with the replaced match, and
       the header would leave with a route instead of a punt.
     - Low
     - The error of every prefix word on the path is kept apart from the
       selection of the deeper match and punts the header.
     - lpm_prefix_dbe_min, lpm_prefix_dbe_stage, top_ecc_trie_prefix,
       top_ecc_trie_prefix_stages
   * - 26
     - The requirements ask for one SRAM bank per trie stage, but the walk
       and prefix arrays are two banks of each stage for maintenance, so the
       bank mask, FIFOs and credits grow.
     - Low
     - Kept as a recorded deviation (LPM section 1). Each stage's arrays
       belong to that stage alone and each is read at most once per lookup.
       Both words of a node may be written in one slot or in two.
     - lpm_readback_min, lpm_readback_stage, top_readback_trie,
       top_readback_trie_max, lpm_split_write_min, lpm_split_write_stage
   * - 27
     - The plan expected up to two extra cycles per large trie level, but
       the LPM grew from 34 to 73 cycles over seventeen accesses at
       BW_CFG_MAX.
     - Low
     - The latency of every build is a function of the bank geometry in
       ``bw_pkg`` and is measured against 64 cycles at each build.
     - top_latency, top_latency_default, top_latency_max
   * - 28
     - With the rank add of a walk address done inside one macro tile of
       the next walk array, a child block that crosses a tile boundary
       wraps to the start of its tile, and the walk reads the wrong child.
     - High
     - Software keeps every child block inside one aligned block of T rows
       of its stage (LPM section 6.1), and both testbench builders allocate
       child blocks that way.
     - lpm_tile_edges_min, lpm_tile_edges_max, lpm_decode_edges_min,
       lpm_decode_edges_default, lpm_decode_edges_max
   * - 29
     - A walk that meets an uncorrectable walk word still reads the next
       level at the row decoded from the damaged word, so a header could
       take that level's match or lose its punt.
     - Medium
     - The damaged walk word punts the header with its own bank, which is
       below the banks of every word read after it, and the result word is
       not read.
     - top_ecc_trie_walk, top_ecc_trie_walk_max, top_ecc_trie,
       lpm_late_read_min, lpm_late_read_stage, lpm_late_read_max
   * - 30
     - The ACL hash row was a CRC with the node's seed as its initial
       register, affine in seed and value, so two values that collide under
       one seed collide under every seed. A structured value set (a block
       of ports, the hosts of a subnet) whose collisions exceed its region
       could not be placed by reseeding.
     - High
     - The row is a seeded non-linear mix of the field's CRC (ACL section
       2.4), and the graph compilers of both testbenches try further seeds
       until the values fit.
     - acl_unit_hash_sets, acl_unit_rules4096, acl_unit_rules4096_seed2,
       acl_unit_rules4096_seed3, acl_unit_rules4096_seed4; the new row on
       random 4,096-rule sets: not checked (random rule sets build no hash
       node)
   * - 31
     - Carrying only the node kind and field in the pointer leaves the seed,
       base and mask in the node word, so the hash read still waits for it
       and the maximum build stays at 65 cycles.
     - Medium
     - Every parameter of the row is in the level's descriptor table, which
       the pointer indexes and which is read beside the node bank, so the
       row is registered during the node read.
     - top_latency, top_latency_default, top_latency_max (each also checks
       the ACL branch alone against 64), make lpm-stage (the level loop
       placed at BW_CFG_MAX)
   * - 32
     - Forming the row in the node word's arrival cycle either uses an
       uncorrected word, so a single-bit error skips a deny rule, or puts
       the whole node's SECDED, the mix and the add in one cycle.
     - Medium
     - The descriptor has SECDED of its own and is corrected before the
       row is formed. An uncorrectable descriptor punts the header with the
       ACL's code.
     - top_acl_desc_flips, top_acl_desc_flips_max, acl_unit_directed,
       acl_unit_hash_sets, top_ecc_all_banks, top_ecc_all_banks_max
   * - 33
     - The last walk level of each family (IPv4 stage 3, stage 15) has no
       children, so its walk array would be written, scrubbed and read
       without steering anything.
     - Medium
     - Those two walk arrays exist in no build. The decode before each of
       them addresses only the stage's prefix array, and commands that
       name them are refused.
     - lpm_sizing_max, lpm_mixed_max, top_family_interleave_max,
       update_unit_seed1, make capacity (the full-load trie run at
       BW_CFG_MAX)
