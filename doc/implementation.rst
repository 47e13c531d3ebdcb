.. ============================================================================
.. implementation.rst : synthesis, layout and netlist checks
.. ============================================================================

==========================================
Bilgewater-ACL Implementation
==========================================

1. Flow
=======

The block is synthesized and laid out with the stock OpenROAD flow scripts
on the ASAP7 PDK. One flow configuration (``syn/config.mk``) and one
constraint file (``syn/bw_top.sdc``) serve every run. The flow is located
through the ``FLOW_HOME`` environment variable. Runs are started from the
repository with the make targets below and write only below ``build/``.

=========================  ===========  ==========================================
Target                     Build        Work
=========================  ===========  ==========================================
``make synth``             BW_CFG_MAX   Synthesis of each unit in ``SYNTH_UNITS``
                           (or MIN)     and of the ``bw_top`` glue, cells, area,
                                        macros, slack and worst paths
``make pnr``               BW_CFG_MIN   Layout of each unit in ``PNR_UNITS``
                                        to the final routed database, or of
                                        the submodule designs of the large
                                        units (section 6.2)
``make netlist-check``     BW_CFG_MIN   Reset check of the ``bw_top`` netlist in
                                        Icarus, and ``top_smoke`` with the
                                        synthesized netlist of one laid-out unit
                                        in Verilator
``make sram-map``          every build  Macro, tiles and macro area of every RAM
                                        bank from the elaborated design
``make lpm-stage``         BW_CFG_MAX   One LPM node stage and the level-0 bank,
                           (or MIN)     each placed and buffered alone and timed
                                        with placement parasitics, before and
                                        after setup repair (section 6.1)
``make bank-place``        BW_CFG_MAX   Any table bank placed alone in its own
                           (or any)     floorplan and timed in the same way
                                        (section 6.1.3)
``make walk-place``        BW_CFG_MAX   One trie walk loop of the split node
                           (or any)     placed alone and timed in the same way
                                        (section 6.1.6)
``make boundary``          BW_CFG_MIN   Registered and combinational port bits
                                        of the submodule designs and the bits
                                        that cross between them (section 6.2)
``make boundary-delays``   BW_CFG_MIN   Port delays of the untimed crossings
                                        from the finished layouts of their
                                        driving designs (section 6.2)
=========================  ===========  ==========================================

None of these targets is part of CI. ``syn/report.py`` reads the flow
reports of a run and prints the figures of sections 5 and 6. It stops
with a non-zero exit code when a report, a section or a line is missing
or cannot be read.

The flow settings are listed in the following table.

==========================  ================================================
Setting                     Value
==========================  ================================================
Front end                   ``SYNTH_HDL_FRONTEND = slang``,
                            ``SYNTH_ARGS = -noabc``, with ``-noshare``
                            added for ``bw_lpm``
Technology mapping          ABC speed script, area script for ``bw_lpm``,
                            ``bw_acl_walk`` and ``bw_hdr_parse``
Kept modules                node stages of ``bw_lpm``, levels of
                            ``bw_acl_walk``, banks of ``bw_acl_bucket``
Defines                     ``BW_CONFIG``, ``BW_MACROS``, ``SYNTHESIS``
Corners                     ``WC`` (slow, used for synthesis) and ``BC``
Macro halo                  2 um by 2 um
Adder map                   none (``ADDER_MAP_FILE`` empty)
Core utilization            40 percent, lower for designs with many
                            ports or with macros in rows (section 6),
                            placement density 0.60
==========================  ================================================

A unit laid out alone is elaborated with the sizes of the chosen build, so
``CFG`` is overridden on its top level (``VERILOG_TOP_PARAMS``).

2. Constraints
==============

The single clock ``clk`` has a period of 2,777 ps (360 MHz). Every port
other than the clock carries a maximum and a minimum delay against
``clk``, counted from the clock at one sink of the design (the first
edge-triggered register, ``-reference_pin``) rather than from its clock
pin. A design without a register counts them from its pin.

The unit clock trees differ widely. At the fast corner they measured from
30 ps (``bw_route_sel``) to 438 ps (``bw_acl_walk_pnr_level:0``), and a
hold window that wide at every port cannot be repaired with the cells of
the flow. The top-level tree must therefore meet the following
requirement for every design: it delays the clock pin of each design so
that every sink of a neighbouring design lies within ``clk_sink_skew`` of
the sinks of that design, at both corners. The window is then the same
for setup and hold. Designs are neighbours when a port path joins
them, directly or through another design. A path from an input straight
to an output joins two neighbours whose own port delays hold it, so it is
not checked for hold in the design it passes through.

The figures of the constraints are listed in the following table.

=================  =======  =================================================
Figure             Value    Source
=================  =======  =================================================
``flop_clk_to_q``  37 ps    ``DFFHQNx1_ASAP7_75t_R``, clock to QN, ASAP7 FF
                            Liberty (BC), 10 ps clock slew, 1.44 fF
``flop_hold``      11 ps    ``DFFHQNx1_ASAP7_75t_R``, hold of D, ASAP7 FF
                            Liberty (BC), 10 ps slews
``clk_sink_skew``  40 ps    requirement on the top-level tree
=================  =======  =================================================

A neighbour takes a quarter period for its own logic at a port and
launches and captures up to ``clk_sink_skew`` before or after the
reference sink. The port delays that follow are listed in the following
table.

=================  ============================  ============================
Port direction     Maximum                       Minimum
=================  ============================  ============================
Input              0.25 period + skew (734 ps)   clock-to-Q - skew (-3 ps)
Output             0.25 period + skew (734 ps)   -(skew + hold) (-51 ps)
=================  ============================  ============================

The placements of section 6.1 and the layouts of sections 6 and 7 that are
not given at 2,777 ps were made at 2,780 ps with the former port delays,
counted from the clock pin. An estimated insertion delay was added to the
maximum input delay, the minimum input delay was 0.05 of the period plus
that estimate, and the minimum output delay 0.02 of the period. The
estimate was 361 ps (0.13 of the period) for ``bw_csr_stats`` and 473 ps
(0.17) for the later layouts.

``make pnr-retime`` times a finished layout again with the current
constraints. It reads the routed database and its extracted parasitics
with a copy of ``syn/bw_top.sdc`` in place of the constraints the layout
was made with. The layout itself is not changed, so its optimization saw
the earlier port delays. The ``bw_csr_stats`` layout passed again with the
473 ps estimate, with a worst setup slack of +406 ps and a worst hold slack
of +22 ps.

The LPM node stages have clock trees over macro rows that measured 790 to
1,137 ps at the slow corner at 2,780 ps (section 7), several times those
of the designs beside them. They take the port delays above like every
other design, counted from a sink of their own, so the top-level tree
delays the clock pins of their neighbours by about the difference, and a
layout repairs only the spread between its reference sink and its port
registers. Against port delays counted from the clock pin, first with an
insertion estimate and then with a window of 818 to 1,137 ps for the
neighbours' sinks, stages 1 and 15 failed hold repair (section 7).

The skew figure is what a balanced tree reaches on each side of a
boundary, 40 ps for the tree on each side, as ``clk_sink_skew``. In the
layouts at 2,777 ps clock tree synthesis balanced small designs of flops
alone to within 8 ps (``bw_route_sel``), 17 ps (``bw_resolve``) and 35 ps
(``bw_ecc``) at the slow corner (section 6). Every layout of section 6
spreads less at the fast corner than at the slow one, so the same skew
serves both corners.

The layouts at 2,777 ps listed in the following table spread wider than
the 40 ps that the skew figure gives the tree on each side of a boundary,
five parser steps and two other designs of flops alone among them.
``bw_ecmp``, the ACL bucket bank, the EM host table, the flow choice bank
and LPM node stage 15 spread more than the 80 ps of both shares together,
so no top-level tree can bring all of their sinks within 40 ps of a
neighbour's. The requirement of this section is therefore not
met with these layouts as they are. The spread is the difference of the
earliest and the latest sink in the tables of section 6, in picoseconds.

=============================  ======  ==========  ==========
Design                         Macros  Spread WC   Spread BC
=============================  ======  ==========  ==========
``bw_update_exec``             0       49          37
``bw_hdr_entry``               0       49          39
``bw_hdr_parse_pnr_step:7``    0       45          32
``bw_hdr_parse_pnr_step:5``    0       42          31
``bw_hdr_parse_pnr_step:4``    0       46          37
``bw_hdr_parse_pnr_step:3``    0       59          47
``bw_hdr_parse_pnr_step:2``    0       54          39
``bw_update_axi``              2       56          28
``bw_key_build``               3       65          43
``bw_lpm_pnr_result_bank``     4       80          39
``bw_ecmp``                    6       104         59
``bw_acl_bucket_pnr_bank:0``   8       90          85
``bw_csr_stats``               32      77          80
``bw_em_pnr_host``             8       198         108
``bw_em_pnr_flow_choice:0``    8       85          73
``bw_lpm_pnr_node:15_1``       8       170         116
=============================  ======  ==========  ==========

The port delays of an untimed crossing (section 6.2) are counted from the
same reference as the other ports of the receiving and the driving design,
sink or clock pin. The arrival at the driving port is counted from the
driving design's reference sink. The receiving design adds its own setup
window to the latest such arrival and its hold window to the earliest.
The driving design takes the rest of the period after its latest arrival,
counted from its reference, as its maximum output delay.

The synthesis runs of section 4 were made at 2,780 ps with the former
port delays, whose estimate moved only the setup budget of the input paths
before clock tree synthesis.

At ``bw_top`` the reset input is a false path, because it only clears the
two flops of the reset synchronizer and its release is retimed by them. A
unit laid out alone receives the synchronized reset as an ordinary timed
input.

Before placement the reset nets drive every flop without buffers. The
per-unit timing of ``make synth`` therefore leaves out every path from
``rst_n`` and from the synchronizer flops. Layout times them.

3. RAM macros
=============

3.1 Mapping
-----------

With ``BW_MACROS`` defined the RAM wrappers map every array of more than
4,096 bits onto ASAP7 macros, and smaller arrays stay in flops. The two-port
wrapper ``bw_sram_1r1w`` uses the register-file macros in the following
table.

==================  ======================  ===========================================
Wrapper             Macro                   Tiling
==================  ======================  ===========================================
``bw_sram_1r1w``    ``fakeregfile_32x46``   depth up to 32, 46 bits per macro
``bw_sram_1r1w``    ``fakeregfile_64x64``   depth 33 to 64
``bw_sram_1r1w``    ``fakeregfile_128x64``  depth above 64, 128 rows per tile
==================  ======================  ===========================================

The one-port wrapper ``bw_sram_1rw`` chooses one macro per array from the
five macros below. Their areas are the cell areas of the Liberty views, and
all five come to 0.042 um2 per bit.

======================  =====  ====  ==========
Macro                   Rows   Bits  Area (um2)
======================  =====  ====  ==========
``fakeram7_256x32``     256    32    343.985
``fakeram_256x64``      256    64    687.971
``fakeram_256x128``     256    128   1,375.941
``fakeram7_256x256``    256    256   2,751.883
``fakeram7_2048x39``    2,048  39    3,353.857
======================  =====  ====  ==========

An array of DEPTH rows and WIDTH bits in COLS write columns is cut into
tiles of the macro's row count. Each column of a tile is covered by macros
side by side, so no macro spans two columns and a column write enables only
its own macros. The read data returns through one mux over the tiles, so the
tile count is the depth of the read mux. A bank with read stages splits that
mux at a register, within tile groups and then across them, and a bank with
address stages gives each tile group its own address registers (ECC unit,
section 6.3). The macro is chosen by the following rule, applied in order:

* a macro that gives at most 32 tiles is taken before any that gives more,
  and among those that give more the fewest tiles win,
* then the fewest macros,
* then the fewest macro bits.

The rule is the function ``sram_kind`` in ``bw_pkg``, a constant function of
DEPTH, WIDTH and COLS evaluated at elaboration. It is evaluated whether or
not ``BW_MACROS`` is defined, and the flop array of the simulation build
clears its rows by the same tiles. The initialization length therefore
follows the deepest tile of the build in both builds (see the ECC unit,
section 3). A row clear writes zero to the same row of every tile, and a
tile shallower than the sweep ignores the rows past its depth. The one-port
macros take one operation per cycle, and ``bw_sram_1rw`` asserts that a row
clear and an access never meet and that every clear sweep reaches the last
row of its tiles.

No macro has more than 2,048 rows, so an array of more than 65,536 rows
cannot meet the 32-tile bound. The LPM level-0 walk and prefix banks
(262,144 rows, 128 tiles each) exceed it in every build and the LPM result
bank (131,072 rows, 64 tiles) at BW_CFG_MAX. The macros
``fakeram7_256x32`` and ``fakeram_256x128`` are not chosen for any bank of
the shipped builds.

The Liberty views define read data only for a read cycle. The behavioural
models in ``dv/macros/`` therefore leave the read data unknown after a
write cycle or an idle cycle, and a two-port read of the row being written
is unknown as well. The models keep the ``bw_sim_pkg`` backdoor, so bit
flips reach the macro that holds the row and column. The tests
``sram_unit_2048x39``, ``sram_unit_256x256``, ``sram_unit_256x128``,
``sram_unit_256x64`` and ``sram_unit_256x32`` run ``bw_sram_1rw`` on each
macro against a reference array, with column writes, clear sweeps and
backdoor flips. The same testbench runs the wrapper with one and two
address and read stages on each macro and on a 20-tile array, in both builds
(verification, section 4.2). ``top_random_macros`` and ``top_ecc_trie_macros``
run the top level at BW_CFG_MIN on the macro mapping.

3.2 Macros per unit
-------------------

The tables below give, for each unit, the macro of its banks, the tiles
(the read-mux depth), the macro count and the macro area. They are printed
by ``make sram-map``. That target elaborates ``bw_top`` with slang in the
macro build at each build, with ``BW_SRAM_REPORT`` defined so that every
``bw_sram_1rw`` instance reports its macro, tiles and macro count in an
elaboration-time ``$info``. It then multiplies the macro counts by the cell
area of the macro's Liberty view. Banks of the same shape share a row, and
a count such as 8 x 8 means eight banks of eight macros each. Bits include
the check bits of every column. The LPM walk arrays 5 and 17 are absent in
every build (LPM unit, section 1) and have no row in the tables.

The mapping at BW_CFG_MIN is listed below.

=============  =================================  ============  ====================  =====  ======  ==========
Unit           Banks (ids)                        Rows x bits   Macro                 Tiles  Macros  Area (um2)
=============  =================================  ============  ====================  =====  ======  ==========
bw_key_build   PROFILE (0)                        128 x 47      ``fakeram_256x64``    1      1       688
bw_key_build   VRF (1)                            512 x 43      ``fakeram_256x64``    2      2       1,376
bw_lpm         LPM_L0 (2)                         262,144 x 27  ``fakeram7_2048x39``  128    128     429,294
bw_lpm         LPM node (3)                       2,048 x 350   ``fakeram7_2048x39``  1      9       30,185
bw_lpm         LPM node (4)                       4,096 x 350   ``fakeram7_2048x39``  2      18      60,369
bw_lpm         LPM node (6 to 16)                 1,024 x 350   ``fakeram7_256x256``  4      11 x 8  242,166
bw_lpm         LPM_RES (18)                       8,192 x 24    ``fakeram7_2048x39``  4      4       13,415
bw_lpm         LPM_L0P (54)                       262,144 x 27  ``fakeram7_2048x39``  128    128     429,294
bw_lpm         LPM prefix (55)                    2,048 x 349   ``fakeram7_2048x39``  1      9       30,185
bw_lpm         LPM prefix (56, 57)                4,096 x 349   ``fakeram7_2048x39``  2      2 x 18  120,739
bw_lpm         LPM prefix (58 to 69)              1,024 x 349   ``fakeram7_256x256``  4      12 x 8  264,181
bw_lpm         LPM IPv6 node 1 to 3 (70 to 72)    1,024 x 350   ``fakeram7_256x256``  4      3 x 8   66,045
bw_lpm         LPM IPv6 prefix 1 to 3 (73 to 75)  1,024 x 349   ``fakeram7_256x256``  4      3 x 8   66,045
bw_em          EM host choice (19, 20)            128 x 664     ``fakeram7_256x256``  1      2 x 4   22,015
bw_em          EM flow choice (21, 22)            128 x 1,340   ``fakeram7_256x256``  1      2 x 8   44,030
bw_acl_walk    ACL_ROOT (25)                      32 x 32       flops                                0
bw_acl_walk    ACL node (26 to 33)                1,024 x 416   ``fakeram7_256x256``  4      8 x 8   176,121
bw_acl_walk    ACL hash (34 to 41)                1,024 x 184   ``fakeram7_256x256``  4      8 x 4   88,060
bw_acl_walk    ACL descriptor (76 to 83)          32 x 64       flops                                0
bw_acl_bucket  ACL leaf (42 to 49)                1,024 x 470   ``fakeram7_256x256``  4      8 x 8   176,121
bw_ecmp        ECMP member (50)                   2,048 x 209   ``fakeram7_2048x39``  1      6       20,123
=============  =================================  ============  ====================  =====  ======  ==========

The mapping at BW_CFG_MAX is listed below.

=============  =================================  =============  ====================  =====  =======  ==========
Unit           Banks (ids)                        Rows x bits    Macro                 Tiles  Macros   Area (um2)
=============  =================================  =============  ====================  =====  =======  ==========
bw_key_build   PROFILE (0)                        128 x 47       ``fakeram_256x64``    1      1        688
bw_key_build   VRF (1)                            512 x 43       ``fakeram_256x64``    2      2        1,376
bw_lpm         LPM_L0 (2)                         262,144 x 27   ``fakeram7_2048x39``  128    128      429,294
bw_lpm         LPM node (3, 4)                    65,536 x 350   ``fakeram7_2048x39``  32     2 x 288  1,931,822
bw_lpm         LPM node (6 to 16)                 16,384 x 350   ``fakeram7_2048x39``  8      11 x 72  2,656,255
bw_lpm         LPM_RES (18)                       131,072 x 24   ``fakeram7_2048x39``  64     64       214,647
bw_lpm         LPM_L0P (54)                       262,144 x 27   ``fakeram7_2048x39``  128    128      429,294
bw_lpm         LPM prefix (55 to 57)              65,536 x 349   ``fakeram7_2048x39``  32     3 x 288  2,897,732
bw_lpm         LPM prefix (58 to 69)              16,384 x 349   ``fakeram7_2048x39``  8      12 x 72  2,897,732
bw_lpm         LPM IPv6 node 1 to 3 (70 to 72)    16,384 x 350   ``fakeram7_2048x39``  8      3 x 72   724,433
bw_lpm         LPM IPv6 prefix 1 to 3 (73 to 75)  16,384 x 349   ``fakeram7_2048x39``  8      3 x 72   724,433
bw_em          EM host choice (19, 20)            2,048 x 664    ``fakeram7_2048x39``  1      2 x 20   134,154
bw_em          EM flow choice (21, 22)            2,048 x 1,340  ``fakeram7_2048x39``  1      2 x 36   241,478
bw_acl_walk    ACL_ROOT (25)                      32 x 32        flops                                 0
bw_acl_walk    ACL node (26 to 33)                8,192 x 416    ``fakeram7_2048x39``  4      8 x 44   1,180,558
bw_acl_walk    ACL hash (34 to 41)                8,192 x 184    ``fakeram7_2048x39``  4      8 x 20   536,617
bw_acl_walk    ACL descriptor (76 to 83)          64 x 64        flops                                 0
bw_acl_bucket  ACL leaf (42 to 49)                16,384 x 470   ``fakeram7_2048x39``  8      8 x 104  2,790,409
bw_ecmp        ECMP member (50 to 53)             2,048 x 209    ``fakeram7_2048x39``  1      4 x 6    80,493
=============  =================================  =============  ====================  =====  =======  ==========

The unit totals of both builds are given below.

=============  ==========  ==============  ==========  ==============
Unit           MIN macros  MIN area (um2)  MAX macros  MAX area (um2)
=============  ==========  ==============  ==========  ==============
bw_key_build   3           2,064           3           2,064
bw_lpm         564         1,751,917       3,848       12,905,642
bw_em          24          66,045          112         375,632
bw_acl_walk    96          264,181         512         1,717,175
bw_acl_bucket  64          176,121         832         2,790,409
bw_ecmp        6           20,123          24          80,493
All            757         2,280,451       5,331       17,871,414
=============  ==========  ==============  ==========  ==============

4. Synthesis
============

``make synth`` synthesizes each unit of ``bw_top`` on its own, from the same
configuration and constraints, and times the netlist at both corners before
placement. The build is BW_CFG_MAX unless ``SYNTH_CONFIG`` names another
(``make synth SYNTH_CONFIG=BW_CFG_MIN``), and each build has its own work
folder below ``build/synth``. Every unit port carries the port delays of
section 2, which stand for the registers of the neighbouring unit.

A single run of the whole block did not complete on the build machine
(23 GB). Flat synthesis of ``bw_top`` at BW_CFG_MAX ran out of memory in the
coarse optimization, so the block is synthesized unit by unit.

The glue of ``bw_top`` (the reset synchronizer and the slot and metadata
delay lines) is synthesized as the design ``bw_top_glue``. After
elaboration ``syn/glue.tcl`` removes every unit instance and turns its pins
into ports of ``bw_top``, which then carry the same port delays as the unit
ports. A unit output that reaches another unit through one buffer holds no
glue logic, and its input delay is removed in the timing run, because the
search time of OpenSTA grows with the square of the number of input delays.
With all 15,571 inputs of the BW_CFG_MIN glue constrained, the first search
did not finish in four minutes. The clock pins of the units carry no output
delay.

Three units need settings of their own, each with its reason in
``syn/config.mk``. Yosys's resource sharing did not finish on ``bw_lpm``
within 20 minutes, so that unit is synthesized without it (``-noshare``).
ABC's speed script ran for 56 minutes on ``bw_lpm`` and 49 minutes on
``bw_acl_walk`` without finishing, so these two units and the parser
(``bw_lpm``, ``bw_acl_walk``, ``bw_hdr_parse``) are mapped with ABC's area
script, which maps once where the speed script iterates five times. These
figures come from the RTL before the 2,048-row macro. On the RTL with that
macro the area script passed the 6 GB allowed for one run on the flat LPM unit
and ACL walk, so ``bw_lpm``, ``bw_acl_walk`` and ``bw_acl_bucket`` keep
their node stages, levels or banks as modules of their own
(``BW_KEEP_MODULES``, applied by ``syn/keep.tcl``). ABC then maps one module
at a time, and the paths between the modules are timed as usual.

``syn/unit_timing.tcl`` reports the figures of the following table for
every unit, and ``syn/report.py`` stops with an error when a section or a
line of them is missing.

=========================  ==================================================
Figure                     Definition
=========================  ==================================================
Cells, macros, area        Standard cells, macros, and the area of both in
                           square micrometres
