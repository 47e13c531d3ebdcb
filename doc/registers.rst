.. ============================================================================
.. registers.rst : Bilgewater-ACL register map
.. ============================================================================

==============================
Bilgewater-ACL Register Map
==============================

1. Register port
================

The registers are reached through the AXI4-Lite slave ``s_axil`` with 32-bit
data and a 12-bit byte address. Every register is 32 bits wide and word
aligned, and the two low address bits are ignored. Read data is valid two
cycles after the address handshake at the earliest, and a write takes effect
in the cycle in which its response is valid. Writes honour ``wstrb`` for the
read-write registers.

An address that names no register answers SLVERR on reads and writes, and a
read returns zero. A write to a read-only register is ignored and answered
OKAY. No channel accepts a transfer while reset is asserted. The constants and
field masks are given in ``sw/bw_regs.h``.

2. Map
======

The registers are listed below. Access is RO (read-only), RW (read-write),
W1C (write one to clear) or WO (write-only, reads zero).

=========  ===============  ======  ============  ===================================
Offset     Name             Access  Reset         Content
=========  ===============  ======  ============  ===================================
0x000      ID               RO      0x42574143    Block identifier
0x004      VERSION          RO      0x00010000    Release number
0x008      CONFIG0          RO      build         Rated ACL rules and EM entries
0x00C      CONFIG1          RO      build         Ports, VRF bits, ECMP members, ACL tables
0x010      CONFIG2          RO      build         ECMP groups, result FIFO, command queue
0x014      CONFIG3          RO      build         LPM node address widths
0x018      CONFIG4          RO      build         LPM result and EM address widths, stash
0x01C      CONFIG5          RO      build         ACL address widths, read-back queue
0x020      CTRL             RW      0x00000001    Admission and scrubber enables
0x024      STATUS           RO      0x00000000    Initialization, drain and queue levels
0x028      EPOCH            RO      0x00000000    Current epoch
0x02C      SEQ_DONE         RO      0x00000000    Tag of the last completed marker
0x030      CMD_ERR          RO      0x00000000    Last command error and error count
0x034      DRAIN_COUNT      RO      0x00000000    Completed drains
0x038      DRAIN_WAIT       RO      0x00000000    Cycles commands waited on drains
0x03C      WRITES           RO      0x00000000    Table writes executed
0x040      IRQ_STATUS       W1C     0x00000000    Interrupt causes
0x044      IRQ_ENABLE       RW      0x00000000    Interrupt enables
0x048      CONFIG6          RO      build         ACL descriptor address width, banks
0x080      TOEPLITZ_KEY0    RW      0x6d5a56da    Key bytes 0 to 3
0x084      TOEPLITZ_KEY1    RW      0x255b0ec2    Key bytes 4 to 7
0x088      TOEPLITZ_KEY2    RW      0x4167253d    Key bytes 8 to 11
0x08C      TOEPLITZ_KEY3    RW      0x43a38fb0    Key bytes 12 to 15
0x090      TOEPLITZ_KEY4    RW      0xd0ca2bcb    Key bytes 16 to 19
0x094      TOEPLITZ_KEY5    RW      0xae7b30b4    Key bytes 20 to 23
0x098      TOEPLITZ_KEY6    RW      0x77cb2da3    Key bytes 24 to 27
0x09C      TOEPLITZ_KEY7    RW      0x8030f20c    Key bytes 28 to 31
0x0A0      TOEPLITZ_KEY8    RW      0x6a42b73b    Key bytes 32 to 35
0x0A4      TOEPLITZ_KEY9    RW      0xbeac01fa    Key bytes 36 to 39
0x100      ADMIT_LO         RO      0x00000000    Admitted headers, bits 31:0
0x104      ADMIT_HI         RO      0x00000000    Admitted headers, bits 63:32
0x108      RESULT_LO        RO      0x00000000    Results accepted on m_res, bits 31:0
0x10C      RESULT_HI        RO      0x00000000    Results accepted on m_res, bits 63:32
0x110      MSLOT_LO         RO      0x00000000    Maintenance slots issued, bits 31:0
0x114      MSLOT_HI         RO      0x00000000    Maintenance slots issued, bits 63:32
0x180      EXC_COUNT0       RO      0x00000000    Results with exception code 0
0x184+4n   EXC_COUNTn       RO      0x00000000    Results with exception code n (1 to 16)
0x200      ECC_LOG_HEAD     RO      0x00000000    Oldest error log entry
0x204      ECC_LOG_STATUS   RO      0x00000000    Log level and overflow
0x208      ECC_LOG_POP      WO      n/a           Removes the oldest log entry
0x20C      ECC_COUNT_SEL    RW      0x00000000    Bank shown in ECC_COUNT
0x210      ECC_COUNT        RO      0x00000000    Error counts of the selected bank
0x214      SCRUB_PASSES     RO      0x00000000    Completed scrub passes
0x218      SCRUB_POS        RW      0x00000000    Word the scrubber reads next
0x300      RULE_SEL         RW      0x00000000    Rule to snapshot, snapshot ready
0x304      RULE_CNT_LO      RO      0x00000000    Snapshot hit count, bits 31:0
0x308      RULE_CNT_HI      RO      0x00000000    Snapshot hit count, bits 47:32, ready
=========  ===============  ======  ============  ===================================

