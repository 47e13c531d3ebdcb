.. ============================================================================
.. verification.rst : top-level verification plan and results
.. ============================================================================

==========================================
Bilgewater-ACL Top-Level Verification
==========================================

1. Environment
==============

The top-level testbench drives ``bw_top`` through its ports only. It is a
class-based SystemVerilog environment without a methodology library, and it
runs on Verilator with ``--timing``. ``dv/tb/tb_top.sv`` instantiates the
block with the configuration chosen by ``+define+BW_CONFIG`` and a 360 MHz
clock. The classes are in ``bw_tb_pkg`` (``dv/tb/``) and the tests in
``bw_top_tests_pkg`` (``dv/tests/``).

The components are listed below.

=====================  ====================================================
Class                  Function
=====================  ====================================================
``bw_hdr_gen``         Builds structured headers (Ethernet, one or two tags,
                       IPv4 with options, IPv6 with extension headers, TCP,
                       UDP, ICMP, ICMPv6, VXLAN with inner headers,
                       fragments, padding, long packets, faults, garbage)
``bw_ref_parser``      Applies the parser rules of the specification to the
                       window, keep and tuser of each header
``bw_ref_model``       Linear searches over the tables of one version and
                       the resolution rules, Toeplitz hash and HRW score
``bw_builder``         Turns logical tables into bank images and command
                       words, keeps both versions and reclaims freed rows
``bw_table_gen``       Random profiles, VRF defaults, prefixes, host and
                       flow entries, ACL rules and ECMP groups
``bw_traffic``         Random headers aimed at the table entries
``bw_hdr_driver``      AXI4-Stream header driver with random gaps
``bw_res_monitor``     Result monitor with random ``m_res_tready`` stalls
                       and AXI4-Stream stability checks
``bw_axi_master``      Command port master (bursts, read-back, pacing)
``bw_axil_master``     Register port master
``bw_scoreboard``      Admission record and in-order result check
=====================  ====================================================

The model never reads a signal inside the block. Its only inputs are the
headers it generated, the tables and the Toeplitz key it wrote, and the
SRAM bit flips it requested through ``bw_sim_pkg``.

2. Reference model
==================

2.1 Versions and epochs
-----------------------

The scoreboard keeps the logical tables of every epoch that has been
committed. For each accepted header it records an epoch interval. The upper
bound is the number of commit words accepted on the command port before the
handshake. The lower bound is the last epoch whose drain probe has returned
(section 3). A result must carry an epoch inside the interval of its header,
epochs must not decrease in result order, and the whole result is compared
with the model evaluated on the tables of that epoch. Tests that change
every route, QoS and ACL decision between epochs therefore detect a lookup
that mixes versions.

A directed test can also write a word of the current version. The model
then needs the maintenance slot of the write, which is the only cycle in
which admission refuses a waiting header while no other operation is
queued. The scoreboard keeps the tables that the write leaves with the
cycle of that slot, and a header admitted after it is compared with them.

2.2 Result fields
-----------------

Every result field is compared with the model, including the fields that
the resolution rules set to zero. The epoch is checked against the interval
of its header instead.

2.3 ECC
-------

The model keeps every word flipped through the backdoor, with the cycle of
each change, and evaluates a header on the words that were damaged at its
admission. The words that a header reads follow section 10 of the interface
specification and the unit sections, found by walking the images that the
builder wrote. They are listed below.

================  ===========================================================
Lookup            Words read
================  ===========================================================
Key build         The profile word and the VRF word of the header's version.
                  Nothing further when the profile word is uncorrectable or
                  an exception is applied
LPM               For a valid route key, the walk and prefix words of level
                  0 and of the nodes on the path, up to the level of the
                  first uncorrectable walk word, and the result word when
                  none of these words is uncorrectable. Both words of the
                  level after that walk word are read at a row that the
                  model does not know
EM                For a valid host (flow) key, the four ways of both choice
                  buckets and every stash entry of the host (flow) table
ACL               With the profile's ACL enabled, the root, the nodes and
                  hash entries on the path up to the first uncorrectable
                  word, and the eight rule words of the leaf
ECMP              For a group route, the member word of every stage
================  ===========================================================

A double-bit flip in any of these words turns the expected result into a
punt with exception 16 and the lowest such bank, also when the lookup does
not use the word (a way without the key, a stash entry, an empty rule slot,
a member word without the selected member). A header admitted before a flip
by less than the latency of its build (interface specification, section 4)
may read the word in either state, so its result is accepted against both.
Only the states before and after are modelled, so random flips under
traffic are spaced by at least that latency plus 10 cycles, and never by
less than 80.

Each header adds at most one event per bank to the expected error counts,
correctable when an access returned a single-bit word and uncorrectable when
it returned a double-bit word. An access that returned both counts one of
each. The counts are compared as a range whose bounds differ only for
headers that were in flight during a flip, and for headers that met an
uncorrectable walk word above the last level of their family. Such a header
reads the level after it at the row that the data bits of the damaged word
decode to (LPM section 7). A flip can fall on any bit of the code word, and
the position of the data bits in it is not specified, so the model does not
know that row. When either bank of that level holds a damaged word, the
upper bound of its counts rises by one, and its uncorrectable words count
as neighbours in the log check below. The ranges are left open above in
two cases that the specification does not decide. The keys after an
uncorrectable profile word are undefined, so the reads of every other bank
are unknown. The route after an uncorrectable profile, VRF, LPM or EM word
is unknown, so the reads of the ECMP banks are unknown. The root is taken
as not read for a profile with the ACL disabled.

The error log is checked by rule. Every entry must name a word that had the
entry's kind of error, so an uncorrectable entry at a correctable word is an
error, and no entry may repeat one of the eight {kind, bank, address}
entries logged before it. The overflow flag may only be read with 16
entries waiting, because only a pop lowers the level and a pop clears the
flag. Exact counts, log entries and interrupt causes are checked where a
single header reads a single damaged word, and the log is filled to
overflow with eighteen profile words.

Under random flips the log is also checked for completeness. For every
header the model takes the word that the log rule names, the lowest
uncorrectable bank and its lowest uncorrectable address, when every
uncorrectable word of the header lies in the banks of one unit and both
views agree on it. Each such word must be logged as uncorrectable by the
end of the segment, or be one of the eight remembered entries at its start.
The check is skipped for a segment in which the overflow flag was seen. A
missed word is excused, and printed, when every header that named it had a
neighbour admitted at most one flight time (the build's latency and two
cycles) before or after it with an uncorrectable read at another access
stage, because their events may have met in one cycle. The log is popped
every other cycle while the flips run, so that it does not fill.

Profile words are checked in two phases. In the first, one profile word at a
time is damaged (one bit, two bits, or one bit and then a second) and
repaired once every result has been checked. Most of the words lie on the
path of a pool header, which is offered four times among 60 random headers.
At most one damaged profile word is live, so the log cannot forget it. The
overflow flag must stay clear, and the completeness check above runs with no
exception for overflow. In the second phase, the random segment, damaged
profile words accumulate and are read in turn at about one header per cycle,
and the pops stop after half of the flips, so the log overflows and its
completeness is not checked. The flag must have been seen. After the log has
been drained, each damaged profile word that a header of the pool reads is
read again by one such header at a time. Since a lost entry is not
remembered, the word must be logged with its kind of error unless that pair
is among the last eight entries popped. In a one-off run on a copy of the
tree in which forced log pops dropped one entry during the first phase,
``top_ecc_all_banks`` failed on that word alone. That copy is not kept and
no make target repeats it.

3. Table builder
================

The builder compiles each VRF and family into a tree-bitmap trie with
level-0 expansion up to /8, writes results and nodes bottom-up into free
rows, and then writes the level-0 rows of the version that is not current.
Every node is written as its walk word and its prefix word, at one row of
the two arrays of its stage. The child block of a node is allocated inside
one aligned walk tile of its stage (LPM section 6.1). The two words of a level-0 row are written
like the other version-addressed words, each when it differs from the word
the builder last wrote there.
Each ACL table becomes a decision tree of binary and quaternary nodes over
prefix, range and exact predicates, with rules replicated where they span
both sides and leaves of up to eight rules. Identical leaves and nodes of
one level are merged. A set in which at least four values of one field are
pinned by exact constraints, and fewer rules leave that field loose than
pin it, becomes a hash node on the field with the fewest loose rules. The
node gets a region of twice as many hash rows as values, rounded up to a
power of two, and up to 64 random seeds are tried until every value has a
row of its own. Values that still collide stay out of the table and their
rules join the loose ones on child 0. Unused rows of the region are written
empty, so that no entry left there by an earlier node can hit. A hash node
takes the lowest descriptor index of its level that no other graph of the
version being built uses. When every index is taken, the set is split as
any other. The descriptors of every graph of a version are written to
{version, index} of the descriptor banks ahead of the roots. EM entries are placed
in a free way of either choice bucket or in the stash and carry live bits.
An entry used by the current version is never rewritten except for its
other live bit. ECMP member words, VRF words, ACL roots and profiles are
written to the rows of the version that is not current, and only when they
differ from what the builder last wrote there.

Read-back records return in command order. The environment matches each
record to its request by the bank and address of the record header and holds
a record that arrives before it is asked for, so a drain probe and a row
check can be outstanding at the same time.

Images of an unchanged trie or ACL table are shared between versions. After
a commit the builder sends a drain probe, which is a rewrite of one profile
row of the old version followed by an ``OP_READ`` of it. The read-back proves
that the commit was executed, and a poll of DRAIN_COUNT then shows that the
old version has drained. Rows used only by the old version are then
reclaimed.

The EM capacity tests place their entries with the cuckoo placer
(``bw_em_placer``) instead of the builder, and the builder then leaves the EM
banks alone. A key is written to a free way of the emptier of its two
buckets. When both buckets are full, a breadth-first search over
displacements (at most 2,048 slots visited) finds the shortest chain of
entries that ends at a free way, and the chain is moved from its far end, so
every key is stored in at least one place at all times. Each move is either
a MOVE command or a write of the copy followed by a write of zero to the
source, chosen at random. The stash takes a key only when no chain exists. A
new key is written with the live bit of the next version only, and its other
live bit is set once the commit that published it has drained.

The inserted keys are random unless ``+key_pattern`` selects groups of 2^n
keys (n from ``+pattern_bits``, 8 by default) that are equal in every field
but n bits. In clustered keys these are the low n bits of one address or
port, which is the destination of a host key and, drawn for each group, one
of the two addresses or ports of a flow key. In spread keys they lie at an
even pitch, from a random phase, over the destination of a host key or over
the addresses and ports of a flow key. The VRF, family and other fields of
a group are random. ``+host_pct`` gives the share of host keys, spread
evenly over the inserted keys, and its default of 50 alternates the tables.

A test can also build versions back to back without waiting for drains
(``top_throughput``). The images that a new version no longer uses then go
into a holding list of the retiring version, and new rows come from the free
rows only. A poll of DRAIN_COUNT releases the holding list of every drained
version. The copy-on-write words of a version are written ahead of its
version-addressed and EM words, so they can proceed during the drain of the
previous commit.

4. Tests
========

The tests of ``dv/tests.list`` run through ``make test``, and the two
capacity runs of ``dv/capacity.list`` through ``make capacity`` (section 5).
A test passes when it exits with status zero and prints ``TEST PASSED`` and
no error message. The seed names are the ``+seed`` values of the lists.