WNS                        Worst setup slack over every endpoint, output
                           ports included
TNS                        Sum of the negative setup slacks, one per endpoint
Worst path                 Start and end of the path with the WNS
Register to register       Worst path from a flop clock pin to a flop data
                           pin
Into a macro               Worst path ending at a macro address, enable or
                           write data pin
Out of a macro             Worst path through a macro read data pin
Repaired WNS and TNS       The same after the resizer has buffered and
                           sized for slew, capacitance and fanout before
                           placement (``repair_design -pre_placement``)
Peak memory, run time      Largest resident set and wall time of the flow
                           steps (``/usr/bin/time``), synthesis and timing
                           apart
=========================  ==================================================

Yosys and ABC leave nets of high fanout on small drivers, which layout
buffers. Before repair such a net can fail a path that has few logic
levels, for example an address bit that drives the 576 macros of an LPM
node bank. The repaired figures tell those nets apart from logic depth, and
a path that fails after repair is a path of the RTL. The repair has no
wire model beyond the Liberty wire loads, so it is no substitute for
layout. Before placement the
paths from ``rst_n`` and from the synchronizer flops are left out, as stated
in section 2.

5. Synthesis results
====================

The figures of sections 5.1 and 5.2 come from ``make synth`` at BW_CFG_MAX
with the 2,777 ps clock and the port delays of section 2, at the slow
corner and before placement. Every unit of ``SYNTH_UNITS`` but the glue
was synthesized on tree c27a862 with six threads (``SYNTH_CORES=6``). Its
RTL has the 2,048-row macro (section 3) and one tile select register per
macro column (section 6.1.1). The port delays of ``bw_top_glue`` are
counted from its clock pin (commit ec86dc0), because OpenSTA crashed on the
pass-through input delays that the glue run removes when they were counted
from a sink.
The clock is ideal before placement, so the clock pin and every sink have
the same arrival and the reference does not change the figures. Slack is
in picoseconds, and area is in square micrometres and includes the macros.
Memory is the largest resident set in megabytes and time the wall time in
minutes, for synthesis and for the timing run apart.

5.1 Units at BW_CFG_MAX
-----------------------

The units are listed in the following table. WNS and TNS are taken on the
netlist as synthesized, and the repaired figures after buffering before
placement (section 4). ``bw_lpm`` is the trie with walk and prefix words,
the walk decoded in the cycle its word arrives and the rank add beside each
tile group (LPM section 4).

==================  =======  ==========  ======  ======  ========  ========  ========  =======  ========  ======  =======
Unit                Cells    Area        Macros  WNS     TNS       Rep. WNS  Rep. TNS  Syn. MB  Syn. min  STA MB  STA min
==================  =======  ==========  ======  ======  ========  ========  ========  =======  ========  ======  =======
``bw_admit``        4,195    777         0       +1,023  0         +992      0         308      0.4       340     0.3
``bw_hdr_parse``    129,349  16,058      0       +1,131  0         +1,085    0         2,132    3.3       958     1.9
``bw_key_build``    40,464   7,718       3       +1,020  0         +965      0         410      2.9       539     1.0
``bw_lpm``          928,315  13,168,113  3,848   -732    -928,902  +869      0         3,564    22.5      6,862   15.6
``bw_em``           115,887  397,549     112     +698    0         +1,014    0         643      6.8       983     1.5
``bw_acl_walk``     484,585  1,803,594   512     +372    0         +911      0         1,809    12.4      3,276   7.6
``bw_acl_bucket``   235,832  2,852,944   832     +1,256  0         +1,256    0         1,074    8.1       1,827   4.1
``bw_route_sel``    313      39          0       +1,053  0         +1,005    0         289      0.2       308     0.2
``bw_ecmp``         91,482   93,324      24      +1,079  0         +1,041    0         562      8.8       779     1.6
``bw_resolve``      469      76          0       +1,537  0         +1,519    0         289      0.2       309     0.2
``bw_update``       45,290   7,086       2       +705    0         +652      0         438      2.0       560     0.9
``bw_ecc``          22,984   3,431       0       +1,453  0         +1,399    0         379      1.3       452     0.7
``bw_csr_stats``    27,084   13,248      32      +252    0         +1,087    0         408      2.9       506     0.7
``bw_result_fifo``  2,248    884         2       +1,235  0         +1,246    0         294      0.3       320     0.2
``bw_top_glue``     24,570   3,328       0       +1,214  0         +1,201    0         800      0.9       558     0.8
==================  =======  ==========  ======  ======  ========  ========  ========  =======  ========  ======  =======

Every unit except ``bw_top_glue`` was synthesized in one call of
``make synth``, which took 1 hour 52 minutes of wall time. The largest
resident set of any one process in that call was 6.7 GB, in the LPM timing
run. The glue crashed in its timing step in that call (ORD-2018) and was
run again alone after the constraint change
(``make synth SYNTH_UNITS=bw_top_glue``), in 1.8 minutes at a peak of
0.8 GB.

Only ``bw_lpm`` fails as synthesized, by 732 ps over 2,624 endpoints, on
the paths into the result bank macros given in section 5.2. Buffering
removes the failure (+869 ps), and no unit has negative slack after
repair. The smallest margins of the other units as synthesized,
``bw_csr_stats`` (+252 ps) and ``bw_acl_walk`` (+372 ps), start at
``stat_i`` and ``init_i`` and are +1,087 and +911 ps after repair.
``bw_lpm``, ``bw_acl_walk`` and ``bw_acl_bucket`` keep their node stages,
levels or banks as modules of their own (section 4). An earlier run of the
LPM unit, on the trie before the split of its nodes, failed by 17,056 ps as
synthesized over 49,088 macro address and write data pins, and its repair
had not finished after 17 minutes.

5.2 Worst paths at BW_CFG_MAX
-----------------------------

The worst path of each kind after repair is listed in the following table,
with the slack to a tenth of a picosecond as reported. As synthesized,
before buffering, ``bw_lpm`` fails by 732 ps from the candidate chunk
register of the stage-15 prefix match in the IPv6 walk into an address pin
of the result bank, a net that synthesis leaves unbuffered across the 64
macros of the bank. The worst failing paths that the report lists all have
that start and end at result bank macros.

==================  ============  ========  ======================================================================================================================  ========================================================================================================
Unit                Path          Slack     Start                                                                                                                   End
==================  ============  ========  ======================================================================================================================  ========================================================================================================
``bw_admit``        worst         +992.1    admit_en_i                                                                                                              mslot_grant_o
``bw_admit``        reg to reg    +2,271.4  credits[2]$_DFF_PN0_/QN                                                                                                 beat_o[100]$_DFFE_PP_/D
``bw_admit``        into macro    none
``bw_admit``        out of macro  none
``bw_hdr_parse``    worst         +1,084.9  beat_i[17]                                                                                                              u_entry.win_o[1000]$_DFFE_PP_/D
``bw_hdr_parse``    reg to reg    +1,446.4  g_step[3].u_step.walk_o[65]$_DFF_PN0_/QN                                                                                g_step[4].u_step.acc_o[184]$_SDFFCE_PN0P_/D
``bw_hdr_parse``    into macro    none
``bw_hdr_parse``    out of macro  none
``bw_key_build``    worst         +965.4    parse_i[227]                                                                                                            u_rss.partial_q[118]$_DFF_P_/D
``bw_key_build``    reg to reg    +1,746.4  u_table_hold.dout[69]$_DFF_P_/Q                                                                                         u_rss.partial_q[118]$_DFF_P_/D
``bw_key_build``    into macro    +1,699.5  init_i[11]                                                                                                              u_vrf.u_sram.g_macros.g_row[0].g_col[0].g_tile[0].g_64.u_macro/wd_in[41]
``bw_key_build``    out of macro  +1,877.8  u_vrf.u_sram.g_macros.g_row[1].g_col[0].g_tile[0].g_64.u_macro/rd_out[7]                                                u_table_hold.g_regs.stage[0]$_DFF_P_/D
``bw_lpm``          worst         +868.7    g_walk[1].u_walk.g_stage[15].u_stage/u_prefix/cand_chunk_dec[16]$_DFF_P_/Q                                              u_res_bank.u_sram.g_macros.g_row[0].g_col[0].g_tile[0].g_2048.u_macro/we_in
``bw_lpm``          reg to reg    +977.8    g_walk[1].u_walk.g_stage[15].u_stage/u_prefix/cand_chunk_dec[16]$_DFF_P_/Q                                              u_res_bank.u_sram.g_macros.g_staged.g_group_mux[6].g_mux_col[0].g_mux_tile[0].local_sel_q[0]$_DFFE_PP_/D
``bw_lpm``          into macro    +868.7    g_walk[1].u_walk.g_stage[15].u_stage/u_prefix/cand_chunk_dec[16]$_DFF_P_/Q                                              u_res_bank.u_sram.g_macros.g_row[0].g_col[0].g_tile[0].g_2048.u_macro/we_in
``bw_lpm``          out of macro  +1,280.5  g_walk[1].u_walk.g_stage[4].u_stage/g_walk.u_bank.u_sram.g_macros.g_row[4].g_col[0].g_tile[3].g_2048.u_macro/rd_out[0]  g_walk[1].u_walk.g_stage[5].u_stage/g_walk.u_bank.rd_line[0]$_DFF_PN0_/D
``bw_em``           worst         +1,013.5  slot_i[85]                                                                                                              done_o[19]
``bw_em``           reg to reg    +1,539.8  u_flow.u_stash.store[345]$_SDFFE_PP0P_/Q                                                                                u_flow.u_stash.u_ret.err_addr_o[0]$_DFF_P_/D
``bw_em``           into macro    +1,566.1  slot_i[85]                                                                                                              u_host.u_choice0.u_sram.g_macros.g_row[0].g_col[0].g_tile[0].g_2048.u_macro/ce_in
``bw_em``           out of macro  +1,425.8  u_flow.u_choice1.u_sram.g_macros.g_row[0].g_col[2].g_tile[7].g_2048.u_macro/rd_out[33]                                  u_flow.u_choice1.u_ret.err_sbe_o$_DFF_PN0_/D
``bw_acl_walk``     worst         +911.4    g_level[0].u_level/u_desc_bank.u_sram.g_flops.read_data[0][54]$_DFFE_PP_/Q                                              g_level[0].u_level/side[157]$_DFF_PN0_/D
``bw_acl_walk``     reg to reg    +911.4    g_level[0].u_level/u_desc_bank.u_sram.g_flops.read_data[0][54]$_DFFE_PP_/Q                                              g_level[0].u_level/side[157]$_DFF_PN0_/D
``bw_acl_walk``     into macro    +1,548.7  init_i[11]                                                                                                              g_level[4].u_level/u_node_bank.u_sram.g_macros.g_row[2].g_col[0].g_tile[0].g_2048.u_macro/we_in
``bw_acl_walk``     out of macro  +1,163.1  g_level[5].u_level/u_hash_bank.u_sram.g_macros.g_row[2].g_col[0].g_tile[3].g_2048.u_macro/rd_out[2]                     g_level[5].u_level/ptr_s[10]$_DFF_PN0_/D
``bw_acl_bucket``   worst         +1,255.8  slot_i[85]                                                                                                              done_o[42]
``bw_acl_bucket``   reg to reg    +1,374.0  g_bank[7].u_bank/u_sram.rdata[115]$_DFFE_PP_/Q                                                                          err_c[0]$_DFF_PN0_/D
``bw_acl_bucket``   into macro    +2,271.0  g_bank[0].u_bank/u_sram.g_macros.g_group[0].op[484]$_DFF_P_/Q                                                           g_bank[0].u_bank/u_sram.g_macros.g_row[1].g_col[0].g_tile[0].g_2048.u_macro/we_in
``bw_acl_bucket``   out of macro  +2,392.7  g_bank[0].u_bank/u_sram.g_macros.g_row[3].g_col[0].g_tile[2].g_2048.u_macro/rd_out[38]                                  g_bank[0].u_bank/u_sram.g_macros.g_staged.group_rdata_q[116]$_DFFE_PP_/D
``bw_route_sel``    worst         +1,005.4  lpm_i[3]                                                                                                                route_o[0]
``bw_route_sel``    reg to reg    none
``bw_route_sel``    into macro    none
``bw_route_sel``    out of macro  none
``bw_ecmp``         worst         +1,040.9  slot_i[85]                                                                                                              done_o[53]
``bw_ecmp``         reg to reg    +1,568.5  g_level[0].level_in[1699]$_DFF_P_/Q                                                                                     g_level[1].level_out[424]$_DFF_P_/D
``bw_ecmp``         into macro    +1,629.9  slot_i[85]                                                                                                              g_bank[3].u_bank.u_sram.g_macros.g_row[0].g_col[0].g_tile[0].g_2048.u_macro/ce_in
``bw_ecmp``         out of macro  +1,551.9  g_bank[2].u_bank.u_sram.g_macros.g_row[0].g_col[0].g_tile[2].g_2048.u_macro/rd_out[22]                                  dbe_mix[7]$_DFF_PN0_/D
``bw_resolve``      worst         +1,518.9  meta_i[82]                                                                                                              res_o[61]$_SDFF_PN0_/D
``bw_resolve``      reg to reg    none
``bw_resolve``      into macro    none
``bw_resolve``      out of macro  none
``bw_update``       worst         +652.2    scrub_wb_i[788]                                                                                                         scrub_wb_ack_o
``bw_update``       reg to reg    +1,570.6  u_exec.cmd[81]$_DFFE_PP_/Q                                                                                              u_exec.mslot_req_o$_DFF_PN0_/D
``bw_update``       into macro    +1,632.5  init_done_i                                                                                                             u_axi.u_cmd_queue.g_ram.u_ram.g_macros.g_row[0].g_tile[0].g_64.u_macro/ren_in
``bw_update``       out of macro  +2,485.0  u_axi.u_cmd_queue.g_ram.u_ram.g_macros.g_row[0].g_tile[1].g_64.u_macro/rdata_out[36]                                    u_axi.u_cmd_queue.g_ram.ahead[0][100]$_DFFE_PP_/D
``bw_ecc``          worst         +1,399.0  evt_i[1033]                                                                                                             u_log.cand[10]$_DFF_P_/D
``bw_ecc``          reg to reg    +1,961.6  u_log.cand[25]$_DFF_P_/Q                                                                                                u_log.u_fifo.g_flops.store[13][10]$_DFFE_PP_/D
``bw_ecc``          into macro    none
``bw_ecc``          out of macro  none
``bw_csr_stats``    worst         +1,086.6  stat_i[21]                                                                                                              exc_count[479]$_DFFE_PN0P_/D
``bw_csr_stats``    reg to reg    +1,739.4  traffic[128]$_DFFE_PN0P_/QN                                                                                             traffic[191]$_DFFE_PN0P_/D
``bw_csr_stats``    into macro    +1,352.7  stat_i[15]                                                                                                              u_rule_cnt.u_ram.g_macros.g_row[18].g_tile[0].g_128.u_macro/raddr_in[0]
``bw_csr_stats``    out of macro  +2,240.9  u_rule_cnt.u_ram.g_macros.g_row[27].g_tile[0].g_128.u_macro/rdata_out[1]                                                u_rule_cnt.s2[1]$_DFF_P_/D
``bw_result_fifo``  worst         +1,246.3  m_ready                                                                                                                 pop_o
``bw_result_fifo``  reg to reg    +2,290.2  read_busy$_DFF_PN0_/QN                                                                                                  u_head.g_flops.store[1][100]$_DFFE_PP_/D
``bw_result_fifo``  into macro    +1,802.0  push_i                                                                                                                  u_ram.g_macros.g_row[0].g_tile[0].g_128.u_macro/wen_in
``bw_result_fifo``  out of macro  +2,452.8  u_ram.g_macros.g_row[0].g_tile[0].g_128.u_macro/rdata_out[0]                                                            u_head.g_flops.store[1][0]$_DFFE_PP_/D
``bw_top_glue``     worst         +1,201.2  u_update__mslot_req_o                                                                                                   u_admit__mslot_mask_i[43]
``bw_top_glue``     reg to reg    +2,656.8  u_meta_route.dout[0]$_DFF_P_/Q                                                                                          u_meta_final.g_regs.stage[0]$_DFF_P_/D
``bw_top_glue``     into macro    none
``bw_top_glue``     out of macro  none
==================  ============  ========  ======================================================================================================================  ========================================================================================================

5.3 Units at BW_CFG_MIN
-----------------------

The units synthesized at BW_CFG_MIN at 2,780 ps are listed in the
following table, from ``make synth SYNTH_CONFIG=BW_CFG_MIN``, with the
slack as synthesized and after repair and the wall time and peak memory of
the whole run (``/usr/bin/time -v`` around ``make synth`` for one unit).
These runs were made with the former port delays and the 361 ps insertion
estimate of section 2, and were not repeated at 2,777 ps. The ``bw_lpm``
run is of an earlier LPM RTL, with 494 macros where section 3.2 gives 564.
``bw_hdr_parse`` does not depend on the build, and its figures are those of
the former BW_CFG_MAX run at 2,780 ps. The column "Tile sel." says whether
the run was made with one tile select register per macro column (section
6.1.1), and "n/a" marks units without a one-port RAM wrapper. The glue
cells include the buffers that the flow places on connections that pass
from one unit to another. The negative slack of ``bw_csr_stats`` as
synthesized (one endpoint, a rule counter pipeline register fed from
``stat_i``) is gone after buffering (+811 ps).

==================  =======  =========  ======  ======  ========  =======  =======  =========
Unit                Cells    Area       Macros  WNS     Rep. WNS  Run min  Peak GB  Tile sel.
==================  =======  =========  ======  ======  ========  =======  =======  =========
``bw_admit``        4,134    713        0       +713    +702      0.9      0.3      n/a
``bw_hdr_parse``    127,129  15,884     0       +746    +670      8.3      2.2      n/a
``bw_key_build``    35,157   6,982      3       +883    +863      4.3      0.5      before
``bw_lpm``          497,150  1,658,359  494     -6,735  +833      27.5     3.6      after
``bw_em``           107,920  83,726     24      +881    +871      13.9     0.9      before
``bw_acl_walk``     270,044  308,690    96      +903    +936      12.6     2.0      after
``bw_acl_bucket``   179,688  204,643    64      +963    +974      16.6     1.5      before
``bw_route_sel``    296      52         0       +1,475  +1,438    0.5      0.3      n/a
``bw_ecmp``         17,166   22,781     6       +876    +867      2.4      0.4      before
``bw_resolve``      443      73         0       +1,287  +1,266    0.6      0.3      n/a
``bw_update``       42,716   6,821      2       +493    +425      2.7      0.5      n/a
``bw_ecc``          17,427   2,626      0       +1,116  +1,072    1.8      0.4      n/a
``bw_csr_stats``    27,369   13,276     32      -140    +811      4.3      0.5      n/a
``bw_result_fifo``  2,248    884        2       +955    +966      0.7      0.3      n/a
``bw_top_glue``     23,918   3,278      0       +934    +922      2.4      0.6      n/a
==================  =======  =========  ======  ======  ========  =======  =======  =========

``bw_lpm`` keeps its stages as modules, as at BW_CFG_MAX. Its negative
slack as synthesized (9,088 endpoints) ends at macro pins on unbuffered
nets, and buffering removes it (+833 ps before placement). Units above
40,000 cells at BW_CFG_MIN, which are laid out by submodule (section 6.2),
are ``bw_hdr_parse``, ``bw_lpm``, ``bw_em``, ``bw_acl_walk``,
``bw_acl_bucket`` and ``bw_update``.

6. Layout
=========

``make pnr`` lays out each unit of ``PNR_UNITS`` at BW_CFG_MIN with the
stock flow, and ``syn/layout_report.tcl`` reads the final database with its
extracted parasitics. It reports the routed nets, the setup and hold slack
and the clock insertion delay at both corners, the area and the
utilization, and whether every port carries a minimum and a maximum delay
of different values. Beside its report it writes the latest and the
earliest arrival at every output port and the latency of the pin that the
port delays are counted from (``bw_layout_ports.rpt``), from which the
port delays of section 6.2 are taken. A layout passes when every net is routed, the router
reports no DRC violation, no setup or hold slack is negative at either
corner and every port carries both delays. The whole block is not laid
out, because it exceeds 40,000 cells at BW_CFG_MIN.

Detailed routing takes most of each layout's time and memory, and both
follow the area that holds cells or wires rather than the cell count. The
router works in tiles of about 4 by 4 um, and in its first two passes each
occupied tile took about 4 CPU seconds, whether it held a few cells or
many. A port-bound core is mostly such area, filled by the pins' wires and
buffers. The pins are therefore placed on M4 to M7 (``syn/config.mk``), and
a design whose ports would take more than about half the core edge at 40
percent utilization is laid out at a lower utilization, so that the core
perimeter is about twice what the pins need (the pin rule). Designs with
macros in rows (``syn/macro_row.tcl``) take the channels and utilization of
``syn/config.mk`` instead (the channel rule), 12 um at 35 percent in
``bw_ecmp``, 30 um at 25 percent in the LPM node stages, the
EM host table and the ACL levels, and 45 um at 20 percent in the EM flow
choice and ACL bucket banks.

The layouts at 2,777 ps with the port delays of section 2 are listed in
the following two tables, each from ``make pnr PNR_UNITS=<design>`` with
the peak memory and wall time of ``/usr/bin/time -v`` around it, on four
threads (``PNR_CORES=4``) for the first five rows and on seven for the
rest, except the rows from ``bw_em_pnr_host`` on, whose steps up to global
routing ran on two or three threads and detailed routing on six, beside
another layout (``PNR_ROUTE_LOCK``, the host table on five threads
throughout). Their run time leaves out the time a layout waited for the
router lock. Slack is in picoseconds, setup and hold at the slow (WC) and fast
(BC) corners, and no total negative slack is other than zero. Every net is
routed and the router reports no DRC violation.

=============================  ======  ======  =========  =====  ======  ======  ======  ======
Design                         Cells   Macros  Core um2   Util.  Setup   Hold    Setup   Hold
                                                          %      WC      WC      BC      BC