3. Fields
=========

3.1 Configuration
-----------------

The CONFIG registers report the sizes of the build from ``bw_cfg_t``. Each
field is the value of the struct member named in the table below, except
the bank count of CONFIG6, which is ``NUM_BANKS`` of ``bw_pkg`` (84). Bank
numbers from 0 to one less than the count are listed in the interface
specification, section 8, and the rows of each follow from these fields.

========  ======  ========================
Register  Bits    Member
========  ======  ========================
CONFIG0   15:0    acl_rules
CONFIG0   31:16   em_entries
CONFIG1   7:0     ports
CONFIG1   15:8    vrf_bits
CONFIG1   23:16   ecmp_members
CONFIG1   31:24   acl_tables
CONFIG2   15:0    ecmp_groups
CONFIG2   23:16   res_fifo_depth
CONFIG2   31:24   cmd_queue_depth
CONFIG3   7:0     lpm_n1_aw
CONFIG3   15:8    lpm_n2_aw
CONFIG3   23:16   lpm_n3_aw
CONFIG3   31:24   lpm_deep_aw
CONFIG4   7:0     lpm_res_aw
CONFIG4   15:8    em_host_aw
CONFIG4   23:16   em_flow_aw
CONFIG4   31:24   em_stash
CONFIG5   7:0     acl_node_aw
CONFIG5   15:8    acl_hash_aw
CONFIG5   23:16   acl_leaf_aw
CONFIG5   31:24   rb_queue_depth
CONFIG6   7:0     acl_desc_aw
CONFIG6   15:8    bank count (``NUM_BANKS``)
========  ======  ========================

3.2 Version, control and status
-------------------------------

The fields of VERSION, CTRL, STATUS, EPOCH and CMD_ERR are listed below.
Bits not listed read zero.

===========  ======  ==============  ==================================================
Register     Bits    Field           Meaning
===========  ======  ==============  ==================================================
VERSION      15:0    minor           Minor release number
VERSION      31:16   major           Major release number
CTRL         0       admit_en        Header admission enabled (reset 1)
CTRL         1       scrub_en        Background scrubber enabled (reset 0)
STATUS       0       init_done       Table initialization complete
STATUS       1       drain_pending   The previous table version is draining
STATUS       15:8    queue_level     Command queue words in use
STATUS       23:16   rb_level        Read-back words waiting
EPOCH        15:0    epoch           Current epoch, its bit 0 is the current version
CMD_ERR      7:0     code            Reason of the last dropped command
CMD_ERR      31:8    count           Dropped commands, saturating
===========  ======  ==============  ==================================================

Clearing admit_en stops admission at the next cycle. Headers already admitted
complete normally.

3.3 Interrupts
--------------

IRQ_STATUS and IRQ_ENABLE share the bit assignment below. A cause is set by
its event and cleared by writing one to its bit. A cause raised in the cycle
of its clear stays set. The ``irq`` output is high while any cause is set and
enabled, and it follows a change one cycle later.

====  ================  =========================================================
Bit   Cause             Event
====  ================  =========================================================
0     DRAIN_DONE        A drain of the previous version completed
1     CMD_ERR           A command was dropped
2     SEQ_DONE          A sequence marker completed
3     ECC_SBE           A correctable error was seen in any bank
4     ECC_DBE           An uncorrectable error was seen in any bank
5     SCRUB_FIXED       The scrubber wrote back a corrected word
6     LOG_OVERFLOW      An error log entry was lost (rising edge of the flag)
====  ================  =========================================================