Outside CI, ``make sweep`` runs tests of ``dv/tests.list`` again on other
seeds. ``dv/sweep.py`` writes ``build/sweep/tests.list`` with one row per
test and seed, in which the ``+seed`` plusarg is replaced and the seed is
appended to the test name, and ``dv/run_tests.py`` builds and runs that list
without coverage. ``SWEEP_TESTS`` names the tests, by default the top-level
random and stress tests at BW_CFG_MIN with top_random_default and
top_random_max. ``SWEEP_SEEDS`` gives the seeds as ranges or single values
separated by commas (1001-1020 by default), and ``SWEEP_JOBS`` the job
slots (2 by default). The target fails when a name is not in the list, a
build or run fails, or no run is selected. Once its list is written, it
closes with the "N passed, N failed" line of the runner. Note that a test of ``dv/known_failures.list``
fails the sweep, because the generated names are not in that list.

The default sweep, run with its three builds already made on the shared
8-core build machine, ended "400 passed, 0 failed". Its runs took 29.3 CPU
minutes and 15 minutes of wall time on the two job slots. The three
``tb_top`` builds without coverage took 20.5 CPU minutes in two earlier
``make sweep`` runs, which took 4 of their 57 C++ compiles from the
compiler cache.

4.1 Top-level tests
-------------------

The check ``model_check_corpus_rss`` tests the model and the builder
without the block, so that a disagreement at the top level points at the
design. A cycle watchdog in ``tb_top`` and a result watchdog in the
environment (no result for 20,000 cycles with headers outstanding) stop a
hung run. A cycle in which a result waits on a low ``m_res_tready`` does
not count toward the 20,000, because the stall is the testbench's own.

The top-level tests are listed below. The last column names the
design-review findings that each covers.

=====================================  =======  ===========================================  ========
Test                                   Build    Checks                                       Review
=====================================  =======  ===========================================  ========
model_check_corpus_rss                 none     The reference parser against every line
                                                of both parser corpora, the Toeplitz hash
                                                against the Microsoft RSS verification
                                                suite, the EM bucket hashes against
                                                ``dv/tests/cases/em_hash_vectors.txt``,
                                                and 9,000 lookups walked through the
                                                built trie, EM and ACL images against
                                                the linear searches of three versions
top_smoke                              MIN      Small tables (prefixes, host routes, a       
                                                flow override, ECMP group, ACL rules),
                                                200 random headers, every result
top_random_min                         MIN      Hundreds of prefixes, EM entries and         4, 11
top_random_default                     DEFAULT  rules, 3,000 random headers (2,000 at
top_random_max                         MAX      MAX) with gaps, backpressure, faults
                                                and two commits under traffic
top_random_macros                      MIN      As top_random_min and top_ecc_trie, on
top_ecc_trie_macros                    MIN      the RAM macro models (``BW_MACROS``)
top_random_stages                      MIN      As top_random_min and top_ecc_trie, with     21
top_ecc_trie_stages                    MIN      extra access stages on chosen small banks
                                                (``BW_STAGE_TEST``)
top_stage_write_between_lookups        MIN      With ``BW_STAGE_TEST``, a write to a         21
                                                level-0 word, an EM host entry and an ACL
                                                leaf rule, each in the only maintenance
                                                slot between two headers admitted back
                                                to back. The header before the slot sees
                                                the old word and the header after it the
                                                new one
top_readback_mixed_max                 MAX      Reads of 21 banks (six of them trie          20
                                                prefix arrays) with different access
                                                cycles, queued back to back and
                                                alternating, under traffic. Records come
                                                back in command order with the words
                                                written
top_readback_trie                      MIN      Reads of every walk and prefix array of      20, 33
top_readback_trie_max                  MAX      the trie, both families in stages 1 to 3,
                                                at rows that hold a node or a level-0
                                                row, the walk word and the prefix word of
                                                a row back to back, and of the result
                                                array, under traffic, checked as in
                                                top_readback_mixed_max. Fails when an
                                                array is not read or a left-out walk
                                                array is
top_family_interleave                  MIN      IPv4 and IPv6 headers alternating on         33
top_family_interleave_max              MAX      every admitted slot, against the
                                                reference, while six versions that
                                                rebuild tries of both families are
                                                written and committed between them.
                                                Fails when a stage 1 to 3 array of
                                                either family is not written under
                                                traffic or a family has no LPM route
top_family_commit                      MIN      Five commits, each landing while headers     33
                                                of both families are in their walks, old
                                                and new versions giving some of those
                                                headers different routes in each
                                                family, every result against the version
                                                it carries
top_latency                            MIN      Acceptance to ``m_res_tvalid`` at most 64    18, 31
top_latency_default                    DEFAULT  cycles, isolated and back to back, the
top_latency_max                        MAX      same for every header and equal to the
                                                build's latency by the formulas of the
                                                LPM and ECMP specifications from the
                                                stage rules and bank geometry, the
                                                later of the route path and the ACL
                                                branch. The route path and the ACL
                                                branch are each reported and at most
                                                64, the ACL branch from T_KEY and the
                                                bank latencies by the formula of ACL
                                                section 3.1, and LAT_LPM, LAT_ECMP and
                                                the ACL branch of ``bw_pkg`` equal the
                                                formulas
top_throughput                         MIN      20,000 headers offered every cycle, one      5, 6
top_throughput_max                     MAX      table write offered per 16 cycles with
top_throughput_commits                 MIN      commits in between and the scrubber on,
                                                headers admitted in at least 15 of 16
                                                cycles of the span, executed writes at
                                                least one per 16
                                                cycles less one, and the scrubber's walk
                                                and longest stay against the bound of
                                                section 5 (``_commits``: no trie change,
                                                a commit every 15 writes)
top_throughput_commit_writes           MIN      As top_throughput, with every version        19
                                                changing EM entries, VRF defaults,
                                                profiles and members, and some level-0
                                                and ACL root words, and those writes
                                                sent first after each commit
top_scrub_full_load                    MIN      Headers offered every cycle, no commands     22
                                                and the scrubber on. The walk and the
                                                stays on one word against the intervals
                                                without commands of the ECC unit
                                                section 4.3, every word read takes a
                                                slot, and headers are admitted in at
                                                least 15 of 16 cycles of the span
top_commit_traffic                     MIN      Four commits that change every decision,
                                                under traffic, no mixed lookup
top_acl_commit_stall                   MIN      ACL commit with ``m_res_tready`` low and
                                                the result FIFO full
top_bulk_load                          MIN      Bulk load with deep IPv6 paths on idle       2, 12
                                                input and under full output backpressure,
                                                ``OP_READ`` read-back and lookups
top_fragment_flow                      MIN      Non-first IPv4 fragments against port        4
                                                rules and a flow override whose ports
                                                equal the payload bytes
top_ipv6_past_window                   MIN      IPv6 chains whose upper-layer header         4
                                                starts past byte 128 against a port rule,
                                                a host route and a prefix
top_dst_past_window                    MIN      VXLAN headers on inner-key ports whose       4
                                                inner IPv6 destination ends at byte 136
                                                or 140, past the window, and control
                                                headers with fewer tags whose destination
                                                ends inside it, against a host route, a
                                                prefix, an IPv6 default route and ACL
                                                rules. Fails when fewer than 50 headers
                                                of either kind reach the model with an
                                                invalid or a valid destination
top_vxlan_inner_exc                    MIN      The same bad-inner VXLAN header on           3
                                                outer-key and inner-key ports
top_vxlan_first_fragment               MIN      VXLAN behind an outer IPv4 first fragment
                                                or an IPv6 fragment header with offset 0
                                                and M set, with inner IPv4 or IPv6 and TCP
                                                or UDP, on inner-key ports with ACL
                                                lookups. The outer UDP length and the
                                                inner lengths are those of the whole
                                                datagram (1,408 bytes of UDP). Each first
                                                fragment must take no exception and get
                                                the result of its twin with M clear, also
                                                with 16 trailing bytes after it. An inner
                                                IP length one past the UDP payload end
                                                must raise IPV4_LEN or IPV6_LEN on the
                                                inner walk, and a fragment that ends in
                                                the inner L4 header raises TRUNC
top_vxlan_v6_first_fragment            MIN      VXLAN with inner IPv6 behind an outer IPv6
                                                fragment header with offset 0 and M set,
                                                where the inner base header ends past byte
                                                128. A long fragment takes no exception,
                                                also with the inner payload length past the
                                                UDP payload end, and one whose datagram
                                                ends before the inner base header does
                                                raises TRUNC, also with pkt_len past 128.
                                                The same flow behind an outer IPv4 first
                                                fragment is classified on its inner key
top_vxlan_fragment_inner_len           MIN      Outer IPv4 and IPv6 first fragments whose
                                                inner IP length ends at the outer UDP
                                                payload end, runs 1 to 30,000 bytes past it
                                                or is below the IPv4 header, with the UDP
                                                payload end of the whole datagram, just
                                                past the fragment or inside it. IPV4_LEN or
                                                IPV6_LEN with exc_inner on inner-key ports
                                                only, and on none with the VXLAN I flag
                                                clear
top_vxlan_fragment_cut                 MIN      Outer first fragments whose datagram ends
                                                at every byte from the outer UDP header to
                                                past the inner L4 header, padded inside
                                                pkt_len with the rest of the frame or with
                                                marker bytes. TRUNC in the outer or inner
                                                walk wherever a header crosses the datagram
                                                end, and one result for both paddings
top_vxlan_later_fragment               MIN      Middle and last IPv4 and IPv6 fragments
                                                whose payload holds a VXLAN tunnel, also
                                                with broken lengths or marker bytes in it.
                                                No exception, no L4 field, the outer key on
                                                inner-key ports and one result for every
                                                payload and both port kinds. Two IPv6
                                                fragment headers in one chain, the last one
                                                walked deciding
top_long_chains                        MIN      QinQ, IPv6, four extension headers, TCP,     8
                                                and QinQ, VXLAN over IPv4, inner TCP
top_deep_walk                          MIN      240 headers, 203 of them walked to parser    8
                                                step 8 (VXLAN with inner IPv6 extension
                                                headers, IPv6 extension before VXLAN)
                                                and the rest to step 7. Fails when fewer
                                                than half reach step 8. Used by the
                                                netlist runs of the parser steps
top_em_family                          MIN      IPv6 ::a00:1 against the IPv4 host route     11
                                                10.0.0.1 of the same VRF
top_ecmp_remove                        MIN      Removing one next hop moves only its
                                                flows
top_ecmp_weighted                      MIN      One next hop listed with three replicas      17
                                                of four entries takes 75 percent of
                                                4,000 flows within 4 standard deviations
top_ecc_trie                           MIN      Single-bit flips on a whole IPv4 and a
                                                whole IPv6 trie path corrected, then a
                                                double-bit flip in each walk and prefix
                                                word of every level and in the result
                                                word alone, which punts the headers on
                                                the path with code 16 and the bank of
                                                the model
top_ecc_trie_prefix                    MIN      A double-bit flip in the prefix word of
top_ecc_trie_prefix_stages             MIN      each level above the deepest match of an
                                                IPv4 and an IPv6 key, with single-bit
                                                flips in the deepest walk word and the
                                                result word. The header is punted with
                                                code 16 and that prefix bank, the walk
                                                word counts one correctable error and
                                                the result word none (``_stages``: with
                                                ``BW_STAGE_TEST``)