=============================  ======  ======  =========  =====  ======  ======  ======  ======
``bw_route_sel``               356     0       96         43.4   +920    +1.4    +1,134  0.0
``bw_resolve``                 832     0       185        57.0   +1,390  +2.4    +1,752  +1.3
``bw_result_fifo``             3,024   2       2,194      42.9   +1,198  +10.9   +1,257  +1.5
``bw_admit``                   9,860   0       5,166      23.4   +701    +42.1   +1,135  +13.3
``bw_update_cmd``              3,473   0       1,259      47.1   +987    +10.5   +1,164  +5.0
``bw_update_pnr_glue``         1,380   0       328        51.4   +1,594  +18.1   +1,837  +5.5
``bw_update_exec``             27,356  0       14,146     24.7   +401    +22.7   +901    +9.5
``bw_update_axi``              25,242  2       9,511      42.3   +1,096  +63.9   +1,597  +13.8
``bw_ecc``                     27,899  0       8,432      45.1   +976    +17.5   +1,505  +3.0
``bw_hdr_parse_pnr_glue``      3,030   0       916        49.0   +1,537  +7.5    +1,821  +0.8
``bw_hdr_entry``               9,482   0       19,125     5.6    +570    +10.3   +1,307  +0.2
``bw_hdr_result``              5,897   0       10,328     7.9    +1,260  +13.0   +1,655  +1.3
``bw_hdr_parse_pnr_step:8``    10,427  0       4,985      26.6   +508    +21.4   +1,325  +6.5
``bw_hdr_parse_pnr_step:7``    13,333  0       7,165      24.7   +331    +21.5   +1,230  +7.4
``bw_hdr_parse_pnr_step:6``    15,965  0       7,484      25.9   +369    +21.7   +1,249  +8.3
``bw_hdr_parse_pnr_step:5``    17,571  0       8,245      25.7   +295    +27.8   +1,180  +1.9
``bw_hdr_parse_pnr_step:4``    20,070  0       11,054     21.5   +337    +23.6   +1,203  +2.9
``bw_hdr_parse_pnr_step:3``    21,710  0       11,461     22.0   +357    +30.8   +1,238  +0.1
``bw_hdr_parse_pnr_step:2``    23,178  0       12,392     21.7   +350    +30.7   +1,212  +3.7
``bw_hdr_parse_pnr_step:1``    23,986  0       13,877     20.6   +244    +23.3   +1,179  +7.4
``bw_acl_bucket_key``          2,104   0       887        51.3   +1,902  +6.1    +1,978  +2.0
``bw_em_ret``                  4,050   0       8,682      4.4    +680    none    +950    none
``bw_em_pnr_flow_glue``        3,532   0       1,987      23.5   +1,182  +23.6   +1,250  +8.9
``bw_lpm_ret``                 10,056  0       16,803     5.7    +537    none    +888    none
``bw_acl_bucket_pnr_glue``     3,021   0       717        48.3   +1,125  +22.9   +1,226  +5.9
``bw_lpm_pnr_glue``            10,109  0       2,610      53.1   +976    +18.6   +1,210  +3.7
``bw_acl_bucket_ret``          2,942   0       19,433     1.2    +959    none    +1,108  none
``bw_acl_bucket_pnr_match``    3,252   0       750        58.2   +1,627  +14.2   +1,855  +7.0
``bw_acl_walk_ret``            3,542   0       25,913     1.1    +949    none    +1,094  none
``bw_acl_walk_pnr_glue``       13,689  0       8,582      20.5   +1,072  +24.4   +1,201  +4.1
``bw_em_pnr_glue``             6,044   0       10,208     8.7    +1,148  +22.0   +1,230  +5.1
``bw_ecmp``                    21,543  6       64,456     35.7   +785    +49.2   +1,063  +1.1
``bw_em_pnr_flow_match``       7,554   0       2,169      51.1   +1,590  +20.4   +1,836  +4.0
``bw_lpm_pnr_result_bank``     2,948   4       34,527     40.1   +1,092  +46.6   +1,247  +2.8
``bw_key_build``               50,257  3       19,267     44.1   +307    +85.6   +1,141  +12.8
``bw_em_pnr_flow_stash``       25,352  0       8,338      42.0   +566    +40.1   +1,262  +6.3
``bw_acl_bucket_pnr_bank:0``   30,592  8       127,657    20.6   +688    +62.0   +1,247  +28.4
``bw_em_pnr_host``             53,559  8       113,088    26.2   +448    +67.4   +1,083  +12.3
``bw_em_pnr_flow_choice:0``    30,209  8       126,675    20.7   +353    +87.2   +1,029  +28.3
``bw_csr_stats``               37,354  32      33,136     42.2   +548    +73.2   +1,272  +27.7
``bw_lpm_pnr_node:15_1``       29,323  8       100,665    25.8   +363    +55.1   +1,171  +24.6
=============================  ======  ======  =========  =====  ======  ======  ======  ======

=============================  ===============  ===============  ===========  ========  =======
Design                         Insertion WC     Insertion BC     Peak memory  Run time  Outcome
=============================  ===============  ===============  ===========  ========  =======
``bw_route_sel``               63 to 71 ps      30 to 34 ps      1.2 GB       3 min     pass
``bw_resolve``                 105 to 122 ps    49 to 56 ps      1.3 GB       3 min     pass
``bw_result_fifo``             128 to 163 ps    69 to 98 ps      2.3 GB       6 min     pass
``bw_admit``                   144 to 169 ps    81 to 100 ps     5.4 GB       11 min    pass
``bw_update_cmd``              133 to 158 ps    66 to 80 ps      2.4 GB       7 min     pass
``bw_update_pnr_glue``         110 to 129 ps    52 to 62 ps      1.9 GB       4 min     pass
``bw_update_exec``             207 to 256 ps    122 to 159 ps    11.2 GB      25 min    pass
``bw_update_axi``              222 to 278 ps    128 to 156 ps    8.6 GB       26 min    pass
``bw_ecc``                     169 to 204 ps    98 to 124 ps     8.8 GB       30 min    pass
``bw_hdr_parse_pnr_glue``      124 to 143 ps    63 to 71 ps      2.5 GB       5 min     pass
``bw_hdr_entry``               167 to 216 ps    98 to 137 ps     8.2 GB       13 min    pass
``bw_hdr_result``              155 to 181 ps    91 to 110 ps     6.0 GB       10 min    pass
``bw_hdr_parse_pnr_step:8``    143 to 177 ps    80 to 104 ps     5.2 GB       11 min    pass
``bw_hdr_parse_pnr_step:7``    154 to 199 ps    88 to 120 ps     6.7 GB       19 min    pass
``bw_hdr_parse_pnr_step:6``    166 to 199 ps    97 to 122 ps     7.1 GB       20 min    pass
``bw_hdr_parse_pnr_step:5``    170 to 212 ps    100 to 131 ps    7.7 GB       21 min    pass
``bw_hdr_parse_pnr_step:4``    171 to 217 ps    99 to 136 ps     9.0 GB       23 min    pass
``bw_hdr_parse_pnr_step:3``    169 to 228 ps    97 to 144 ps     9.2 GB       27 min    pass
``bw_hdr_parse_pnr_step:2``    172 to 226 ps    102 to 141 ps    9.9 GB       29 min    pass
``bw_hdr_parse_pnr_step:1``    195 to 231 ps    115 to 139 ps    11.0 GB      36 min    pass
``bw_acl_bucket_key``          128 to 147 ps    64 to 73 ps      2.5 GB       5 min     pass
``bw_em_ret``                  no sinks         no sinks         2.9 GB       8 min     pass
``bw_em_pnr_flow_glue``        106 to 127 ps    59 to 74 ps      2.7 GB       8 min     pass
``bw_lpm_ret``                 no sinks         no sinks         4.9 GB       25 min    pass
``bw_acl_bucket_pnr_glue``     118 to 132 ps    60 to 67 ps      2.2 GB       9 min     pass
``bw_lpm_pnr_glue``            120 to 152 ps    65 to 86 ps      3.9 GB       19 min    pass
``bw_acl_bucket_ret``          no sinks         no sinks         4.3 GB       10 min    pass
``bw_acl_bucket_pnr_match``    131 to 153 ps    65 to 78 ps      2.6 GB       7 min     pass
``bw_acl_walk_ret``            no sinks         no sinks         5.4 GB       12 min    pass
``bw_acl_walk_pnr_glue``       162 to 199 ps    94 to 121 ps     6.2 GB       25 min    pass
``bw_em_pnr_glue``             148 to 175 ps    84 to 102 ps     5.8 GB       16 min    pass
``bw_ecmp``                    338 to 442 ps    205 to 264 ps    13.8 GB      47 min    pass
``bw_em_pnr_flow_match``       120 to 142 ps    65 to 80 ps      3.4 GB       13 min    pass
``bw_lpm_pnr_result_bank``     168 to 248 ps    101 to 140 ps    4.7 GB       14 min    pass
``bw_key_build``               245 to 310 ps    145 to 188 ps    14.5 GB      73 min    pass
``bw_em_pnr_flow_stash``       177 to 208 ps    104 to 126 ps    8.6 GB       52 min    pass
``bw_acl_bucket_pnr_bank:0``   374 to 464 ps    241 to 326 ps    16.3 GB      111 min   pass
``bw_em_pnr_host``             260 to 459 ps    193 to 301 ps    22.6 GB      121 min   pass
``bw_em_pnr_flow_choice:0``    371 to 456 ps    232 to 305 ps    17.0 GB      134 min   pass
``bw_csr_stats``               239 to 316 ps    153 to 233 ps    15.9 GB      72 min    pass
``bw_lpm_pnr_node:15_1``       268 to 438 ps    199 to 315 ps    20.2 GB      60 min    pass
=============================  ===============  ===============  ===========  ========  =======

The four read return slices (``bw_em_ret``, ``bw_lpm_ret``,
``bw_acl_bucket_ret`` and ``bw_acl_walk_ret``) have no register, so they
have no clock sink and no hold check (a path from an input to an output is
not checked for hold, section 2). The flow of ``bw_em_ret`` finished, and
its report was written by a second call of ``syn/layout_report.tcl`` after
that script was mended for a design without a clock port.

Hold is repaired before routing to the margin of ``HOLD_SLACK_MARGIN`` in
``syn/config.mk``, zero unless given there. The designs from
``bw_em_pnr_flow_glue`` on were laid out with a margin from their first
run, 10 ps, and 35 ps in the designs with macros after the first run of
``bw_ecmp`` (60 ps in ``bw_key_build`` after its first run). ``make pnr`` removes the
results of an earlier run and lays the design out from synthesis, because
the flow does not see a change of ``syn/config.mk``. Ten designs needed a
second run, as the following table lists, and a run resumed from placement
kept the synthesis and placement of the run before it.

=============================  ================================================  ==============================
Design                         Earlier runs                                      Run of the tables
=============================  ================================================  ==============================
``bw_admit``                   Margin 0, hold -1.4 ps BC after routing (total    Margin 20 ps, resumed from
                               -17.0 ps)                                         placement
``bw_update_pnr_glue``         Margin 0, hold -2.8 ps BC (total -20.8 ps).       Margin 8 ps
                               Margin 20 ps, stopped in clock tree synthesis
                               at the repair buffer limit after 284 buffers
``bw_update_exec``             Margin 0, hold -4.7 ps BC (total -90.2 ps) and    Margin 20 ps, resumed from
                               -2.5 ps WC, on reset removal checks among         placement
                               others
``bw_hdr_entry``               Stopped in clock tree synthesis at the stock      Buffer limit of 40 percent
                               buffer limit of 20 percent after 1,946 hold
                               buffers, with 12 ps still to repair
``bw_hdr_parse_pnr_step:8``    Margin 0, hold -0.1 ps BC (total -0.1 ps)         Margin 10 ps, resumed from
                                                                                 placement
``bw_update_axi``              Margin 0, hold -24.5 ps BC (total -1,472 ps)      Margin 35 ps
                               and -2.1 ps WC, into the write data of the
                               command queue macros and on reset removal.
                               Hold was met after global routing
``bw_ecmp``                    Margin 10 ps, hold -11.2 ps BC (total             Margin 35 ps
                               -482.1 ps), into the write data of a table
                               macro and at the slot outputs. Hold was met
                               after global routing
``bw_em_pnr_flow_match``       Margin 10 ps, stopped in clock tree synthesis     Buffer limit of 100 percent
                               at the buffer limit of 40 percent after 2,120
                               hold buffers, 1.4 ps short of zero
``bw_key_build``               Margin 35 ps, hold -5.5 ps BC at one endpoint,    Margin 60 ps
                               from ``init_i`` through two gates into the
                               write enable of a VRF table macro (hold time
                               50 ps). Hold was met after global routing
``bw_em_pnr_flow_choice:0``    30 um macro channels at 25 percent: 13,857        45 um macro channels at 20
                               hold buffers in clock tree synthesis, 355         percent
                               overflows after global routing
=============================  ================================================  ==============================

Every flop of ``bw_hdr_entry`` that holds the header window takes its data
straight from an input port, so each of the 1,024 bits needs hold buffers
of its own, and every design now runs timing repair with a limit of 40
percent of its instances (``syn/buffer_limit.tcl``). The 1,300 entry word
flops of ``bw_em_pnr_flow_match`` take their data from input ports in the
same way, and its second run, with a limit of 100 percent, added 2,634
hold buffers in clock tree synthesis. The update and parser
designs of these tables are of the RTL in which malformed commands keep
their queue order and the walk carries the read end and the length region
end. ``bw_ecc`` is of the RTL whose log head reads zero while the log is
empty.

The EM flow choice bank (``bw_em_pnr_flow_choice:0``) passes in its second
run at 2,777 ps. Its first run, with the 30 um channels and 25 percent
utilization of the other macro row designs and a hold margin of 40 ps,
added 13,857 hold buffers at 2,438 endpoints in clock tree synthesis, and
global routing then ended with 355 overflows, 280 of them on M6 and 64 on
M4, in the channel left of the third macro of the lower row (74 minutes at
a peak of 1.8 GB). The choice and bucket banks now take 45 um channels at
20 percent utilization (``syn/config.mk``). With them the choice bank
needed 1,753 hold buffers in clock tree synthesis and 3,210 more after
global routing, whose overflow cleared in its extra iterations. The flow
restarted that run from synthesis when the constraint files in its
folder changed during the run, so its figures are those of the run from
synthesis, which ran on six threads. The bucket bank cleared the overflow
of its global routing in the twelfth extra iteration and the 8,092
violations of the detailed router's first pass.

The designs without a passing layout at 2,777 ps are the ACL walk level,
LPM node stages 1, 2 and 3 (IPv4) and 1 (IPv6) and the LPM level-0 bank. The walk level passed global
routing, and its detailed router was stopped by the kernel for lack of
memory at 20.8 GB in its second pass, beside a CI run, so it has no routed
figures and counts as no attempt. The LPM designs count their port delays
from a sink of their own (section 2) and place every pin on the upper core
edge, above their macro rows (``syn/config.mk``). With these
settings node stages 15 (``bw_lpm_pnr_node:15_1``, IPv6, 8 macros) and 1
(``:1_0``, IPv4, 18 macros) met setup in clock tree synthesis with 3,063
and 3,158 hold buffers, and global routing had no overflow, with setup met
and 325 and 144 further hold buffers. Stage 15 passes (tables above). Stage 1 was stopped in
its first minute of detailed routing, to free the machine for a CI run, so
it has no routed figures and counts as no attempt.
Node stage 2 (``bw_lpm_pnr_node:2_0``, 36 macros) failed setup after clock
tree synthesis by 316 ps at ``err_o`` and ``walk_o``, which the stage
decodes in the cycle its word arrives, and its run was stopped by the
kernel for lack of memory at 6.2 GB in the repair after global routing.
Node stages ``:3_0`` and ``:1_1`` and the level-0 bank were not run.

The layouts below were made at 2,780 ps with the former port delays of
section 2.

The ACL walk level has no layout at 2,777 ps (section 7). Its layout at
2,780 ps (``make pnr PNR_UNITS=bw_acl_walk_pnr_level:0 PNR_CORES=6``) has
41,958 cells and 12 macros, setup slack +284 ps and hold slack +1 ps at
the worst corner, a clock insertion delay of 427 to 655 ps at the slow
corner, and took 88 minutes at a peak of 15.3 GB.

The ACL walk level stands for the eight levels, which differ only in their
bank numbers (section 6.2). That run ran the whole flow in rows
with 30 um channels at 25 percent utilization, the design area of 39,590 um2
filling 25.6 percent of a 154,819 um2 core, beside the early steps of two
other layouts. Its router left 13,627 violations after the first pass and
none after the seventh, and all 45,135 nets are routed. Setup slack is
+284 ps at the slow corner and +793 ps at the fast one, hold slack +31 and
+1 ps. The clock insertion delay is 272 to 438 ps at the fast corner. Its
latest flop is clocked 182 ps after the former 473 ps estimate of section
2.

The read return slices have no flop, so their slack is that of their paths
from input to output, and they have no clock insertion delay. Synthesis
maps them to far fewer cells than the estimate of section 6.2, so their
utilization follows the pin rule from the synthesized area. At 2,780 ps
the ACL slices at 0.3 percent placed their pins on dies of 139 and 161 um,
and the LPM slice at 3 percent placed its 2,897 pins on a die of 92 by
92 um and routed in four passes.

6.1 LPM stage and level 0
-------------------------

The placements of section 6.1 were made at 2,780 ps. Those of sections
6.1 to 6.1.4 are of the trie before its nodes were split into walk and
prefix words (section 6.1.6). Its node banks at BW_CFG_MAX held 576 and
144 macros and its level-0 bank 256, where section 3.2 gives 288, 72 and
128 for the current banks, and the ACL node bank held 48 macros, where
section 3.2 gives 44.

A node stage of the LPM walk forms the next bank's address and walk enable
in its decode cycle, and that address, the tile select and every tile's
chip enable reach every macro of the next bank in the same cycle. At
BW_CFG_MAX the node banks of stages 1 to 3 held 576 macros each (32 tiles
of 18). ``make lpm-stage`` places this path apart from the unit, in the two
designs of the following table, both elaborated in the build named by
``LPM_STAGE_CONFIG`` (BW_CFG_MAX unless set).

======================  ==========================================================
Design                  Contents
======================  ==========================================================
``bw_lpm_pnr_stage``    Input registers, a stage-1 ``bw_lpm_stage`` with a
                        two-row bank whose decode drives the next stage, a
                        stage-2 ``bw_lpm_stage`` with the node bank of the
                        build (65,536 rows and 576 macros at BW_CFG_MAX,
                        4,096 rows and 36 macros at BW_CFG_MIN), output
                        registers
``bw_lpm_pnr_l0``       Key registers, the level-0 bank addressed as in
                        ``bw_lpm`` (262,144 rows, 128 tiles, 256 macros), read
                        registers
======================  ==========================================================

Both designs are synthesized with the settings of ``bw_lpm`` (``-noshare``,
ABC area script). ``syn/macro_grid.tcl`` places the macros in blocks, one
block for each column slice, that is the macros holding the same bits in
every tile, which meet in the tile read mux. As in ``syn/macro_row.tcl``
every macro faces its pins left with a 12 um channel on that side, and the
blocks are 20 um apart. The core is sized to the blocks, so each design has
a fixed floorplan for each build, listed in the following table. The
level-0 bank is the same in every build. The stage has no floorplan at
BW_CFG_DEFAULT, and the flow configuration stops there with an error.

======================  ===========  ===========================  =================
Design                  Build        Blocks                       Die
======================  ===========  ===========================  =================
``bw_lpm_pnr_stage``    BW_CFG_MAX   18 of 8 by 4 macros, 6 by 3  1,690 by 2,120 um
``bw_lpm_pnr_stage``    BW_CFG_MIN   18 of 2 by 1 macros, 6 by 3  520 by 585 um
``bw_lpm_pnr_l0``       every build  2 of 16 by 8 macros          1,090 by 1,400 um
======================  ===========  ===========================  =================

For each design the target runs the stock flow steps from synthesis
through the floorplan, macro placement, tap cells, power grid, global
placement and pin placement to buffering (``repair_design``, result
``3_4_place_resized.odb``). The steps resume from their last result, so a
run stopped by an error can be continued. ``syn/placed_timing.tcl`` then
loads the buffered design with the project SDC at both corners, estimates
placement parasitics (``estimate_parasitics -placement``) with an ideal
clock, and reports the die, the cells without tap and end cells, the worst
path of each kind, and the worst and total negative slack. The kinds are
every path, register to register, into a macro address, chip enable, write
enable or write data pin, out of a macro read data pin, and into the
result index register of the stage. A design whose banks have access
stages (section 6.1.4) has three more kinds, found by the register names
of ``bw_sram_1rw`` and ``bw_tbl_bank``: into the address stage copies of
the tile groups, out of the read stage registers (through the mux across
groups and, without a correction stage, SECDED), and out of the correction
stage. The report counts the registers of each stage kind, and a kind
whose registers exist must have a worst path. The full worst path into and
out of the macros is written beside the report. Detailed placement, clock
tree synthesis and routing are not run.

With ``LPM_STAGE_REPAIR=1`` the same script then runs setup repair
(``repair_timing -setup``) on the buffered design with the same placement
parasitics and reports the same figures again, after timing repair, with
the run time of the repair. The repair is bounded by
``LPM_STAGE_REPAIR_ARGS``. ``-repair_tns`` sets the percentage of failing
endpoints that it works on, worst first, ``-max_passes`` the passes on each
of them and ``-max_iterations`` the repair iterations in all. Its changes are neither
legalized nor written back, so the figures before repair stay those of the
flow's database and can be compared with the run below. The variables of
the target are listed in the following table.

=========================  ===============================================  ===========================
Variable                   Use                                              Default
=========================  ===============================================  ===========================
``LPM_STAGE_CONFIG``       Build of both designs                            ``BW_CFG_MAX``
``LPM_STAGE_DESIGNS``      Designs run, in order                            ``bw_lpm_pnr_stage
                                                                            bw_lpm_pnr_l0``
``LPM_STAGE_CORES``        Threads of every flow step (``NUM_CORES``)       4
``LPM_STAGE_REPAIR``       Setup repair after the placed timing (0 or 1)    1
``LPM_STAGE_REPAIR_ARGS``  Bounds of ``repair_timing -setup``               ``-max_passes 10
                                                                            -max_iterations 500
                                                                            -repair_tns 1``
=========================  ===============================================  ===========================

A run writes below ``build/lpm_stage/`` in a folder for its build, one
folder for each design. ``syn/report.py placed`` checks the timing report
of each design and prints its figures and, for every flow step and the
timing run, the wall time and peak memory from its log, into
``lpm_stage.txt`` of that design. The check stops with exit code 1 when the
report, a section, a line, a worst path of a kind that the design has, a
full path report or a step log is missing or cannot be read, and so does
the target. The level-0 design has no result index register, so its
result kind may be empty.

The settings that differ from the unit flow are listed in the following
table, each with its reason in ``syn/config.mk``.

==========================  ================================================
Setting                     Value
==========================  ================================================
Core and die                Fixed (``CORE_AREA``, ``DIE_AREA``)
Power grid                  Cell rails only (``syn/pdn_rails.tcl``)
                            in the target, the stock grid in the run
                            below
Placement bins              256 by 256 (``-bin_grid_count``)
Placement mode              Wirelength-driven (``GPL_TIMING_DRIVEN = 0``),
                            not routability-driven
Synthesis buffers           Removed in the floorplan step
                            (``REMOVE_ABC_BUFFERS = 1``)
Metrics reports             Skipped (``SKIP_REPORT_METRICS = 1``)
==========================  ================================================

