.. ============================================================================
.. update.rst : update unit section of the specification
.. ============================================================================

================================
Table Update (update)
================================

1. Design
=========

The update unit is the only writer of the tables. Software writes 128-bit
command words to an AXI4 slave, the words are queued in order, and each
command is checked and executed at the head of the queue. Table operations are
placed on the ``mop_o`` broadcast bus, one per cycle, where the FIFO of the
named bank takes them. Each operation is bound to a maintenance slot, which the
unit requests from admission with ``mslot_req_o`` and the mask of the banks
that have an operation bound. Each bank executes its operation when the slot
passes the bank's stage, so a header admitted before the slot sees the old
word in every bank and a header admitted after it sees the new word.

The unit also keeps the epoch. A commit increments ``epoch_o`` and starts a
drain of the previous version, which ends when no admitted header of that
version is still in flight. The unit binds the reads and write-backs of the
ECC scrubber into the same slots and cancels a write-back when software wrote
the word after the scrub read.

The unit is split into four modules.

==========================  ==================================================
Module                      Contents
==========================  ==================================================
``bw_update``               Epoch, drain, in-flight counters, status, events
``bw_update_axi``           AXI4 slave, command queue, read-back queue
``bw_update_cmd``           Header checks, data word collection
``bw_update_exec``          Execution, binding, credits, scrub, read-back
==========================  ==================================================

2. Ports
========

The ports are listed below. The AXI4 port follows the AXI4 names and is not
repeated.

=====================  =====  =======================  ===========================================
Port                   Dir    Type                     Description
=====================  =====  =======================  ===========================================
``clk``                in     logic                    Clock
``rst_n``              in     logic                    Asynchronous reset, active low
``s_axi_*``            both   AXI4                     Command port, 128-bit data, ``AXI_AW`` = 16
``init_done_i``        in     logic                    Table initialization finished
``mslot_req_o``        out    logic                    A maintenance slot is wanted
``mslot_mask_o``       out    logic [83:0]             Banks with an operation bound to that slot
``mslot_grant_i``      in     logic                    Admission issues the slot this cycle
``epoch_o``            out    logic [15:0]             Current epoch, version = ``epoch_o[0]``
``hdr_admit_i``        in     logic                    A header is admitted
``hdr_version_i``      in     logic                    Its version
``res_push_i``         in     logic                    A result leaves final resolution
``res_version_i``      in     logic                    Its version
``mop_o``              out    ``bw_mop_t``             Table operation, at most one per cycle
``done_i``             in     logic [83:0]             Bank executes an operation this cycle
``rd_ret_i``           in     ``bw_rd_ret_t``          Maintenance read return
``scrub_rd_i``         in     ``bw_scrub_rd_t``        Scrub read request, held until acknowledged
``scrub_rd_ack_o``     out    logic                    Scrub read bound this cycle
``scrub_wb_i``         in     ``bw_scrub_wb_t``        Write-back request, held until answered
``scrub_wb_ack_o``     out    logic                    Write-back bound this cycle
``scrub_wb_cancel_o``  out    logic                    Write-back dropped this cycle
``scrub_ret_o``        out    ``bw_rd_ret_t``          Scrub read return, one cycle after ``rd_ret_i``
``status_o``           out    ``bw_upd_status_t``      Status, registered
``evt_o``              out    ``bw_upd_evt_t``         One-cycle events, registered
=====================  =====  =======================  ===========================================

Both acknowledges and the cancel are answers in the cycle of the request, in
the manner of a ready signal. All other outputs are registered.

3. Command port
===============

3.1 Windows and bursts
----------------------

Every accepted write beat in the write window pushes one word into the command
queue, and every read beat in the read window pops one word of the read-back
queue. The beat address inside a window is not used.

======================  ===============  =====================================
Item                    Value            Note
======================  ===============  =====================================
Write window            0x0000-0x0FFF    Command words
Read window             0x1000-0x1FFF    Read-back words
Burst types             INCR, FIXED      WRAP and reserved answer SLVERR
Beat size               16 bytes         ``awsize``/``arsize`` = 4
Outstanding bursts      1 write, 1 read  AW and AR wait for the previous burst
Command queue           64 words         ``CFG.cmd_queue_depth``
Read-back queue         32 words         ``CFG.rb_queue_depth``
======================  ===============  =====================================