top_ecc_trie_walk                      MIN      A double-bit flip in the walk word of each   29
                                                level above the deepest match of an IPv4
                                                and an IPv6 key, with single-bit flips in
                                                the prefix word of that level and the
                                                result word. The header is punted with
                                                code 16 and that walk bank, the prefix
                                                word counts one correctable error and the
                                                result word none
top_ecc_all_banks                      MIN      Single and double flips in every bank
top_ecc_all_banks_max                  MAX      kind and in the walk and prefix arrays of
                                                every trie level, those of both families
                                                in stages 1 to 3 included and the
                                                left-out walk arrays never read or
                                                counted, and in the hash descriptor of
                                                every ACL level (ACL table 15 has a hash
                                                node on each), one header at a time
                                                and under traffic, results, per-bank
                                                counts, log rules and ECC interrupt
                                                causes against the model, log
                                                completeness under random flips,
                                                profile words damaged one at a time for
                                                completeness and many at once for the
                                                overflow rules, and scrubber repair of
                                                profile and VRF words
top_ecc_log_order                      MIN      Uncorrectable before correctable: a
                                                single-bit and a later double-bit entry
                                                of one host bucket, a single-bit word in
                                                a lower EM bank and a double-bit word in
                                                a higher one, a word logged correctable
                                                and then uncorrectable, and a single-bit
                                                word in one unit beside a double-bit word
                                                in another on every bank of one header.
                                                Log entries, bank counts and the punt
                                                with the bank of the model are checked
top_ecc_log_order_max                  MAX      As top_ecc_log_order, and a single-bit
                                                word in member stage 0 beside a
                                                double-bit word in stage 1 of one group
                                                (BW_CFG_MIN has one member stage)
top_ecc_log_empty                      MIN      ECC_LOG_HEAD reads zero with ECC_LOG_STATUS
top_ecc_log_empty_default              DEFAULT  empty after the first reset from random
top_ecc_log_empty_init2                MIN      initial state, after three more resets,
                                                after a reset under traffic with entries
                                                in the log, and after the last pop of
                                                the log filled past overflow with
                                                correctable and then uncorrectable
                                                profile errors, each entry compared with
                                                the word damaged (``_init2``: other
                                                initial state, ``+verilator+seed+2``)
top_reg_reset                          MIN      Every register of Register Map section 2
top_reg_reset_init2                    MIN      against its reset value, ECC_COUNT of
top_reg_reset_init3                    MIN      every bank number, the empty read-back
                                                window and an unknown address, after the
                                                first reset and after three resets taken
                                                with 24 read-back words unread, rules
                                                counted and RW registers written
                                                (``_init2``, ``_init3``: other initial
                                                states)
top_acl_desc_flips                     MIN      The tables of top_ecc_all_banks, whose       32
top_acl_desc_flips_max                 MAX      ACL table 15 has a hash node on each of
                                                levels 0 to 7, and a table whose hash
                                                node lies under a binary or quaternary
                                                node. Under traffic on the hash paths,
                                                every code bit of the descriptor of each
                                                level flipped alone and restored, then
                                                pairs of bits. The same for the root that
                                                names the level-0 hash node, hash entries
                                                and node words that name a hash node, and
                                                random flips in the descriptor banks.
                                                Single flips leave every result as the
                                                model gives it, pairs punt with the bank
                                                of the model, and counts and log entries
                                                follow the model (``_max``: 16 bits of a
                                                word at random and four pairs)
top_acl_hash_commit                    MIN      Two ACL tables with a hash node on every
top_acl_hash_commit_max                MAX      level, four commits each building one of
                                                them again with new values, rows, seeds
                                                and descriptor indexes while headers on
                                                both hash paths flow without a pause
top_readback_acl                       MIN      Every descriptor row of both versions
top_readback_acl_max                   MAX      written by the builder, with hash entries
                                                and node words of the same levels, read
                                                through the command port under traffic
top_cmd_errors                         MIN      SLVERR for bad size, burst, window and
                                                strobes, and malformed commands dropped
                                                with no side effect
top_cmd_error_order                    DEFAULT  Two commands of unknown opcode and a
top_cmd_error_order_min                MIN      marker queued behind a READ that waits for
                                                read-back room, and behind a COMMIT that
                                                waits for a drain under headers on every
                                                cycle. CMD_ERR, its interrupt cause,
                                                ``irq`` and SEQ_DONE must not change
                                                before the waiting command executes, the
                                                count then rises by two with code 1
                                                before the marker completes, and the
                                                command port takes no more than the 64
                                                queue words, the READ and the command
                                                behind it while the READ waits
top_reset                              MIN      Ports quiet in reset and two cycles after,   9
top_reset_default                      DEFAULT  cleared tables, reload. ``s_hdr_tready``
top_reset_max                          MAX      must rise 2,048 to 2,050 cycles after the
                                                release (2,048 of initialization behind
                                                the two synchronizer cycles), with
                                                STATUS.init_done low before and high
                                                after
top_reset_mid_traffic                  MIN      Reset with headers, results and commands
                                                in flight, then reload and traffic
top_reset_first_cycle                  MIN      A request on every port in the first
                                                cycle after reset
top_em_move                            MIN      MOVE commands of host entries and a flow
                                                override to the other choice bucket or
                                                the stash and back, under headers every
                                                cycle, with read-back of both rows and
                                                no command error
top_em_capacity_min                    MIN      Host and flow keys in equal numbers,         7
                                                placed in batches of one sixteenth of the
                                                rated count and committed under lookups,
                                                every key looked up at the rated load,
                                                then filled to the first failed
                                                insertion, with near misses, keys of
                                                other VRFs and an EM read-back sample
top_em_capacity_default                DEFAULT  As top_em_capacity_min                       7
top_em_capacity_max_rated              MAX      As top_em_capacity_min, stopped at the       7
                                                rated 16,384 entries
top_em_capacity_max                    MAX      As top_em_capacity_max_rated, continued
                                                to the first failed insertion
                                                (``make capacity``)
top_lpm_full_max                       MAX      The mixed prefix lengths of the LPM sizing
                                                table loaded through the command port,
                                                lookups against the linear search, and a
                                                second version committed under traffic
                                                (section 5, ``make capacity``)
top_em_capacity_min_clustered          MIN      As top_em_capacity_min with clustered keys   7
top_em_capacity_min_spread             MIN      As top_em_capacity_min with spread keys      7
top_em_capacity_min_host90             MIN      As top_em_capacity_min, 90 percent host      7
top_em_capacity_min_flow90             MIN      As top_em_capacity_min, 90 percent flow      7
top_em_capacity_min_clustered_host90   MIN      Clustered keys, 90 percent host              7
top_em_capacity_min_spread_flow90      MIN      Spread keys, 90 percent flow                 7
top_em_capacity_min_spread_host80      MIN      Spread keys, 80 percent host                 7
top_em_capacity_default_clustered      DEFAULT  As top_em_capacity_default with clustered    7
                                                keys
top_em_capacity_default_host90         DEFAULT  As top_em_capacity_default, 90 percent host  7
top_em_capacity_default_spread_host90  DEFAULT  Spread keys, 90 percent host, stopped at     7
                                                the rated load
top_em_capacity_max_clustered          MAX      As top_em_capacity_max with clustered keys   7
                                                (``make capacity``)
top_em_capacity_max_spread             MAX      As top_em_capacity_max with spread keys      7
                                                (``make capacity``)
top_em_capacity_max_host90             MAX      As top_em_capacity_max, 90 percent host      7
                                                (``make capacity``)
top_em_capacity_max_spread_host90      MAX      Spread keys, 90 percent host (``make         7
                                                capacity``)
top_vxlan_first_fragment_default       DEFAULT  As top_vxlan_first_fragment
top_fragment_flow_max                  MAX      As the MIN tests of the same names
top_vxlan_first_fragment_max
top_vxlan_v6_first_fragment_max
top_vxlan_fragment_inner_len_max
top_vxlan_fragment_cut_max
top_vxlan_later_fragment_max
top_ipv6_past_window_max
top_acl_commit_stall_max
top_em_move_max
top_ecc_trie_max
top_ecc_trie_walk_max
top_ecmp_remove_max
top_exc_profiles                       MIN      Every outer-header fault on outer-key and
                                                inner-key ports, every inner-walk fault
                                                behind VXLAN, inner headers cut off by
                                                the inner IPv4 or outer UDP length, and
                                                an uncorrectable profile word on a port
                                                of each kind
top_scrub_race                         MIN      The scrubber is placed on a word with a      1
                                                single-bit error through SCRUB_POS, and a
                                                move of an EM entry, a rewrite of it and a
                                                rewrite of a free trie node start at each
                                                cycle offset from 12 before to 24 after
                                                the scrub enable. The word read back, the
                                                lookups, the error counts and log,
                                                SCRUB_FIXED and the position show the new
                                                content kept and a cancelled repair
                                                retried
top_rule_snap                          MIN      Rule counter snapshots under headers         10
                                                admitted every cycle, each hitting an ACL
                                                rule, against the reference counts and
                                                the 80-cycle bound of the register map
top_toeplitz_key                       MIN      TOEPLITZ_KEY reset values, then two random
top_toeplitz_key_max                   MAX      keys (one register of the second written
                                                with partial strobes) and the reset key
                                                after a reset. Each key is read back and
                                                followed by random headers on full ECMP
                                                groups, checked against the model with
                                                that key. A new key must change hashes
                                                and member choices against the reset key
=====================================  =======  ===========================================  ========

The ten key registers are written one at a time, so a header admitted
while they are written can be hashed with a mix of both keys. The register
map therefore asks software to change the key only while no header is in
flight, and the key test does so.

4.2 Unit tests
--------------

The unit testbenches in ``dv/unit/`` drive one unit or RAM wrapper through
its ports and compare every output with a model of their own, and the
harnesses of the formal proofs are simulated with random stimulus. In the
Build column, own stands for a reduced configuration set in the testbench
and none for a testbench without a configuration. Where a unit document
describes the testbench, the row names its section.

The unit tests are listed below. The last column names the design-review
findings that each covers.

=========================  =======  ===========================================  ========
Test                       Build    Checks                                       Review
=========================  =======  ===========================================  ========
admit_unit_seed1           own      bw_admit at BW_CFG_MIN with 8 result
                                    credits against a cycle model of the
                                    admission rule. No transfer in reset or
                                    before init_done, a grant in every cycle of
                                    idle input, one grant per 16 busy cycles
                                    (50 grants and 750 headers in 800 cycles),
                                    no header without a credit, then 20,000
                                    cycles of random load, slot requests,
                                    credit returns and admit_en. Slot kind,
                                    version, mask, beat and epoch are compared
                                    in every cycle
admit_unit_seed2           own      As admit_unit_seed1 on seed 2
result_fifo_unit_seed1     DEFAULT  bw_result_fifo against a queue. A push into
                                    the empty queue leaves within two cycles, a
                                    queue filled with the sink stalled drains
                                    in its depth plus four cycles, 1,000
                                    results pass in 1,000 cycles at full rate,
                                    then 30,000 cycles of random push and ready
                                    rates. The output holds while stalled and
                                    pop_o equals the handshake
result_fifo_unit_seed2     DEFAULT  As result_fifo_unit_seed1 on seed 2
hdr_parse_corpus           none     Every field, valid bit, code and step count  4, 8,
                                    of the parser corpus, two passes (header     13, 14,
                                    parser, section 8)                           15
hdr_parse_corpus_seed2     none     The same, four passes in another order
hdr_parse_stress_bytes     none     20,000 pairs of random and mutated headers,
                                    each sent twice with different bytes
                                    outside the packet, against the invariants
                                    of the header parser, section 8