The stage design was run at BW_CFG_MAX on the RTL of that time, one step at
a time on four threads. Global placement was started again after each change
of the placement settings above, and detailed placement was stopped after five
minutes in its matching passes, so the design was timed after buffering
at its global placement. The figures of each step are listed in the
following table, with the wall time and peak memory logged by the flow.

============================  ==============================  =========  ===========
Step                          Result                          Wall time  Peak memory
============================  ==============================  =========  ===========
Synthesis                     96,894 cells with 576 macros,   6.3 min    1.6 GB
                              1,940,000 um2
Floorplan                     Die 1,690 by 2,120 um           4.1 min    0.8 GB
                              (3.58 mm2)
Macro placement               576 macros                      0.3 min    0.5 GB
Tap and end cells             258,240 end cells               2.8 min    0.9 GB
Power grid (stock)            Rails, straps, 576 macro grids  12.7 min   2.8 GB
Global placement without      89,103 movable cells            7.1 min    2.2 GB
pins
Pin placement                                                 0.3 min    1.6 GB
Global placement                                              12.0 min   2.5 GB
Buffering                     77,997 buffers on 9,097 nets,   28.3 min   2.0 GB
(``repair_design``)           3,300 cells resized
Timing                        Section below                   1.6 min    2.7 GB
============================  ==============================  =========  ===========

The worst paths of the placed stage are listed in the following table,
in picoseconds at the slow corner. The die is 1,690 by 2,120 um and holds
169,026 cells (25,680 um2) and the 576 macros after buffering.

=================================  =======  =========================================  ==========================================
Path                               Slack    Start                                      End
=================================  =======  =========================================  ==========================================
Decode to a macro address          -4,549   ``u_front`` stride register                ``u_back`` bank, tile 31, ``addr_in[7]``
Decode to a chip enable            -4,042   ``u_front`` stride register                ``u_back`` bank, tile 29, ``ce_in``
Decode to a write enable           -4,041   ``u_front`` stride register                ``u_back`` bank, tile 29, ``we_in``
Operation FIFO to write data       -3,461   ``u_back`` FIFO read pointer               ``u_back`` bank, tile 31, ``wd_in[26]``
Macro through the tile read mux    -3,413   ``u_back`` bank, tile 7, ``rd_out[37]``    ``u_back`` error flag register
and SECDED
Tile select register to the read   -6,370   ``u_back`` ``tile_sel_q[0]``               ``u_back`` error flag register
mux and SECDED
Decode to the result index         -2,251   ``u_back`` stride register                 Output register ``best_o[10]``
register (no macro load)
=================================  =======  =========================================  ==========================================

Every kind of path fails by 2.3 to 6.4 ns, against 1,307 ps for the
decode before placement. The path into the macros arrives after 7,279 ps
and passes 69 buffers. The resizer repairs the long nets with chains of
repeaters of about 50 to 90 ps each, not with balanced trees, and the
decode logic itself, spread over a core that the cells fill to about 1
percent, ends near 3,950 ps before the address net leaves it. The path
out of a macro arrives after 6,148 ps through 44 buffers, and the tile
select register, which steers the read mux of all 701 bits, is the worst
start of all. Part of the decode figure comes from the harness, whose
input registers are drawn toward the pins on the die edge, but the macro
nets alone take about 3,300 ps. A fix within the decode cycle, such as
the key-only selects registered a cycle early or a shorter final add,
saves a few hundred picoseconds and cannot close these paths. They need
the tile read mux and the address distribution of a 576-macro bank to be
built as timed structures with registers of their own, which takes
latency that the four spare cycles of the block cannot give to fifteen
stages. No RTL was changed for this run. The level-0 design was not run at
BW_CFG_MAX, and the result bank (64 macros, fed by the prefix decode of
stage 15, which alone fails by 2,251 ps here) was not placed. Detailed
placement, timing-driven placement, timing repair (``repair_timing``) and
clock tree synthesis were not run in this run, and each could move these
figures, though not by several nanoseconds.

6.1.1 RTL changes after the first placed run
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The decode of ``bw_lpm_stage`` was shortened after the run above, with the
same results and the same latency. The selects that depend on the key
alone are decoded in the read cycle and registered beside the node word.
These are the candidate bit of each relative length as a one-hot position,
its chunk as a one-hot select and its below-mask, and the same three for
the child bit. The decode cycle therefore starts from the node bits and
these registers instead of the stride register. The masked chunks of all
eight candidates are counted at once and the longest hit selects a
finished offset, and ``child_base`` plus the chunk count is added beside
the popcount, so the result index and the next bank's address each end in
one add. In the macro build ``bw_sram_1rw`` holds one copy of
``tile_sel_q`` for every macro column, and each copy steers the read mux
of that column's bits only. The copies carry ``keep`` on their process,
because Yosys merges equal flops otherwise. The chip enables are still
decoded from the incoming address, where copies would be merged in the
same way. The figures above are those of the earlier RTL, and section
6.1.2 gives those of the changed RTL.

6.1.2 Placed run after the RTL changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both designs were run again at BW_CFG_MAX on the RTL of section 6.1.1, each
with one ``make lpm-stage`` run on four threads, through the heavy flow
steps alone on the machine: ``make lpm-stage LPM_STAGE_DESIGNS=bw_lpm_pnr_stage
LPM_STAGE_REPAIR=0`` and ``make lpm-stage LPM_STAGE_DESIGNS=bw_lpm_pnr_l0``.
The stage ran without the repair section, for machine time. The stage run
differs from the first also in the power grid, cell rails only in place of
the stock grid, and in being one run of the target instead of single steps,
so part of each change can come from a different placement. The figures are listed
in the following table, in picoseconds at the slow corner, beside those of
the first run.

=================================  ===========  ===========  =================
Path of ``bw_lpm_pnr_stage``       First run    This run     Change
=================================  ===========  ===========  =================
Decode to a macro address          -4,549       -3,939       +610
Decode to a chip enable            -4,042       -3,416       +626
Decode to a write enable           -4,041       -3,418       +623
Operation FIFO to write data       -3,461       -3,597       -136
Macro through the tile read mux    -3,413       -3,380       +33
and SECDED
Tile select register to the read   -6,370       -4,987       +1,383
mux and SECDED
Decode to the result index         -2,251       -991         +1,260
register (no macro load)
Cells after buffering              169,026      178,202
Flow steps, wall time and peak     76 min       32.4 min
                                   2.8 GB       2.6 GB
=================================  ===========  ===========  =================

The decode now starts from the registered selects (``ext_chunk_dec``).
On the worst address path, which arrives after 6,669 ps, 34 logic cells
spread across the die take 3,184 ps with their wires and 84 buffers take
3,486 ps, most of them the repeater chain to the farthest macro. The path out of a macro arrives after 6,144 ps through 68
buffers. The tile select copies still steer the mux of 32 tiles spread
over the die, and the SECDED flag register collects all 701 bits. The
wires alone therefore take more than the 2,730 ps that the clock leaves in
each direction, and no decode of the same cycle can meet the period.

The level-0 design, whose bank is the same in every build (262,144 rows,
128 tiles, 256 macros), was run through the whole target with the repair
section, in 8.6 minutes at a peak of 1.1 GB, on a die of 1,090 by 1,400 um
with 35,107 cells. Its figures are listed in the following table, before
and after timing repair (0.7 minutes).

=================================  ===========  ===============
Path of ``bw_lpm_pnr_l0``          Buffered     After repair
=================================  ===========  ===============
Tile select register to the read   -2,285       -1,973
mux and SECDED (worst of all)
Macro through the tile read mux    -496         -238
and SECDED
Operation FIFO to an address       -231         -147
Operation FIFO to write data       -438         -243
Operation FIFO to a chip enable    +148         +215
=================================  ===========  ===============

A run of the same level-0 design on the RTL before the tile select change,
made while the target was brought up, gave -2,569 ps on the tile select
path before repair. The level-0 address comes from the key registers, not
from a decode, and meets the period into the chip enables. The result bank
(64 macros) was not placed. It is addressed by the prefix decode of
stage 15, whose path into the result index register fails by 991 ps in the
stage design before any macro load, so it fails as well.

6.1.3 Table banks placed alone
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make bank-place`` places a single table bank of any kind, at the geometry
of any build, in the design ``bw_bank_pnr`` (``syn/bank/bw_bank_pnr.sv``).
The design holds one ``bw_tbl_bank`` whose rows, data width and columns
are those of the bank in the build (``bank_ram_rows``, ``bank_width`` and
``bank_ram_cols`` of ``bw_pkg``), so it maps onto the same macros and tiles
as in its unit. The bank is chosen by its index in ``bw_bank_e``, which the
flow passes as the top-level parameter ``BANK`` beside ``CFG``. Every input
is registered before the bank and every output after it, so each path into
a macro starts at a register and each path out of one ends at a register.
The read data keeps all its bits. The widest bank, the EM flow choice with
four columns of 325 data bits, gives the design 2,955 ports, which take
about 7 percent of its die edge at BW_CFG_MAX (section 6). The ports are
listed in the following table.

=====================================  =========  ==============================================
Port                                   Direction  Use
=====================================  =========  ==============================================
``init_i``                             in         Initialization sweep
``mop_i``                              in         Maintenance operation, pushed into the bank's
                                                  FIFO when it names the bank
``mnt_go_i``                           in         Maintenance slot of the bank
``lk_en_i``, ``lk_addr_i``             in         Lookup enable and row
``rdata_o``                            out        Corrected read data of every column
``sbe_o``, ``dbe_o``                   out        SECDED flags of every column
``done_o``                             out        Maintenance operation executed
``rd_ret_o``                           out        Read return of a maintenance read
``err_sbe_o``, ``err_dbe_o``,          out        Error event and its address
``err_addr_o``
=====================================  =========  ==============================================

The floorplan of each bank is computed by ``syn/bank_floorplan.py``, which
``syn/config.mk`` calls when the flow reads its configuration. The script
elaborates the design with slang and takes the macro, the tiles and the
macro count from the report of ``bw_sram_1rw``, and the macro size from its
LEF. ``syn/macro_grid.tcl`` places each column slice as one block, so a
block holds one macro for each tile. A macro with its 12 um channel and
2 um halos takes 32.33 by 170.6 um for the 2048x39 kind and 45.25 by 88 um
for the 256x256 kind. Every block width in macros and every number of
blocks across the core are tried, with 20 um between blocks, and the
arrangement with the smallest width plus height is kept, the squarer one
on a tie. The core is that arrangement plus at least 10 um, rounded up to
10 um, and the die adds 10 um on every side. The rule gives exactly the
floorplans of the node stage and the level-0 bank at BW_CFG_MAX listed
above. A bank that stays in flops or is absent from the build has no
floorplan, and the flow configuration stops with an error.

The target runs, for each bank, the flow steps and the timing script of
``make lpm-stage`` with the same flow settings and the same report check.
Its default list holds seven banks, smallest first, whose geometry and
floorplan at BW_CFG_MAX are listed in the following table. Every one of
them maps onto 2048x39 macros in that build.

==============  ====  =======  =========  =====  ======  ========================  =================
Folder          Bank  Rows     Data bits  Tiles  Macros  Blocks                    Die
==============  ====  =======  =========  =====  ======  ========================  =================
``em_flow0``    21    2,048    4 x 325    1      36      12 by 3 of 1 by 1 macros  640 by 590 um
``acl_node0``   26    8,192    439        4      48      4 by 3 of 4 by 1 macros   610 by 590 um
``lpm_result``  18    131,072  18         64     64      1 of 16 by 4 macros       550 by 720 um
``acl_leaf0``   42    16,384   460        8      104     7 by 2 of 4 by 2 macros   1,060 by 740 um
``lpm_node4``   6     16,384   679        8      144     6 by 3 of 4 by 2 macros   910 by 1,100 um
``lpm_level0``  2     262,144  42         128    256     2 by 1 of 16 by 8 macros  1,090 by 1,400 um
``lpm_node1``   3     65,536   679        32     576     6 by 3 of 8 by 4 macros   1,690 by 2,120 um
==============  ====  =======  =========  =====  ======  ========================  =================

The variables of the target are listed in the following table.

==========================  ================================================  ===========================
Variable                    Use                                               Default
==========================  ================================================  ===========================
``BANK_PLACE_CONFIG``       Build of every bank                               ``BW_CFG_MAX``
``BANK_PLACE_BANKS``        Banks run, in order, each as ``folder:bank``      The seven banks above
                            with the bank an index of ``bw_bank_e``, or as
                            ``folder:bank:width`` with another data width
``BANK_PLACE_CORES``        Threads of every flow step (``NUM_CORES``)        4
``BANK_PLACE_REPAIR``       Setup repair after the placed timing (0 or 1)     1
``BANK_PLACE_REPAIR_ARGS``  Bounds of ``repair_timing -setup``                ``-max_passes 10
                                                                              -max_iterations 500
                                                                              -repair_tns 1``
``BANK_PLACE_ABC_AREA``     ABC's area script (1) or speed script (0)         1
==========================  ================================================  ===========================

A run writes below ``build/bank_place/`` in a folder for its build, one
folder for each bank, named by the first part of its entry. The flow work
of that bank is kept there, with ``bank_floorplan.txt``, which holds the
bank's geometry and floorplan, and ``bank_place.txt``, which holds the
figures and step times printed by ``syn/report.py placed``. The check and
the exit code are those of ``make lpm-stage``. The design has no result
index register, so its result kind is always empty. A single bank in
another build is run with, for example, ``make bank-place
BANK_PLACE_CONFIG=BW_CFG_MIN BANK_PLACE_BANKS=acl_hash2:36``.

6.1.4 Placed figures of each bank size and the stage rule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Five of the seven banks were placed with ``make bank-place`` at BW_CFG_MAX,
one bank a run on four threads (``BANK_PLACE_BANKS`` naming one entry), on
the RAM wrapper without access stages. The level-0 bank and the 576-macro
node bank are the runs of section 6.1.2, whose paths into and out of the
macros are the same kinds. The worst slack of each kind after timing
repair is listed in the following table, in picoseconds at the slow corner
with placement parasitics. Write data is the worst path into a macro in
every bank that fails there, because the operation FIFO's head passes the
SECDED encoder on its way to the macros. The read path ends in the error
flag registers of the read return after the tile read mux and SECDED.

==============  ======  =====  ========  ==========  =========  =========  ==========
Bank            Macros  Tiles  Address   Write data  Read       Run time   Peak
==============  ======  =====  ========  ==========  =========  =========  ==========
``em_flow0``    36      1      +552      +96         +1         10.7 min   0.6 GB
``acl_node0``   48      4      -926      -2,052      +44        12.2 min   0.6 GB
``lpm_result``  64      64     +949      +726        -472       5.2 min    0.5 GB
``acl_leaf0``   104     8      -100      -1,411      -653       11.0 min   0.9 GB
``lpm_node4``   144     8      -811      -1,675      -1,549     11.7 min   0.9 GB
``lpm_level0``  256     128    -147      -243        -1,973     8.6 min    1.1 GB
``lpm_node1``   576     32     -3,939    -3,597      -4,987     32.4 min   2.6 GB
==============  ======  =====  ========  ==========  =========  =========  ==========

The level-0 read figure is that of the tile select path, and the node-1
figures are before repair, which was not run on that bank. The address
path fails once a bank of 48 or more macros is several macros wide, so
that one address and write data net reaches macros spread across the
die, while the narrow result bank with 64 macros in one column meets it.
The read path fails once the tile read mux spans 64 tiles or the bank
holds about a hundred macros. ``geometry_stages`` in ``bw_pkg`` follows
these figures: one address stage for a bank of at least 48 macros and two
macros a tile, one read stage from 96 macros or 64 tiles, SECDED in a
cycle of its own from 256 macros, and two address and two read stages at
512 macros and above, where the paths fail by more than the period. The
ACL leaf banks take a second read stage on top of the rule (below). The
banks that get stages and their access latency in each build are listed
in the following table.

==============================  =====================  =====================  =====================
Bank                            BW_CFG_MIN             BW_CFG_DEFAULT         BW_CFG_MAX
==============================  =====================  =====================  =====================
LPM level 0 (256 macros)        4 (A1 R1 E1)           4 (A1 R1 E1)           4 (A1 R1 E1)
LPM node stage 1                1                      3 (144, A1 R1)         6 (576, A2 R2 E1)
LPM node stages 2 and 3         1                      4 (288, A1 R1 E1)      6 (576, A2 R2 E1)
LPM node stages 4 to 15         1                      1                      3 (144, A1 R1)
LPM result                      1                      1                      2 (64 tiles, R1)
ACL node banks                  1                      1                      2 (48, A1)
ACL leaf banks                  1                      1                      4 (104, A1 R2)
Every other bank                1                      1                      1
==============================  =====================  =====================  =====================

Six of the seven banks were then placed again at BW_CFG_MAX with their
access stages, each in one run of ``make bank-place
BANK_PLACE_BANKS=<entry> BANK_PLACE_CORES=2`` with the entry of the first
column below, on two threads beside two other layout runs. The 576-macro
node-1 bank was placed later (below). Every bank keeps the die and
macro blocks of section 6.1.3, and the EM flow choice, which has no stage,
is a second run of the same design. The runs are listed in the following
table with the stages of each bank (A address, R read, E correction), the
address, read and correction stage registers found by the timing script,
the cells after buffering, the worst slack after buffering and after
repair, and the wall time and peak memory of the whole target.

=================  ========  =================  ======  ========  ========  ========  ======
Entry              Stages    Stage registers    Cells   Buffered  Repaired  Run time  Peak
=================  ========  =================  ======  ========  ========  ========  ======
``em_flow0:21``    none      0 / 0 / 0          33,389  +131      +131      8.5 min   0.6 GB
``acl_node0:26``   A1        930 / 0 / 0        25,585  -1,631    -1,414    9.8 min   0.6 GB
``lpm_result:18``  R1        0 / 200 / 0        9,946   +766      +766      6.5 min   0.5 GB
``acl_leaf0:42``   A1 R1     974 / 966 / 0      34,759  -1,507    -1,100    13.7 min  0.8 GB
``lpm_node4:6``    A1 R1     1,414 / 1,416 / 0  52,096  -1,996    -1,464    17.5 min  0.9 GB
``lpm_level0:2``   A1 R1 E1  560 / 408 / 44     32,244  +168      +168      9.9 min   1.1 GB
=================  ========  =================  ======  ========  ========  ========  ======

The worst slack of each path kind after repair is listed in the following
table, in picoseconds at the slow corner with placement parasitics. Into
stage is the path from the input registers and the operation FIFO into the
address stage copies. Into macro is the worst of the address, chip enable,
write enable and write data pins, and out of macro ends at the read stage
register where the bank has one, else in the error flags after the tile
read mux and SECDED. Out of read stage starts at the group registers and
the copies of the group select and passes the mux across groups and
SECDED. Out of correction starts at the correction stage.

=================  ==========  ==========  ============  =================  =================
Entry              Into stage  Into macro  Out of macro  Out of read stage  Out of correction
=================  ==========  ==========  ============  =================  =================
``em_flow0:21``    none        +131        +236          none               none
``acl_node0:26``   -1,414      +1,525      -426          none               none
``lpm_result:18``  none        +766        +1,913        +926               none
``acl_leaf0:42``   -1,100      +1,275      +2,188        -584               none
``lpm_node4:6``    -1,464      +1,039      +2,117        -905               none
``lpm_level0:2``   +603        +1,047      +1,408        +347               +2,441
=================  ==========  ==========  ============  =================  =================

Every path into or out of a macro now meets the period except in the ACL
node bank, whose read from a macro through the tile read mux and SECDED
fails by 426 ps where it met the period by 44 ps without stages. The
level-0 and result banks meet it on every path, and so does the EM flow
choice. The ACL node, ACL leaf and deep LPM node banks still fail, by
1,100 to 1,464 ps into the address stage copies (1,507 to 1,996 ps before
repair) and, in the two with a read stage, by 584 and 905 ps out of it.

The failing path into the stage copies is the same in the three banks. The
read pointer of the operation FIFO selects the head among its four
entries, the SECDED encoder forms the check bits over 439 to 679 data
bits, and the word reaches the copy of each tile group. Of the 72 cells on
the worst such path of the leaf bank, 46 are repeaters. The address stage
takes the wires to the macros out of the cycle but leaves the FIFO and the
encoder in front of its first register, so a second address stage would
not shorten the path. The level-0 bank with 42 data bits meets it by
603 ps. Encoding each word as it enters the FIFO, or registering the head,
would take the encoder out of this cycle. With ``bw_tbl_bank`` encoding
the word on its way into the FIFO, so that each entry holds the code word,
the ACL node bank was placed once more (``make bank-place
BUILD=build/encode BANK_PLACE_BANKS=acl_node0:26 BANK_PLACE_CORES=2``,
26,389 cells, 9.2 min at a peak of 0.6 GB) and met the period after
buffering, by 195 ps into the stage copies and by 157 ps out of a macro,
with a worst slack of +29 ps from a tile select register into the read
return. The change adds no cycle. It moves the encoder into the cycle in
which the operation arrives from the update unit, which the harness
starts at a register and which was not timed in a unit.

The encoding is now part of ``bw_tbl_bank``, and two more banks were placed
with it, each on four or two threads at the lowest scheduling priority
beside the other work of the machine. The ACL leaf bank (``make bank-place
BUILD=build_enc BANK_PLACE_BANKS=acl_leaf0:42 BANK_PLACE_CORES=2``, 34,631
cells, 22 min at a peak of 0.8 GB) meets the period into the stage copies
(+148 ps after repair, a reset recovery path, against -1,100 ps without
the change) and still fails out of the read stage by 187 ps (-584 ps
before). The harness's reset input to the FIFO registers fails by 227 ps,
a path of the harness that a unit drives from its own reset tree. The
576-macro node-1 bank with two address stages, two read stages and its
correction stage (``make bank-place BANK_PLACE_BANKS=lpm_node1:3
BANK_PLACE_CORES=4``, 1,690 by 2,120 um, 118,880 cells, 38 min at a peak of
2.3 GB) meets the period into and out of every macro (address +87 ps, chip
enable +358 ps, write enable +276 ps, write data +2,249 ps, read +1,748 ps)
and out of the read stages (+1,414 ps) and the correction stage
(+2,158 ps). It fails by 1,707 ps after repair (2,071 ps before) from the
last read register through the SECDED syndrome of its 681-bit code word
into the correction stage, and by 937 ps from the harness's
initialization registers into the address stage copies. A correction
stage that holds the raw word and computes the syndrome in its own cycle
would split the first path at one more cycle per node-1 to node-3 level,
and was not built.

The deep node bank was placed with the encoding as well (``make bank-place
BUILD=build_enc BANK_PLACE_BANKS=lpm_node4:6 BANK_PLACE_CORES=2``, 51,295
cells, 34 min at a peak of 1.1 GB). It meets the period into the stage
copies (+397 ps, against -1,464 ps without the change) and fails out of
the read stage by 1,181 ps after repair, against 905 ps in the run without
the change, a spread that the placement leaves between runs.