``wready`` is low while the command queue is full. Write data must follow its
write address. An INCR burst must end inside its window, and a FIXED burst
must start inside it. An empty read-back queue returns an all-zero beat with
OKAY. Software can tell it from data because bit 127 of every read-back header
word is 1. The response carries the ID of the request.

All ready outputs are low while ``rst_n`` is low and in the cycle in which it
is released. A reset in mid-burst empties both queues and ends the burst
without a response.

3.2 Errors
----------

The cases below are accepted in full and answered with SLVERR.

============================================  ======================================
Case                                          Effect
============================================  ======================================
Burst type WRAP or reserved                   Whole burst discarded
Beat size other than 16 bytes                 Whole burst discarded
Address outside the window, or INCR past it   Whole burst discarded
Write beat with ``wstrb`` != 16'hFFFF         That beat is not pushed, others are
============================================  ======================================

A discarded write burst pushes nothing, and a discarded read burst returns
all-zero beats and pops nothing. A partial-strobe beat leaves a gap in the
command stream, so software must treat a SLVERR on a write burst as a lost
stream and resynchronize, for example after a reset of the block.

4. Command words
================

4.1 Header word
---------------

A command is one header word (``bw_cmd_hdr_t``) followed by ``len`` data
words. The header fields are placed as follows.

==========  ========  =============================================
Field       Bits      Use
==========  ========  =============================================
opcode      127:120   Operation
bank        119:113   Bank number
addr        111:92    Row, or {bucket, way} in an EM choice bank
len         91:88     Data words that follow
bank2       87:81     Move destination bank
addr2       79:60     Move destination address
tag         31:0      Marker value
==========  ========  =============================================

Bits 112, 80 and 59:32 are reserved and ignored. NOP, COMMIT and MARK
ignore bank, addr, bank2 and addr2. A table word is little-endian across data
words: data word k carries bits [128k+127:128k] of the word, and bits above
the bank's width are ignored.

4.2 Opcodes
-----------

The opcodes are listed below, with the ``len`` each one must carry.

======  ==========  ==================  =================================================
Code    Name        len                 Action
======  ==========  ==================  =================================================
0x00    NOP         0                   None
0x01    WRITE       bank_beats(bank)    Write the word to bank/addr
0x02    READ        0                   Read bank/addr into the read-back queue
0x03    COMMIT      0                   Increment the epoch
0x04    MARK        0                   Report tag when earlier operations have executed
0x05    MOVE        0                   Copy bank/addr to bank2/addr2, then clear bank/addr
======  ==========  ==================  =================================================

4.3 Malformed commands
----------------------

A malformed command is dropped together with its ``len`` data words,
``status_o.cmd_err_code`` records the reason and ``evt_o.cmd_err`` pulses.
The drop keeps queue order (section 5.1). It waits until the command ahead
has bound its last operation (section 5.2), or for a COMMIT or MARK has
completed, so CMD_ERR can rise before a bank has executed a bound operation
(section 5.4).
The checks are made in the order of the table, and the first failing one gives
the code. Bank depths follow the configuration as given in the interface
section. An ECMP bank exists only below ceil(``CFG.ecmp_members`` / 8), and
the trie walk arrays 5 and 17 exist in no build. Such a bank has depth zero
and is refused like the numbers 84 to 127, which name no bank.

======  ===============  ====================================================
Code    Name             Reason
======  ===============  ====================================================
1       CMD_ERR_OPCODE   Unknown opcode
2       CMD_ERR_BANK     WRITE, READ or MOVE names in bank a bank that does
                         not exist
3       CMD_ERR_ADDR     WRITE, READ or MOVE addr not below the depth of the
                         bank
4       CMD_ERR_LEN      len differs from the table in 4.2
5       CMD_ERR_MOVE     Source is not an EM bank, destination is the same
                         bank or holds the other entry format, addr2 is not
                         below the destination depth, or bank2 does not exist
======  ===============  ====================================================

4.4 Read-back format
--------------------

A READ places one header word and then bank_beats(bank) data words of the
corrected word in the read-back queue. The header word is laid out as follows,
with all other bits zero.