hdr_parse_stress_long      none     The same with 200,000 pairs
hdr_parse_vxlan_fragment   none     Every field, valid bit, code and step count
                                    of ``parse_first_fragment.txt``, four
                                    passes. VXLAN behind outer first fragments
                                    whose UDP and inner lengths are those of
                                    the whole datagram, their twins with M
                                    clear, inner IP lengths one past and short
                                    of the UDP payload end, trailing bytes,
                                    fragments ending in the inner L4 header,
                                    and windows of long first fragments
hdr_parse_fragment_random  none     Every field, valid bit, code and step count
                                    of ``parse_fragment_random.txt``, two
                                    passes. 800 random VXLAN tunnels in first,
                                    middle, last and whole outer datagrams,
                                    with random UDP and inner lengths, cut
                                    short and padded, or continued past the
                                    window
key_build_rss_vectors      MIN      The hash of the IPv4 and IPv6 vectors of
                                    the Microsoft RSS verification suite, with
                                    and without ports, against the published
                                    values, and the symmetric option in both
                                    directions (key build, section 9)
key_build_mix_vectors      MIN      The model's bucket mix of all four
                                    functions against known words, and the
                                    four bucket hashes of five host and flow
                                    keys against known values, both from an
                                    independent Python computation of the
                                    mixed CRC (key build, section 9)
key_build_ecc              MIN      Single-bit flips in a profile and a VRF
                                    word corrected and reported, an
                                    uncorrectable VRF word reported for every
                                    header, also with an applied exception or
                                    without an IP layer, an uncorrectable
                                    profile word reported as the lower bank,
                                    and both errors cleared by rewrites
key_build_random_seed1     MIN      20,000 random slots with headers of both     3, 4
                                    versions, profile and VRF writes, reads and
                                    scrub reads. Every key, bucket hash and
                                    metadata field against the model, across
                                    inner and outer key selection, exceptions,
                                    ICMP and equal addresses, with the read
                                    returns and done pulses
key_build_random_seed2     MIN      As key_build_random_seed1 on seed 2
key_build_random_key       MIN      As key_build_random_seed1 on seed 3, with a
                                    random Toeplitz key
key_build_random_stage     MIN      As key_build_random_seed1 on seed 4 with
                                    the stage test banks (BW_STAGE_TEST), so
                                    the profile read takes 2 cycles and the
                                    VRF read 3. The keys and the early route
                                    key leave at their fixed offsets from
                                    admission
key_build_ecc_stage        MIN      As key_build_ecc with the stage test banks
lpm_walk_min               MIN      Two versions, two VRFs and both families     4
                                    against a linear longest-prefix search,
                                    version 1 loaded under lookups of version
                                    0, read-back of both arrays of every
                                    level, single and double flips in walk,
                                    prefix and result words on lookup paths,
                                    and the error events of every read (LPM
                                    unit, section 10)
lpm_walk_min_b             MIN      As lpm_walk_min on seed 2
lpm_walk_default           DEFAULT  As lpm_walk_min at the default depths
lpm_decode_edges_min       MIN      Directed nodes for every stride value,
                                    child layout and block position of the
                                    stage decode
lpm_decode_edges_default   DEFAULT  As lpm_decode_edges_min at the default
                                    depths
lpm_decode_edges_max       MAX      As lpm_decode_edges_min at the largest
                                    depths
lpm_walk_max               MAX      As lpm_walk_min at the largest depths,
                                    where level 0 and node stages 1 to 3 have
                                    their access stages
lpm_walk_stage_min         MIN      As lpm_walk_min with the stage test banks    21
                                    (BW_STAGE_TEST), where the walk and prefix
                                    arrays of levels 2, 3 and 5 have different
                                    stages and the best match lags the walk by
                                    2 cycles, with a write between two lookups
                                    of the written word on every trie bank with
                                    stages (LPM unit, section 10)
lpm_walk_stage_long        MIN      As lpm_walk_stage_min on seed 19 with        21
                                    40,000 lookups
lpm_decode_edges_stage     MIN      As lpm_decode_edges_min with the stage
                                    test banks
lpm_flight_max             MAX      A double-bit flip on a lookup path, made
                                    and repaired 3 cycles apart while lookups
                                    of the key enter every cycle, on every
                                    walk and prefix array with a latency above
                                    1 and the result array. Exactly the 3
                                    lookups whose array access lies between
                                    the two flips report the bank and its
                                    events (LPM unit, section 10)
lpm_flight_stage           MIN      As lpm_flight_max with the stage test
                                    banks
lpm_prefix_dbe_min         MIN      A double-bit flip in the prefix word of a
                                    level above the longest match of a key.
                                    Its lookups report that prefix bank and
                                    no hit, the deepest walk word shows by its
                                    single-bit events that the walk went on,
                                    and a single-bit flip in the result word
                                    raises no event. Every fourth round a
                                    walk word at or below the match level is
                                    uncorrectable too and is named (LPM unit,
                                    section 10)
lpm_prefix_dbe_stage       MIN      As lpm_prefix_dbe_min with the stage test
                                    banks
lpm_split_write_min        MIN      Version 1 written under lookups of version   2
                                    0 with the walk word and the prefix word of
                                    every node and level-0 row in two
                                    maintenance slots of their own, in
                                    alternating order, the other array read
                                    between them, then both versions looked up
lpm_split_write_stage      MIN      As lpm_split_write_min with the stage test   2
                                    banks
lpm_readback_min           MIN      Every written word of the 37 banks read      20
                                    back under lookups, each return checked at
                                    the access cycle of its bank
lpm_readback_stage         MIN      As lpm_readback_min with the stage test      20
                                    banks
lpm_tile_edges_min         MIN      Child blocks that end on the last row and    28
                                    start on the first row of a walk tile in
                                    every node stage with more than one tile,
                                    with lookups of every child against the
                                    linear search (LPM unit, section 10)
lpm_tile_edges_max         MAX      As lpm_tile_edges_min at the largest         28
                                    depths
lpm_late_read_min          MIN      A walk word on the path of a key written     29
                                    uncorrectable with poison and chosen data
                                    bits, and the words of the next level at
                                    the row they decode to damaged with one or
                                    two bits. Every lookup of the key reports
                                    them, or nothing from that level when the
                                    bits end the walk (LPM unit, section 10)
lpm_late_read_stage        MIN      As lpm_late_read_min with the stage test     29
                                    banks
lpm_late_read_max          MAX      As lpm_late_read_min at the largest depths   29
lpm_mixed_min              MIN      IPv4 and IPv6 headers alternating in every   33
                                    slot without an operation, while
                                    maintenance slots write the stage 1 to 3
                                    arrays of both families
lpm_mixed_stage            MIN      As lpm_mixed_min with the stage test banks   33
lpm_mixed_max              MAX      As lpm_mixed_min at the largest depths       33
lpm_flight_min             MIN      As lpm_flight_max, then commits while both   33
                                    walks are in flight
lpm_sizing_max             none     The testbench trie builder alone, sizing
                                    the BW_CFG_MAX table of the LPM unit,
                                    section 9
em_min_seed1               MIN      The cases of the exact-match unit, section   4, 11
                                    6, against a linear search of every stored
                                    entry (fill, stash, family, moves, updates,
                                    invalid keys, ECC and named errors)
em_min_seed2               MIN      As em_min_seed1 on seed 2
em_default_seed3           DEFAULT  As em_min_seed1 at BW_CFG_DEFAULT            7
em_min_stages              MIN      As em_min_seed1 with the stage test build,
                                    one and two extra stages on the choice
                                    banks
acl_unit_rules512          DEFAULT  512 random rules against the linear
                                    first-priority search, with traffic aimed
                                    at rule boundaries, double and single flips
                                    on lookup paths, and a second version
                                    loaded under traffic (ACL unit, section
                                    7.1)
acl_unit_rules2048         DEFAULT  As acl_unit_rules512 with 2,048 rules
acl_unit_rules4096         MAX      As acl_unit_rules512 with 4,096 rules
acl_unit_rules4096_seed2   MAX      As acl_unit_rules4096 on seed 2
acl_unit_rules4096_seed3   MAX      As acl_unit_rules4096 on seed 3
acl_unit_rules4096_seed4   MAX      As acl_unit_rules4096 on seed 4
acl_unit_rules512_min      MIN      As acl_unit_rules512 at BW_CFG_MIN
acl_unit_stages_min        MIN      As acl_unit_rules512 on seed 5 with
                                    BW_STAGE_TEST, in which the root, the
                                    level-1 node, the level-2 hash and the leaf
                                    banks have address, read or correction
                                    stages (ACL unit, section 3.1)
acl_unit_directed_stages   MIN      As acl_unit_directed on seed 6 with
                                    BW_STAGE_TEST, so that every bank written
                                    between two lookups has stages
acl_unit_directed          DEFAULT  An eight-level graph, a double-bit error in
                                    each rule slot of a leaf and in two at
                                    once, a full leaf, tied rule numbers, a
                                    hash node with fragments, a hash node on
                                    each of levels 1 to 7, and writes of a
                                    leaf word, a hash entry, a node and the
                                    root between two lookups of one key in
                                    adjacent slots (ACL unit, section 7.1)
acl_unit_directed_seed3    DEFAULT  As acl_unit_directed on seed 3
acl_unit_directed_seed4    DEFAULT  As acl_unit_directed on seed 4
acl_unit_hash_sets         DEFAULT  Seed search of the ACL graph compiler on      30
                                    port blocks, subnet hosts and strided
                                    ports with the mixed row and the affine
                                    row of the earlier design, a strided port
                                    table as a hash node, and single and
                                    double flips in its descriptor under
                                    lookups (ACL unit, section 7.3)
ecmp_members4_seed1        MIN      The cases of ECMP member selection, section  17
                                    7, with 4 members (random groups, member
                                    limit, removal of a next hop, ties, shares
                                    under a chi-square test, ECC)
ecmp_members16_seed2       DEFAULT  As ecmp_members4_seed1 with 16 members       17
ecmp_members32_seed3       MAX      As ecmp_members4_seed1 with 32 members       17
ecmp_members32_seed14      MAX      As ecmp_members32_seed3 on seed 14, whose
                                    random groups include one with 31 valid
                                    members
ecmp_stages4_seed21        MIN      As ecmp_members4_seed1 on seed 21 in the
                                    stage test build (BW_STAGE_TEST), with one
                                    address stage in every member bank (ECMP
                                    Member Selection, section 5)
ecmp_stages32_seed22       MAX      As ecmp_stages4_seed21 with 32 members on
                                    seed 22
resolve_tables             DEFAULT  bw_route_sel and bw_resolve against models
                                    written from route selection and final
                                    resolution, sections 3 to 5. Every row of
                                    the route priority with each combination of
                                    LPM and EM errors, equal banks included,
                                    and every combination of the three error
                                    sources, exception, ACL hit, the eight
                                    action codes and next hop valid
resolve_random_seed1       DEFAULT  50,000 cycles of random inputs of every
                                    kind through both units, with bubbles,
                                    maintenance slots and uncorrectable errors
resolve_random_seed2       DEFAULT  As resolve_random_seed1 on seed 2
update_unit_seed1          MIN      Every scenario of table update, section 8,   1, 2, 5,
                                    against models of admission and of the       16
                                    banks (malformed commands, queue order
                                    behind a waiting command, SLVERR, commit
                                    and drain, scrub write-back and its cancel,
                                    moves, random commands, reset in mid-burst)