The failing path out of the read stage starts at a copy of the group
select and passes the mux across groups, the syndrome and the SECDED flag
logic into the error flag registers of the read return. A second read
stage, registered after the mux across groups, would split it at one more
cycle for every read of such a bank (one cycle of ``lat_acl_bucket`` for
the leaf banks and twelve of ``lat_lpm`` for the deep node banks at
BW_CFG_MAX). The correction stage alone would not, because its register
follows SECDED. The ACL node bank would need a read stage as well, at one
cycle of ``lat_acl_walk`` for each of its eight levels.

The ACL leaf banks now have that second read stage. ``acl_leaf_stages`` in
``bw_pkg`` raises the read stages of a leaf bank from one to two wherever
``geometry_stages`` gives it one, which happens at BW_CFG_MAX only. The leaf
banks of that build are A1 R2 with a latency of 4, and ``lat_acl_bucket``
grows from 8 to 9 cycles. The ACL result is then ready in cycle 63, ten
cycles ahead of the ECMP result, so T_FINAL stays at 52, 58 and 73 cycles
in the three builds and the block latency does not change (doc/acl.rst
section 3.1). The bank was placed with the second stage and, for
comparison, once more on the RTL before it, each in one run of ``make
bank-place BANK_PLACE_BANKS=acl_leaf0:42 BANK_PLACE_CORES=2`` on the die
and macro blocks of section 6.1.3. The timing script counts the last read
stage, which synthesis names after the wrapper's ``rdata`` output, among
the read stage registers. The figures are listed in the following table,
in picoseconds at the slow corner with placement parasitics.

=====================================  ==============  ==============
Figure                                 A1 R1           A1 R2
=====================================  ==============  ==============
Address / read stage registers         974 / 966       974 / 1,436
Cells after buffering                  34,472          33,779
Worst register path, buffered          -496            +319
Worst register path, after repair      -219            +319
Into a macro, after repair             +1,320          +1,301
Out of a macro, after repair           +2,190          +2,186
Group select into the second stage     no stage        +2,214
Harness reset input, after repair      -408            -285
Run time and peak memory               6.4 min         5.1 min
                                       0.76 GB         0.76 GB
=====================================  ==============  ==============

Without the second stage the worst register path runs from a copy of the
group select through the mux across the two groups and SECDED into the
uncorrectable flag of the read return, and fails by 219 ps after repair
(187 ps in the earlier run above). With it, the mux across groups ends at
the new register and every register path of the bank meets the period.
The worst of them, +319 ps before and after repair, starts at the second
stage and passes the nine XOR levels of the syndrome, the syndrome decode
with its four repeaters and the OR of the decoded lines into the
correctable flag register of the read return, 30 cells in all. The
worst slack of the design, -285 ps after repair (-507 ps before), is the
recovery of the harness's operation input registers from its ``rst_n``
port, a path of the harness that a unit drives from its own reset tree.

At BW_CFG_DEFAULT the result bank has 32 macros in 32 tiles and no stage.
Placed with ``make bank-place BANK_PLACE_CONFIG=BW_CFG_DEFAULT
BANK_PLACE_BANKS=lpm_result:18 BANK_PLACE_CORES=2`` on a die of 550 by
380 um with 5,956 cells, it meets the period by 230 ps on the path from a
tile select register through the read mux of 32 tiles and SECDED, in
7.0 min at a peak of 0.4 GB. The banks with 288 macros at that build (LPM node stages 2
and 3, ``lpm_node2:4`` and ``lpm_node3:5``, A1 R1 E1) were not placed.

6.1.5 Cycles merged on the route and ACL paths
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two cycles of the route path and two of the ACL branch were removed
without new logic in any timed path, so the stage rule above and the
placed figures still apply.

A trie level whose bank has a correction stage decodes the word straight
from that stage's register. The register that used to follow it had no
logic in front of it, so the decode cycle keeps the popcount, the
additions and the next bank's address mux of section 6.1.1, and starts
from the correction register instead of a copy of it. The key selects
move one cycle earlier with the key. This applies to level 0 in every
build, where the decode is two AND gates in front of the node-1 bank, and
to node banks 2 and 3 at BW_CFG_DEFAULT and 1 to 3 at BW_CFG_MAX.

Route selection settles the exception, both EM hits and the VRF default a
cycle ahead, when the EM result and the metadata arrive, and registers the
outcome. In the cycle of the LPM result only an AND gate and a two-input
select lie between the LPM output registers and the ECMP member bank
address. Every member bank is six 2048x39 macros in one tile with no
access stage in every build. The unit layouts time every input as arriving
a quarter period and the neighbour skew after the reference sink (section
2), which leaves room for the select and the wire from the LPM. At
2,777 ps the ``bw_ecmp`` layout at BW_CFG_MIN, whose member bank address
starts at the route input, has a worst setup slack of +785 ps, and the
whole priority of ``bw_route_sel`` has +920 ps (section 6).

The ACL walk reads its root word beside the parse result, two cycles before
the keys, with the version from the parse slot and the table from the
profile register of the key build. The keys join the walk at the level-0
node read, whose enable gains one AND with the key build's valid register.
The read enable and address of the root bank come from registers, as
before. This moves the end of the ACL branch two cycles earlier in every
build (doc/acl.rst section 3.1).

6.1.6 Trie walk loops placed alone
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the planned trie each node is held as two words at one row of two arrays
of its stage. The walk word holds ``ext_bmp``, ``ext_cnt`` and
``child_base`` (340 data bits), and the prefix word ``int_bmp``,
``int_cnt`` and ``res_base`` (339 data bits). At level 0 the walk word is
{``child_v``, ``child``} (21 bits) and the prefix word {``best_v``,
``best_res``}. Only the walk words lie on the serial chain of the lookup,
and the prefix words are read beside the walk with a fixed lag. A level
therefore takes as many cycles as the loop from a walk array's address
through the macro read, the tile read mux, SECDED and the rank decode to
the address of the next stage's walk array.

``make walk-place`` places that loop alone in the design
``bw_lpm_pnr_walk`` (``syn/lpm/bw_lpm_pnr_walk.sv``). The walk array of
one level is a ``bw_sram_1rw`` of the macro build with one address stage,
so the decode registers the next address straight into one copy for each
tile group. The decode output addresses the same array, which stands in
for stage s addressing stage s + 1 of the same geometry. The walk word is
decoded by ``bw_secded_dec`` and then, at a node level, the next row is
``child_base`` + ``ext_cnt[v >> 5]`` + the set ``ext_bmp`` bits of chunk
v >> 5 below bit v, with the child bit and the uncorrectable flag gating
the walk. The key selects of the stride byte v are decoded a cycle ahead
and registered beside the read, as in ``bw_lpm_stage``, and the popcount
is a tree of pairwise sums. Every input and output is registered. The
ports are listed in the following table.

======================  =========  ===============================================
Port                    Direction  Use
======================  =========  ===============================================
``init_i``              in         Initialization sweep of the array
``op_go_i``             in         Write or walk start, in place of the decode's
                                   address in that cycle
``op_we_i``             in         The operation writes
``op_addr_i``           in         Row of the write or start
``op_code_i``           in         Encoded word of a write
``stride_i``            in         Key byte v of the level
``walk_o``              out        Walk enable of the decode
``addr_o``              out        Next row of the decode
``sbe_o``, ``dbe_o``    out        SECDED flags of the walk word
======================  =========  ===============================================

The parameters of the design are listed in the following table. The
cycles of a level are counted from the group copies of the address to the
next copies.

==============  ==============================================================
Parameter       Value
==============  ==============================================================
``LEVEL``       0 for level 0, 1 for node stages 1 to 3, 4 for node stages
                4 to 15, each at the rows of its bank in the build
``CYCLES``      2: copies, then macro, tile read mux, SECDED and decode.
                3: the read stage of ``bw_sram_1rw`` after the mux within
                each tile group. 4: a second read stage after the mux
                across groups. 5: a correction register after SECDED
``LOCAL_RANK``  1 builds a node loop of 2 to 4 cycles with the rank add
                beside each tile group (section 6.1.6.3)
==============  ==============================================================

The build is set by the ``CFG`` parameter, which the flow and
``syn/bank_floorplan.py`` pass, and not by the ``BW_CONFIG`` define alone.
In the default build the deep geometry has a single tile group, so a
local rank loop there stops elaboration with the harness's own error.

The geometry of each loop at BW_CFG_MAX is listed in the following table.
The floorplan follows the rule of section 6.1.3 (``syn/bank_floorplan.py``
with ``--design bw_lpm_pnr_walk``), and the tile groups are those of
``bw_sram_1rw``.

=======================  =======  =========  =====  ======  ======  =================
Loop                     Rows     Code bits  Tiles  Groups  Macros  Die
=======================  =======  =========  =====  ======  ======  =================
Level 0                  262,144  27         128    8       128     880 by 890 um
Node stages 1 to 3       65,536   350        32     4       288     1,630 by 1,100 um
Node stages 4 to 15      16,384   350        8      2       72      850 by 590 um
=======================  =======  =========  =====  ======  ======  =================

The target runs the flow steps and the timing script of ``make bank-place``
with the same settings, except that ABC maps the loop with its speed
script. The first deep loop run, mapped with the area script and a popcount
written as a serial sum, failed by 2,571 ps after repair with 47 gates,
most of them of single drive, on its worst path, against 2,031 ps with the
speed script and the tree popcount. The variables of the target are listed in the
following table.

==========================  ================================================  ===========================
Variable                    Use                                               Default
==========================  ================================================  ===========================
``WALK_PLACE_CONFIG``       Build of every loop                               ``BW_CFG_MAX``
``WALK_PLACE_LOOPS``        Loops run, in order, each as                      ``walk_deep2:4:2
                            ``folder:level:cycles``, or                       walk_deep2_local:4:2:1
                            ``folder:level:cycles:1`` with the local rank     walk_node1_3:1:3
                            add                                               walk_level0_3:0:3``
``WALK_PLACE_CORES``        Threads of every flow step (``NUM_CORES``)        4
``WALK_PLACE_REPAIR``       Setup repair after the placed timing (0 or 1)     1
``WALK_PLACE_REPAIR_ARGS``  Bounds of ``repair_timing -setup``                ``-max_passes 10
                                                                              -max_iterations 500
                                                                              -repair_tns 1``
==========================  ================================================  ===========================

A run writes below ``build/walk_place/`` in a folder for its build, one
folder for each loop, with ``walk_floorplan.txt`` and ``walk_place.txt``
beside the flow work. The check of ``syn/report.py placed`` and the exit
code are those of ``make bank-place``. The address copies are counted as
address stage registers and the read stages as read stage registers,
among them the register after the mux across groups of a local rank loop.
The correction register of the five-cycle loop is named by synthesis after the
decoded node word, so the timing script counts no correction registers
there, and its paths are part of the register-to-register figure.

6.1.6.1 Walk loop figures
^^^^^^^^^^^^^^^^^^^^^^^^^

Every loop was placed at BW_CFG_MAX, one run at a time with other work on
the machine, on four threads, and the loops with the local rank add on
two. The runs are listed in the following table, with the cells after
buffering, the worst slack after buffering and after timing repair in
picoseconds at the slow corner with placement parasitics, and the wall
time and peak memory of the flow steps and the timing run as
``syn/report.py`` collects them. Each entry is run with ``make walk-place
WALK_PLACE_LOOPS=<entry>``, and a local rank entry with
``WALK_PLACE_CORES=2`` added.

============================  ==================  ======  ======  ========  ========  ========  =======
Entry                         Loop                Cycles  Cells   Buffered  Repaired  Run time  Peak
============================  ==================  ======  ======  ========  ========  ========  =======
``walk_deep2:4:2``            Stages 4 to 15      2       14,441  -2,477    -2,031    3.3 min   0.56 GB
``walk_deep3:4:3``            Stages 4 to 15      3       16,348  -1,124    -779      2.7 min   0.65 GB
``walk_deep4:4:4``            Stages 4 to 15      4       15,161  -801      -545      5.3 min   0.57 GB
``walk_deep5:4:5``            Stages 4 to 15      5       15,108  +609      +609      4.7 min   0.56 GB
``walk_deep2_local:4:2:1``    Stages 4 to 15,     2       20,974  +67       +67       5.0 min   0.69 GB
                              local rank add
``walk_node1_3:1:3``          Stages 1 to 3       3       56,940  -3,703    -3,315    6.9 min   1.25 GB
``walk_node1_4:1:4``          Stages 1 to 3       4       50,174  -1,761    -1,479    4.8 min   1.23 GB
``walk_node1_5:1:5``          Stages 1 to 3       5       50,398  +139      +139      5.9 min   1.23 GB
``walk_node1_local3:1:3:1``   Stages 1 to 3,      3       70,678  -1,099    -870      12.1 min  1.35 GB
                              local rank add
``walk_node1_local4:1:4:1``   Stages 1 to 3,      4       64,031  -835      -918      10.4 min  1.40 GB
                              local rank add
``walk_level0_2:0:2``         Level 0             2       16,560  -1,453    -1,225    3.6 min   0.70 GB
``walk_level0_3:0:3``         Level 0             3       16,327  +836      +836      2.6 min   0.70 GB
============================  ==================  ======  ======  ========  ========  ========  =======

The level-0 figure at three cycles is that of the worst register-to-register
path, and the reset input of the harness has +784 ps. The worst path of
each loop after repair is listed in the following table. Into copy means
the group copy of the next address.

============================  ===================================================================
Entry                         Worst path
============================  ===================================================================
``walk_deep2:4:2``            Tile select register, 8-tile read mux, SECDED, rank decode, into
                              copy (address bit 13)
``walk_deep3:4:3``            Group select register, mux across 2 groups, SECDED, rank decode,
                              into copy
``walk_deep4:4:4``            Second read stage, SECDED, rank decode, into copy
``walk_deep5:4:5``            Key select register, rank decode, into copy
``walk_deep2_local:4:2:1``    Tile select register, 4-tile read mux, mux across groups, SECDED,
                              into the single-bit error flag register (``sbe_o``)
``walk_node1_3:1:3``          Group select register, mux across 4 groups, SECDED, rank decode,
                              into copy (address bit 15)
``walk_node1_4:1:4``          Second read stage, SECDED, rank decode, into copy
``walk_node1_5:1:5``          Key select register, rank decode, into copy
``walk_node1_local3:1:3:1``   Chunk register of a group, rank add, repeaters along the group,
                              into the address of its far macro
``walk_node1_local4:1:4:1``   Chunk register of a group, rank add, repeaters along the group,
                              into the address of its far macro
``walk_level0_2:0:2``         Tile select register, 128-tile read mux, SECDED, into copy
``walk_level0_3:0:3``         Group select register, mux across 8 groups, SECDED, into copy
============================  ===================================================================

In every loop without the local rank add the paths into the macros meet
the period, by at least +1,127 ps at the deep geometry, +173 ps at stages 1
to 3 (a chip enable of a far group) and +1,446 ps at level 0. Each of
these loops therefore fails, where it fails, in the cycle that ends in
the copies. The loops with the local rank add are described in section
6.1.6.3.

On the two-cycle deep path, which arrives after 4,758 ps, the tile select
register drives the mux of its macro column through a buffer tree (about
650 ps), the mux and the wire to the SECDED logic take about 850 ps, the
syndrome and correction about 1,100 ps, and the chunk select, popcount,
both adds and the address select about 2,050 ps. From a register, SECDED
and the rank decode take about 3.3 ns and the rank decode alone about
2.1 ns (23 gates from the key selects in the five-cycle loop), which is
why the deep loop still fails with the read register of three cycles
and the second read register of four, and meets the period only when the
correction register separates them. At stages 1 to 3 the mux across four
groups on a 1,630 um die adds about 2.2 ns of repeaters (46 buffers) to a
path that arrives after 6,046 ps, and five cycles are needed as well.
The five-cycle loops meet by +609 and +139 ps, and the correction register
of the stage-1 loop reaches its copies with +229 ps (a query of the same
database). At level 0 the decode is two gates, and
the 128-tile mux alone takes 2.4 ns of repeaters, so it needs its read
stage and three cycles.

6.1.6.2 Prefix and result arrays
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The prefix arrays and the result array are read off the serial chain and
were placed as plain banks with ``make bank-place``, each at the stages
that ``geometry_stages`` gives its geometry. A prefix array is the node
bank of its stage with the 339-bit prefix word (entry
``folder:bank:339``). The runs are listed in the following table, in the
same units as above, the bank mapped with ABC's area script as in section
6.1.4 unless marked.

===========================  ==============  ==========  =========  ======  ========  ========  ========  =======
Entry                        Array           Macros      Stages     Cells   Buffered  Repaired  Run time  Peak
===========================  ==============  ==========  =========  ======  ========  ========  ========  =======
``lpm_prefix4:6:339``        Prefix, stages  72, 8       A1         24,190  -1,328    -868      4.6 min   0.62 GB
                             4 to 15         tiles
``lpm_prefix4_speed:6:339``  The same, ABC   72, 8       A1         25,372  -553      -371      4.5 min   0.63 GB
                             speed script    tiles
``lpm_prefix1:3:339``        Prefix, stages  288, 32     A1 R1 E1   61,572  -1,362    -952      7.9 min   1.28 GB
                             1 to 3          tiles
``lpm_result:18``            Result          64, 64      R1         10,053  +816      +816      2.0 min   0.50 GB
                                             tiles
``lpm_prefix4_r1:58:339``    Prefix, stages  72, 8       A1 R1      25,601  +81       +81       3.9 min   0.63 GB
                             4 to 15         tiles
``lpm_prefix1_r2:55:339``    Prefix, stages  288, 32     A1 R2 E1   59,919  -695      -468      7.0 min   1.27 GB
                             1 to 3          tiles
===========================  ==============  ==========  =========  ======  ========  ========  ========  =======

The speed-script run was made with ``BANK_PLACE_ABC_AREA=0``. Both deep
prefix runs fail from a tile select register through the 8-tile read mux
and SECDED of the 349-bit code word into the error flags of the read
return, and out of a macro by 405 and 21 ps. The stage-1 prefix bank fails
from a group select register of its read stage through the mux across four
groups and SECDED into the correction stage. The result bank meets the
period on every path, by +816 ps into a macro address and +920 ps out of
its read stage.

The last two runs place the prefix arrays with the stages that
``lpm_array_stages`` gives them in the RTL, each under its own bank number
(58 for stage 4, 55 for stage 1), two threads at a time beside other work.
The deep prefix array with its read stage meets the period, its worst path
from a group select register through the mux across groups and SECDED into
the error flag of the read return (+81 ps). The stage-1 prefix array with
two read stages and its correction stage fails by 468 ps after repair,
from the last read register through the syndrome of the 349-bit word into
the uncorrectable flag of the correction stage, over 341 correction
registers. A correction stage that forms the syndrome in a cycle of its own
was not built.

6.1.6.3 Rank add beside each tile group
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The deep loop failed at two cycles, so the rank add was moved beside the
tile groups (``LOCAL_RANK``). Software keeps the children of every node
inside one macro tile, so the tile and its group come from ``child_base``
alone. In the read cycle the decode only selects the masked chunk of
``ext_bmp`` and the count of ``ext_cnt``, and each tile group registers
that chunk, the count, the row and tile of ``child_base``, and its own
walk enable. In the cycle that drives the macros each group adds the
popcount and the count to the row (11 bits) beside its macros. Each group
is a ``bw_sram_1rw`` of its own without address stages, and the harness
muxes the groups on a registered copy of the group enables for each macro
column. The floorplan rule gives each column slice of a group a block of
its own.

The walk enable of the next level (the group enables and the read flag)
does not wait for SECDED to finish. The uncorrectable flag is registered
beside the read flags and stops the walk one level later. The level after
an uncorrectable word is therefore still read, at the address decoded from
that word, and the walk ends at the decode of that level, so the walk
result must carry the flag of the level before it. ``dbe_o`` still reports
the flag of every word. The child bit is read from the raw bitmap and
inverted when the syndrome equals the check position of bit v of
``ext_bmp``. That position is looked up from the key byte a cycle ahead,
beside the key selects. The result equals the corrected bit for every code
word, so the walk enable waits for the syndrome and a 9-bit compare
instead of the correction of the whole word. The chunk, count and row
still take the corrected word. The loops without the local rank add are
unchanged.

At stages 1 to 3 the loop was built at three and four cycles. Each group's
wrapper has the read stage of ``bw_sram_1rw`` after its mux within the
group, and the four-cycle loop adds a register after the mux across
groups. The last cycle holds SECDED, the child bit, the chunk and count
selects and the walk enable into the group registers. The floorplan rule
gives the 36 column slices blocks of four by two macros, nine across, so
each group fills one band across a die of 1,360 by 1,460 um.

The deep loop meets the period at two cycles with 20,974 cells, against
-114 ps after repair before the two changes, and repair finds nothing to
do. Its worst path ends in the single-bit error flag register of the
harness. The worst slack into each loop register of the three loops, in
picoseconds before repair from a query of the placed database, is listed
in the following table.

==================  ==========  ===========  ===========
Endpoint            Deep, 2     Stages 1 to  Stages 1 to
                    cycles      3, 3 cycles  3, 4 cycles
==================  ==========  ===========  ===========
Group enables       +185        -730         +501
Read flag           +171        -618         +742
Uncorrectable flag  +105        -904         +531
Chunk               +98         -830         +398
Count               +97         -745         +713
Row                 +184        -671         +612
Macro address       +585        -1,099       -835
==================  ==========  ===========  ===========

A deep run with only the first change (the child bit still taken from
the corrected word) failed by 203 ps after repair (22,590 cells, 3.6 min,
0.61 GB), from a tile select register through the read mux, the mux
across groups and the correction of SECDED to the child bit and the group
enable.

At stages 1 to 3 neither loop meets the period. In the four-cycle loop
every loop register meets, and the loop fails only into the macros. The
rank add takes about 1.6 ns, and the address then runs through a chain of
36 repeaters along the 72 macros of the group, 1,324 um wide, which takes
about 2.0 ns. The write data, write enable and chip enable of the
macros, which come from one initialization register of the harness without
a copy for each group, fail by 492, 137 and 127 ps. In the three-cycle loop
the cycle of the mux across four groups and SECDED also fails. Repair made
the four-cycle address path worse (-835 ps to -918 ps). Both loops were
also placed before the change to the child bit, at -647 and -1,006 ps
after repair, and their macro addresses failed then as well. A floorplan
that keeps each group compact, or a copy of the rank add for each part of
a group, has not been built or placed.

``bw_lpm_stage`` stops the walk one level after an uncorrectable word as
the harness does (LPM section 7), and takes the child bit from the
corrected word. That gives the same bit, but the RTL does not have the
syndrome compare of the placed loop, and the LPM unit has not been placed
in this form.

