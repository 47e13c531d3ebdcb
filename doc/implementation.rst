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

=======================  ===========  ==========================================
Target                   Build        Work
=======================  ===========  ==========================================
``make synth``           BW_CFG_MAX   Synthesis of each unit in ``SYNTH_UNITS``,
                                      cells, area, macros and slack
``make pnr``             BW_CFG_MIN   Layout of each unit in ``PNR_UNITS``
                                      to the final routed database
``make netlist-check``   BW_CFG_MIN   Reset check of the ``bw_top`` netlist in
                                      Icarus, and ``top_smoke`` with the
                                      synthesized netlist of one laid-out unit
                                      in Verilator
=======================  ===========  ==========================================

None of these targets is part of CI. ``syn/report.py`` reads the flow
reports of a run and prints the figures of sections 5 and 6. It stops
with a non-zero exit code when a report, a section or a line is missing
or cannot be read.

The flow settings are listed in the following table.

==========================  ================================================
Setting                     Value
==========================  ================================================
Front end                   ``SYNTH_HDL_FRONTEND = slang``,
                            ``SYNTH_ARGS = -noabc``
Defines                     ``BW_CONFIG``, ``BW_MACROS``, ``SYNTHESIS``
Corners                     ``WC`` (slow, used for synthesis) and ``BC``
Macro halo                  2 um by 2 um
Adder map                   none (``ADDER_MAP_FILE`` empty)
Core utilization            40 percent, placement density 0.60
==========================  ================================================

A unit laid out alone is elaborated with the sizes of the chosen build, so
``CFG`` is overridden on its top level (``VERILOG_TOP_PARAMS``).

2. Constraints
==============

The single clock ``clk`` has a period of 2,780 ps (360 MHz). Every port
other than the clock carries a maximum and a minimum delay against
``clk``. The registers that drive a unit's inputs sit on the same clock tree
as the unit's own, so their outputs change one insertion delay after the
clock edge at the clock port. The input delays therefore include an
estimated insertion delay of 0.20 of the period (556 ps). Without it, every
input that is registered directly misses hold by several hundred
picoseconds once the clock is propagated. Before clock tree synthesis the
estimate only shortens the setup budget of the input paths. The output
delays are counted from the ideal edge, so the propagated clock of the
launching flop shortens their setup budget by its own insertion delay.

The delays are listed in the following table as fractions of the period.

=================  ====================  ====================
Port direction     Maximum               Minimum
=================  ====================  ====================
Input              0.45 (1,251 ps)       0.25 (695 ps)
Output             0.25 (695 ps)         0.02 (56 ps)
=================  ====================  ====================

At ``bw_top`` the reset input is a false path, because it only clears the
two flops of the reset synchronizer and its release is retimed by them. A
unit laid out alone receives the synchronized reset as an ordinary timed
input.

Before placement the reset nets drive every flop without buffers. The
per-unit timing of ``make synth`` therefore leaves out every path from
``rst_n`` and from the synchronizer flops. Layout times them.

3. RAM macros
=============

With ``BW_MACROS`` defined the RAM wrappers map every array of more than
4,096 bits onto ASAP7 macros, and smaller arrays stay in flops. The
mapping is listed in the following table.

==================  ======================  ===========================================
Wrapper             Macro                   Tiling
==================  ======================  ===========================================
``bw_sram_1rw``     ``fakeram7_256x32``     256 rows per tile, column width up to 32
``bw_sram_1rw``     ``fakeram_256x64``      column width 33 to 64
``bw_sram_1rw``     ``fakeram_256x128``     column width 65 to 128
``bw_sram_1rw``     ``fakeram7_256x256``    column width above 128, several macros
                                            side by side
``bw_sram_1r1w``    ``fakeregfile_32x46``   depth up to 32, 46 bits per macro
``bw_sram_1r1w``    ``fakeregfile_64x64``   depth 33 to 64
``bw_sram_1r1w``    ``fakeregfile_128x64``  depth above 64, 128 rows per tile
==================  ======================  ===========================================

Every macro of a one-port wrapper lies inside one write column, so a
column write enables only its own macros. A row clear of the
initialization writes zero to the same row of every tile. The one-port
macros take one operation per cycle, and ``bw_sram_1rw`` asserts that a
row clear and an access never meet.

The Liberty views define read data only for a read cycle. The behavioural
models in ``dv/macros/`` therefore leave the read data unknown after a
write cycle or an idle cycle, and a two-port read of the row being written
is unknown as well. The models keep the ``bw_sim_pkg`` backdoor, so bit
flips reach the macro that holds the row and column. ``top_random_macros``
and ``top_ecc_trie_macros`` run the top level at BW_CFG_MIN on the macro
mapping.

4. Synthesis
============

``make synth`` synthesizes each unit of ``bw_top`` at BW_CFG_MAX on its
own, from the same configuration and constraints, and times the netlist at
the slow corner before placement. Every unit port therefore carries the
port delays of section 2, which stand for the registers of the neighbouring
unit. The glue of ``bw_top`` itself (the reset synchronizer and the slot and
metadata delay lines between units) is not part of any unit run.