==========  ========  ===========================================
Field       Bits      Value
==========  ========  ===========================================
marker      127       1
sbe         126       Single-bit error corrected
dbe         125       Uncorrectable error
bank        119:113   Bank number
addr        111:92    Address
len         91:88     Data words that follow
==========  ========  ===========================================

A READ is bound only when the read-back queue has room for all of its words,
so a read-back queue that software does not empty stops the command queue at
the next READ.

5. Execution
============

5.1 Order
---------

Commands execute strictly in queue order, and a command that waits holds every
command behind it. Before ``init_done_i`` the commands are queued but not
started. A checked command is handed to execution while the previous one
executes, so a command costs 2 + len cycles besides its own wait: one cycle
to take its header from the queue, one to check it, and one per data word.

5.2 Slot binding
----------------

An operation is pushed on ``mop_o`` and its bank bit is added to the pending
mask. It can be bound only if its bank has a credit and its bank is not in the
pending mask. Each bank has ``MOP_FIFO_DEPTH`` = 4 credits, one taken at the
push and one returned with ``done_i``. ``mslot_req_o`` is high while the
pending mask is not empty, and ``mslot_mask_o`` is that mask. A grant issues
exactly that mask. An operation bound in the grant cycle belongs to the next
slot. A grant without a request is not allowed.

Only one maintenance read is in flight in the whole block. A read (command
READ, the read of a MOVE or a scrub read) is bound only after the previous
read has returned, and a command READ only after its read-back words have been
pushed. Banks sit at different stage depths, so without this rule two reads
could return in the same cycle.

One operation is pushed per cycle. The command at the head has priority, then
a scrub write-back, then a scrub read.

5.3 Commit and drain
--------------------

A COMMIT waits until the pending mask is empty and no drain is pending, then
increments ``epoch_o`` in one cycle. Headers admitted from the next cycle carry
the new epoch. The unit counts headers in flight per version, up on
``hdr_admit_i`` and down on ``res_push_i``. After a commit the previous
version drains. ``status_o.drain_pending`` stays high until its count is zero,
and then ``drain_count`` increments and ``evt_o.drain_done`` pulses. A
header is admitted with bit 0 of ``epoch_o`` of its admission cycle
(``hdr_version_i``), so no header of the draining version is admitted after
the commit, and an assertion checks this.

While a drain is pending, a COMMIT waits at the head and every cycle of
waiting adds one to ``status_o.drain_wait``. Writes to every bank, moves,
reads, markers and scrub write-backs do not wait. A write bound after a commit
is placed in a slot behind every header of the previous version, so it cannot
change a word that such a header reads, even in a version-addressed or EM
bank.

5.4 Sequence marker
-------------------

When a MARK reaches the head, the unit takes for each bank the number of its
operations that are bound and not yet executed. The counts fall with
``done_i``. When all are zero, ``status_o.seq_done`` takes the tag and
``evt_o.seq_done`` pulses. Scrub operations bound after the marker are not
waited for, and a READ counts as executed when its bank has read the word, a
few cycles before its read-back words are in the queue.

5.5 EM move
-----------

A MOVE reads bank/addr, then writes the word to bank2/addr2, then writes zero
to bank/addr. When the read reports an uncorrectable error, the copy is
written with ``mop.poison`` = 1 so that it stays uncorrectable. The copy and
the delete are bound in consecutive cycles and always in the same slot,
because ``mslot_req_o`` is held low from the copy until the delete is bound.
A header therefore finds a moved entry in exactly one place.

5.6 Scrub reads and write-backs
-------------------------------

A scrub read is bound as a MOP_SCRUB read when no read is in flight and its
bank is free, and is acknowledged in that cycle. Its {bank, addr} is recorded
and marked dirty when any later write to the same word is bound. Its return is
passed on ``scrub_ret_o`` in the next cycle. When the scrubber asks for a
write-back, a dirty word, a word other than the recorded one, or a request
with no scrub read recorded is cancelled in that cycle. Otherwise the
write-back is bound as a write when its bank is free. A write bound in the
cycle before the write-back request still cancels it.

6. Status
=========

The status fields are updated as follows.