6.1.6.4 Stage counts for the split node
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The stages that the placed figures support for each array at BW_CFG_MAX
are listed in the following table (A address, R read, E correction).
The walk arrays take the stages of their loop and are decoded in the
cycle after the last of them, and the prefix and result arrays take the
stages of a plain bank.

=======================  =============  ============  ==============================================
Array                    Macros, tiles  Stages        Source
=======================  =============  ============  ==============================================
Walk, level 0            128, 128       A1 R1         ``walk_level0_3:0:3`` meets, three cycles
Walk, stages 1 to 3      288, 32        A1 R2 E1      ``walk_node1_5:1:5`` meets, five cycles. With the
                                                      rank add beside each group three and four
                                                      cycles fail, by 870 and 918 ps after repair
Walk, stages 4 to 15     72, 8          A1 R2 E1, or  ``walk_deep5:4:5`` meets, five cycles.
                                        A1 with the   ``walk_deep2_local:4:2:1`` meets, two cycles with
                                        rank add      the rank add beside each group (+67 ps)
Prefix, stages 1 to 3    288, 32        A1 R2 E1      ``lpm_prefix1_r2:55:339`` fails by 468 ps into
                                                      the correction stage (-952 with A1 R1 E1)
Prefix, stages 4 to 15   72, 8          A1 R1         ``lpm_prefix4_r1:58:339`` meets (+81 ps), A1
                                                      alone failed
Result                   64, 64         R1            ``lpm_result:18`` meets
=======================  =============  ============  ==============================================

With these stages the walk takes 3 + 3 x 5 + 12 x 5 = 78 cycles, or
3 + 3 x 5 + 12 x 2 = 42 with the rank add beside each group at stages 4
to 15, against the 70 cycles of the 16 trie levels of the earlier unit at
BW_CFG_MAX. These counts differ from the rule of ``geometry_stages``, which
counts macros and tiles only and gives R1 for the level-0 walk array, A1
R1 E1 for the stage-1 arrays and A1 for the deep arrays. The RTL takes the
stages of this table with the rank add beside each group, from
``lpm_array_stages`` of ``bw_pkg`` (LPM section 4.2), so the walk takes 42
cycles at BW_CFG_MAX.

With the family arrays of LPM section 1, the IPv6 arrays of stages 1 to 3
have the deep geometry (72 and 72 macros, A1 and A1 R1) and the IPv6 walk
takes 3 + 14 x 2 = 31 cycles to its last access. The IPv4 prefix arrays of
288 macros take A1 R3 E1, a read stage more than the placed A1 R2 E1, from
the IPv4 walk's spare cycles, and LAT_LPM is 38 at BW_CFG_MAX. Section
6.1.6.5 gives the placed figures of these forms.

6.1.6.5 Family arrays and the ACL level loop
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The forms that the family split and the shorter ACL level brought were
placed alone at BW_CFG_MAX, slow corner, with placement parasitics, after
setup repair. The IPv6 arrays of stages 1 to 3 were not placed, because
their rows, width, tiles, macros and stages equal those of the deep arrays
(16,384 rows, 72 macros of 2048x39 in 8 tiles, A1 for the walk array and
A1 R1 for the prefix array). The results are given in the following
table.

=======================  ==========  ==========  =================================================
Loop or array            Buffered    Repaired    Worst path
=======================  ==========  ==========  =================================================
IPv4 prefix, stage 1,    -288 ps     -57 ps      Last read register through the syndrome of the
A1 R3 E1                                         349-bit word into the correctable flag, 29 cells
                                                 (-468 ps with A1 R2 E1). Every macro pin meets