update_unit_seed2          MIN      As update_unit_seed1 on seed 2, with 30      6
                                    random rounds instead of 20
update_unit_seed3          MIN      As update_unit_seed1 on seed 3               12
update_unit_queue_order    MIN      Malformed commands behind a READ without
                                    read-back room, a COMMIT on a drain, a
                                    WRITE on a pending bank and a MARK (table
                                    update, section 8, test_queue_order alone).
                                    No drop, error event or code change before
                                    the command ahead has bound its operations
                                    or, for the COMMIT and the MARK, completed,
                                    and no more words taken than the queue and
                                    the two commands ahead of them hold
update_order_stress_ash    MIN      Random WRITE, READ, MOVE, COMMIT, MARK and
                                    every malformed kind, 40 batches, under
                                    low grant rates, held drains, a slow
                                    read-back reader and scrub reads and
                                    write-backs. Every operation, epoch,
                                    marker and error in queue order, and at
                                    most one word more taken than the queue
                                    and the two commands ahead hold
update_order_stress_birch  MIN      As update_order_stress_ash on seed 22
ecc_unit_init              own      bw_ecc on a reduced configuration of its     9
                                    own. The initialization sweep, one row per
                                    cycle for the deepest tile by the macro
                                    rule (ECC unit, section 3), and init_done
                                    held after it. The other ECC unit tests
                                    begin with this check
ecc_unit_scrub             own      The scrubber against banks that answer
                                    after random waits, with errors planted in
                                    60 random words, a quarter of them
                                    uncorrectable, and in the first and last
                                    word of a pass. Walk order, a write-back
                                    only after a correctable read and with its
                                    data, a cancelled write-back read again,
                                    the pass count, SCRUB_FIXED pulses, no read
                                    while disabled, eight passes
ecc_unit_log               own      Error log and counters against a reference
                                    log. Four directed order cases
                                    (uncorrectable source first, kind part of
                                    the remembered word, a descriptor bank and
                                    IPv6 trie arrays), the repeat filter,
                                    overflow and the pops that clear it, 20,000
                                    cycles of random events and 90,000 cycles
                                    of events on one bank. Log level and head
                                    (zero while the log is empty), overflow
                                    flag, bank counts and interrupt pulses are
                                    compared
ecc_unit_position          own      SCRUB_POS written at 40 words, the last of
                                    a pass among them, while the scrubber is
                                    stopped, and once while a read is
                                    outstanding, taken after that read. The
                                    next read and the position must name the
                                    written word. An address past the end of
                                    the last bank, every absent bank (the walk
                                    arrays 5 and 17 among them), bank number
                                    84 and BK_NONE restart the walk at the
                                    first word
ecc_unit_all_seed2         own      The initialization, scrubber, log and
                                    position checks in one run on seed 2
ecc_unit_log_empty         own      The log head reads zero in every cycle
                                    that the log is empty, over four rounds
                                    from the power-on state and then from
                                    resets taken with a full log. Each round
                                    fills the log past full and drains it,
                                    then runs 2,000 cycles of random events
                                    and pops. Level and head are compared
                                    with the reference log
csr_stats_unit             DEFAULT  bw_csr_stats through its AXI4-Lite port.     10
                                    Reset values, control and status registers,
                                    key bytes with partial strobes, read-only
                                    registers and SLVERR at every hole, the
                                    seven interrupt causes, the ECC log, count
                                    and SCRUB_POS registers, snapshot slot
                                    requests, carries into the high half of the
                                    traffic counters, rule counts and snapshots
                                    under hits in every cycle, and a second
                                    reset
csr_stats_unit_seed2       DEFAULT  As csr_stats_unit on seed 2                  10
secded_unit                none     Encoder and decoder at the word widths of
                                    twelve bank kinds, on all-zero, all-one and
                                    four random words each. A clean word
                                    decodes without a flag, every single-bit
                                    flip is corrected and flagged, a sample of
                                    1,500 double flips, adjacent pairs first,
                                    is flagged uncorrectable, and a poisoned
                                    word decodes as uncorrectable
tbl_bank_unit              none     bw_tbl_bank with one column of 600 words of  16
                                    40 bits against a reference array. Every
                                    row cleared by initialization, 30,000
                                    cycles of random lookups, queued reads,
                                    writes and poisoned writes and operations
                                    of other banks, and 80 single or double
                                    flips that last until a write. Read data,
                                    flags, read returns and error events are
                                    compared
tbl_bank_unit_cols4        none     As tbl_bank_unit with four columns of 64
                                    rows of 30 bits, and four directed lookups
                                    of rows with several damaged entries, whose
                                    error event must name the lowest
                                    uncorrectable entry, else the lowest
                                    correctable one
tbl_bank_stages_a1         none     As tbl_bank_unit on a bank with one address
                                    stage (BW_STAGE_TEST, bank 0), every output
                                    checked at the cycle given by tbl_lat. Also
                                    300 directed rounds of a write queued and
                                    executed between two accesses of its row
                                    in adjacent cycles, and 5,000 cycles on two
                                    hot rows. The stages must be those named
                                    by +stages
tbl_bank_stages_a2         none     As tbl_bank_stages_a1 with two address
                                    stages (bank 4)
tbl_bank_stages_r1_ecc     none     As tbl_bank_stages_a1 with one read stage
                                    and the correction stage (bank 1)
tbl_bank_stages_r2         none     As tbl_bank_stages_a1 with two read stages
                                    (bank 36)
tbl_bank_stages_a1_r1      none     As tbl_bank_stages_a1 with one address and
                                    one read stage (bank 2)
tbl_bank_stages_a1_ecc     none     As tbl_bank_stages_a1 with one address
                                    stage and the correction stage (bank 18)
tbl_bank_stages_all        none     As tbl_bank_stages_a1 with two address
                                    stages, two read stages and the correction
                                    stage (bank 126, latency 6)
tbl_bank_stages_all_cols4  none     As tbl_bank_stages_all with the four
                                    columns of tbl_bank_unit_cols4 and its
                                    directed lookups
tbl_bank_stages_a2_r2      none     As tbl_bank_stages_a1 with two address
                                    stages and two read stages (bank 74, the
                                    IPv6 prefix array of trie stage 2)
tbl_bank_stages_desc       none     As tbl_bank_stages_a1 on bank 77, the hash
                                    descriptor bank of ACL level 1
tbl_bank_rank              none     As tbl_bank_unit in the rank build
                                    (BW_RANK_TEST, 8-bit count and 32 rank
                                    bits) on 2,600 rows, two tiles of the
                                    2048 x 39 macro (ECC unit, section 6.4).
                                    Every lookup carries a random count and
                                    random rank bits, with a base chosen so
                                    that the add of the testbench lands on the
                                    wanted row, and the idle lookup port
                                    carries random addresses while maintenance
                                    operations execute. Then 60 rounds of a
                                    flipped word looked up through a rank
                                    address, every other one at a row that a
                                    wrap can reach, followed by a maintenance
                                    read and a write of that word. Error events
                                    must name the row after the add, and at
                                    least one add must wrap inside its tile
tbl_bank_rank_cols4        none     As tbl_bank_rank with the four columns of
                                    tbl_bank_unit_cols4 and its directed
                                    lookups. The add wraps inside the 64-row
                                    array
tbl_bank_rank_macros       none     As tbl_bank_rank in the macro build
                                    (BW_MACROS)
tbl_bank_rank_macros_c4    none     As tbl_bank_rank_cols4 in the macro build
tbl_bank_rank_stages_a1    none     As tbl_bank_rank with one address stage
                                    (BW_STAGE_TEST, bank 0)
tbl_bank_rank_stages_r2    none     As tbl_bank_rank with two read stages
                                    (bank 36)
tbl_bank_rank_stages       none     As tbl_bank_rank with two address stages,
                                    two read stages and the correction stage
                                    (bank 126)
tbl_bank_rank_stages_c4    none     As tbl_bank_rank_stages with the four
                                    columns of tbl_bank_rank_cols4
tbl_bank_rank_stages_v6    none     As tbl_bank_rank with two address stages
                                    and two read stages (bank 74)
tbl_bank_rank_macros_st    none     As tbl_bank_rank_stages in the macro build
fifo_unit_flops            none     bw_fifo of 8 words of 32 bits, held in
                                    flops, against a queue. 200,000 cycles with
                                    push and pop rates drawn every 4,000
                                    cycles, count, full and head compared in
                                    every cycle, then a drain. The queue must
                                    have been full at least once
fifo_unit_ram              none     As fifo_unit_flops with 64 words of 128
                                    bits, which bw_fifo keeps in a two-port RAM
sram_unit_2048x39          none     bw_sram_1rw tiled in the 2048 x 39 macro
                                    model (BW_MACROS) against a reference
                                    array. A full clear, every row written and
                                    read back, 40,000 random operations (reads,
                                    column writes, backdoor flips and clear
                                    sweeps), then a clear that starts in
                                    mid-tile (implementation, section 3.1)
sram_unit_256x256          none     As sram_unit_2048x39 on the 256 x 256 macro
sram_unit_256x128          none     As sram_unit_2048x39 on the 256 x 128 macro
sram_unit_256x64           none     As sram_unit_2048x39 on the 256 x 64 macro
sram_unit_256x32           none     As sram_unit_2048x39 on the 256 x 32 macro
sram_unit_flops_2048x39    none     As sram_unit_2048x39 on the flop build of
                                    the wrapper
sram_unit_flops_256x64     none     As sram_unit_256x64 on the flop build of
                                    the wrapper
sram_unit_2048x39_a1       none     As sram_unit_2048x39 with one address
                                    stage. Read data is checked one cycle after
                                    the access plus one for each stage, flips
                                    wait for the accesses in flight, 1 in 11
                                    operations is a read, a column write and a
                                    read of one row in adjacent cycles, and
                                    some clear sweeps start on a row whose
                                    write and read are still in the stages
sram_unit_2048x39_a1_r1    none     As sram_unit_2048x39_a1 with one address
                                    and one read stage
sram_unit_2048x39_a2_r2    none     As sram_unit_2048x39_a1 with two address
                                    and two read stages
sram_unit_256x256_r2       none     As sram_unit_2048x39_a1 on the 256 x 256
                                    macro with two read stages
sram_unit_256x256_a2_r1    none     As sram_unit_2048x39_a1 on the 256 x 256
                                    macro with two address and one read stage
sram_unit_256x128_a1_r2    none     As sram_unit_2048x39_a1 on the 256 x 128
                                    macro with one address and two read stages
sram_unit_256x128_a2       none     As sram_unit_2048x39_a1 on the 256 x 128
                                    macro with two address stages
sram_unit_256x64_r1        none     As sram_unit_2048x39_a1 on the 256 x 64
                                    macro with one read stage
sram_unit_256x64_a2_r2     none     As sram_unit_2048x39_a1 on the 256 x 64
                                    macro with two address and two read stages
sram_unit_256x32_a1_r1     none     As sram_unit_2048x39_a1 on the 256 x 32
                                    macro with one address and one read stage
sram_unit_deep_r1          none     As sram_unit_2048x39_a1 on 40,000 rows of
                                    the 2048 x 39 macro (20 tiles in three tile
                                    groups) with one read stage
sram_unit_deep_a1_r2       none     As sram_unit_deep_r1 with one address and
                                    two read stages
sram_unit_deep_a2_r2       none     As sram_unit_deep_r1 with two address and
                                    two read stages