=================  ===================================================
Field              Meaning
=================  ===================================================
drain_pending      A drain is pending
queue_level        Command queue words
rb_level           Read-back queue words
seq_done           Tag of the last completed marker
cmd_err_code       Code of the last dropped command
drain_count        Completed drains
drain_wait         Cycles a COMMIT waited at the head on a drain
writes             Table writes pushed, including move and scrub writes
=================  ===================================================

7. Models
=========

7.1 Models and properties
-------------------------

Two Murphi models are checked with Rumur by ``make model``
(``dv/model/run_models.sh``). Both contain two versions, a version-addressed
bank, a copy-on-write bank and an EM bucket pair, a command script with a
commit, a move and a read, and a scrubber. They check the properties below.

* No lookup mixes versions, and a header reads the generation of its epoch.
* A lookup finds a moved entry exactly once.
* A scrub write-back never undoes a newer write.
* Every admitted header completes, with the in-flight counts consistent.
* When a drain ends, no header of an older epoch is in flight.
* Every command completes, a commit included (no deadlock).

``update_msg.m`` is a message model. The agents take messages in any
interleaving, so stage latencies are arbitrary while slots and headers keep
their order, and a message that a state does not expect is an error. It admits
two headers, commits once and scrubs once, so it never reaches a commit during
a drain. ``update_pipe.m`` is cycle accurate, with two-entry bank FIFOs with
credits and the stalls and bypasses of section 5. Its pipeline has seven
stages, the four banks followed by three stages to the result, and its script
commits three times. A header admitted in the commit cycle carries the old
epoch, as ``hdr_version_o`` does. The stages after the last bank keep a header
of the old epoch in flight while the next commit reaches the head, and a cover
requires that a commit meets a pending drain. With four stages this case was
never reached.

Each model is first checked as designed and must report no error. The script
then turns off one design switch at a time in a copy of a model. Each copy
must print the report line of the property that the switch protects and must
not print "No error found". The expected reports are listed below.

==============================  =======================  ====================================================
Check                           Switch turned off        Expected report
==============================  =======================  ====================================================
``pipe_no_move_one_slot``       ``MOVE_ONE_SLOT``        Assertion "moved entry not found exactly once"
``pipe_no_wb_dirty_check``      ``WB_DIRTY_CHECK``       Assertion "scrub write-back undoes a newer write"
``pipe_no_one_read``            ``ONE_READ``             Assertion "two read returns in one cycle"
``pipe_no_head_first``          ``HEAD_FIRST``           Liveness "every command completes" violated
``pipe_no_grant_cycle_bind``    ``GRANT_CYCLE_BIND``     Assertion "header reads another generation"
``pipe_no_drain_guard``         ``DRAIN_GUARD``          Invariant "no older header after the drain" failed
``msg_no_one_read``             ``ONE_READ``             Error "read return collides with another"
``msg_no_wb_dirty_check``       ``WB_DIRTY_CHECK``       Assertion "scrub write-back undoes a newer write"
``msg_no_move_one_slot``        ``MOVE_ONE_SLOT``        Assertion "moved entry not found exactly once"
==============================  =======================  ====================================================

Two further copies of the pipeline model are expected to report no error,
and each fails its check on any error or on a cover that is not hit.

* ``pipe_no_drain_guard_lookups`` turns off ``DRAIN_GUARD`` and drops the
  drain-end invariant. Its cover requires that a commit meets a pending
  drain.
* ``pipe_reuse_at_commit_passes`` turns off ``REUSE_AFTER_NEXT_COMMIT``, which
  is not a hazard switch. Software then rewrites a copy-on-write word in the
  first write after the commit that retires it, instead of one commit later.
  A cover added to the copy requires that a word is rewritten while a header
  that read it is still in flight.

On eight threads the search took 59 s for the pipeline model and 207 s for
the message model, with 6.4 million states. The whole of ``make model``,
thirteen checker builds included, took 16 minutes with a peak of 0.7 GB. The
script allows 900 s per run.

7.2 Results and decisions
-------------------------

The findings below were turned into rules of section 5 and into directed
tests.