Deep walk loop, two      -346 ps     -243 ps     Tile select register through the read mux, 13
cycles, child bit from                           repeaters, the syndrome and the correction into
the corrected word (the                          the walk stop register
RTL's form)
Deep walk loop, two      -162 ps     +1 ps       Uncorrectable flag output of the harness
cycles, child bit from
raw bitmap and syndrome
ACL level loop, four     -685 ps     -574 ps     Node macro through the four-tile mux and the
cycles                                           SECDED of the 416-bit node word into the damage
                                                 flag. Before repair the child select into the
                                                 write enables of the descriptor flops is -581 ps,
                                                 and the row path (descriptor SECDED, field
                                                 select, mix, base add) meets by +349 ps
=======================  ==========  ==========  =================================================

The runs were ``make bank-place BANK_PLACE_BANKS=lpm_prefix1_r3:55:339``
(8.0 min, 1.29 GB), ``make walk-place`` with ``walk_deep2_local_corr:4:2:1:0``
and ``walk_deep2_local:4:2:1`` (5.4 min each, 0.63 GB) and ``make lpm-stage
LPM_STAGE_DESIGNS=bw_acl_pnr_loop`` (7.6 min, 1.12 GB), the last on the
harness ``syn/acl/bw_acl_pnr_loop.sv``, one level with its node, hash and
descriptor banks and only the pointer fed back. The ACL level at that build
has a node bank of 44 macros with no stage, a hash bank of 20 macros and
the descriptors in flops, so it takes max(1 + 2, 1 + 1 + 1 + 1) = 4 cycles.

The deep loop of the RTL does not close at two cycles in its form, and the
form that closes needs the raw code word of the walk array out of
``bw_tbl_bank``, which the RTL does not have yet. A read stage on the ACL
node banks would keep the level at four cycles (L_N + 2 against
L_D + L_H + 2) and take the failing path off the node macros; it has not
been built. The IPv4 prefix array needs the syndrome in a cycle of its own.
These are listed as misses in the README.

6.2 Units laid out as submodules
--------------------------------

The parser, LPM, EM, ACL walk, ACL bucket and update units exceed 40,000
cells at BW_CFG_MIN (section 5.3) and are each laid out as their
submodules, at the sizes of that build. A submodule is elaborated with
exactly the parameters that its unit gives it. Where these are more than
``CFG``, a wrapper in ``syn/sub/`` named ``bw_<unit>_pnr_<part>`` sets them
and passes every port straight through. The parts of ``bw_update`` get
``CFG`` and otherwise their own default values and are laid out under their
own names, and so are the key line of the ACL bucket
(``bw_acl_bucket_key``) and the entry and result registers of the parser
(``bw_hdr_entry``, ``bw_hdr_result``), whose type parameters default to
those of ``bw_top``. The slot compare ``bw_acl_match`` has no parameters,
so its eight instances are the same module with the same logic, and one
design (``bw_acl_bucket_pnr_match``) stands for all of them. The read
return slices of the ACL walk and bucket (``bw_acl_walk_ret``,
``bw_acl_bucket_ret``) take only the type of the read return and the
number of slices, both at their default values, so the three instances of
each are the same logic and are laid out once under their own names. So
are the five read return slices of the LPM unit (``bw_lpm_ret``) and the
read return merge of the EM flow table (``bw_em_ret``). The EM flow table
gives each of its two choice banks and its stash an entry compare
(``bw_em_match``). The three differ only in their entry count, ``EM_WAYS``
for a bank and ``CFG.em_stash`` for the stash, which are equal in every
build, so one design (``bw_em_pnr_flow_match``, a wrapper that gives the
flow entry type) stands for all three.

A submodule that its unit repeats has one wrapper, which takes the number
of the instance as a parameter. The flow passes that parameter beside
``CFG`` as a top-level parameter, with its value from the make variable
``BW_INDEX`` (``syn/config.mk``). A wrapper with two index parameters takes
both values in ``BW_INDEX``, joined by an underscore in the order that
``BW_INDEX_PARAM`` lists them, and its run is named after both (an entry
``design:4_1`` runs in ``design_4_1``). The wrappers are listed in the
following table.

==========================  =========  ===========  ========================================
Wrapper                     Parameter  Values       Instance in the unit
==========================  =========  ===========  ========================================
``bw_hdr_parse_pnr_step``   STEP       1 to 8       ``g_step[STEP].u_step``
``bw_lpm_pnr_node``         STAGE,     1 to 3, 0;   ``g_walk[IPV6].g_stage[STAGE].u_stage``
                            IPV6       1 to 15, 1
``bw_em_pnr_flow_choice``   CHOICE     0, 1         ``u_flow.u_choice0``,
                                                    ``u_flow.u_choice1``
``bw_acl_walk_pnr_level``   LEVEL      0 to 7       ``g_level[LEVEL].u_level``
``bw_acl_bucket_pnr_bank``  SLOT       0 to 7       ``g_bank[SLOT].u_bank``
==========================  =========  ===========  ========================================

``PNR_SUBMODULES`` in the Makefile lists the layouts, smallest first by
estimated cells and the level-0 bank last, and ``make pnr
PNR_UNITS='$(PNR_SUBMODULES)'`` runs them one by one. An entry
``design:index`` lays out one instance of a wrapper. Its work folder and
its reports are named after the instance, while its netlist keeps the
module name of the wrapper. For example, ``make pnr
PNR_UNITS=bw_lpm_pnr_node:4_1`` lays out IPv6 node stage 4 in
``build/pnr/bw_lpm_pnr_node_4_1``, and ``syn/report.py`` reads its results
there under the name ``bw_lpm_pnr_node_4_1``. The stand-ins, port counts
and figures of the LPM designs below are those of the RTL before the walks
of the two families were split, whose stage wrapper had STAGE alone.

Instances that differ only in a bank number or in a bit select are laid out
once, and one of them stands for the others, as listed in the following
table. Their elaborated designs (the flow's ``read_slang`` at BW_CFG_MIN
and BW_CFG_MAX, then ``proc`` and ``flatten``) have the same cells, and
only the connections named in the table differ. The bank number sets the
``slot_i.mask`` bit that starts maintenance, the constant that the
operation bank is compared with and the bank field of the read return and
of the error. Generic-gate counts (``synth -flatten -noabc`` at BW_CFG_MIN)
are given for the instance laid out and for others.

=============================  ===========  ================================  ===============
Layout                         Stands for   What differs                      Generic cells
=============================  ===========  ================================  ===============
``bw_lpm_pnr_node:4``          Stages 5     Bank number, and the byte of the  23,755 (stages
                               to 14        destination that the stride       9 and 14:
                                            decode reads                      23,756, 23,754)
``bw_acl_walk_pnr_level:0``    Levels 1     Node and hash bank numbers        24,738 (levels
                               to 7                                           5 and 7:
                                                                              24,717, 24,730)
``bw_acl_bucket_pnr_bank:0``   Slots 1      Bank number                       11,157 (slots 3
                               to 7                                           and 7: 11,158,
                                                                              11,157)
``bw_em_pnr_flow_choice:0``    Choice 1     Bank number (21, 22)              16,369 (both)
=============================  ===========  ================================  ===============

The other instances differ in structure and are each laid out. Stage 15 is
the last stage of both address families, so its walk output is constant
and the child position register (256 flops) with its decode and compare
is removed (22,819 generic cells). Stage 3 ends the IPv4 walk, so its walk output also
depends on the IPv6 flag, which that of stage 2 does not (22,395 against
22,474 generic cells). Stages 1 to 3 have banks of their own sizes (2,048,
4,096 and 4,096 rows at BW_CFG_MIN, against 1,024 from stage 4). Every
parser step takes a window of a different width, so the eight steps are
laid out apart.

The timing and area of a layout are taken for the instances that it
stands for, but its netlist is not, because the bank number and the bit
selects are part of its logic. A netlist is therefore only put in place of
the instance that was laid out (section 8).

The logic of a unit's own file is laid out as the unit's glue design
(``bw_<unit>_pnr_glue``), a wrapper around the unit. ``syn/cut.tcl``
flattens it, removes the submodules named by ``BW_CUT_MODULES`` and turns
their pins into ports, as ``syn/glue.tcl`` does for ``bw_top_glue``
(section 4). A port bit that would only carry a signal from one port to
another is then removed, so that the nets between two submodules, or
between a unit port and a submodule, run between the blocks and not
through the glue. The ports of a glue design are single bits with plain
names (``slot_i[3]`` becomes ``slot_i_3_``). The parser glue is cut
around its entry and result registers as well as its steps, because with
them it had 5,648 port bits (1,178 from the beat, 2,159 to step 1, 1,088
from step 8, 1,087 to the parse result and 134 of the slot), and its
router did not finish on the build machine (section 7). It keeps only the
slot delay line. Of the 3,340 port bits of ``bw_hdr_entry``, 1,084 are
outputs that synthesis ties to a constant, because the walk starts with an
empty accumulator (1,051 bits) and most walk fields at fixed values (33
bits). The EM flow table exceeds 40,000 cells by itself (about 69,000)
and is split again into its two choice banks, its stash, their entry
compares, its read return merge and its own glue.
The host table (about 36,500 cells) is one design. The ACL root bank (32
rows in flops) stays in the walk glue beside the root pointer register that
it feeds.

The layouts are listed in the following table, each with the instances
that it stands for, and the figures are those of one instance. The
parameters leave out
``CFG``, which every design but the header steps and the ACL slot compare
takes from the build, and the type parameters, which are those of
``bw_top``. Ports are the port bits of the elaborated design, for a glue
design after the cut. Cells are estimated from a Yosys count of each
design without ABC (``synth -noabc -run :check``), scaled by the ratio of
the unit's synthesized cells (section 5.3) to the sum of the counts of all
its instances. That ratio is 1.55 for the parser, 1.22 for the LPM unit,
1.01 for the EM unit, 1.24 for the ACL walk, 1.48 for the ACL bucket and
1.72 for the update unit. Utilization is in percent and follows the pin
rule of section 6, with the cell area taken as the estimated cells times
the unit's synthesized area per cell, plus the macros. The designs with
macros in rows take the channel rule of section 6 instead.

=================  ==============================  ==========================  =========================  ======  ======  ========================  =====
Unit               Design                          Instances covered           Parameters                 Ports   Cells   Macros                    Util.
=================  ==============================  ==========================  =========================  ======  ======  ========================  =====
``bw_hdr_parse``   ``bw_hdr_parse_pnr_step:1``     ``g_step[1].u_step``        STEP 1                     4,208   19,700  none                      18
``bw_hdr_parse``   ``bw_hdr_parse_pnr_step:2``     ``g_step[2].u_step``        STEP 2                     3,936   18,400  none                      18
``bw_hdr_parse``   ``bw_hdr_parse_pnr_step:3``     ``g_step[3].u_step``        STEP 3                     3,712   16,800  none                      18
``bw_hdr_parse``   ``bw_hdr_parse_pnr_step:4``     ``g_step[4].u_step``        STEP 4                     3,584   16,000  none                      18
``bw_hdr_parse``   ``bw_hdr_parse_pnr_step:5``     ``g_step[5].u_step``        STEP 5                     3,408   15,100  none                      21
``bw_hdr_parse``   ``bw_hdr_parse_pnr_step:6``     ``g_step[6].u_step``        STEP 6                     3,136   13,700  none                      21
``bw_hdr_parse``   ``bw_hdr_parse_pnr_step:7``     ``g_step[7].u_step``        STEP 7                     2,896   12,300  none                      21
``bw_hdr_parse``   ``bw_hdr_parse_pnr_step:8``     ``g_step[8].u_step``        STEP 8                     2,552   9,500   none                      21
``bw_hdr_parse``   ``bw_hdr_entry``                ``u_entry``                                            3,340   2,900   none                      4
``bw_hdr_parse``   ``bw_hdr_result``               ``u_result``                                           2,224   1,700   none                      6
``bw_hdr_parse``   ``bw_hdr_parse_pnr_glue``       ``u_slot_delay``                                       136     1,000   none                      40
``bw_lpm``         ``bw_lpm_pnr_node:1``           ``g_stage[1].u_stage``      STAGE 1, DEPTH 2,048       2,115   28,000  18 ``fakeram7_2048x39``   25
``bw_lpm``         ``bw_lpm_pnr_node:2``           ``g_stage[2].u_stage``      STAGE 2, DEPTH 4,096       2,116   28,900  36 ``fakeram7_2048x39``   25
``bw_lpm``         ``bw_lpm_pnr_node:3``           ``g_stage[3].u_stage``      STAGE 3, DEPTH 4,096       2,116   28,900  36 ``fakeram7_2048x39``   25
``bw_lpm``         ``bw_lpm_pnr_node:4``           ``g_stage[4].u_stage`` to   STAGE 4, DEPTH 1,024       2,114   30,600  12 ``fakeram7_256x256``   25
                                                   ``g_stage[14].u_stage``
``bw_lpm``         ``bw_lpm_pnr_node:15``          ``g_stage[15].u_stage``     STAGE 15, DEPTH 1,024      2,114   29,400  12 ``fakeram7_256x256``   25
``bw_lpm``         ``bw_lpm_pnr_l0_bank``          ``u_l0_bank``               BANK 2, DEPTH 262,144,     1,698   10,200  256 ``fakeram7_2048x39``  40
                                                                               DATA_W 42
``bw_lpm``         ``bw_lpm_pnr_result_bank``      ``u_res_bank``              BANK 18, DEPTH 8,192,      1,669   1,100   4 ``fakeram7_2048x39``    40
                                                                               DATA_W 18
``bw_lpm``         ``bw_lpm_ret``                  ``g_ret[0].u_ret`` to                                  2,897   2,000   none                      3
                                                   ``g_ret[4].u_ret``
``bw_lpm``         ``bw_lpm_pnr_glue``             Level-0 registers and                                  1,190   2,400   none                      40
                                                   decode, result read and
                                                   output registers, ECC
                                                   events
``bw_em``          ``bw_em_pnr_host``              ``u_host``                  ``bw_em_host_t``, AW 7,    2,000   36,500  8 ``fakeram7_256x256``    25
                                                                               STASH 4, banks 19, 20, 23
``bw_em``          ``bw_em_pnr_flow_choice:0``     ``u_flow.u_choice0``,       CHOICE 0 (BANK 21),        2,951   17,500  8 ``fakeram7_256x256``    20
                                                   ``u_flow.u_choice1``        DEPTH 128, DATA_W 325,
                                                                               COLS 4
``bw_em``          ``bw_em_pnr_flow_stash``        ``u_flow.u_stash``          BANK 24, ENTRIES 4,        2,944   17,500  none                      40
                                                                               DATA_W 325
``bw_em``          ``bw_em_pnr_flow_match``        ``u_flow.u_match_c0``,      ``bw_em_flow_t``,          1,699   3,000   none                      34
                                                   ``u_flow.u_match_c1``,      ENTRIES 4
                                                   ``u_flow.u_match_stash``
``bw_em``          ``bw_em_ret``                   ``u_flow.u_ret``                                       3,196   1,100   none                      2
``bw_em``          ``bw_em_pnr_flow_glue``         ``u_flow`` read stage key   ``bw_em_flow_t``, AW 7,    1,585   1,700   none                      16
                                                   and flags, select stage     STASH 4, banks 21, 22, 24
``bw_em``          ``bw_em_pnr_glue``              Result merge,                                          2,971   2,400   none                      6
                                                   ``u_result_delay``, ECC
                                                   events
``bw_acl_walk``    ``bw_acl_walk_pnr_level:0``     ``g_level[0].u_level`` to   LEVEL 0                    2,499   32,200  12 ``fakeram7_256x256``   25
                                                   ``g_level[7].u_level``
``bw_acl_walk``    ``bw_acl_walk_ret``             ``g_ret[0].u_ret`` to                                  2,670   2,600   none                      0.3
                                                   ``g_ret[2].u_ret``
``bw_acl_walk``    ``bw_acl_walk_pnr_glue``        ``u_root_bank``, root read                             2,443   4,600   none                      17
                                                   and pointer registers,
                                                   output, ECC events
``bw_acl_bucket``  ``bw_acl_bucket_pnr_bank:0``    ``g_bank[0].u_bank`` to     SLOT 0 (BANK 42),          2,108   16,600  8 ``fakeram7_256x256``    20
                                                   ``g_bank[7].u_bank``        DEPTH 1,024, DATA_W 460
``bw_acl_bucket``  ``bw_acl_bucket_pnr_match``     ``g_slot[0].u_match`` to    none                       826     4,500   none                      40
                                                   ``g_slot[7].u_match``
``bw_acl_bucket``  ``bw_acl_bucket_key``           ``u_key``                                              655     970     none                      40
``bw_acl_bucket``  ``bw_acl_bucket_ret``           ``g_ret[0].u_ret`` to                                  2,403   2,800   none                      0.3
                                                   ``g_ret[2].u_ret``
``bw_acl_bucket``  ``bw_acl_bucket_pnr_glue``      Rule read, priority                                    777     2,100   none                      40
                                                   select, ECC events
``bw_update``      ``bw_update_axi``               ``u_axi``                   AXI_ID_W 4, AXI_AW 16      636     16,000  2 ``fakeregfile_64x64``   40
``bw_update``      ``bw_update_cmd``               ``u_cmd``                                              1,044   6,500   none                      40
``bw_update``      ``bw_update_exec``              ``u_exec``                                             4,427   19,000  none                      18
``bw_update``      ``bw_update_pnr_glue``          Epoch, drain counters,                                 237     1,200   none                      40
                                                   status and events
=================  ==============================  ==========================  =========================  ======  ======  ========================  =====

The designs are synthesized with the settings of section 1. The settings of
section 4 that name a unit (``-noshare``, the ABC area script and the kept
modules) do not apply to them. No design is above 40,000 cells, and the
largest is the EM host table (about 36,500). The glue of ``bw_acl_bucket``
keeps the rule read registers, the three select rounds and the collection
of the ECC events. The select rounds are a small part of it, so they have no
module of their own. As a generic-gate estimate without the ASAP7 library,
Yosys mapped the slot compare to 2,158 gates, 484 of them flops (the flow's
``read_slang`` at BW_CFG_MIN, then ``synth -top <design> -flatten``).

The glue designs of the LPM unit and of the EM flow table had 15,555 and
7,511 port bits (the flow's ``read_slang`` at BW_CFG_MIN, then
``syn/cut.tcl``, where the table above had 15,626 from an earlier count of
the LPM glue). The LPM glue merged the read returns of the 17 banks, and the
flow glue merged the returns of the two choice banks and the stash and
registered their bucket words for the key compare. The LPM unit now merges
its returns in five bit slices of 160 bits, each a module of its own
(``bw_lpm_ret``), which also takes the valid bits of the 17 returns, so that
a return enters a slice only while it is valid, as it entered the merge of
whole returns. The flow table merges its three returns in ``bw_em_ret``, and
the read and match stages of each source, from the read register of its
entries to their compare registers, form ``bw_em_match``. The key and
version registers of the read stage, the lookup flags and the select stage
stay in the flow glue, which drives the key and version of all three
compares and takes their match registers. The port bits of the glue designs
before and after the change are grouped in the following table.

=====================================  ======  ======  ========  ========
Port group                             LPM     LPM     EM flow   EM flow
                                       before  after   before    after
=====================================  ======  ======  ========  ========
Bank read returns and ``rd_ret_o``     14,382  17      3,196     none
Bank read words and flags              22      22      3,912     none
Key and version to the compares        none    none    none      918
Match registers from the compares      none    none    none      264
Bank error events and addresses        374     374     none      none
Node stage 1 inputs, stage 15 outputs  280     280     none      none
Results (``slot_o``, ``lpm_o``,        93      93      22        22
``hit_o``, ``route_o``, ``dbe_o``)
``ecc_evt_o``, ``done_o``              201     201     61        61
Other unit inputs                      199     199     314       314
Bank controls                          4       4       6         6
Total                                  15,555  1,190   7,511     1,585
=====================================  ======  ======  ========  ========

The returns that the LPM glue keeps are the padding of the last slice, one
zero bit from each bank, which gives it 17 constant port bits. A slice
design takes 160 bits and the valid bit of every bank and gives 160 merged
bits (2,897 port bits). The EM merge takes the three whole returns (3,196
port bits), and an entry compare takes the four entries of its source, the
key and the version and gives its match registers (1,699 port bits). Every
boundary of a compare has a register on one side. For these designs and the
two glues, the table gives the cells of the flow's synthesis at BW_CFG_MIN,
and their utilization follows from its area, because the count without ABC
is far off for them. A slice counts 5,280 generic cells and synthesizes to
2,049 cells of 242 um2, mostly ``AO22`` cells for the valid gates, and the
EM merge counts 3,994 and synthesizes to 1,066 cells of 162 um2. At the 11
percent that the count gives the EM merge, the pin placer found its die too
small for its 3,196 pins (PPL-0024). The LPM glue counts 1,479 generic
cells and synthesizes to 2,359 cells of 484 um2, most of it flops. The EM
flow glue and its entry compare count 906 and 3,845 and synthesize to 1,670
cells of 318 um2 and 3,016 cells of 744 um2.

The glue designs of the ACL walk and the ACL bucket had 8,817 and 10,895
port bits (the flow's ``read_slang`` at BW_CFG_MIN, then ``syn/cut.tcl``),
most of them the read returns of the banks, which the glue merged, and in
the bucket the key, whose register in the glue drove the key pins of all
eight slot compares. Each unit now merges its read returns in three bit
slices of 267 bits, each a module of its own (``bw_acl_walk_ret`` with the
root and the eight levels as sources, ``bw_acl_bucket_ret`` with the eight
leaf banks), and the key delay and key register of the bucket form
``bw_acl_bucket_key``, whose one output drives the eight compares. The port
bits of the glue designs before and after the change are grouped in the
following table.

=====================================  ======  ======  =======  =======
Port group                             Walk    Walk    Bucket   Bucket
                                       before  after   before   after
=====================================  ======  ======  =======  =======
Bank read returns and ``rd_ret_o``     7,191   817     7,191    16
Key to the slot compares               none    none    2,616    none
Level 0 inputs and level 7 outputs     515     515     none     none
Bank error events and addresses        352     352     176      176
``walk_o``, ``slot_o``, ``acl_o``      420     420     42       42
``ecc_evt_o``, ``done_o``              202     202     210      210
Other unit inputs                      137     137     348      21
Slot compare and bank controls         none    none    312      312
Total                                  8,817   2,443   10,895   777
=====================================  ======  ======  =======  =======

The returns that the glue keeps are those of the walk's root bank, which
stays in the glue, and the padding of the last slice, two zero bits from
each source, which gives the glue designs 18 and 16 constant port bits. A
slice design takes 267 bits from every source and gives 267 merged bits
(2,670 port bits in the walk, 2,403 in the bucket). The cells of the new
designs are estimated by the rule of this section with the ratios 1.24 and
1.48 above. A slice is an OR of nine or eight sources per bit (2,136 and
1,869 generic cells), which ABC is likely to map to fewer cells than the
unit ratio gives.

A path that crosses from one design into another without a register at the
boundary is not proved by the two designs passing alone. Each design times
its part of the path against the port delays of section 2, which leave each
of the two designs the period less a quarter period and the skew, more than
one period together. ``make boundary`` (``syn/boundary.py``) finds these
paths at BW_CFG_MIN. It elaborates each design of ``PNR_SUBMODULES`` as the
flow reads it (the flow's ``read_slang``, and ``syn/cut.tcl`` for a glue
design), maps it to generic gates and to flops without enables, and classes
every port bit by what it meets first: a flop or RAM macro (registered),
logic or another port (combinational), or nothing (a constant output or an
unused input). It then elaborates each unit with the laid-out instances kept
as boxes and lists every net bit that leaves one design and enters another.
A crossing bit is untimed when its driving port is combinational and its
receiving port reaches logic before a flop or macro. An instance takes the
classes of the layout that stands for it. Every glue port bit gets the same
class inside its unit as alone. The run takes about two minutes, at most two
Yosys processes at once and at most 726 MB in one, and writes
``build/boundary/boundary.txt`` with the port bits of each design and the
crossings by signal. The paths between units, at the unit ports, are not
part of it.

The crossings are listed in the following table, from ``make boundary`` at
BW_CFG_MIN, for each pair of designs with the number of instance pairs, the
crossing bits, the untimed bits and the signals of the untimed bits. A bit
that is not untimed is registered in the driving or the receiving design,
or carries no path (a constant or an unused bit).

=================  ================================  ================================  =====  ======  =======  ================================
Unit               Driving design                    Receiving design                  Pairs  Bits    Untimed  Untimed signals
=================  ================================  ================================  =====  ======  =======  ================================
``bw_hdr_parse``   ``bw_hdr_parse_pnr_glue``         ``bw_hdr_parse_pnr_step:1``       1      1,078   0
``bw_hdr_parse``   ``bw_hdr_parse_pnr_step:1`` to    the next step                     7      12,057  0
                   ``:7``
``bw_hdr_parse``   ``bw_hdr_parse_pnr_step:8``       ``bw_hdr_parse_pnr_glue``         1      1,088   0
``bw_lpm``         ``bw_lpm_pnr_glue``               ``bw_lpm_pnr_node:1``             1      205     1        ``walk_i``
``bw_lpm``         ``bw_lpm_pnr_glue``               ``bw_lpm_pnr_l0_bank``            1      2       2        ``lk_en_i``, ``mnt_go_i``
``bw_lpm``         ``bw_lpm_pnr_glue``               ``bw_lpm_pnr_result_bank``        1      2       2        ``lk_en_i``, ``mnt_go_i``
``bw_lpm``         ``bw_lpm_pnr_l0_bank``            ``bw_lpm_pnr_node:1``             1      31      0
``bw_lpm``         ``bw_lpm_pnr_l0_bank``            ``bw_lpm_pnr_glue``               1      824     799      ``rd_ret_o`` 798, ``dbe_o`` 1
``bw_lpm``         ``bw_lpm_pnr_node:1`` to ``:15``  the next stage                    14     3,294   158      ``addr_o`` 144, ``walk_o`` 14
``bw_lpm``         ``bw_lpm_pnr_node:15``            ``bw_lpm_pnr_result_bank``        1      13      13       ``best_o`` to ``lk_addr_i``
``bw_lpm``         ``bw_lpm_pnr_node:1`` to ``:15``  ``bw_lpm_pnr_glue``               15     12,390  11,972   ``rd_ret_o`` 11,970,
                                                                                                               ``best_v_o`` and ``err_o`` of
                                                                                                               stage 15
``bw_lpm``         ``bw_lpm_pnr_result_bank``        ``bw_lpm_pnr_glue``               1      840     817      ``rd_ret_o`` 798, ``rdata_o``
                                                                                                               18, ``dbe_o`` 1
``bw_em``          ``bw_em_pnr_host``                ``bw_em_pnr_glue``                1      951     802      ``rd_ret_o`` 799, ``done_o`` 3
``bw_em``          ``bw_em_pnr_glue``                ``bw_em_pnr_host``                1      1       1        ``lk_i``
``bw_em``          ``bw_em_pnr_glue``                ``bw_em_pnr_flow_glue``           1      1       1        ``lk_i``
``bw_em``          ``bw_em_pnr_flow_glue``           ``bw_em_pnr_glue``                1      821     799      ``rd_ret_o``
``bw_em``          ``bw_em_pnr_flow_choice:0``,      ``bw_em_pnr_flow_glue``           3      6,309   2,394    ``rd_ret_o``
                   ``bw_em_pnr_flow_stash``
``bw_em``          ``bw_em_pnr_flow_glue``           ``bw_em_pnr_flow_choice:0``,      3      6       6        ``lk_en_i``, ``mnt_go_i``
                                                     ``bw_em_pnr_flow_stash``
``bw_em``          ``bw_em_pnr_flow_choice:0``,      ``bw_em_pnr_glue``                3      69      3        ``done_o``
                   ``bw_em_pnr_flow_stash``
``bw_acl_walk``    ``bw_acl_walk_pnr_glue``          ``bw_acl_walk_pnr_level:0``       1      94      8        ``err_i`` 7, ``ptr_i`` 1
``bw_acl_walk``    ``bw_acl_walk_pnr_level:0``       the next level                    7      2,947   140      ``ptr_o`` to ``ptr_i``
``bw_acl_walk``    ``bw_acl_walk_pnr_level:0``       ``bw_acl_walk_pnr_glue``          8      7,165   6,394    ``rd_ret_o`` 6,392, ``ptr_o`` 2
``bw_acl_bucket``  ``bw_acl_bucket_pnr_bank:0``      ``bw_acl_bucket_pnr_glue``        8      6,576   6,392    ``rd_ret_o`` 6,384, ``dbe_o`` 8
``bw_acl_bucket``  ``bw_acl_bucket_pnr_bank:0``      ``bw_acl_bucket_pnr_match``       8      3,688   16       ``dbe_o`` 8, ``rdata_o`` to
                                                                                                               ``rule_i`` 8
``bw_acl_bucket``  ``bw_acl_bucket_pnr_glue``        ``bw_acl_bucket_pnr_bank:0``      8      16      16       ``lk_en_i``, ``mnt_go_i``
``bw_acl_bucket``  ``bw_acl_bucket_pnr_glue``        ``bw_acl_bucket_pnr_match``       8      2,624   0
``bw_acl_bucket``  ``bw_acl_bucket_pnr_match``       ``bw_acl_bucket_pnr_glue``        8      280     8        ``cand_o``
``bw_update``      ``bw_update_axi``                 ``bw_update_cmd``                 1      129     1        ``cmd_valid_o``
``bw_update``      ``bw_update_axi``                 ``bw_update_exec``                1      6       0
``bw_update``      ``bw_update_axi``                 ``bw_update_pnr_glue``            1      13      0
``bw_update``      ``bw_update_cmd``                 ``bw_update_axi``                 1      1       1        ``cmd_pop_o``
``bw_update``      ``bw_update_cmd``                 ``bw_update_exec``                1      900     3        ``dec_beats_o``
``bw_update``      ``bw_update_cmd``                 ``bw_update_pnr_glue``            1      9       0
``bw_update``      ``bw_update_exec``                ``bw_update_axi``                 1      129     129      ``rb_word_o`` 128, ``rb_push_o``
                                                                                                               1
``bw_update``      ``bw_update_exec``                ``bw_update_cmd``                 1      1       1        ``dec_take_o``
``bw_update``      ``bw_update_exec``                ``bw_update_pnr_glue``            1      36      4        ``commit_o``, ``write_o``,
                                                                                                               ``mark_done_o``,
                                                                                                               ``drain_wait_o``
``bw_update``      ``bw_update_pnr_glue``            ``bw_update_exec``                1      1       0
All                                                                                           64,597  30,883
=================  ================================  ================================  =====  ======  =======  ================================

The parser is cut at registers throughout. Of the 30,883 untimed bits,
30,334 are the corrected read returns of the table banks, which each unit's
own file collects. The untimed crossings are
of the kinds in the following table. Every kind is timed in the same way:
both sides take their port delays from the layout of the driving design.

======================  ======  ====================================================  ======================================
Kind                    Bits    Driving ports, whose layout gives the figures         Receiving ports
======================  ======  ====================================================  ======================================
Bank read return        30,334  ``rd_ret_o`` of every bank design: the LPM node       The cut pins of the unit's glue
                                stages (``bw_lpm_pnr_node:1``, ``:2``, ``:3``,        design, ``bw_em_pnr_glue`` for the
                                ``:4``, ``:15``), ``bw_lpm_pnr_l0_bank``,             flow glue
                                ``bw_lpm_pnr_result_bank``,
                                ``bw_acl_walk_pnr_level:0``,
                                ``bw_acl_bucket_pnr_bank:0``, ``bw_em_pnr_host``,
                                ``bw_em_pnr_flow_choice:0``,
                                ``bw_em_pnr_flow_stash``, and ``rd_ret_o`` of
                                ``bw_em_pnr_flow_glue``
Bank flags              24      ``dbe_o`` of ``bw_lpm_pnr_l0_bank``,                  The glue design, and ``dbe_i`` of
                                ``bw_lpm_pnr_result_bank`` and                        ``bw_acl_bucket_pnr_match``
                                ``bw_acl_bucket_pnr_bank:0``, ``done_o`` of
                                ``bw_em_pnr_host``, ``bw_em_pnr_flow_choice:0`` and
                                ``bw_em_pnr_flow_stash``
Next-stage address      311     ``addr_o`` and ``walk_o`` of the LPM node stages,     ``addr_i`` and ``walk_i`` of the next
                                ``best_o`` of ``bw_lpm_pnr_node:15``, ``ptr_o`` of    node stage, ``lk_addr_i`` of
                                ``bw_acl_walk_pnr_level:0``                           ``bw_lpm_pnr_result_bank``, ``ptr_i``
                                                                                      of the next ACL level
Lookup results          38      ``rdata_o`` of ``bw_lpm_pnr_result_bank`` and         The glue design, and ``rule_i`` of
                                ``bw_acl_bucket_pnr_bank:0``, ``cand_o`` of           ``bw_acl_bucket_pnr_match``
                                ``bw_acl_bucket_pnr_match``, ``best_v_o`` and
                                ``err_o`` of ``bw_lpm_pnr_node:15``, ``ptr_o`` of
                                the last ACL level
Controls from the glue  37      ``bw_lpm_pnr_glue``, ``bw_acl_bucket_pnr_glue``,      The banks, the EM tables and the first
                                ``bw_em_pnr_flow_glue`` (``lk_en_i``, ``mnt_go_i``),  LPM node stage and ACL level
                                ``bw_em_pnr_glue`` (``lk_i``), ``bw_lpm_pnr_glue``
                                (``walk_i``), ``bw_acl_walk_pnr_glue`` (``err_i``,
                                ``ptr_i``)
Update handshakes       139     ``bw_update_axi`` (``cmd_valid_o``),                  The other update designs and
                                ``bw_update_cmd`` (``cmd_pop_o``, ``dec_beats_o``),   ``bw_update_pnr_glue``
                                ``bw_update_exec`` (``rb_word_o``, ``rb_push_o``,
                                ``dec_take_o``, ``commit_o``, ``write_o``,
                                ``mark_done_o``, ``drain_wait_o``)
======================  ======  ====================================================  ======================================

``syn/layout_report.tcl`` writes, beside the report of each finished
layout, the latest arrival (at the slow corner) and the earliest (at the
fast corner) at every output port, with the propagated clock
(``bw_layout_ports.rpt``, or ``bw_retime_ports.rpt`` from ``make
pnr-retime`` for a layout made before the report existed, with
``BOUNDARY_REPORT=bw_retime_ports.rpt``). ``make boundary-delays`` reads the
untimed crossings of ``make boundary`` and, for each driving port group (a
bus, or the bits of one cut pin of a glue design), takes the latest arrival
in the driving layout, rounded up to 0.1 ps, as the maximum input delay of
the receiving port bits and the rest of the period as the maximum output
delay of the driving port bits, so that the two sides add up to one period.
The earliest arrival, rounded down, is the minimum input delay of the
receiving port bits, and the minimum output delay stays that of section
2. The delays are counted and placed as section 2 gives, from the latency
of the reference pin that the report also holds. A report made before it
held that latency is refused, and the layout must be timed again with
``make pnr-retime``. A receiving port fed by several instances takes the latest and the
earliest of their figures, and a layout that stands for several instances
(listed above) holds the figures of all of them. The delays are
written to ``syn/port_delays/BW_CFG_MIN/<run>.tcl`` for each design with
an untimed crossing, and ``syn/bw_top.sdc`` sources the file of the design
being run (``BW_PORT_DELAYS`` in ``syn/config.mk``) after its own delays,
so that they replace those on the crossing ports only. Both designs are
then timed again (``make pnr-retime``) or laid out again, and the path is
proved when both pass, up to the wire between the two blocks, which
neither layout holds. A receiving design is timed against the figure of
its driver, which can be later than the maximum input delay of section 2
that it was laid out with. The files are generated and say so, and they
are committed only with their generator.

``make boundary-delays`` has not been run, so ``syn/port_delays/`` holds
no file yet. Until it is run on the driving layouts, the untimed crossings
are timed only against the delays of section 2 and are not proved. This
holds also for the four update designs, which pass alone (section 6) with
139 untimed bits between them. The mechanism was checked
on two small netlists by ``python3 syn/boundary_check.py``. The reference
flop of the driving design is clocked through a buffer, 18.87 ps after the
clock pin at the slow corner and 9.63 ps at the fast one. A driving output
147.16 ps after the clock pin at the slow corner (a flop, two inverters and
a buffer) gives the receiving input a maximum delay of 128.3 ps plus the
40 ps window and, from the earliest output of the group (36.51 ps at the
fast corner), a minimum delay of 26.8 ps less that window. The driving
output takes a maximum delay of 2,648.7 ps, which it meets by 0.02 ps.
Every delay is applied from the reference pin of its design. The
registered bit beside it keeps the delays of section 2.

The crossing table above was measured before the units were cut around
their read returns, the ACL key line and the parser's entry and result
registers. After the cuts ``make boundary`` counts 67,791 crossing bits,
31,681 of them untimed, as listed by unit in the following table. That run
was made before the family split of the LPM unit, and ``make boundary`` has
not been run on the current RTL. The
untimed bits are still mostly bank read returns, which now end in the
return slices instead of the glue.

=================  ==============  =======
Unit               Crossing bits   Untimed
=================  ==============  =======
``bw_hdr_parse``   15,351          0
``bw_lpm``         17,686          13,764
``bw_em``          9,340           4,006
``bw_acl_walk``    11,005          7,340
``bw_acl_bucket``  13,184          6,432
``bw_update``      1,225           139
=================  ==============  =======

In the ACL units the key line now has a register at both of its boundaries, and the read return slices take
the return registers of the banks through the valid gate of
``bw_bank_ret``. Their output leaves the unit without a register, because
a register there would add a cycle to ``rd_ret_o``.

The cut of the LPM unit and the EM flow table around their read returns and
entry compares leaves their untimed bits as they were before it, 13,764 in
the LPM unit and 4,006 in the EM unit. The read returns leave the banks
through the valid gate as before and now enter the LPM slices and
``bw_em_ret`` instead of the glue, and the merged return leaves them for the
unit's port, or for the EM glue, without a register, because a register
would add a cycle to ``rd_ret_o``. Every bit into and out of an EM entry
compare is registered on one side: the bucket words and error flags at the
compare's read register, the key and version at the flow glue's registers
and the match results at the compare's. The designs laid out so far are
listed in section 6 with their figures.

7. Open issues
==============

Detailed routing takes far more memory than the cell counts suggest. Its
memory rises through each pass and falls at the end of it, whatever the
thread count, which fits a router that holds a batch of routing regions
until the batch ends (the router's own code was not read). In the
``bw_ecc`` layout at 2,780 ps it rose to 10.1 GB in the first pass and fell
to 1.9 GB after it. Earlier runs of ``bw_admit``, ``bw_ecc``, ``bw_ecmp``
and ``bw_key_build`` were stopped at a memory limit or by the kernel while
other work shared the machine, and ``bw_ecc`` and ``bw_ecmp`` passed when
run alone with eight threads and jemalloc. With ``PNR_ROUTE_LOCK`` naming a
file, ``make pnr`` runs of layouts side by side take turns through
detailed routing (Makefile).

The parser, LPM, EM, ACL walk, ACL bucket and update units exceed 40,000
cells at BW_CFG_MIN (section 5.3) and are laid out as the designs of
section 6.2. The designs without a passing layout at 2,777 ps are listed in
section 6. At 2,780 ps every design of the ACL walk passed, its level
included.

The first run of the EM host table at 2,780 ps was stopped by the kernel
for lack of memory in the second pass of its router, after 107 minutes at a
peak of 15.6 GB, while the test builds of a CI run shared the machine. Its
router alone had held 14.6 GB in the first pass, when the ACL walk level's
router beside it was stopped (below). The second run resumed from global
routing alone on the machine and passes (section 6).

At 2,780 ps the flow choice bank missed in three runs. The first stopped
after global routing, with -17 ps of setup slack into ``sbe_o`` after the
repair that follows it. The second (``make pnr
PNR_UNITS=bw_em_pnr_flow_choice:0 PNR_CORES=6``, resumed from global
routing) routed every net with no violation and met setup after routing
(+66 ps at the slow corner), but hold failed at the fast corner by 16 ps
(-76 ps in all, 15 endpoints) from the operation FIFO into the macro data
inputs, with 26 minutes in the router at a peak of 17.6 GB. The third
repaired hold to a 40 ps margin (``HOLD_SLACK_MARGIN`` in
``syn/config.mk``) from clock tree synthesis on and ends with 22,559 cells,
every net routed, setup slack +30 and +827 ps, hold slack +89 ps at the
slow corner and -4.8 ps at the fast one (-7.1 ps in all), its best figure,
in 32 minutes at a peak of 17.7 GB. Hold repair runs against the slow
corner's parasitics before routing, and the routed fast corner still
differs by a few picoseconds at the macro data pins.

Every failing endpoint was a macro data pin, and each check bit reached
its pins in all four macro columns through one net after the FIFO read mux
and the row clear gate, so the hold buffers that repair put on that net
delayed every column alike. The head of the bank's operation queue is now
a register in front of the FIFO, and its check bits have one copy for each
macro column of a bank in macros (``rtl/ecc/bw_tbl_bank.sv``). Each data pin is then driven by its own flop
through the row clear gate of ``bw_sram_1rw``, with the whole period of
setup slack, so repair can delay it alone. The head takes the next
operation in the cycle its predecessor leaves, so an operation is at the
head and its write reaches the macros in the same cycles as before: the
order against the lookups of the neighbouring slots (``doc/ecc.rst``
section 6.1) and every latency are unchanged, as the bank proofs of ``make
formal`` and the bank and EM unit tests check. The FIFO behind the head is
one entry shorter, so the queue holds ``MOP_FIFO_DEPTH`` operations as
before. The choice bank gains 1,005 flops for the three further copies.
The 40 ps hold margin stays, because the last run ended 44.8 ps below the
margin that repair had reached before routing.

The runs of the flow choice bank at 2,777 ps are described in section 6.

The worst setup path of the flow choice bank runs from a macro through the
SECDED decode of its word to the ``sbe_o`` port in the cycle of the read,
the path on which the ACL bucket bank failed by 406 ps (below). At 2,780 ps
the LPM node stages failed in a different way. Their dies held 16 to 18
macros with channels, and the clock tree over them had an insertion delay
of about 0.8 to 1.1 ns at the slow corner (1,137 ps to a flop of the prefix array
of stage 15, 818 ps to one of its macros), more than twice the former
473 ps estimate of section 2. Against input delays counted from that
estimate, 4,000 and more endpoints failed hold, most of them the flops of
the carry line that registers the key and walk fields at the input ports
(worst -622 ps in stage 1), and the outputs that the stage decodes in the
cycle its word arrives (``walk_o``, ``best_o``, ``err_o``) failed setup by
up to 698 ps. In stage 1 detailed placement found no legal site for 104 of the
13,869 hold buffers (DPL-0036), so clock tree synthesis stopped after 30
minutes at a peak of 1.9 GB. Stage 15 placed its hold buffers, and its
global routing then ended with 153 overflows, 112 of them on M6, after its
30 extra iterations (99 minutes in all at a peak of 2.8 GB). Both failures
follow from the port delays of a design whose clock tree is much longer
than that of the units it sits among.

The second runs of both stages used the first clock budget of section 2, the
window of 818 to 1,137 ps. In stage 15 repair after clock tree synthesis met
setup (+0.75 ps, from -471 ps over 65 output endpoints), and the clock
insertion delay was 790 to 1,045 ps. Hold repair then ended with violations
it could not repair, 1,239 endpoints in all, the worst -343 ps at
``rank_bits_o[21]`` and others at ``walk_rd_ret_o``, ``dst_o`` and the carry
line, after it had grown the design from 43,376 to 53,344 cells. Global
routing then started its extra overflow iterations and was stopped after 48
minutes. With the budget the launching flops of a stage may be clocked 319
ps earlier than the capturing flops beside it, and the reverse, so every
path into or out of the stage must be at least that long. Stage 1 (``make
pnr PNR_UNITS=bw_lpm_pnr_node:1 PNR_CORES=2``, an entry of the former
wrapper with STAGE alone, its first run with the budget having been ended
by a shutdown of its machine) met setup after clock tree synthesis
(+2.4 ps, from -66 ps at ``best_o``). Before hold repair 3,069
endpoints failed hold, the worst by 292 ps into the carry line, and repair
inserted 889 buffers and stopped with the worst at -186 ps (``walk_o``) and
-16.4 ns in all. Detailed placement then found no legal site for 747 of the
hold buffers (DPL-0036), and the run stopped in clock tree synthesis after
38 minutes at a peak of 1.3 GB.

Both budgets asked each stage to hold its ports against neighbours clocked
anywhere across its own tree, which hold repair cannot cover at every
port. The node stages and the level-0 bank now count their port delays
from a sink of their own, like every other design (section 2), so the
top-level tree takes up the depth of their trees. Stages 2 to 4 and the level-0 bank were not run at
2,780 ps, because they take the same port delays and clock trees over 12
to 36 macros. The node stage wrapper now takes STAGE and IPV6 (section
6.2), and its entries in ``PNR_SUBMODULES`` are ``bw_lpm_pnr_node:1_0``,
``:2_0``, ``:3_0``, ``:15_1`` and ``:1_1``.

At 2,780 ps the ACL bucket bank (``make pnr
PNR_UNITS=bw_acl_bucket_pnr_bank:0``, 8 macros of 256x256) missed in three
runs. With the flow's macro placer and 2 um halos at 40 percent
utilization, three of the buffers of the repair after global routing found
no legal site within the legalizer's reach (DPL-0036), because they lay
over the cluster of macros. In rows with 12 um channels
(``syn/macro_row.tcl``), global routing still had overflow after its 30
extra iterations beside the read return nets that leave the macros
(GRT-0116). A 256x256 macro has about 530 signal pins on its 84 um edge,
against 92 on 167 um for the 2048x39 macro of ``bw_ecmp``, whose rows pass
with 12 um. With 30 um channels at 25 percent utilization global routing
passed, but the repair after it left setup slack of -406 ps over 462
endpoints, the worst into ``sbe_o``, whose path runs from a macro through
the SECDED decode of the bank word to the port in the cycle of the read.
The leaf banks of BW_CFG_MIN and BW_CFG_DEFAULT now take the correction
register (``acl_leaf_stages`` in ``bw_pkg``, ``doc/acl.rst`` section 3.1),
so the corrected word and its flags leave the bank from flops and no path
runs from a macro through SECDED to a port in one cycle. ``lat_acl_bucket``
grows from 6 to 7 cycles in both builds, and the ACL result is ready in
cycle 53, the cycle of the ECMP result at BW_CFG_MIN and one cycle ahead of
it at BW_CFG_DEFAULT, so T_FINAL does not change. With the register the
bank passes at 2,777 ps (section 6).

The ACL walk level (``make pnr PNR_UNITS=bw_acl_walk_pnr_level:0``, 12
macros of 256x256) passed at 2,780 ps in its third run (section 6). The
first, in rows with 12 um channels at 40 percent, had -325 ps left into the
write data of a hash bank macro after the repair that follows global
routing when it was stopped after 121 minutes. The second, with 30 um
channels at 25 percent, had +97 ps after that repair, and its router was
stopped by the kernel for lack of memory at 10.7 GB in the first pass,
while the EM host table's router beside it held 14.6 GB.

The parser glue as it was before its entry and result registers became
designs of their own (``make pnr PNR_UNITS=bw_hdr_parse_pnr_glue``, 5,650
ports on a die of 245 by 245 um at 3 percent utilization) did not finish
detailed routing at 2,780 ps. Its router was
stopped in the first pass four times, by the memory limit of its run, at
9.1 to 16.8 GB. The glue, ``bw_hdr_entry`` and ``bw_hdr_result`` that took
its place (section 6.2) passed at 2,780 ps at peaks of 1.5, 7.2 and 5.1 GB,
and pass at 2,777 ps (section 6).

Before the one-port wrapper took the 2,048-row macro, the ``bw_lpm``,
``bw_acl_walk`` and ``bw_acl_bucket`` runs did not finish. In a run of the
LPM unit at BW_CFG_MAX (``make synth SYNTH_UNITS=bw_lpm``) 80 percent of
the 1,429,269 cells that reached technology mapping came from
``bw_sram_1rw``, nearly all of them the two-input muxes of the tile reads
over macros of 256 rows. With the
2,048-row macro, ABC's area script passed 6 GB on the flat LPM unit and ACL
walk, so those units and the ACL bucket keep their stages, levels or banks
as modules (section 4). The settings ``-noshare`` and the ABC area script
were not tried again on the RTL since.

The LPM unit with the walk and prefix words of section 6.1.6 meets the
period after buffering before placement at BW_CFG_MAX (section 5.1), and
it has not been laid out at that build. The synthesis at BW_CFG_MIN of
section 5.3 was made at 2,780 ps and was not repeated at 2,777 ps.

Hierarchical synthesis of ``bw_top`` at BW_CFG_MIN, which the reset check
of the whole netlist needs, passed technology mapping with a peak of 2.8 GB
and then maps its 309 modules one by one in ABC. Three runs were stopped in
that step for lack of memory, and a fourth, with the ABC area script, had
not reached ABC when it was stopped after 70 minutes. The whole-block check
from unit netlists and synthesized glue needs a netlist of every unit at
BW_CFG_MIN, and the LPM, EM, ACL, parser, update, statistics and key-build
units have none, so ``make netlist-reset`` has not run. The reset check runs
instead on the RTL of ``bw_top`` with the laid-out units in place (section
8).

8. Netlist checks
=================

The netlist checks simulate synthesized netlists with the ASAP7 cell models
of the PDK and the RAM macro models of ``dv/macros/``. They are listed in
the following table.

============================  ==========  ======================================
Target                        Simulator   Check
============================  ==========  ======================================
``make netlist-unit``         Verilator   ``top_smoke`` at BW_CFG_MIN with
                                          ``BW_MACROS``, the unit
                                          ``NETLIST_UNIT`` replaced by its
                                          netlist from ``make pnr``
``make netlist-reset``        Icarus      ``bw_top`` netlist at BW_CFG_MIN from
                                          unknown registers and memories
``make netlist-reset-units``  Icarus      The same check on the RTL of
                                          ``bw_top`` with the layouts of
                                          ``NETLIST_UNITS`` in place of the
                                          instances that they were made for
``make netlist-parts``        Verilator   ``top_smoke`` at BW_CFG_MIN with
                                          ``BW_MACROS``, a unit laid out in
                                          parts rebuilt from the netlists of
                                          ``NETLIST_PARTS``
``make netlist-cells``        Both        Cell models against the PDK models
============================  ==========  ======================================

``NETLIST_FILE=6_final.v`` selects the routed netlist of the unit instead of
the synthesized one. The netlists are read from the layout folder
``PNR_WORK`` (``build/pnr`` by default), which can name the layout folder
of another tree. ``make netlist-unit`` and ``make netlist-parts`` run
``make netlist-cells`` first.

Icarus cannot read the RTL, so ``make netlist-reset-units`` has Yosys
elaborate ``bw_top`` without the replaced units into plain Verilog with its
hierarchy kept, and Icarus simulates that Verilog with the unit netlists.
``NETLIST_UNITS`` takes the entries of ``PNR_UNITS``. A unit, an update
part or another part laid out under its own name (section 6.2), such as
``bw_hdr_entry``, replaces its module, in every instance. A submodule
layout of section 6.2 replaces the instances that it was laid out for, and
no other, because an instance
that it stands for in layout has other bank numbers in its logic.
``dv/netlist/unit_netlists.py`` copies the netlist of an indexed layout
with its module renamed after the run (``bw_lpm_pnr_node`` becomes
``bw_lpm_pnr_node_4``), so that two instances of one wrapper can be
loaded together, and Yosys retypes the instance in its unit to that module
before the elaboration is written out. An instance that is not found or a
port that the netlist lacks stops the check. A glue design rebuilds its
unit from the entries of that unit as ``make netlist-parts`` does, and the
rebuilt unit replaces the unit's module. The glue of the EM flow table
(``bw_em_pnr_flow_glue``) rebuilds the EM unit in the same way. ``make netlist-unit`` replaces a
module of ``rtl/bw_top.f`` only, that is a unit or a part laid out under
its own name.

Both Verilator targets run ``top_smoke`` by default. ``NETLIST_TEST``
names another ``tb_top`` test of ``dv/tests.list`` at BW_CFG_MIN, whose seed
and plusargs are taken from its row, and ``NETLIST_ARGS`` adds plusargs
ahead of them (``+headers=60``). The run is named after the test
(``top_deep_walk_netlist_bw_hdr_parse_pnr_step_6``). ``top_smoke`` walks
36 of its 200 headers past step 4 and none to step 8, so the parser
steps are checked with ``top_deep_walk``, whose headers reach step 8. The
scoreboard prints the number of checked headers by the step count of the
reference walk.

``make netlist-parts`` takes layouts of one unit of section 6.2, for
example ``NETLIST_PARTS="bw_update_pnr_glue bw_update_cmd bw_update_exec
bw_update_axi"``, ``NETLIST_PARTS="bw_hdr_parse_pnr_glue bw_hdr_entry
bw_hdr_result"`` or ``NETLIST_PARTS=bw_hdr_parse_pnr_step:6``, and runs as
``top_smoke_netlist_bw_update``, ``top_smoke_netlist_bw_hdr_parse`` or
``top_smoke_netlist_bw_hdr_parse_pnr_step_6``. A part without a wrapper
(``bw_update_cmd``, ``bw_hdr_entry``) is known by the ``BW_CUT_MODULES`` of
its glue, and its one instance by its module name.
``dv/netlist/unit_parts.py`` has Yosys elaborate the unit's glue wrapper
at BW_CFG_MIN with the modules of ``BW_CUT_MODULES`` kept whole, as
``syn/cut.tcl`` does, and retypes every laid-out instance to its netlist.
A part laid out under its own name replaces each of its instances, three
for each ACL read return slice and five for the LPM slice (``REPEATED`` in
the script). The ``top``
attribute that Yosys writes into a synthesized netlist (``1_2_yosys.v``) is
cleared first, because with it ``flatten`` kept the netlist module as the
top and deleted the glue wrapper. The instances without a netlist stay RTL
as Yosys elaborates it, and so does the unit's own logic unless the glue
design is named. With the glue
design, the unit is written again from the elaborated connections. Every
port bit of the glue netlist is joined to the unit port or instance pin
that ``syn/cut.tcl`` named it after, and a pin without a glue port is
wired to its driver in the RTL, because the cut removed the glue ports of
the nets that only pass through it. A glue port that names no pin, a pin
that the RTL drives from glue logic with no glue port for it, and a
netlist port that differs from the RTL in name or width stop the check.

The EM flow table is a glue inside the EM unit (section 6.2), so its
designs (``bw_em_pnr_flow_glue``, ``bw_em_pnr_flow_match``,
``bw_em_pnr_flow_stash``, ``bw_em_ret`` and ``bw_em_pnr_flow_choice:0``) are
taken by a rebuild of their own. The script elaborates the flow glue
wrapper in the same way and writes the table as ``bw_em_pnr_flow``, from
the flow glue netlist where it is named and otherwise as RTL with its
laid-out instances retyped. The EM unit is then elaborated with its table
instance ``u_flow`` retyped to that module, which is checked against the
RTL pins like a netlist, and the EM glue and host table are put in place
where they are named. ``NESTED`` in the script gives the glue of the unit
and the instance of each such table. ``bw_em_ret`` names the return merge
of the flow table only, because the host table is one design. The run is
named after the outermost glue named, ``top_smoke_netlist_bw_em_pnr_flow_glue``
for the flow table designs alone and ``top_smoke_netlist_bw_em`` with
``bw_em_pnr_glue``.
Every register of the RTL starts unknown as well. A port whose width differs
between a netlist and the RTL stops the elaboration. A flat file of the
elaborated block did not compile in Icarus within 20 minutes, while the
hierarchical one compiles in under a minute.

The results on the routed netlists are listed in the following table.
``top_smoke`` compares 200 results with the reference model. The layouts
of the netlists of this section were made at 2,780 ps, and the runs with
layouts at 2,777 ps are given in the measured results of the README.

====================  ========================  ==========================
Unit                  ``make netlist-unit``     ``make netlist-reset-units``
====================  ========================  ==========================
``bw_route_sel``      200 results, 0 errors     pass
``bw_resolve``        200 results, 0 errors     pass
``bw_result_fifo``    200 results, 0 errors     pass
``bw_admit``          200 results, 0 errors     pass
``bw_ecc``            200 results, 0 errors     pass
``bw_ecmp``           200 results, 0 errors     pass
``bw_csr_stats``      200 results, 0 errors     pass
``bw_key_build``      200 results, 0 errors     pass
====================  ========================  ==========================

The row of ``bw_admit`` was measured on its earlier layout, and
``top_smoke`` also passes with the netlists of the later ``bw_resolve``
and ``bw_result_fifo`` layouts. The reset check also passes with the first
four netlists in place at once.
The ``bw_ecc`` netlist was checked together with a routed ``bw_route_sel``
of the same tree, the ``bw_ecmp`` netlist together with both, and the
``bw_csr_stats`` netlist together with those three (3 minutes, 1.9 GB),
and the ``bw_key_build`` netlist together with those four.
The
check of the whole block from unit netlists (``make netlist-reset``) has not
run (section 7).

The ``bw_key_build`` and ``bw_ecmp`` rows were measured on layouts of their
RTL before the bucket mix, the reads during the parse and the one-read ECMP
tree. Those netlists do not match the current RTL, so the two rows are no
pass for it. The routed netlists of the units laid out whole were not at
hand for the checks of the submodule layouts below, so the table above was
not measured again on the later RTL, except for three units. The routed
netlist of ``bw_route_sel`` on its later RTL gives 200 results and 0
errors (8 minutes, 1.2 GB). That of ``bw_ecmp`` after the ECMP ranking tree
gives 200 results and 0 errors in ``top_smoke`` (``make
netlist-unit NETLIST_FILE=6_final.v NETLIST_UNIT=bw_ecmp``, 7 minutes,
1.5 GB), and the reset check passes with it alone (``make
netlist-reset-units NETLIST_FILE=6_final.v NETLIST_UNITS=bw_ecmp``, 55
seconds, 1.3 GB). That of ``bw_key_build`` on its later RTL gives 200
results and 0 errors in ``top_smoke`` (25 minutes at 1.7 GB beside
layouts, most of it the build), and the reset check passes with the
netlists of ``bw_key_build``, ``bw_ecmp`` and parser step 1 of the
later RTL together (``make netlist-reset-units NETLIST_FILE=6_final.v
NETLIST_UNITS="bw_key_build bw_ecmp bw_hdr_parse_pnr_step:1"``, with
``PNR_WORK`` a folder that holds the three layouts, 81 seconds, 1.9 GB).
These are the routed netlists of the later RTL that were on the build
machine, so the reset check has not run with every laid-out design in
place at once.

The results with the routed netlists of the submodule layouts of section 6.2
are listed in the following table. Each netlist was first compared with
the current RTL. The elaboration at BW_CFG_MIN (the flow's ``read_slang``,
then ``proc``, ``flatten`` and ``opt``) of the update unit and of each of
the three parser steps writes the same Verilog from the tree that was laid
out as from the current tree. The times are those of the whole make run on
a shared machine, most of it the C++ compile on one job.

=============================================  ======================  ================
Netlists in place                              ``top_smoke``           Time, peak
                                                                       memory
=============================================  ======================  ================
``bw_update``, its four designs together       200 results, 0 errors   29 min, 1.4 GB
``bw_hdr_parse_pnr_step:6``                    200 results, 0 errors   24 min, 1.1 GB
``bw_hdr_parse_pnr_step:7``                    200 results, 0 errors   23 min, 1.3 GB
``bw_hdr_parse_pnr_step:8``                    200 results, 0 errors   23 min, 1.3 GB
Parser steps 6, 7 and 8 together               200 results, 0 errors   47 min, 1.3 GB
=============================================  ======================  ================

The update unit runs with all four of its designs in place
(``NETLIST_PARTS="bw_update_pnr_glue bw_update_cmd bw_update_exec
bw_update_axi"``), its own logic taken from the glue netlist. With two bits
of the glue netlist's ``epoch_o`` exchanged by hand in the rebuilt unit,
``top_smoke`` reports 400 errors on its 200 results (every result carries
epoch 2 instead of 1), so the run does depend on the glue connections. A parser step runs with the rest of the parser
as RTL, because the parser glue and steps 1 to 5 have no routed netlist
yet. The three steps together ran while the machine was busier, which
accounts for most of their longer time. The reset check passes with the four update designs in place (2
minutes, 1.6 GB), and with those four and parser steps 6, 7 and 8 together
(3 minutes, 1.9 GB).

The glue, ``bw_hdr_entry`` and ``bw_hdr_result`` have no layout yet. With
their synthesized netlists from the flow at BW_CFG_MIN
(``NETLIST_FILE=1_2_yosys.v``) and the steps as RTL, the rebuilt parser
gives 200 results and 0 errors in ``top_smoke`` (5 minutes, 1.3 GB), and
the reset check passes (1 minute, 1.3 GB).

The EM designs have no routed netlist on the build machine. Their
synthesized netlists were made by the flow's synthesis step alone at
BW_CFG_MIN, one design at a time on one thread, in 11 to 78 seconds each
(``bw_em_pnr_host`` the longest), and the checks were run with
``NETLIST_FILE=1_2_yosys.v``. Choice bank 1 stays RTL in every run,
because the netlist of choice bank 0 carries its bank number (section
6.2). The results are listed in the following table.

===============================================  ======================  ================
Netlists in place (synthesized)                  ``top_smoke``           Time, peak
                                                                         memory
===============================================  ======================  ================
Flow table: glue, entry compare (three           200 results, 0 errors   12 min, 2.0 GB
instances), stash, return merge, choice bank 0
EM unit: the flow table designs above, the EM    200 results, 0 errors   15 min, 2.5 GB
glue and the host table
===============================================  ======================  ================

The two runs were made at the same time. The reset check passes with the
same two sets of netlists (99 seconds, 1.8 GB, and 109 seconds, 2.2 GB).
The routed EM host table of section 6 was not checked, because its
netlist was not kept after the run.

The routed netlist of the ACL walk level (section 6) stands in for level 0
only, with levels 1 to 7 and the rest of the unit RTL (``make
netlist-parts NETLIST_FILE=6_final.v
NETLIST_PARTS=bw_acl_walk_pnr_level:0``). It gives 200 results and 0
errors in ``top_smoke`` (9 minutes, 1.7 GB), and the reset check passes
with it alone (``make netlist-reset-units NETLIST_FILE=6_final.v
NETLIST_UNITS=bw_acl_walk_pnr_level:0``, 60 seconds, 1.6 GB). The
routed netlist of ``bw_route_sel`` after the reset of its early route
register gives 200 results and 0 errors in ``top_smoke`` (7 minutes,
1.3 GB), and the reset check passes with it and the ACL walk level
together (70 seconds, 1.6 GB).
The flow table gives only five of the 200 ``top_smoke`` results. With route
bits 0 and 1 of the flow glue exchanged by hand in a copy of the rebuilt
table, ``top_smoke`` still passes at its seed 1, whose five flow hits do
not tell the two bits apart, and reports 2, 4, 1 and 3 errors at seeds 2
to 5, where the build without the exchange reports none.

Verilator takes the sequential cells from ``dv/netlist/asap7_seq_cells.sv``.
The PDK builds them from UDP tables, whose outputs Verilator 5.052 updates at
once rather than at the end of the time step, so a value can pass through
several flops on one clock edge. With the PDK models every result of
``top_smoke`` was wrong. Icarus keeps the PDK models, because they carry
unknown values through the flops. ``make netlist-cells`` compares every
sequential model with the PDK cell in Icarus under random inputs, compares
the full truth table of every other cell in Icarus and Verilator, and moves
a pulse through four flops on a buffered clock in Verilator, one flop per
edge. The model of ``DFFASRHQNx1`` differs from the PDK cell in one case,
set released while reset is held, which the netlists cannot reach because
they tie ``SETN`` high.

The reset check first samples the outputs before the first clock edge,
with reset not yet asserted, and requires at least one control output to
be unknown, so that a netlist that cannot show unknown values fails. It then
requires the ready outputs and ``m_res_tvalid`` to be low while reset is
asserted and for two cycles after its release (Interface Specification,
section 11), and every control output (``s_hdr_tready``, ``m_res_tvalid``,
``m_res_tlast``, the AXI4 and AXI4-Lite ready, valid, last and response
outputs, and ``irq``) to be known in each of the 600 cycles after the
release.