sram_flops_2048x39_a2_r2   none     As sram_unit_2048x39_a2_r2 on the flop
                                    build of the wrapper
sram_flops_256x256_a2_r1   none     As sram_unit_256x256_a2_r1 on the flop
                                    build of the wrapper
sram_flops_256x64_r1       none     As sram_unit_256x64_r1 on the flop build of
                                    the wrapper
sram_flops_deep_a1_r2      none     As sram_unit_deep_a1_r2 on the flop build
                                    of the wrapper
sram_rank_2048x39          none     As sram_unit_2048x39 in the rank build
                                    (BW_RANK_TEST, 8-bit count and 32 rank
                                    bits). Every read and write carries a
                                    random count and random rank bits, with a
                                    base chosen so that the add of the
                                    testbench lands on the wanted row, and at
                                    least one add must wrap inside its tile
                                    (ECC unit, section 6.4)
sram_rank_2048x39_a1       none     As sram_rank_2048x39 with one address stage
sram_rank_2048x39_a1_r1    none     As sram_rank_2048x39 with one address and
                                    one read stage
sram_rank_2048x39_a2_r2    none     As sram_rank_2048x39 with two address and
                                    two read stages
sram_rank_256x64           none     As sram_rank_2048x39 on the 256 x 64 macro
sram_rank_256x32_a1_r1     none     As sram_rank_2048x39 on the 256 x 32 macro
                                    with one address and one read stage
sram_rank_deep_a2_r2       none     As sram_rank_2048x39 on the 20 tiles of
                                    sram_unit_deep_r1 with two address and two
                                    read stages
sram_rank_flops_2048x39    none     As sram_rank_2048x39 on the flop build of
                                    the wrapper
sram_rank_flops_a2_r2      none     As sram_rank_2048x39_a2_r2 on the flop
                                    build of the wrapper
sram_rank_flops_256x64_r1  none     As sram_rank_256x64 on the flop build of
                                    the wrapper with one read stage
formal_order_sim_seed1     own      The result-order harness simulated with
                                    random stimulus and its properties in
                                    concurrent form (formal proofs, section 7)
formal_order_sim_seed2     own      As formal_order_sim_seed1 on seed 2
formal_version_sim_seed1   own      The version harness simulated the same way
formal_version_sim_seed2   own      As formal_version_sim_seed1 on seed 2
formal_bank_sim_seed1      own      The bank harness simulated the same way in
                                    the stage test build, with a reset in
                                    mid-traffic and a check that every
                                    maintenance read returned
formal_bank_sim_seed2      own      As formal_bank_sim_seed1 on seed 2
=========================  =======  ===========================================  ========

5. Measured figures
===================

The figures below were measured with the MIN build and the seeds of
``dv/tests.list``, except where a test of another build is named. Latency is counted from the accepting clock edge of a
header to the first cycle in which its result is valid. The reset figure
counts the rising clock edges from the release of ``rst_n`` to the first
edge after which ``s_hdr_tready`` is high.

The measured figures are listed in the following table.

=======================================  ==========  ===============  =====================
Figure                                   Target      Measured         Test
=======================================  ==========  ===============  =====================
Latency, isolated headers                <= 64       55               top_latency
Latency, back to back, no backpressure   <= 64       55               top_latency
Latency at DEFAULT, both kinds           <= 64       56               top_latency_default
Latency at MAX, both kinds               <= 64       59               top_latency_max
Reset release to ``s_hdr_tready``        <= 2,050    2,050            top_reset
Admission ratio at full offered load     >= 15/16    0.9375           top_throughput
Headers admitted / cycles                none        20,000 / 21,333  top_throughput
Table writes executed in the window      >= 1,332    1,333 / 21,336   top_throughput
Commits executed in the window           none        8                top_throughput
Admission ratio, commit every 15 writes  >= 15/16    0.9375           top_throughput_commits
Table writes executed, same run          >= 1,332    1,333 / 21,336   top_throughput_commits
Commits executed, same run               none        138              top_throughput_commits
Scrub words walked, same run             >= 553      665              top_throughput_commits
Longest scrub stay, same run (cycles)    <= 46       23               top_throughput_commits
Scrub words walked                       >= 88       150              top_throughput
Longest scrub stay (cycles)              <= 2,745    2,534            top_throughput
Writes executed, versioned words first   >= 1,332    1,333 / 21,336   top_throughput_commit_writes
Scrub words walked, no commands          >= 1,150    1,151 / 20,996   top_scrub_full_load
=======================================  ==========  ===============  =====================

In ``top_throughput`` the cycles are counted from the first admission to the
last, both included. A table write is offered on the command port every 16
cycles for the whole span, and a commit follows the last write of each
version in the same burst. The executed writes are the difference of the
WRITES register read at the first and at the last admission, less the scrub
write-backs, and the window is taken from the issue of the first read to the
answer of the last. The scrub write-backs are counted on single-bit errors
planted in VRF and level-0 words that no lookup reads (the marker words).
Every other version changes one route and rebuilds a trie in
``top_throughput``, and no version does in ``top_throughput_commits``.

The scrubber's walk is read from SCRUB_POS and SCRUB_PASSES at both ends of
the window, and from SCRUB_POS about every 30 cycles in between, each read
preceded by a read of the command queue level in STATUS. The bound is that
of the ECC unit section, section 4.3. The testbench computes R(b) for every
bank from the pipeline points and bank latencies of ``bw_pkg``
(``scrub_return`` in ``bw_top_tests_pkg``), and with commands a clean word
of bank b may take R(b) + 18 cycles and a marker word, which is repaired,
R(b) + 34.

Each command taken on the command port adds its delay from the table of
that section. A write counts as a write to the bank of the word when its
bank lies between the banks of the first and the last position of the
interval, and as one that cancels a repair when it names a marker word
inside the interval. The commands counted for an interval are those taken
during it and the last ones taken before it, as many as the queue level
plus two. Starting at the first position, the walk must pass every word
whose summed bounds fit in the window less this allowance, less one word
for the word under way at the start. No position may be held longer than
its stay bound plus the allowance of the commands taken between the samples
on either side of the stay. A test fails when either bound is missed, or
when the allowance leaves no word to require. ``top_scrub_full_load`` has
no commands and checks the walk against the intervals without commands,
max(16, R(b) + 3) per clean word, and each stay against its exact figure.
Its stays are shorter than the sampling interval, so that check only
catches a word held for more than about one sample period.

In ``top_throughput_commits`` every slot carries a write, so a clean
level-0 word takes two slots (32 cycles) against the bound of 36, and the
walk passed 665 words where 553 were required. ``top_scrub_full_load``
walked 1,151 words where 1,150 were required, because without commands the
intervals are exact. In ``top_throughput`` and ``top_throughput_max`` a
rebuilt trie rewrites the level-0 words of its VRF and family, one per
slot, while the walk is in LPM_L0, and the scrubber then waits for up to
4,100 cycles. Each of those writes is allowed 17 cycles, which lowers the
required walk to 88 words at MIN and 193 at MAX, against 150 and 272
measured. Only ``top_throughput_commits`` repairs words in its window, and
the other two tests walk clean level-0 words.

A copy of the design whose scrubber discards every second read it is given
(rows C05 and C06 of ``dv/mutants/check_bugs.tsv``, run by ``make
check-bugs``)
fails both tests: ``top_throughput_commits`` walked 371 words where 537
were required, and ``top_scrub_full_load`` 656 where 1,159 were required,
and both held words beyond their stay bounds. The same copy passed both
tests with the earlier bound of seven slot intervals per word (168 and 219
words required).

The capacity runs of ``dv/capacity.list`` take too long for ``make test``
and are started with ``make capacity``. ``top_em_capacity_max`` is
``top_em_capacity_max_rated`` continued to the first failed insertion.
``top_lpm_full_max`` loads 32,768 IPv4 and 8,192 IPv6 prefixes with the
mixed lengths of the LPM sizing table, spread over 16 VRFs, checks 2,000
random lookups against the linear longest-prefix search, and then loads and
commits a second version under traffic in which about 4 percent of the
prefixes change. The changes are kept to two VRFs, because the builder
rebuilds the whole trie of a changed VRF and family, and two full copies of
the table would not fit LPM_N2. With both versions stored, the fullest node
bank is LPM_N2 at 38,792 of 65,536 rows.

The EM loads at the first failed insertion are listed below. Host and flow
keys are inserted alternately, and the slots include both stashes.

==============  =============  ======================  =====================
Build           Rated entries  First failure at        Test
==============  =============  ======================  =====================
BW_CFG_MIN      1,024          2,008 of 2,056 slots    top_em_capacity_min
                               (97.7 percent)
BW_CFG_DEFAULT  8,192          16,015 of 16,392 slots  top_em_capacity_default
                               (97.7 percent)
BW_CFG_MAX      16,384         32,012 of 32,776 slots  top_em_capacity_max
                               (97.7 percent)
==============  =============  ======================  =====================

The interface specification rates the EM entries of a build as one figure
for host and flow together (section 2), and each table holds exactly that
many entries in its two choice banks, plus four in its stash. A rated load
that is all host or all flow would fill 99.6 percent of one table, above
the 96.7 to 98.1 percent at which the tables of the random-key tests below
first fail, so those splits are out of scope. One run of the test at
BW_CFG_MIN with ``+host_pct=100 +seed=101``, which is in no test list,
stopped at 1,007 host keys (98.0 percent). The tests vary the host share
from 10 to 90 percent instead.

The EM tests with clustered or spread keys (section 3) or an uneven host
share are listed below. Every key is looked up at the rated load and
checked against the reference model, and none of these lookups failed. The
tests then fill the tables to the first failed insertion. The load is given
for the table with the larger share, or for the host table at equal shares,
and the MAX tests run in ``make capacity``. At BW_CFG_DEFAULT and
BW_CFG_MAX every first failure came when the displacement search reached
its limit of 2,048 slots, so those loads are limits of the testbench placer.

=====================================  =========  =====  ==============  =======================
Test                                   Keys       Host   At the rated    At the first failure
                                                  share  load
=====================================  =========  =====  ==============  =======================
top_em_capacity_min_clustered          clustered  50     512 of 1,028    1,012 of 1,028 (98.4)
top_em_capacity_min_spread             spread     50     512 of 1,028    1,007 of 1,028 (98.0)
top_em_capacity_min_host90             random     90     921 of 1,028    1,003 of 1,028 (97.6)
top_em_capacity_min_flow90             random     10     921 of 1,028    994 of 1,028 (96.7)
top_em_capacity_min_clustered_host90   clustered  90     921 of 1,028    1,007 of 1,028 (98.0)
top_em_capacity_min_spread_flow90      spread     10     921 of 1,028    1,009 of 1,028 (98.2)
top_em_capacity_min_spread_host80      spread     80     819 of 1,028    1,009 of 1,028 (98.2)
top_em_capacity_default_clustered      clustered  50     4,096 of 8,196  8,044 of 8,196 (98.1)
top_em_capacity_default_host90         random     90     7,372 of 8,196  8,042 of 8,196 (98.1)
top_em_capacity_default_spread_host90  spread     90     7,372 of 8,196  stopped at the rated
                                                                         load
top_em_capacity_max_clustered          clustered  50     8,192 of        16,036 of 16,388 (97.9)
                                                         16,388
top_em_capacity_max_spread             spread     50     8,192 of        16,034 of 16,388 (97.8)
                                                         16,388
top_em_capacity_max_host90             random     90     14,745 of       15,984 of 16,388 (97.5)
                                                         16,388