==============================  ==========================================================
Finding                         Decision
==============================  ==========================================================
Copy and delete of a move in    Both in one slot (5.5). Checked by the testbench at
two slots: a header between     every grant.
them finds the entry twice
A write bound after a scrub     Dirty tracking and cancel (5.6), ``test_scrub``
read and before the write-back
is undone by the write-back
Two reads at different bank     One read in flight (5.2), a read pair to PROFILE and
depths return in one cycle      ECMP0 in ``test_write_read``
Scrub binds between copy and    Head command first and nothing else binds while the
delete: the delete waits on     delete is due (5.2)
the pending bit while the
request is held low, deadlock
Operation bound in the grant    It stays in the new pending mask, checked by the
cycle dropped from the mask:    testbench at every grant
commit overtakes the write
A commit during a drain         A COMMIT waits while a drain is pending (5.3)
restarts the drain on the
other version bit: the drain
ends while a header two
epochs old is in flight
Version-addressed and EM        Only a COMMIT waits on a drain (5.3),
writes held at the head during  ``top_throughput_commits``
every drain: with a commit
every 15 writes fewer than one
write per 16 cycles executed
Scrub acknowledge as a message  The acknowledge is an answer in the request cycle
is overtaken by the return
==============================  ==========================================================

The writes themselves do not need the drain. A write bound after a commit
travels behind every header of the old version. Without the drain wait, no
lookup in the pipeline model mixes versions (``pipe_no_drain_guard_lookups``),
and only the drain-end invariant fails. The model also finds no error when
software rewrites a copy-on-write word right after the commit that retires it
(``pipe_reuse_at_commit_passes``), although such a write lands while a header
that read the word is still in flight. Writes therefore do not wait for a
drain, and the wait is kept for the commit. It limits the block to two
versions in flight, keeps the in-flight counts of one version bit separate,
and gives software a point (``drain_done``) after which no header of the old
version remains. ``pipe_no_drain_guard`` shows that point lost without the
wait.

7.3 Limits
----------

The models do not contain the AXI port, the command checks, malformed
commands, markers, ECC errors or poison, and the message model leaves out the
drain wait counter. Bank FIFOs hold two operations instead of four. These
parts are covered by the unit testbench.

8. Verification
===============

``dv/unit/update/tb_update.sv`` drives the unit with an AXI4 master, a model
of admission (random grants and headers, results after 70 cycles or held
back) and a model of the banks (a FIFO per bank, execution at a bank-specific
stage between 12 and 62 cycles after the grant, read return 2 to 7 cycles
later, drawn per read as the bank latencies of the ECC unit section 6.2
allow, and every one of these delays drawn in each run).
Expected values come from its own model of the command stream. At every grant
it checks the mask against the operations seen since the previous grant, and
it checks credits, one read in flight, the move slot, writes during a drain
and the final table contents. The scenarios are listed below.

========================  ======================================================
Scenario                  Checks
========================  ======================================================
``test_first_cycle``      Readies low in reset, a write waiting at release
``test_before_init``      Commands queued, not executed, before ``init_done_i``
``test_write_read``       Every bank class written and read back, the IPv6
                          trie arrays and the hash descriptor banks among
                          them, reads to shallow and deep banks back to back
``test_malformed``        Each error code, bank numbers past the last bank,
                          the absent walk arrays 5 and 17, the row past a
                          descriptor bank and an IPv6 prefix array, dropped
                          data words, recovery
``test_queue_order``      Malformed commands behind a READ without read-back
                          room, a COMMIT on a drain, a WRITE on a pending bank
                          and a MARK, none dropped before the command ahead
                          has bound its operations or completed, no more
                          words taken than the queue and the two commands
                          ahead of them hold
``test_slverr``           WRAP, size, window, partial strobes, empty read-back
``test_commit_drain``     Drain with held headers, copy-on-write,
                          version-addressed and descriptor writes proceed, a
                          second commit waits, counters
``test_scrub``            Write-back bound, write-back cancelled by a later
                          write, both also on a descriptor bank and two IPv6
                          trie arrays, each read back afterwards
``test_move``             Move under traffic, poisoned copy of a bad source
``test_random``           Random writes, reads, commits and moves under traffic
``test_reset_mid_burst``  Reset in mid-burst, then normal operation
========================  ======================================================

The tests ``update_unit_seed1`` to ``update_unit_seed3`` in ``dv/tests.list``
run all scenarios with different grant and header timing, and
``update_unit_queue_order`` runs ``test_queue_order`` alone.