A single run of the whole block did not complete on the build machine.
Flat synthesis of ``bw_top`` at BW_CFG_MAX ran out of memory in the coarse
optimization, and hierarchical synthesis stopped in the flow's memory check
(section 7).

``syn/unit_timing.tcl`` counts the standard cells, macros and area of each
unit and reports the worst slack, the total negative slack and the worst
paths of its setup endpoints. Before placement it leaves out the paths from
the reset input, as stated in section 2.

5. Synthesis results
====================

The figures below come from ``make synth`` at the slow corner with the
2,780 ps clock, before placement. A unit marked as not run did not finish
synthesis on the build machine (section 7).

The measured units are listed in the following table. Slack is in
picoseconds, area in square micrometres and includes the macros.

==================  ========  ========  ======  ======  ======
Unit                Cells     Area      Macros  WNS     TNS
==================  ========  ========  ======  ======  ======
``u_key_build``     34,820    6,911     3       +1,422  0
``u_ecmp``          74,773    100,252   32      +1,426  0
==================  ========  ========  ======  ======  ======

The worst path of ``u_key_build`` runs from the profile macro through the
SECDED correction of the profile word and the key select into the Toeplitz
partial sums (1,337 ps). The worst path of ``u_ecmp`` runs from a member
macro through the tile select of the RAM wrapper and the double-error
detection of the member word (1,319 ps). The other units had not finished
synthesis when this section was written.

6. Layout
=========

``make pnr`` lays out each unit of ``PNR_UNITS`` at BW_CFG_MIN with the
stock flow, and ``syn/layout_report.tcl`` reports the routed nets, the setup
and hold slack at both corners after extraction, the area and the
utilization. A layout passes when every net is routed, the router reports
no DRC violation and no setup or hold slack is negative at either corner.
The whole block is not laid out, because it exceeds 40,000 cells at
BW_CFG_MIN.

The layouts run so far are listed in the following table.

=================  ==========  ========  =============================================
Unit               Cells       Macros    Outcome
=================  ==========  ========  =============================================
``bw_ecmp``        17,481      8         Stopped in clock tree synthesis (section 7)
``bw_key_build``   34,823      3         Stopped by hand in macro placement
=================  ==========  ========  =============================================

After detailed placement, with ideal clocks, ``bw_ecmp`` had a setup slack
of +667 ps and a hold slack of +31 ps, at 7.4 percent standard-cell
utilization of a 62,146 um2 core that the eight 256x256 macros dominate.

7. Open issues
==============

The flow refuses arrays of more than 4,096 bits that are not mapped onto
macros. In the RTL that was synthesized for sections 5 and 6, three arrays
outside the RAM wrappers reached or exceeded that size: the command queue
of ``bw_update_axi`` (64 by 128 bits), the read-back queue (32 by 128 bits)
and the route metadata delay in ``bw_top`` (64 by 110 bits). Those runs
raised ``SYNTH_MEMORY_MAX_BITS`` to 8,192 on the command line, which maps
these arrays onto flops. The RTL has since moved such queues onto
``bw_sram_1r1w`` and the delay lines onto shift registers, and the memory
check has not been run on it yet. The ECMP scoring has also changed since
those runs.

Clock tree synthesis of ``bw_ecmp`` stopped when hold repair reached its
buffer limit. After the clock tree is built the capture flops see an
insertion delay of several hundred picoseconds, while the minimum input
delay of 139 ps is counted from the ideal clock edge. Every input that is
registered directly (``hash_i`` into ``hash_read``, for example) then
misses hold by up to 416 ps at 2,407 endpoints. The input delays of a unit
laid out alone must be referred to a clock that carries the expected
insertion delay before the layout can pass.

The layout of ``bw_key_build`` was stopped before clock tree synthesis,
which would have met the same hold repair limit on its registered inputs.

Flat synthesis of ``bw_lpm`` at BW_CFG_MAX was stopped by the kernel for
lack of memory after one hour in the resource-sharing pass (3.9 GB).
Hierarchical synthesis of ``bw_top`` at BW_CFG_MIN, which the reset check
of ``make netlist-check`` needs, passed technology mapping with a peak of
2.8 GB and then maps its 309 modules one by one in ABC. Three runs were
ended from outside in that step, after 29, 20 and 41 minutes (107 modules
mapped at most), when the other layout runs on the shared machine left less
than 2 GB free. The reset check has not run.

8. Netlist checks
=================

The netlist checks simulate synthesized netlists with the ASAP7 cell models
of the PDK and the RAM macro models of ``dv/macros/``. They are listed in
the following table.

=======================  ====================  ======================================
Target                   Simulator             Check
=======================  ====================  ======================================
``make netlist-unit``    Verilator             ``top_smoke`` at BW_CFG_MIN with
                                               ``BW_MACROS``, ``bw_ecmp`` replaced by
                                               its netlist from ``make pnr``
``make netlist-reset``   Icarus                ``bw_top`` netlist at BW_CFG_MIN from
                                               unknown registers and memories
``make netlist-cells``   Icarus, Verilator     Cell models against the PDK models
=======================  ====================  ======================================

``NETLIST_FILE=6_final.v`` selects the routed netlist of the unit instead of
the synthesized one. ``make netlist-unit`` runs ``make netlist-cells``
first.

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