top_em_capacity_max_spread_host90      spread     90     14,745 of       16,083 of 16,388 (98.1)
                                                         16,388
=====================================  =========  =====  ==============  =======================

A bucket index is a CRC-32 of the key followed by the non-linear mix of
the key build specification (section 7.2). A CRC alone is linear in the key
bits apart from its preset, so the 256 keys of a group would fall on a coset
of a subspace of bucket indices in each choice and could reach only part of
the buckets. With that index top_em_capacity_min_spread_host80 filled its
host table at 628 of 1,028 slots, below the 819 host keys of the rated load.
With the mix its host keys reach all 128 buckets of both choices, and the
host table first fails at 1,009 of 1,028 slots (98.2 percent). The
testbench computes the index with its own copy of the mix. The top-level EM
tests and model_check_corpus_rss first compare it with
``dv/tests/cases/em_hash_vectors.txt`` and stop on a difference. Those
values were computed once by ``gen_em_hash_vectors.py`` in the same folder,
a separate bit-serial implementation of that section.

``make em-seeds`` runs the BW_CFG_MIN test over 20 seeds (1000 to 1019) of
each key pattern and host share. Its results are listed below, with the
lowest load of the fuller table at the first failure. In each of its 160
runs the search for the failed key closed below its limit, so no run could
have placed more keys.

=========  =====  ==============================  ========================
Keys       Host   Seeds short of the rated load   Lowest load at the first
           share                                  failure
=========  =====  ==============================  ========================
clustered  50     none                            998 of 1,028 (97.1)
spread     50     none                            1,000 of 1,028 (97.3)
clustered  80     none                            996 of 1,028 (96.9)
spread     80     none                            997 of 1,028 (97.0)
clustered  90     none                            998 of 1,028 (97.1)
spread     90     none                            999 of 1,028 (97.2)
clustered  10     none                            996 of 1,028 (96.9)
spread     10     none                            1,000 of 1,028 (97.3)
=========  =====  ==============================  ========================

6. Status
=========

Every top-level test and ``model_check_corpus_rss`` passes with the seeds
of ``dv/tests.list``, except the tests of ``dv/known_failures.list``, which
are explained in the README known issues. In the instrumented builds of
``make test``, timed on a loaded machine, each top-level run took at most
28 s of wall time (top_ecc_all_banks_max), except the EM capacity tests.
top_em_capacity_min, top_em_capacity_default and top_em_capacity_max_rated
took 9, 60 and 70 s. The ten EM tests of other key patterns and host shares
took 3 to 6 s each at MIN and 22 to 54 s at DEFAULT, 132 s in all (131 s
of CPU time). On the uninstrumented builds every run stayed below 70 MB of
resident memory and the EM capacity tests below 100 MB, a figure taken
before the tests of other key patterns were added, whose memory was not
measured. In ``make capacity``, top_em_capacity_max and
top_lpm_full_max take about 3 minutes of CPU time each, and the four other
EM tests 49 to 127 s.

7. Coverage
===========

7.1 Build and runs
------------------

``make test`` compiles each testbench configuration of ``dv/tests.list``
once with Verilator ``--assert``, ``--coverage-line`` and ``--coverage-user``
and runs every test on it, so the verdicts and the coverage data come from
one run. Each test writes its data file (``build/coverage/dat/<test>.dat``),
and ``dv/run_tests.py`` records the verdicts with a digest of ``rtl/`` and
``dv/`` (less ``dv/run_times.json``) in ``build/coverage/run.json``. ``make coverage`` takes the data of
every test of ``dv/tests.list`` except those named in
``dv/coverage/left_out.list`` (none at present, each would carry its reason)
and those of ``dv/known_failures.list``. A test whose verdict does not come
from the current tree is built and run by ``make coverage`` itself, so a
check that could not run fails. Each run must have passed and written its
data file. The data files are merged by ``dv/coverage/run_coverage.py``,
which also writes annotated sources (``build/coverage/annotated``) and an
lcov file for browsing.

The instrumented models compile the code of each cycle with ``-Og`` and
their constructors without optimization, the uninstrumented ones everything
with ``-O1``, and no test is run uninstrumented in CI. The
BW_CFG_DEFAULT, BW_CFG_MAX and BW_MACROS builds of the whole testbench are
measured with the others.

7.2 Figures
-----------

The figures cover the files under ``rtl/`` only. Testbench, models and the
bound covergroups are not counted. Verilator places two kinds of point in
the RTL, and every point carries the source lines it stands for.

=========  =================================================================
Point      Placed on
=========  =================================================================
line       Each straight-line block of statements, one counter per block
branch     Each arm of an ``if`` (``if`` and ``else``, including an ``else``
           that is not written) and each arm of a ``?:`` operator
=========  =================================================================

The line figure is the number of source lines named by a line or branch
point whose counter is nonzero in at least one instance, build and test,
divided by the number of source lines named by any point. The branch
figure is the number of branch arms, identified by file, line, column and
arm, whose counter is nonzero in at least one instance, build and test,
divided by the number of arms. Instances of one module with different
parameters are merged by source line. Note that the ``BRDA`` records of
``verilator_coverage --write-info`` are not a branch figure. They list every
point that shares a source line with another, including the instances of
one line and covergroup bins, so the script does not use them.

The target for both figures is 90 percent. ``make coverage`` fails on a
figure below the target, a test that fails or does not run, a missing data
file, a line of a data file that it cannot parse, an exclusion that names
no point, and a covergroup bin that is never hit and not excluded. It
prints both figures, the ten files with the most missed lines and arms,
and every missed bin.

7.3 Exclusions
--------------

``dv/coverage/exclusions.list`` names each point left out of the figures
and gives its reason. The kinds of entry are listed below.

=====================  ======================================================
Entry                  Removes
=====================  ======================================================
``line``, ``branch``   The points of one source line, named by its text
``function``           Every point in the body of one named function
``construct``          Every ``property`` declaration, every case item
                       that is a bare ``return``, or the if arm of every
                       one-line ``if`` whose arm is a ``return``
``bin``                One covergroup bin
=====================  ======================================================

The current list removes four groups of points, none of them logic that
runs in simulation. Property declarations carry line points that
Verilator 5.052 never increments. Functions called only in ``localparam``
initializers are evaluated at elaboration, so their points
never count. Case items and one-line if arms that are a bare ``return`` are never
counted by Verilator 5.052, although the function that holds them counts
every call. Two generate loops that hold only assertions carry a point
that is never counted, like the properties inside them.
A ``function`` or ``construct`` entry whose points count in any run fails
``make coverage``, because the reason would then be wrong. One bin is
excluded, a fifth inner IPv6 extension header, which the 128-byte window
cannot hold.

A line or branch exclusion names a file and the text
of one source line, so it follows the line when the file is edited and
fails when the line is gone. A bin exclusion names the covergroup, the
coverpoint or cross, and the bin. Holes are closed with tests, and an
exclusion is kept only for a point that no legal stimulus reaches.

7.4 Covergroups
---------------

Two sets of covergroups are sampled. The top-level set
(``dv/tb/bw_tb_cover.svh``) is sampled by the scoreboard after a result has
matched the model and by the command master. The unit set
(``dv/coverage/bw_cov_bind.sv``) is bound into the units in the coverage
build only, so unit and top-level tests both count, and it reads unit
signals that the top-level testbench does not see.

The covergroups are listed below.

====================  ==============================  ============================================
Covergroup            Sampled in                      Bins
====================  ==============================  ============================================
``cg_exception``      Scoreboard, checked result      Every exception code on outer-key and
                                                      inner-key profiles, and every code that the
                                                      inner walk can raise
``cg_decision``       Scoreboard, checked result      Route source on IPv4 and IPv6, action with
                                                      and without an ACL rule
``cg_commit``         Command master, commit word     Result port idle, flowing and backpressured
``cg_response``       Command master                  OKAY and SLVERR on writes and reads
``cg_acl_node``       ``bw_acl_level``                Binary, quaternary and hash node on each of
                                                      the eight levels
``cg_em_hit``         ``bw_em_table``                 Hit from choice 0, choice 1 and the stash,
                                                      host and flow table
``cg_ecmp_members``   ``bw_ecmp``                     Valid member count of a lookup, 0 to 32
``cg_cmd_opcode``     ``bw_update_cmd``               Every opcode taken for execution
``cg_cmd_error``      ``bw_update_cmd``               Every error code of a dropped command
====================  ==============================  ============================================

7.5 Results
-----------

The figures below come from ``make coverage`` over the data of the 109 tests
of ``dv/tests.list``, all configurations of the whole testbench included.
They are listed in the following table.

======================================  ========  =====================  ==============
Figure                                  Target    Measured               Test
======================================  ========  =====================  ==============
Line coverage, ``rtl/``                 >= 90 %   98.84 % (2295/2322)    make coverage
Branch coverage, ``rtl/``               >= 90 %   98.57 % (688/698)      make coverage
Covergroup bins hit                     all       185 of 186, 1 excl.    make coverage
======================================  ========  =====================  ==============

The hash nodes on every level come from ``acl_unit_directed`` and its seeds,
which place one hash node on each of levels 1 to 7 under a chain of peeled
destination prefixes. The inner-walk truncation comes from
``top_exc_profiles``, which ends the inner datagram at or inside the TCP
header, or the outer UDP datagram inside the inner Ethernet or IPv4 header.

``rtl/top/bw_top.sv`` holds only instances and assignments and has no
point.

8. Mutants
==========

8.1 Method
----------

``dv/mutants/mutants.tsv`` lists one-line faults drawn at random from the
RTL, each with the test that must catch it. ``make mutants`` applies each
row to a copy of the repository under ``build/mutants/`` and runs the row's
test there. A row is killed when its test fails. A copy that slang or the
test's build refuses fails the run, and such a row leaves the table.

A surviving row is closed in ``dv/mutants/waivers.tsv`` in one of two ways.
A proved row names the ``dv/mutants/equiv.py`` command that proves the
mutant equivalent to the RTL, and ``make mutants`` runs that command in
place of the row's test. A waived row gives the reason why the fault cannot
be observed, and at most two rows are waived. ``make mutants`` fails on a
surviving row that is not waived, on a proof that fails and on a third
waived row.

``dv/mutants/equiv.py`` reads the RTL and the mutated copy with
``read_slang`` at one top and parameter set, once for every build named by
``--config``. The top's CFG parameter is set to that build, because the
units default to BW_CFG_DEFAULT. Yosys must then prove every signal that
the two designs share by name (``equiv_make``, ``equiv_simple -seq 2``,
``equiv_induct`` and ``equiv_status -assert``). The induction of
``equiv_induct`` shows that the designs never part once they agree, so a
proof also rests on their agreeing when they leave reset. This holds for
the proved rows, because none of them changes a reset value.

A proof can also name a file of assertions with ``--invariant``. The file
binds immediate assertions into the design, and ``equiv.py`` first proves
them on the RTL alone by temporal induction from reset (``sat -tempinduct``
with rst_n low in the first step). Only then are they made assumptions in
both designs for ``equiv_simple`` and ``equiv_induct``, which keeps the
proof to states that the RTL reaches.

8.2 Results
-----------

The table holds 30 rows. 27 are killed by their tests, and the other three
are listed below.

=====  =================  ==========================================================
Row    Closure            Proof command or reason
=====  =================  ==========================================================
M32    Proved equivalent  ``python3 dv/mutants/equiv.py M32 --top bw_hdr_step
                          --param STEP=8``. The mutant pads ``win_i`` with more
                          zeros than ``head`` holds, and the assignment keeps the
                          low HEAD_W bits, which are the same zeros and
                          ``win_i``. Only STEP 8 has a window narrower than the
                          header view.