3.4 Toeplitz key
----------------

The 40-byte key is held in TOEPLITZ_KEY0 to TOEPLITZ_KEY9 in the order in
which Microsoft RSS writes keys. Register n holds key bytes 4n to 4n+3, with
byte 4n in bits 31:24 and byte 4n+3 in bits 7:0. Key byte k drives bits
8k+7:8k of the key bus to key build, so byte 0 (0x6d after reset) is the
first byte of the key. The reset value is the RSS verification key.

Key build reads the registers for every header, and the ten registers are
written one at a time, so a header admitted while a new key is written can
be hashed with part of each key. Software must change the key only while no
header is in flight, for example with CTRL.admit_en low and every admitted
header's result returned.

3.5 Traffic and exception counters
----------------------------------

The traffic counters are 64 bits wide and wrap. A read of a LO register
returns the low half and latches the high half of the same counter, which the
following read of its HI register returns. The pair is therefore consistent
when LO is read first. Software must not interleave the reads of two counters
of the same pair.

EXC_COUNTn counts results whose exception code is n and wraps at 32 bits.
EXC_COUNT0 counts results without an exception. Codes 13 to 15 are not raised
today, and their counters stay zero.

3.6 Error log and counts
------------------------

The error log and the per-bank counts are described in the ECC section. The
register fields are listed below.

===============  ======  =========  ===========================================
Register         Bits    Field      Meaning
===============  ======  =========  ===========================================
ECC_LOG_HEAD     0       valid      The log holds an entry
ECC_LOG_HEAD     1       dbe        The entry is an uncorrectable error
ECC_LOG_HEAD     8:2     bank       Bank of the entry
ECC_LOG_HEAD     28:9    addr       Operation address of the word
ECC_LOG_STATUS   7:0     level      Entries waiting (0 to 16)
ECC_LOG_STATUS   8       overflow   An entry was lost since the last pop
ECC_COUNT_SEL    6:0     bank       Bank whose counts ECC_COUNT shows
ECC_COUNT        15:0    sbe        Correctable errors of the bank, saturating
ECC_COUNT        31:16   dbe        Uncorrectable errors of the bank, saturating
SCRUB_POS        19:0    addr       Operation address of the word
SCRUB_POS        30:24   bank       Bank of the word
===============  ======  =========  ===========================================

Bank numbers are 7 bits wide in every register (interface specification,
section 8). A write of any value with a nonzero strobe to ECC_LOG_POP removes
the head entry and clears the overflow flag. ECC_COUNT follows a change of
ECC_COUNT_SEL within two cycles, so it is valid for any read issued after the
write response. ECC_COUNT reads zero for a bank number that names no bank and for a bank
that the build leaves out.

SCRUB_POS reads the word that the scrubber reads next, or the word it is
working on. A write sets the position, and bytes without a strobe keep the
position that the scrubber holds at the write. The scrubber takes the new
position when it has finished its current word. A position outside the
banks of the build (an absent bank, a number that names no bank, or an
address past the end of its bank) restarts the walk at address 0 of the
first bank. While CTRL.scrub_en is clear the scrubber stays on its position,
so software can set the position and then enable the scrubber, which starts
at that word. A write does not change SCRUB_PASSES.

3.7 Rule hit counters
---------------------

Every rule number (0 to 4095) has a 48-bit hit counter. A result whose ACL
rule matched increments the counter of that rule. The counters read zero after
reset and wrap at 48 bits.

A write to RULE_SEL selects a rule (bits 11:0) and requests a snapshot of its
counter, which clears the ready bit. The snapshot is taken in a cycle without
a rule hit, or from a hit on the selected rule, and includes every earlier
hit. Ready (bit 31 of RULE_SEL and of RULE_CNT_HI) then rises, and
RULE_CNT_LO and RULE_CNT_HI (bits 15:0) return the snapshot until the next
write to RULE_SEL.

The snapshot usually completes within four cycles. So that it also completes
under an unbroken run of hits, each write to RULE_SEL requests one
maintenance slot from admission, which grants it within 16 cycles whatever
the traffic. The slot carries no header and executes no table operation, and
it reaches the counters as a cycle without a hit. A read of RULE_SEL or
RULE_CNT_HI whose address is accepted 80 cycles or more after the write
response of RULE_SEL therefore returns ready, whatever the traffic, the
scrubber and the update state. The slot is counted in MSLOT_LO and MSLOT_HI.
