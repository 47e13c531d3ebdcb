.. ============================================================================
.. formal.rst : formal proofs of result order, table versions and banks
.. ============================================================================

===============================================
Bilgewater-ACL Formal Proofs
===============================================

1. Design
=========

Three invariants of the block are proved with SymbiYosys on small
configurations. Every accepted header must produce exactly one result, in
acceptance order, no lookup may mix two table versions, and every table
bank must execute its operations and lookups in access order whatever its
access stages. Each invariant has its own harness in ``dv/formal/``, a
module that instantiates the real RTL units and keeps reference state of
its own. The first two add a shortened slot pipeline in place of the lookup
units, and the third drives table banks directly.

Yosys reads the RTL through ``read_slang`` with ``SYNTHESIS`` and ``FORMAL``
defined, so the concurrent assertions inside the units are not part of the
proofs. Every proved property is written as a clocked ``assert property`` of
one Boolean expression, gated by ``rst_n``. The same harness is simulated in
Verilator with random stimulus, where each property is also checked in its
concurrent form (``|->``, ``|=>``, ``##[0:N]``, ``$past``) together with the
units' own assertions.

The harnesses and their files are listed below.

=====================  ====================  =====================  ===========================
Harness                Units under proof     Proof file             Simulation
=====================  ====================  =====================  ===========================
``bw_fv_order``        ``bw_admit``,         ``order.sby``          ``tb_fv_order``,
                       ``bw_slot_delay``,                           ``order.f``
                       ``bw_result_fifo``
``bw_fv_version``      ``bw_admit``,         ``version.sby``        ``tb_fv_version``,
                       ``bw_slot_delay``,                           ``version.f``
                       ``bw_update`` (with
                       its AXI front end)
``bw_fv_bank``         ``bw_tbl_bank`` (4    ``bank.sby``           ``tb_fv_bank``,
                       instances, with                              ``bank.f``
                       ``bw_sram_1rw`` and
                       ``bw_bank_ret``)
=====================  ====================  =====================  ===========================

2. Result order
===============

2.1 Harness
-----------

The harness tags every header with a sequence number in its beat
(``beat_t`` and ``result_t`` are both a small tag struct).
``bw_slot_delay`` and a ``bw_delay`` of the same length carry slot and tag
from admission to the result FIFO, whose pops return the credits. Header valid, ``m_ready``, ``init_done``, ``admit_en``,
the maintenance-slot request and the epoch are free inputs. Header valid is
assumed to stay high until the header is taken, and reset is asserted in
the first cycle only.

The configuration of the proof is listed below.

======================  =====  ==============================================
Parameter               Value  Note
======================  =====  ==============================================
``res_fifo_depth``      4      Credits and result RAM entries
``PIPE_LAT``            3      Slot pipeline between admission and push
``SEQ_W``               4      Tag and counter width, compared modulo 16
Progress bound          4      ``PIPE_LAT + 1`` cycles
======================  =====  ==============================================

2.2 Properties
--------------

The proved properties are listed below. ``outstanding`` counts headers
accepted and not yet popped, and ``returned`` counts pops.

========================  ===================================================
Property                  Statement
========================  ===================================================
``a_in_order``            A popped result carries the tag ``returned``
``a_result_has_header``   No result is popped while ``outstanding`` is zero
``a_outstanding_bound``   ``outstanding`` never exceeds the FIFO depth
``a_credit_balance``      Admission credits plus ``outstanding`` equal the
                          FIFO depth in every cycle
``a_stable``              A result not taken stays valid and unchanged
``a_progress``            While ``m_ready`` is high and a header is
                          outstanding, a result is popped within 4 cycles
========================  ===================================================

Order and no-spurious-result together mean that no result is duplicated or
lost ahead of a later one. A lost last result is caught by ``a_progress``.
The progress property is a bounded-response property written as a safety
check on a counter of cycles without a pop, so its proof is unbounded. The
bound is tight, because cover ``c_slow_result`` reaches a pop exactly 4
cycles after the pipeline went quiet.

3. Table versions
=================

3.1 Harness
-----------

The harness connects ``bw_admit`` and the complete ``bw_update`` as in
``bw_top``. The slot leaving the shortened pipeline stands for the result
push (``res_push_i``, ``res_version_i``) and for the bank executions, so
``done_i`` is its mask when it is a maintenance slot. Credits return at the
push, which stands for a result FIFO that is never stalled.

The environment of ``bw_update`` is described below.

* The AXI4 command port is unconstrained except for the handshake rules.
  AW, W and AR hold valid and payload stable until ready, and B and R ready
  are free. Burst type, size, length, address and data are free, so illegal
  bursts and malformed commands are included.
* A maintenance read returns in any cycle after ``mop_o`` issued it, with
  the kind, bank and address it was issued with. Data, ``sbe`` and ``dbe``
  are free. This allows returns earlier than a real bank can give them.
* Scrub read and write-back requests are free, with a bank below
  ``NUM_BANKS``.
* Header valid, ``admit_en`` and ``init_done`` are free. Header valid holds
  until the header is taken, and reset is asserted in the first cycle only.

The configuration of the proof is listed below.

======================  =====  ==============================================
Parameter               Value  Note
======================  =====  ==============================================
Base configuration      MIN    ``BW_CFG_MIN`` with the changes below
``res_fifo_depth``      4      Admission credits
``cmd_queue_depth``     2      Command queue words
``rb_queue_depth``      8      Read-back words, enough for one read
``PIPE_LAT``            3      Slot pipeline between admission and push
``AXI_ID_W``            1      AXI ID width
======================  =====  ==============================================

3.2 Properties
--------------

A header is in flight from its admission until its result is pushed, which
is after every table read of its lookup. The harness counts headers in
flight per version from the admission outputs and the pipeline end, apart
from the counters in ``bw_update``. The old version is the one that is not
the low bit of the current epoch. A shared bank is one that is
version-addressed or carries live bits (PROFILE, VRF, LPM_L0, LPM_L0P,
ACL_ROOT, the EM banks, the ECMP banks and the ACL descriptor banks). The
trie node arrays of both families are copy on write and are not shared.

The proved properties are listed below.

==========================  =================================================
Property                    Statement
==========================  =================================================
``a_epoch_step``            The epoch changes only by an increment of one
``a_epoch_clean``           In the cycle after the epoch changes, no header
                            of the version that became current is in flight
``a_settled_clean``         While no drain is pending, no header of the old
                            version is in flight
``a_version_travels``       Every slot leaves the pipeline with the header
                            bit and version stamped at its admission
==========================  =================================================

The harness has no property that keeps writes and moves to shared banks out
of a drain, because they proceed during a drain (update section, 5.3). That a
write bound after a commit changes no word read by a header of the old
version is checked by the Murphi models of the update section.

The helper assertions below make the properties inductive. They are proved
with them.

==============================  =============================================
Helper                          Statement
==============================  =============================================
``a_count_matches_pipeline``    The in-flight counts equal the headers held
                                in the admission register and the pipeline
``a_count_matches_update``      The in-flight counters of ``bw_update``
                                equal those of the harness
``a_stamp_matches_admit``,      Each pipeline stage holds the header bit and
``a_stamp_matches_stage``       version recorded by the harness
==============================  =============================================

4. Table bank access order
==========================

4.1 Harness
-----------

The harness instantiates four ``bw_tbl_bank`` units in the flop build, each
with a different set of access stages, and is read with ``BW_STAGE_TEST``
defined so that ``test_stages`` of ``bw_pkg`` gives the small banks their
stages. A build without the define stops at elaboration. The units are
banks added for the IPv6 trie arrays and the ACL hash descriptors, and they
are listed below. LAT is ``tbl_lat`` of the bank, the cycles from an access
to its corrected word on ``rdata_o``.

====  =======  =========  ==============  ===========  ================  ===
Unit  Bank ID  Table      Address stages  Read stages  Correction stage  LAT
====  =======  =========  ==============  ===========  ================  ===
0     76       ACL_DESC0  0               0            No                1
1     77       ACL_DESC1  1               0            No                2
2     71       LPM_V6N2   2               0            No                3
3     73       LPM_V6P1   0               1            Yes               3
====  =======  =========  ==============  ===========  ================  ===

The harness runs the initialization sweep of ``bw_ecc`` from reset over a
few rows past the bank depth. It keeps for each unit a reference queue of
the operations pushed from ``mop_i`` and a shadow memory that is written in
the access cycle, by the sweep and by the maintenance writes at the head of
the queue. Every lookup and maintenance read records the shadow word of its
row in a line of expected results, one entry per cycle since its access.
The array and the address stages start from arbitrary contents.

The environment is described below.

* Operations on ``mop_i`` are free, with any kind, bank ID, poison bit and
  data, and an address below the depth. An operation for another bank ID is
  pushed nowhere. A push into a full queue is excluded.
* Each unit has its own lookup enable, lookup row and maintenance start.
  A maintenance start needs a queued operation and never meets a lookup of
  its bank. No bank is accessed before the sweep has ended.
* The rule of one maintenance read in flight (update section, 5.2) is not
  assumed, so maintenance reads and lookups may follow each other in every
  cycle.
* The backdoor flips of ``bw_sim_pkg`` are outside the proof, because the
  harness is read with ``SYNTHESIS`` defined.
* Reset is asserted in the first cycle only.

The configuration of the proof is listed below.

======================  =====  ==============================================
Parameter               Value  Note
======================  =====  ==============================================
``DEPTH``               4      Rows of each bank
``DATA_W``              8      Data bits, 13 with the check bits
``COLS``                1      One word per row
``FIFO_DEPTH``          3      Operations queued in each bank, the head
                               register and two FIFO entries, so that a
                               push can meet a pop with the FIFO occupied
``SWEEP_ROWS``          6      Rows of the initialization sweep
Build                   Flops  No ``BW_MACROS``
Induction depth         2      ``depth`` of task ``prove``, also the steps
                               of its base case from reset
======================  =====  ==============================================

4.2 Properties
--------------

The proved properties are listed below. Each holds for every unit. An
access in cycle t sees the writes accessed before t and none accessed from
t on, which is the order that the contract of ``bw_tbl_bank`` requires.

==========================  =================================================
Property                    Statement
==========================  =================================================
``a_lookup_order``          A lookup or maintenance read accessed in cycle t
                            gives the shadow word of its row as of cycle t
                            on ``rdata_o`` in cycle t + LAT
``a_read_flags``            ``sbe_o`` is never set, and ``dbe_o`` is set
                            exactly in the read cycle of a row last written
                            with poison
``a_read_return``           ``rd_ret_o`` is valid exactly LAT + 1 cycles
                            after a maintenance read, with its kind, bank,
                            address and shadow word, no ``sbe`` and ``dbe``
                            equal to the poison bit
``a_error_events``          ``err_sbe_o`` is never set, and ``err_dbe_o``
                            follows a read of a poisoned row by LAT + 1
                            cycles, with its address on ``err_addr_o``
``a_done_at_access``        ``done_o`` is set in the access cycle
``a_sweep_clears``          When the sweep ends, it has written every row
``a_swept_row_zero``        A read of a row not written since the sweep
                            returns zero without flags
==========================  =================================================

The helper assertions below make the properties inductive. They are proved
with them. The expected code of a row is formed by a ``bw_secded_enc`` of
the harness from its shadow word, and that of an access from the word in
its line entry.

==============================  =============================================
Helper                          Statement
==============================  =============================================
``a_queue_matches_fifo``        The head register holds the first
                                operation of the reference queue, and the
                                count, write pointer and entries of the
                                FIFO behind it hold the others
``a_sweep_state``               During the sweep exactly the rows below the
                                sweep row are written, and a row not written
                                since the sweep is zero in the shadow
``a_array_matches_shadow``      Every swept row holds the code of its shadow
                                word, unless a write or clear of the row is
                                in the address stages, in which case the
                                youngest of them carries that code
``a_lines_match_bank``          The read and row delay lines of the bank and
                                the access lines of ``bw_bank_ret`` equal the
                                line of expected results, and every
                                maintenance read in the line is a read and
                                no write
``a_stages_match_line``         Each address stage holds the access of its
                                line entry with its row and write enable and
                                never together with a clear, and each read
                                stage is valid exactly for an access
``a_words_in_flight``           A read in an address stage will find the
                                code of its expected word, in the youngest
                                older write or clear of its row or else in
                                the array, and each read register of a read
                                holds that code
``a_sweep_quiet``               The line holds no access during the sweep
``a_fresh_reads_zero``          A read of a row not written since the sweep
                                expects zero without poison
==============================  =============================================

The last five helpers tie every register between an access and its result
to the line of expected results. With them the induction closes at depth 2,
where the first three alone needed depth 6.

The covers below are reached for every unit.

=============================  ==============================================
Cover                          Event
=============================  ==============================================
``c_write_between_lookups``    Two lookups of a row in cycles t and t + 2
                               with a write of a new word to it in t + 1,
                               the first returning the old word and the
                               second the new one
``c_read_after_write``         A maintenance read returns right after a
                               write to its row
``c_poison_return``            A maintenance read returns with ``dbe``
``c_full_queue_go``            A maintenance operation starts from a full
                               FIFO
=============================  ==============================================

5. Results
==========

The results are listed below. Every proof is unbounded. The times are wall
times of one ``run_formal.sh`` run on the 8-core development machine while
other jobs shared it.

======================  ==============  =========================  ==========
Task                    Engine          Result                     Time
======================  ==============  =========================  ==========
``order prove``         abc pdr         Proved, unbounded          32 s
``order cover``         smtbmc yices    3 covers reached by        1 s
                                        step 16
``version prove``       smtbmc yices    Proved by k-induction      2 s
                                        at depth 4
``version cover``       smtbmc yices    3 covers reached by        7 s
                                        step 11
``bank prove``          smtbmc yices    Proved by k-induction      19 s
                                        at depth 2
``bank cover_short``    smtbmc yices    8 covers of units 0 and    23 s
                                        1 reached by step 12
``bank cover_long``     smtbmc yices    8 covers of units 2 and    33 s
                                        3 reached by step 13
======================  ==============  =========================  ==========

The covers show that the proofs are not vacuous. The order covers reach a
full FIFO with a pop, a pop after a stall and a pop at the progress bound.
The version covers reach a commit with headers of the previous version in
flight, a command waiting on a drain with old headers in flight, and a
shared write after a commit. The bank covers are those of section 4.2. They
are split into two tasks of two units each, because all sixteen in one task
took 205 s.

The times above are those of the run with the descriptor and IPv6 banks as
units, beside other simulations on the machine. Before, with banks 0, 1, 3
and 4 as units, ``bank prove`` took 13 s of wall time and 12 s of CPU time
with a load average of 8 to 10, and 13 to 17 s of each when run alone. The
earlier proof at depth 6, without the last five helpers, took 106 to 120 s
of wall time and 111 to 127 s of CPU time there, and 230 s of its 300 s
limit in CI beside ``make test``.

In a one-off run, a copy of the RTL without the in-flight condition of
drain completion gave a bounded counterexample of ``a_settled_clean``
(step 10), and the simulations failed on the same copy. That copy is not
kept, and no make target or mutant row repeats it.

In the same way, a copy of ``bw_sram_1rw`` that wrote each word into the
array one cycle after it arrived gave a bounded counterexample of
``a_array_matches_shadow`` (step 9), and of ``a_lookup_order`` (step 10)
when the helper assertions were removed. The bank simulation failed on the
same copy. That copy is not kept either. With the helpers of section 4.2
the induction of ``bank prove`` failed on such a copy, at
``a_array_matches_shadow`` and ``a_words_in_flight``.

6. Limits
=========

The proofs hold for the sizes in sections 2.1, 3.1 and 4.1 only. In the
order and version proofs the pipeline is 3 cycles long instead of 56 or
more, and the lookup units, the table banks and their operation FIFOs are
replaced by the shortened slot pipeline. At a
FIFO depth of 8, abc pdr did not finish in 10 minutes and bounded model
checking reached only step 24 in 10 minutes, so that size is not run. The
version proof does not cover the scrubber write-back, and it does not
check the addresses that software writes, which must name the version
that is not current.

The bank proof covers the flop build with one word per row. The macro
build, whose address stages are copied per tile group and whose read
stages pass a two-level read mux, is not part of it, and neither are
column writes (``COLS`` above 1) with the copies of the head's check
bits, two read stages and the stages of the
largest banks (two address and two read stages with correction). The
sweep covers 6 rows instead of the tile depth, and the queue holds 3
operations instead of 4. With 2, the FIFO behind the head register has one
entry, and a push into an occupied FIFO while the head leaves, the case
that decides the order of the queue, cannot occur. With 8 rows per bank the induction did not finish
in 10 minutes, so that size is not run. The bank ID of an operation is free, but the
lookups and maintenance starts that ``bw_top`` derives from the slot
pipeline are free inputs here, so the proof says nothing about when a
unit accesses its banks.

Counterexample traces from abc pdr cannot be converted by
``yosys-witness`` for these designs, so a failing ``order prove`` reports
an error without a trace. Running the harness as a bounded check with
smtbmc gives the trace.

The base case of ``bank prove`` ends before the initialization sweep does,
so a bank fault fails the induction step and gives no trace of real
traffic. The task ``bmc`` of ``bank.sby`` checks 14 steps from reset and
gives one. It took about 10 minutes in one run with the helpers of
section 4.2 and is not part of ``run_formal.sh``.

7. Running
==========

``dv/formal/run_formal.sh`` runs every task, prints one PASS or FAIL line
each and exits non-zero when any task fails. A task passes only when
SymbiYosys reports PASS, so a counterexample, an undecided induction or a
time-out fails it. The work folders are placed in ``build/formal/``, and
``FORMAL_TIME_LIMIT`` sets the time-out of one task (300 s by default).

The simulations run from ``dv/tests.list`` as ``formal_order_sim_seed1``,
``formal_order_sim_seed2``, ``formal_version_sim_seed1``,
``formal_version_sim_seed2``, ``formal_bank_sim_seed1`` and
``formal_bank_sim_seed2``. The order testbench checks that every accepted
header is returned once the sink drains, before and after a reset in
mid-traffic.
The version testbench sends 20,000 random commands, a quarter of them
commits, and checks that the epoch and the drain count equal the commits
sent and that at least one command waited on a drain.
The bank testbench is built with ``BW_STAGE_TEST`` and runs 200,000 cycles
of random lookups and operations on four rows, with a reset in mid-traffic.
It checks that every maintenance read returned, and that at least 2,000
maintenance reads and 100 writes between two lookups of their row took
place.