M18    Proved equivalent  ``python3 dv/mutants/equiv.py M18 --top bw_ecc_scrub
                          --config BW_CFG_MIN --config BW_CFG_DEFAULT --config
                          BW_CFG_MAX --invariant
                          dv/mutants/bw_fv_scrub_walk.sv``. The mutant changes
                          the last address of absent banks only (the ECMP banks
                          past the built stages, the banks reserved for the trie
                          prefix arrays and the numbers past the last bank),
                          which the position check reads only together with
                          presence. The invariant states that the walk stands
                          on a bank that the build holds, with presence taken
                          from the RAM geometry of the package.
M27    Waived             The extra slot only writes member data of a leaf whose
                          valid bit stays 0, or of a leaf overwritten by the next
                          stage or past the array, and the maximum tree and the
                          output use member data only with valid set.
=====  =================  ==========================================================

The runs of ``dv/mutants/equiv.py`` on these rows are listed below. The M32
and M27 runs were made under a 4 GB limit of virtual memory while a layout
ran on the machine. The M18 runs were made again without that limit once
bank numbers had seven bits, and once more, with the same result, after the
scrubber took its bank depths from ``bank_op_depth`` of the package.

=====  ===============================================  ==============================
Row    Command                                          Result
=====  ===============================================  ==============================
M32    ``python3 dv/mutants/equiv.py M32                Proved, 3,704 signals, 107 s
       --top bw_hdr_step --param STEP=8``
M18    The command of the table above                   Invariant proved and 1,728
                                                        signals proved at each build,
                                                        19 s in all, peak 0.1 GB
M18    ``python3 dv/mutants/equiv.py M18                Not proved, bank_end unproven,
       --top bw_ecc_scrub --config BW_CFG_MIN``,        7 s
       without the invariant
M18    The same at BW_CFG_MAX, without the invariant    Not proved, bank_end unproven,
                                                        8 s
M27    ``python3 dv/mutants/equiv.py M27                Not proved, Yosys ran out of
       --top bw_ecmp --config BW_CFG_MIN``              the limit after 195 s while it
                                                        mapped the memories of the
                                                        second design to flops
=====  ===============================================  ==============================

Without the invariant, the M18 proof leaves ``bank_end`` unproven in every
build, because induction also starts from states that reset never reaches,
such as the walk standing on an absent bank. Every build has absent bank
numbers, at least the banks reserved for the trie prefix arrays.
A copy of the proof with a fault that does change a present bank (``> 4``
in place of ``> 0``, which sets the last address of the four-word stashes
to 0) fails at BW_CFG_MIN with the invariant proved, so the assumption does
not hide a real difference.

M27 remains waived. The proof matches internal signals by name, and the
member data of the unused leaf does differ between the designs while its
valid bit is 0, so only a proof of the outputs can close the row. Trials at
BW_CFG_MIN with the member bank as a black box shared by both designs
proved every matched signal but that member data. With the score path left
unmatched, 21 bits of the result were left to ``equiv_induct``, which ran
out of 4 GB at its first step (5.3 million clauses). Merging the logic that
both designs share made the problem small only by treating flops without
reset as equal and x bits as free, so it was not used, and the run that
keeps them was stopped after 15 minutes in ``equiv_induct``.

8.3 Check bugs
--------------

A check of a test is shown to fail with a bug planted in a copy of the
repository. ``dv/mutants/check_bugs.tsv`` holds one row per bug, with the
file, the old and new text of the line, the test that must fail and what its
failure shows. The line replaced is the one line of the file that equals the
old text. ``make check-bugs``, which CI does not run, applies each row to a
copy under ``build/check_bugs/`` with ``dv/mutants/run.py --table`` and runs
the row's test there. A row passes when its test fails, and the run closes
with "N passed, N failed". Its last run on the current tree, with rows C01 to
C04, closed with "4 passed, 0 failed". Rows C05 and C06 (section 5) were
run with the same change and tests from a table of their own, by line
number, before they joined this table, and have not yet been run by ``make
check-bugs``.

The throughput tests read their registers at the first admission in a
process forked with ``join_none`` while the test body goes on building
versions. Verilator 5.052 gives such a process its own copy of an automatic
local that the process reads only in the condition of a ``while`` or ``for``
loop, so a later change by the parent is not seen there. This holds for
``join_any`` as well. A local that the process writes, or reads anywhere
else, is shared with the parent, and the branches of a ``fork ... join``
share their locals. These cases were run in small standalone models on
Verilator 5.052. The stream watcher flag of top_stage_write_between_lookups
and the traffic flag of top_readback_mixed_max, which are class members, were
such loop conditions.

Every ``fork`` of the testbenches was searched. Only the top-level tests, the
environment and the csr_stats unit testbench fork, and no forked process now
reads a local of its parent in a loop condition. The throughput tests kept
their first register samples and their count of cycles without a queued
command in locals that the forked process wrote. These are now members of
the test (``bw_span_end``), so that a loop condition added later cannot lose
them. They were shared correctly before the move as well, and the four
throughput tests print the same figures on both trees.

Rows C01 and C02 and their results are listed below, on a clone of the tree
before the move (9ee8b5f) with the table and runner of the current tree, and
on the current tree.

=====  ==========================  ======================  ======================  ======  ======
Row    Planted bug                 Test                    Failure                 Before  After
=====  ==========================  ======================  ======================  ======  ======
C01    Table writes offered every  top_throughput_commits  885 writes executed in  killed  killed
       24 cycles instead of 16                             the window, 1,328
                                                           needed
C02    EPOCH register reads 1      top_throughput_commits  No commit executed in   killed  killed
                                                           the span
=====  ==========================  ======================  ======================  ======  ======

Both checks take the difference of a register read at the two ends of the
span, the first read in the forked process. Neither row tells the two trees
apart, because that read reached the checks before the move too. A lost first
read would count from zero and let both checks pass, but no copy with such a
loss was run.

Rows C03 and C04 plant bugs for the two checks whose flags became class
members (``watching`` and ``reading``). Each row was run on the current tree
and on a copy of it in which the flag is again a local of the task, read by
the forked process only in its loop condition, as before the move
(489df90). In the copy of the stream watcher, the lists of admissions and
refused cycles are locals of the task again as well. The results are listed
below, with the check of the current tree as the member flag and that of the
copy as the local flag.

=====  =========================  ===============================  ===========================  ===========================
Row    Planted bug                Test                             Member flag                  Local flag
=====  =========================  ===============================  ===========================  ===========================
C03    A waiting header is also   top_stage_write_between_lookups  Killed, two refused cycles   Killed, the same three
       refused in the cycle                                        for one slot at each of the  errors
       after a maintenance slot                                    three writes, scoreboard
       (``s_ready`` of                                             clean
       ``bw_admit``)
C04    Bank read return taken     top_readback_mixed_max           Killed, 95 of 173 records    Killed, but the copy fails
       one cycle after the read                                    wrong, scoreboard clean      without the bug as well
       cycle (``READ_LAT`` of
       ``bw_tbl_bank``)
=====  =========================  ===============================  ===========================  ===========================

C03 is seen only in the samples of the stream watcher, because the results
of the headers do not change. Neither flag form misses it. A line printed
after the loop of the watcher, in further copies of both forms, showed that
the watcher with the member flag ends 4 cycles before each check and that
the watcher with the local flag never ends. Each old watcher fills only the
lists of its own write, so the checks see the same samples in both forms. A
copy with only the flag made local again, and the lists left as members,
fails with no bug planted. Its first watcher goes on into the second write,
which then counts 400 admissions and a refused cycle twice, and the
scoreboard reports 341 errors.

The traffic process of the local flag form never stops, so ``drain_results``
gives up after 200,000 cycles with results still pending. That form of
top_readback_mixed_max therefore fails with no bug planted, and no bug can
be shown to be missed by it. Its C04 run printed the read-back errors before
that failure. C04 is caught only while headers are looked up beside the
reads, because the late return picks up the word of the lookup that follows
the read. With ``reading`` cleared before the fork, so that no traffic runs,
the same bug survives with no record wrong.

9. Lint
=======

9.1 Builds
----------

``make lint`` runs Verilator (``--lint-only -Wall``) and slang on the whole
block, checks the Verible format of every file of ``rtl/bw_top.f`` and
checks the test names and release of the documents. The builds that the two
linters read are listed below.

=============  ==============================  ======================================
Build          Configurations                  Sources
=============  ==============================  ======================================
Flop           BW_CFG_MIN, BW_CFG_DEFAULT,     ``rtl/bw_top.f``
               BW_CFG_MAX
Macro          BW_CFG_MIN, BW_CFG_MAX          ``rtl/bw_top.f`` with ``BW_MACROS``
                                               defined, and the macro models of
                                               ``dv/macros/`` (``-y dv/macros``)
=============  ==============================  ======================================

The macro build is the one that synthesis and layout read
(``syn/config.mk``). Only in this build do the RAM wrappers elaborate their
macro instances, the per-group address copies and the read stages of
section 6.3 of the ECC unit document. The models of ``dv/macros/`` stand in for
the ASAP7 macros, whose Liberty views synthesis reads instead. A build
pulls in only the models it instances: ``fakeram7_2048x39``,
``fakeram_256x64``, ``fakeregfile_128x64`` and ``fakeregfile_64x64`` in
both configurations, and ``fakeram7_256x256`` at BW_CFG_MIN. The 256x128 and
256x32 RAM models and the 32x46 register file model are not instanced at
either configuration, so ``make lint`` does not read them. The first two are
used only by the RAM wrapper tests, and the third by no test.

slang reads both builds with ``SYNTHESIS`` defined, as synthesis does, and
fails on an error. Verilator reads them without it, so the assertions and
the backdoor flip paths are linted as well, and it fails on any warning that
``rtl/lint.vlt`` does not waive. With ``SYNTHESIS`` defined, Verilator would
report the signals that only assertions read as unused.

9.2 Waivers
-----------

The waivers of ``rtl/lint.vlt`` are listed below. The macro build needs no
further waiver, in the RTL or in the macro models.

================  ===============================  ============================================
Rule              Scope                            Reason
================  ===============================  ============================================
SYNCASYNCNET      every file                       The assertions sample ``rst_n`` in
                                                   ``disable iff`` while the flops use it as
                                                   their asynchronous reset.
UNUSEDPARAM       ``rtl/pkg/bw_pkg.sv``,           A build selects one named configuration,
                  parameters ``BW_CFG_*``          so the others are unused.
================  ===============================  ============================================

9.3 Run time
------------

The lint steps of the macro build took the times below on the 8-core
build machine, with other jobs beside them (load 1 to 5).

=====================================  ============  ===========
Step                                   Wall time     Peak memory
=====================================  ============  ===========
Verilator, macro build, BW_CFG_MIN     22 to 31 s    0.5 GB
Verilator, macro build, BW_CFG_MAX     58 to 65 s    1.0 GB
slang, macro build, BW_CFG_MIN         2 to 3 s      0.2 GB
slang, macro build, BW_CFG_MAX         3 s           0.4 GB
=====================================  ============  ===========

Together they add 1.4 to 1.7 minutes of wall and CPU time to ``make
lint``, which took 2.7 and 3.0 minutes in two runs. The steps are
single-threaded and run one after another beside ``make test``.
