# Bilgewater-ACL

Bilgewater-ACL is the ingress route and ACL classifier of a 200 Gb/s DPU. It
admits one 1024-bit header beat per cycle at 360 MHz, parses it, looks it up
in a VRF-aware tree-bitmap LPM trie, two cuckoo exact-match tables and a
decision-graph ACL with rule buckets, resolves the action, picks an ECMP
member by highest-random-weight hashing, and returns the results in order.
Tables change hitlessly under traffic through a command queue with two table
versions, epoch commit and drain. Every table word carries SECDED.

## Block diagram

```
 s_hdr (AXI4-Stream, 1024 b)
    |
 [admit]--credits--+------------------------------------------+
    |              |                                          |
 [hdr_parse] 10    |     s_axi (AXI4, 128 b)                  |
    |              |          |                               |
 [key_build] 2     |      [update]--ops--> every table bank   |
    |              |          |  epoch, slots                 |
    +------------+-+----------+                               |
    |            |            |                               |
  [lpm] 36+    [em]       [acl_walk] 35+                      |
    |            |            |                               |
 [route_sel] 1 --+        [acl_bucket] 6+                     |
    |                         |                               |
  [ecmp] 5+                   |                               |
    |                         |                               |
 [resolve] 1 <----------------+                               |
    |                                                         |
 [result FIFO, 128] ------------------------------------------+
    |
 m_res (AXI4-Stream)

 [ecc]: initialization, scrubber, error log      s_axil --> [csr_stats], irq
```

Numbers are pipeline cycles at BW_CFG_MIN. The profile and VRF are read
during the parse, and the LPM is keyed one cycle before the EM and ACL
branches. The ACL walk reads its root word beside the parse result, so its
first cycles overlap the 2 of the key build. A large table bank adds access
stages, so the LPM, ACL and ECMP take more cycles in the larger builds. The
latency from header acceptance to result of each build is given in the
measured results.

## Features

- Parser for Ethernet II, 802.1Q and 802.1ad tags, IPv4 with options, IPv6
  with up to four extension headers, TCP, UDP, ICMP, ICMPv6 and VXLAN with its
  inner headers, with a valid bit on every field and a defined exception code
  for every malformed header.
- Per-port profiles for VRF (256), outer or inner key, ACL table and default
  actions. Toeplitz hash with a 40-byte programmable key and a symmetric
  option.
- LPM trie with a direct first level indexed by VRF and the first address
  byte, and fifteen stride-8 tree-bitmap stages, each with arrays of its
  own that a lookup reads at most once.
- Host-route and flow-override exact-match tables, two-choice cuckoo with
  four-way buckets and a stash.
- Decision-graph ACL of eight quaternary, binary or hash levels and leaves of
  eight rules compared in parallel.
- ECMP by highest-random-weight hashing over up to 32 member entries.
- Hitless updates: two versions per table, copy-on-write, epoch commit and
  drain, copy-first EM moves.
- SECDED on every table word, background scrubber and error log.
- AXI4-Lite registers, 48-bit per-rule hit counters, exception and traffic
  counters.

## Repository

| Folder | Content |
|---|---|
| `rtl/` | SystemVerilog, one folder per unit, file list `rtl/bw_top.f` |
| `dv/` | Unit and top-level testbenches, test list, test inputs, Murphi models |
| `doc/` | Specification (`doc/interface.rst` and unit sections) and design review |
| `syn/` | Elaboration, synthesis and layout scripts |
| `sw/` | Register header for software |

## Building and testing

The test command used by CI is `bash .ci/run`. It installs its packages and
runs, in this order, and closes with one "N passed, N failed" line in which
each of lint, elab, formal, mutants and coverage counts as one check:

```
make lint    # Verilator -Wall and slang on the three builds and on the macro build at BW_CFG_MIN and BW_CFG_MAX, the Verible format, test names and release of the docs
make elab    # Yosys structural checks on the whole design, BW_CFG_DEFAULT build
make formal  # SymbiYosys proofs of result order, version isolation and bank access order
make test    # unit and top-level tests with coverage, closing with "N passed, N failed"
make mutants # the deliberate test bugs of dv/mutants/mutants.tsv, each on a copy
make coverage # line, branch and covergroup coverage of rtl/ from the make test data
```

`make test` builds each testbench configuration of `dv/tests.list` once,
with assertions and Verilator line and user coverage, and runs every test on
it. Its verdicts and the coverage data come from this one run, and `make
coverage` merges the data when they belong to the current `rtl/` and `dv/`
(it builds and runs the tests itself otherwise). Builds and runs share one
pool of job slots, one per core, which is also the make jobserver of the C++
compiles. The builds whose build and longest run take longest start first,
from the times in `dv/run_times.json`. The mutant copies share one such pool.
A run is stopped by its testbench's cycle watchdog. The wall-clock limit of
`dv/run_tests.py` is a backstop only, 900 s or five times the run time in
`dv/run_times.json`, whichever is longer.

Verilator inlines a task or function of a module at every call site, with
its loops unrolled, so a unit testbench written as module tasks compiles a
copy of its checker for every call. The ECMP, EM, LPM, ECC, RAM wrapper and
table bank unit testbenches therefore keep their tasks and functions as
static methods of a class declared in the testbench module, which the model
calls instead. Their statements, seeds and checks are those of the module
tasks. Each of their 106 tests prints the same log as before, apart from
the source line of its `$finish`, and together they hit the same lines,
branch arms and covergroup bins of `rtl/`. A pure helper that has to stay in
a module or package (the ECMP score) is marked `/* verilator
no_inline_task */`. A string
handed to a method that waits is first put in a variable, because g++ 12
frees a temporary argument of such a call (a C++ coroutine) twice. On a
cold compiler cache with two job slots, beside layouts on the same machine,
the 19 builds of the first four testbenches took 788 CPU seconds instead of
1,712, although the unchanged whole-block builds took 19 to 26 percent more
in the later run. The five LPM and ECC builds took 388 CPU seconds instead
of 863, and the LPM runs 698 instead of 651. The whole-block tests take the
pipeline points and trie access cycles of `scrub_access` from localparams
of `dv/tests/bw_top_tests_pkg.sv`, evaluated at elaboration. Called at run
time, the package geometry functions were inlined 62 times into it, some
156,000 lines of C++ in each whole-block build. The fast model code of the
BW_CFG_MIN build now compiles in 131 CPU seconds instead of 149, one file at
a time. The tests that use it print the same logs and write the same coverage
data. The macro models of `dv/macros` stay inlined.
Kept as modules of their own (`/* verilator no_inline_module */`), they
left the macro build of the whole-block testbench at 340 CPU seconds
against 341, and top_random_macros ended at 124 us of simulated time
instead of 123 us.

### CI run time

The last `bash .ci/run` was made on a clean clone of 0d34645 (root, empty
HOME, an empty compiler cache) on an 8-core build machine (AMD EPYC at
2.0 GHz) with no other work on it, `/usr/bin/time -v` around the whole
script. It took 13.7 minutes and 99.3 CPU minutes (5,568 s user, 391 s
system) at a peak resident set of 1.4 GB and ended "257 passed, 0
failed". `make test` took 11.8 minutes (52.2 CPU minutes of builds and
28.6 of runs), `make lint` 4.3, `make elab` 0.7 and `make formal` 3.4
beside `make test` (7 passed), `make mutants` 1.5 (9.5 CPU minutes) and
`make coverage` 0.4 (98.54 percent of lines, 98.45 percent of branch
arms). The run before it on the same tree shared the machine with a
layout and failed `make formal`, whose bank_cover_short solver the kernel
stopped for lack of memory. The tree of this README differs from 0d34645
in its documents only. No run was made on two cores, where the 99 CPU
minutes would take about 50 minutes against the 120-minute cut-off of CI.

### Test builds

The C++ compiles of `make test` and `make mutants` go through ccache, which
`.ci/run` installs, and the cache is kept in `build/ccache`. A run on a clean
clone starts with an empty cache, so only the first builds compile the
Verilator runtime and every later build takes it from the cache. Sources are
passed to Verilator relative to the tree, so the C++ written for a mutant
copy in `build/mutants/<id>/` has the file names and contents of the `make
test` build, except where the changed line alters it. The copies build with
the flags of `make test` and share its cache, so each copy compiles only
those files. A testbench that `make test` has not built is built by one copy
first, and its other copies wait for it. Without ccache, `dv/run_tests.py`
and `dv/mutants/run.py` print that every build compiles in full, and
`.ci/run` stops with a failure. Each build line gives the compiles taken from
the cache, and both runners close with the totals. A copy whose line adds or
removes a variable of the flattened model also changes its class header,
which is part of the precompiled header, so that copy compiles nearly every
file again. Of the LPM mutants, M38 compiled one of its 16 files (21 CPU
seconds, 11 of them in Verilator) and M22, which changes an unrolled loop,
compiled 11 (74 CPU seconds).

The builds take most of the CPU time of `make test`, so the instrumented
models compile the code of each cycle with `-Og` instead of the `-Os` of
Verilator's makefile, and their constructors without optimization. Against
`-O1`, `-Og` took about 40 percent less CPU time for the ECMP unit testbench
and 7 to 20 percent less for the whole-block testbench, and a top_throughput
run took 1.5 times as long. Verilator concatenates the small C++ files of a
build into four groups of each kind, so the precompiled header is loaded
fewer times. Verilator writes each scheduling function of a design as a
single C++ function, some 30,000 lines long in the whole-block testbench,
and the builds split them at 1,000 statements (`--output-split-cfuncs`).
The split took the builds of `make test` from 102.2 to 83.2 CPU minutes,
and its runs are about 5 percent slower. Lower optimization of the
testbench classes alone and splits at 300 or 3,000 statements saved less
than 5 percent of `make test` and were not taken. The RAM wrapper tests
share two builds, one on the macros and one on flops, and `+geometry=`
selects the wrapper under test. The table bank tests also share two builds,
one with BW_STAGE_TEST and one without, and `+bank=` and `+cols=` select
the bench. The rank benches keep builds of their own (BW_RANK_TEST), and so
does the RAM FIFO bench (TB_FIFO_RAM). Built beside the plain benches in
one build each and selected by a plusarg, the 58 RAM wrapper, table bank
and FIFO tests printed the same logs, but their seven builds took 348 CPU
seconds against 320 for the twelve, and their runs 136 against 61, because
every run also starts the idle benches.

`.ci/run` runs `make test` at a lower priority than the single-threaded
lint, elab and formal targets beside it, and the runner keeps its builds in
the session of the run, so that the priority holds.

### Targets outside CI

Outside CI, `make model` runs the Murphi models of the update protocol,
`make capacity` the full-capacity table loads of `dv/capacity.list`, `make
check-bugs` the deliberate bugs of `dv/mutants/check_bugs.tsv`, each on a
copy, which show that checks of the tests can fail (doc/verification.rst
section 8.3), `make
sweep` the tests of `SWEEP_TESTS` once per seed of `SWEEP_SEEDS` (by default
the top-level random and stress tests over seeds 1001 to 1020,
doc/verification.rst section 4), `make synth` the unit-by-unit synthesis and
timing at BW_CFG_MAX (`SYNTH_CONFIG=BW_CFG_MIN` for the minimum build, `SYNTH_UNITS=bw_top_glue` for the glue of bw_top alone)
and `make pnr` the layouts at BW_CFG_MIN (`PNR_UNITS='$(PNR_SUBMODULES)'` for the
submodule designs of the units above 40,000 cells, `PNR_UNITS=bw_lpm_pnr_node:4_1`
for one instance of a submodule wrapper), `make pnr-retime` the
timing of finished layouts with the current constraints, `make boundary`
the port bits and the crossings of the submodule designs and `make
boundary-delays` the port delays of their untimed crossings from the
driving layouts, and `make
em-seeds` the EM rated load over 20 seeds of each key pattern and host
share. `make netlist-unit` runs top_smoke with the
synthesized netlist of the unit `NETLIST_UNIT` in Verilator
(`NETLIST_FILE=6_final.v` takes the routed one), `make netlist-reset` the
reset check of the bw_top netlist from unknown state in Icarus
(`NETLIST_HIER=0` for a flat synthesis), `make netlist-reset-units` the same
check on the bw_top RTL with the layouts of `NETLIST_UNITS` (units or
submodule instances, as in `PNR_UNITS`) in place, `make netlist-parts`
top_smoke (or the test of `NETLIST_TEST`) with a unit laid out in parts rebuilt from the netlists of the
designs in `NETLIST_PARTS`, and `make netlist-cells` compares the cell models of these
simulations with the PDK's. The netlist targets read the layouts under
`PNR_WORK` (`build/pnr` by default).
The flow settings are in `syn/config.mk` and `syn/bw_top.sdc`, and
`syn/report.py` prints their figures (section Implementation of the
specification).

The builds are selected with `+define+BW_CONFIG=BW_CFG_MIN`,
`BW_CFG_DEFAULT` (the default) or `BW_CFG_MAX`.

## Measured results

Each figure names the make target and, where there is one, the test that
measured it. The figures come from the BW_CFG_MIN build unless the test
says otherwise.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Latency, acceptance to result, no backpressure | at most 64 cycles at every build | 55 at BW_CFG_MIN, 56 at BW_CFG_DEFAULT, 59 at BW_CFG_MAX; the ACL branch alone 55, 55 and 57; the LPM 36, 36 and 38 | `make test` (top_latency, top_latency_default, top_latency_max) |
| Admission ratio, 20,000 headers offered every cycle, writes offered at one per 16 cycles with commits, scrubber on (cycles counted from the first to the last admission) | at least 15/16 (0.9375) | 0.9375 (20,000 headers in 21,333 cycles), 8 commits, at BW_CFG_MAX 0.9375 with 13 commits | `make test` (top_throughput, top_throughput_max) |
| Table writes executed during that run | at least one per 16 cycles of the window, less one | 1,333 in 21,336 cycles (1,332 needed), at BW_CFG_MAX 1,333, with a commit every 15 writes 1,333 and 138 commits | `make test` (top_throughput, top_throughput_max, top_throughput_commits) |
| Scrubber walk during that run, read from SCRUB_POS | every word whose bound fits in the window less an allowance for the commands of the window, less one word, at R(b) + 18 cycles per clean word and R(b) + 34 per repaired word, R(b) being the scrub read return of bank b, and no position held longer than its stay bound plus the allowance of the commands around it (doc/ecc.rst section 4.3, doc/verification.rst section 5) | 665 words in 21,328 cycles (553 needed) and a longest stay of 23 cycles (limit 46) with a commit every 15 writes, 150 words (88 needed) and 2,534 cycles (limit 2,745) with trie rebuilds, at BW_CFG_MAX 272 words (193 needed) and 4,100 cycles (limit 4,394) | `make test` (top_throughput_commits, top_throughput, top_throughput_max) |
| Scrubber walk at full header load with no commands | every word whose interval, max(16, R(b) + 3) cycles, fits in the window, less one word | 1,151 words in 20,996 cycles (1,150 needed), 16 cycles per PROFILE and VRF word and 21 per LPM_L0 word | `make test` (top_scrub_full_load) |
| Initialization after reset, from the release of `rst_n` to `s_hdr_tready` | at most 2,050 cycles, 2,048 of initialization behind the two cycles of the reset synchronizer | 2,050 cycles at BW_CFG_MIN, BW_CFG_DEFAULT and BW_CFG_MAX, with STATUS.init_done low during initialization and high after it. The 2,048 cycles are one per row of the deepest macro tile of the build. ecc_unit_init checks the initialization walk on a reduced configuration of its own | `make test` (top_reset, top_reset_default, top_reset_max, ecc_unit_init), `make sram-map` |
| LPM capacity at BW_CFG_MAX, 32,768 IPv4 and 8,192 IPv6 prefixes, sized by the testbench trie builder without the RTL | fits | fits, fullest node bank 50 percent | `make test` (lpm_sizing_max) |
| LPM through the command port at BW_CFG_MAX, 32,768 IPv4 and 8,192 IPv6 prefixes, then about 4 percent changed and committed under traffic | fits, lookups correct | fits in the family arrays: 1,638 prefixes changed, committed under traffic and drained, 5,765 lookups without error, the fullest IPv6 array 8,412 of 16,384 rows and the fullest IPv4 array 30,396 of 65,536 with both versions, 652 s, on tree 6141ad9 (before the operation queue head register of the table banks) | `make capacity` (top_lpm_full_max) |
| EM rated entries (host and flow together) placed by the cuckoo placer with moves while lookups run, random keys, equal host and flow shares | 1,024 / 8,192 / 16,384 at MIN / DEFAULT / MAX | every rated load placed and every lookup correct, at 50 percent of the slots | `make test` (top_em_capacity_min, top_em_capacity_default, top_em_capacity_max_rated) |
| The same with clustered or spread keys (groups of 256 keys equal but for 8 bits) or uneven host shares, one seed each | 1,024 / 8,192 / 16,384 at MIN / DEFAULT / MAX | placed and every lookup correct in all 14 tests, at equal shares with clustered keys at all three builds and spread keys at MIN and MAX, at 80 percent host with spread keys at MIN (host table first full at 1,009 of 1,028 slots), and at 90 percent host or flow with random keys at all three builds, clustered keys at MIN and spread keys at all three | `make test` (top_em_capacity_min_clustered, top_em_capacity_min_spread, top_em_capacity_min_host90, top_em_capacity_min_flow90, top_em_capacity_min_clustered_host90, top_em_capacity_min_spread_flow90, top_em_capacity_min_spread_host80, top_em_capacity_default_clustered, top_em_capacity_default_host90, top_em_capacity_default_spread_host90), `make capacity` (top_em_capacity_max_clustered, top_em_capacity_max_spread, top_em_capacity_max_host90, top_em_capacity_max_spread_host90) |
| EM rated load at MIN over 20 seeds of each of clustered and spread keys at 50, 80, 90 and 10 percent host | 1,024 placed | rated load placed in all 160 runs, the fuller table first failed at 996 to 1,000 of its 1,028 slots (96.9 to 97.3 percent). Every failed search closed below its limit, so no placement of those keys exists | `make em-seeds` |
| EM load at the first failed insertion, random keys, equal host and flow shares | | 2,008 of 2,056 slots (97.7 percent) at MIN, 16,015 of 16,392 (97.7 percent) at DEFAULT, 32,012 of 32,776 (97.7 percent) at MAX | `make test` (top_em_capacity_min, top_em_capacity_default), `make capacity` (top_em_capacity_max) |
| The same with clustered keys | | 2,024 of 2,056 slots (98.4 percent) at MIN, 16,087 of 16,392 (98.1 percent) at DEFAULT, 32,072 of 32,776 (97.9 percent) at MAX | `make test` (top_em_capacity_min_clustered, top_em_capacity_default_clustered), `make capacity` (top_em_capacity_max_clustered) |
| The same with spread keys | | 2,014 of 2,056 slots (98.0 percent) at MIN, 32,067 of 32,776 (97.8 percent) at MAX. At DEFAULT spread keys run only at 90 percent host, where the test stops at the rated load: rated load placed, 8,192 of 16,392 slots (50.0 percent), host table 7,372 of 8,196 (89.9 percent) | `make test` (top_em_capacity_min_spread, top_em_capacity_default_spread_host90), `make capacity` (top_em_capacity_max_spread) |
| ECMP shares over 20,000 flow hashes at 4, 16 and 32 members | chi-square at 1 percent significance | distinct next hops 2.4, 10.7 and 31.0 against limits 11.37, 30.61 and 52.21 | `make test` (ecmp_members4_seed1, ecmp_members16_seed2, ecmp_members32_seed3) |
| ECMP weighting, one next hop on three of four entries | 75 percent of flows, within four standard deviations | 3,048 of 4,000 flows (76.2 percent) | `make test` (top_ecmp_weighted) |
| Two versions of 4,096 ACL rules at BW_CFG_MAX, second version with about 4 percent changed, loaded under version-0 lookups and committed | fits in eight levels, lookups correct | 7,027 to 7,869 of 16,384 leaf rows on four seeds, eight levels, every lookup equal to the linear first-priority search | `make test` (acl_unit_rules4096, acl_unit_rules4096_seed2 to _seed4) |
| Rule counter snapshot with an ACL rule hit every cycle | ready within 80 cycles of the RULE_SEL write | at most 64 cycles over 20 snapshots, values equal to the reference counts | `make test` (top_rule_snap) |
| Scrub write-back against a software write at each cycle offset from 12 before to 24 after the scrub | new word kept, repair retried | cancelled at 19 offsets (EM rewrite) and 21 (trie node rewrite), entry kept at all 37 move offsets | `make test` (top_scrub_race) |
| Slow-corner slack at 2,777 ps before placement, BW_CFG_MAX, unit by unit, output ports included, as synthesized and after buffering before placement | no negative slack | pass after buffering for every unit. lpm (928,315 cells, 3,848 macros) -732 ps as synthesized over 2,624 endpoints, from the stage-15 prefix match into result bank address pins that synthesis leaves unbuffered, and +869 ps after buffering. Other units, WNS as synthesized / after buffering: admit (4,195 cells) +1,023 / +992 ps; hdr_parse (129,349 cells) +1,131 / +1,085 ps; key_build (40,464 cells, 3 macros) +1,020 / +965 ps; em (115,887 cells, 112 macros) +698 / +1,014 ps; acl_walk (484,585 cells, 512 macros, levels kept as modules) +372 / +911 ps; acl_bucket (235,832 cells, 832 macros) +1,256 / +1,256 ps; route_sel (313 cells) +1,053 / +1,005 ps; ecmp (91,482 cells, 24 macros) +1,079 / +1,041 ps; resolve (469 cells) +1,537 / +1,519 ps; update (45,290 cells, 2 macros) +705 / +652 ps; ecc (22,984 cells) +1,453 / +1,399 ps; csr_stats (27,084 cells, 32 macros) +252 / +1,087 ps; result_fifo (2,248 cells, 2 macros) +1,235 / +1,246 ps; bw_top glue (24,570 cells) +1,214 / +1,201 ps. Every unit but the glue in one run, 1 h 52 min at a peak of 6.7 GB. The glue's timing run crashed in that run (ORD-2018, on input delays removed after they had been set against a sink), and the glue was run again alone after its port delays were counted from the clock pin (syn/bw_top.sdc), 1.8 min at 0.8 GB | `make synth SYNTH_CORES=6`, the glue with `make synth SYNTH_UNITS=bw_top_glue` |
| LPM node stage at BW_CFG_MAX placed alone at 2,780 ps, on the trie before the walk and prefix split, its 576-macro bank addressed by a stage's decode, slow corner, placement parasitics, ideal clock | no negative slack into or out of the macros | fails. After the decode and tile select changes: -3,939 ps from the decode into a macro address (-3,416 ps into a chip enable), -3,380 ps from a macro through the tile read mux and SECDED, -4,987 ps from a tile select register, -3,597 ps into the write data, -991 ps into the result index register, on a 1,690 x 2,120 um die with 178,202 cells after buffering, 32.4 min at a peak of 2.6 GB. Before the changes -4,549, -4,042, -3,413, -6,370, -3,461 and -2,251 ps | `make lpm-stage LPM_STAGE_DESIGNS=bw_lpm_pnr_stage LPM_STAGE_REPAIR=0` (bw_lpm_pnr_stage) |
| LPM level-0 bank of the trie before the walk and prefix split placed alone (256 macros, 128 tiles), fed from key registers, same conditions | no negative slack | fails: -2,285 ps from a tile select register through the read mux and SECDED, -496 ps from a macro, -231 ps and -438 ps from the operation FIFO into an address and the write data; after timing repair -1,973, -238, -147 and -243 ps; 1,090 x 1,400 um, 35,107 cells, 8.6 min at 1.1 GB | `make lpm-stage LPM_STAGE_DESIGNS=bw_lpm_pnr_l0` (bw_lpm_pnr_l0) |
| Table banks of every large size placed alone at BW_CFG_MAX before access stages, at 2,780 ps, the LPM deep node and ACL node banks at the geometry of the earlier RTL (doc/implementation.rst section 6.1.3), slow corner, placement parasitics, after timing repair (doc/implementation.rst section 6.1.4) | no negative slack, else access stages | address / write data / read: EM flow choice (36 macros) +552 / +96 / +1 ps; ACL node (48) -926 / -2,052 / +44 ps; LPM result (64 macros, 64 tiles) +949 / +726 / -472 ps; ACL leaf (104) -100 / -1,411 / -653 ps; LPM deep node (144) -811 / -1,675 / -1,549 ps; 5 to 12 min each at 0.5 to 0.9 GB. With the level-0 and 576-macro runs above they set the stage rule of `bw_pkg` | `make bank-place`, one run for each of the five banks |
| Table banks of every large size placed alone at BW_CFG_MAX with their access stages, same conditions, the LPM node and level-0 banks and the ACL node bank at the geometry of the earlier RTL (doc/implementation.rst section 6.1.4) | no negative slack | fails in three banks, each into the address stage copies, where the operation FIFO's head and the SECDED encoder still precede the first stage register, and out of the read stage: ACL node (48 macros, A1) -1,414 ps, and -426 ps from a macro through SECDED without a read stage; ACL leaf (104, A1 R1) -1,100 and -584 ps; LPM deep node (144, A1 R1) -1,464 and -905 ps. Met: EM flow choice (36, no stage) +131 ps, LPM result (64 tiles, R1) +766 ps, LPM level 0 (256, A1 R1 E1) +168 ps. 6.5 to 17.5 min each on two threads at 0.5 to 1.1 GB. With the write data encoded on its way into the operation FIFO (now in the RTL): ACL node +29 ps worst (met), ACL leaf +148 ps into the copies and -187 ps out of the read stage, and with a second read stage on the leaf banks (A1 R2, now in the RTL) +319 ps on every register path, the harness's reset input -285 ps (5.1 min at 0.76 GB); LPM deep node +397 ps into the copies and -1,181 ps out of the read stage; LPM node 1 (576 macros, A2 R2 E1) meets every path into and out of the macros and the read stages and fails by 1,707 ps from the last read register through the SECDED syndrome of its 681-bit word into the correction stage (38 min at 2.3 GB). At BW_CFG_DEFAULT the 32-tile result bank, which has no stage, meets the period by 230 ps, and the 288-macro node banks were not placed. | `make bank-place BANK_PLACE_CORES=2`, one run for each bank, BW_CFG_DEFAULT with `BANK_PLACE_CONFIG=BW_CFG_DEFAULT`, the leaf bank with `BANK_PLACE_BANKS=acl_leaf0:42` |
| Trie walk loops of the split node placed alone at BW_CFG_MAX at 2,780 ps (walk array, next address into one copy per tile group, tile read mux, SECDED, rank decode), slow corner, placement parasitics, after timing repair (doc/implementation.rst section 6.1.6) | no negative slack at two cycles a level for node stages 4 to 15 and three for level 0 and stages 1 to 3 | stages 4 to 15 (72 macros) fail at two cycles by 2,031 ps, at three by 779 and at four by 545, and meet at five (+609 ps); with the rank add beside each tile group, the walk stopped one level after an uncorrectable word and the child bit taken from the raw bitmap and its syndrome, they meet at two cycles (+67 ps). Stages 1 to 3 (288 macros) fail at three cycles by 3,315 ps and at four by 1,479, and meet at five (+139 ps); with the rank add beside each tile group they fail at three cycles by 870 ps and at four by 918, into the macro addresses. Level 0 (128 macros) fails at two cycles by 1,225 ps and meets at three (+836 ps). 2.6 to 12.1 min each at 0.56 to 1.40 GB. Prefix arrays placed as plain banks fail: 16,384 rows with A1 by 868 ps (371 with ABC's speed script), 65,536 rows with A1 R1 E1 by 952 ps; with the stages of the RTL the 16,384-row array (A1 R1) meets by 81 ps and the 65,536-row array (A1 R2 E1) fails by 468 ps into its correction stage. The result bank (R1) meets by 816 ps | `make walk-place` (bw_lpm_pnr_walk), one run for each loop, `WALK_PLACE_CORES=2` for the loops with the rank add beside each tile group, `make bank-place` with `lpm_prefix4:6:339`, `lpm_prefix1:3:339`, `lpm_result:18`, `lpm_prefix4_r1:58:339` and `lpm_prefix1_r2:55:339` |
| Family arrays of trie stages 1 to 3 and the ACL level loop, placed alone at BW_CFG_MAX at 2,780 ps, slow corner, placement parasitics, after timing repair (doc/implementation.rst section 6.1.6.5) | no negative slack | fails on all three new forms. IPv4 prefix array of stage 1 (288 macros) with A1 R3 E1 -57 ps into its correction stage (-468 with A1 R2 E1), 8.0 min at 1.29 GB, tree b82ec70 with the stages of the RTL; deep walk loop at two cycles in the RTL's form (child bit from the corrected word) -243 ps, in the raw-bitmap form +1 ps, 5.4 min each at 0.63 GB, tree 65d1d39; ACL level loop at four cycles -574 ps from a node macro through SECDED into the damage flag, 7.6 min at 1.12 GB, tree 9cbacc8, whose level RTL is the current one. The IPv6 arrays of stages 1 to 3 have the deep geometry and were not placed again | `make bank-place` with `lpm_prefix1_r3:55:339`, `make walk-place` with `walk_deep2_local_corr:4:2:1:0` and `walk_deep2_local:4:2:1`, `make lpm-stage LPM_STAGE_DESIGNS=bw_acl_pnr_loop` |
| Cells at BW_CFG_MIN, unit by unit, and slack after buffering before placement, at 2,780 ps, key_build, em, acl_bucket and ecmp before the tile select change of the RAM wrapper (doc/implementation.rst section 5.3) | | admit 4,134 (+702 ps), hdr_parse 127,129 (the BW_CFG_MAX run, the parser does not depend on the build), key_build 35,157 (3 macros), lpm 497,150 (494 macros, an earlier LPM RTL, -6,735 ps as synthesized on unbuffered macro nets, +833 after buffering), em 107,920 (24 macros, +871), acl_walk 270,044 (96 macros, +936), acl_bucket 179,688 (64 macros, +974), route_sel 296, ecmp 17,166 (6 macros, +867), resolve 443, update 42,716 (2 macros, +425), ecc 17,427, csr_stats 27,369 (32 macros, +811), result_fifo 2,248 (2 macros), bw_top glue 23,918 | `make synth SYNTH_CONFIG=BW_CFG_MIN` |
| Layout at BW_CFG_MIN, 2,777 ps, slow and fast corners, with the port delays of doc/implementation.rst section 2: every net routed, no router DRC violation, no negative setup or hold slack | pass | pass for 41 designs (doc/implementation.rst section 6, with every figure): route_sel (356 cells, setup +920 ps, hold 0.0 ps at the fast corner, 3 min at 1.25 GB), resolve (832 cells, +1,390 / +1.3 ps, 3 min at 1.33 GB), result_fifo (3,024 cells, 2 macros, +1,198 / +1.5 ps, 6 min at 2.30 GB), admit (9,860 cells, +701 / +13.3 ps, 11 min at 5.36 GB), ecc on its mended RTL (27,899 cells, +976 / +3.0 ps, 30 min at 8.8 GB), all four update designs, three of them on the mended RTL: update_cmd (3,473 cells, +987 / +5.0 ps, 7 min at 2.37 GB), update_pnr_glue (1,380 cells, +1,594 / +5.5 ps, 4 min at 1.9 GB), update_exec (27,356 cells, +401 / +9.5 ps, 25 min at 11.2 GB) and update_axi (25,242 cells, 2 macros, +1,096 / +13.8 ps, 26 min at 8.6 GB, second run with a 35 ps hold margin), and all eleven parser designs on the mended RTL: glue (3,030 cells, +1,537 / +0.8 ps, 5 min at 2.5 GB), entry register (9,482 cells, +570 / +0.2 ps, 13 min at 8.2 GB), result register (5,897 cells, +1,260 / +1.3 ps, 10 min at 6.0 GB) and steps 8 to 1 (10,427 to 23,986 cells, worst setup +244 ps at the slow corner, hold +0.1 to +8.3 ps at the fast corner, 11 to 36 min at 5.2 to 11.0 GB), ecmp (21,543 cells, 6 macros, +785 / +1.1 ps, 47 min at 13.8 GB, second run with a 35 ps hold margin), key_build (50,257 cells, 3 macros, +307 / +12.8 ps, 73 min at 14.5 GB, second run with a 60 ps hold margin), csr_stats (37,354 cells, 32 macros, +548 / +27.7 ps, 72 min at 15.9 GB), and eighteen submodule designs: the EM flow stash (25,352 cells, +566 / +6.3 ps, 52 min at 8.6 GB), the ACL bucket bank (30,592 cells, 8 macros, +688 / +28.4 ps, 111 min at 16.3 GB, 45 um macro channels at 20 percent), the EM host table (53,559 cells, 8 macros, +448 / +12.3 ps, 120 min at 22.6 GB) and flow choice bank (30,209 cells, 8 macros, +353 / +28.3 ps, 134 min at 17.0 GB, second run, 45 um macro channels at 20 percent), LPM node stage 15 (IPv6, 29,323 cells, 8 macros, +363 / +24.6 ps, 60 min at 20.2 GB, port delays from a sink of its own and every pin on the upper core edge), the ACL bucket key line (2,104 cells, +1,902 / +2.0 ps, 5 min at 2.5 GB), glue (3,021 cells, +1,125 / +5.9 ps, 9 min at 2.2 GB) and slot compare (3,252 cells, +1,627 / +7.0 ps, 7 min at 2.6 GB), the ACL walk glue (13,689 cells, +1,072 / +4.1 ps, 25 min at 6.2 GB), the LPM glue (10,109 cells, +976 / +3.7 ps, 19 min at 3.9 GB) and result bank (2,948 cells, 4 macros, +1,092 / +2.8 ps, 14 min at 4.7 GB), the EM glue (6,044 cells, +1,148 / +5.1 ps, 16 min at 5.8 GB), flow table glue (3,532 cells, +1,182 / +8.9 ps, 8 min at 2.7 GB) and entry compare (7,554 cells, +1,590 / +4.0 ps, 13 min at 3.4 GB, second run with a buffer limit of 100 percent), and the four read return slices, which have no register: EM (4,050 cells, setup +680 ps, 8 min at 2.9 GB), LPM (10,056 cells, +537 ps, 25 min at 4.9 GB), ACL bucket (2,942 cells, +959 ps, 10 min at 4.3 GB) and ACL walk (3,542 cells, +949 ps, 12 min at 5.4 GB). Ten of them passed in a later run after a miss in the first: admit (hold -1.4 ps), update_pnr_glue (hold -2.8 ps, and a run with a 20 ps margin stopped at the buffer limit of hold repair), update_exec (hold -4.7 ps), the parser entry register (stopped at the stock buffer limit of hold repair), parser step 8 (hold -0.1 ps), update_axi (hold -24.5 ps, met after global routing, into the command queue macros), ecmp (hold -11.2 ps with a 10 ps margin, met after global routing, into a table macro's write data and at the slot outputs), the EM entry compare (stopped at the 40 percent buffer limit of hold repair, 1.4 ps short) key_build (hold -5.5 ps with a 35 ps margin, met after global routing, from `init_i` into a VRF macro's write enable) and the EM flow choice bank (global routing ended with 355 overflows with 30 um macro channels at 25 percent, after hold repair had added 13,857 buffers). Without a passing layout at these constraints: the ACL walk level, LPM node stages 1, 2 and 3 (IPv4) and 1 (IPv6) and the LPM level-0 bank (known issues) | `make pnr PNR_UNITS=<design>`, `PNR_CORES=4` for route_sel, resolve, result_fifo, admit and update_cmd, 5 for the EM host table, `PNR_CORES=2` or `3` with `PNR_ROUTE_CORES=6 PNR_ROUTE_LOCK=<file>` for csr_stats, the EM flow choice bank and LPM node stage 15, and 7 for the others |
| Whole-block tests at BW_CFG_MIN with designs laid out at 2,777 ps (row above) replaced by their routed ASAP7 netlists, the rest RTL | results equal to the reference model; every control output known after reset; at least half of the headers walked to step 8 | route_sel, resolve, result_fifo, admit and ecc, each alone in top_smoke: 200 results, 0 errors each, 6 to 8 min at 1.25 to 1.28 GB. The parser with its glue, entry and result registers: 200 results, 0 errors, 7 min at 1.26 GB. The update unit with its glue, command and execution designs and update_axi RTL: 200 results, 0 errors, 8 min at 1.23 GB. Each parser step from 8 to 1 alone in top_deep_walk: 240 results, 0 errors, 206 headers walked to step 8, 30 to step 7 and 4 to step 6, 6 to 8 min at 1.26 to 1.37 GB each. From unknown registers and memories in Icarus with route_sel, resolve, result_fifo, admit, ecc, the update glue and command designs and the parser glue, entry and result registers together: every control output known for 600 cycles after reset, 2 min at 2.07 GB. ecmp alone in top_smoke: 200 results, 0 errors, 11 min at 1.36 GB. The EM unit with its glue, flow table glue and the three entry compares from their netlists, each alone and the three together: 200 results, 0 errors each, 10 to 14 min at 1.34 to 1.36 GB. From unknown registers and memories with ecmp, the EM glue, flow table glue and entry compare together: every control output known for 600 cycles after reset, 2 min at 1.82 GB. The LPM with its glue, five return slices and result bank from their netlists, each alone and the three together: 200 results, 0 errors each, 18 to 29 min at 1.5 to 2.6 GB. The ACL bucket with its glue, three return slices and eight slot compares, each alone and together, and the ACL walk with its glue and three return slices, each alone and together: 200 results, 0 errors each, 12 to 15 min at 1.3 to 1.4 GB (the bucket key line, walk levels, bucket banks, LPM stages and level-0 bank RTL). From unknown registers and memories with those eight LPM and ACL designs together: every control output known for 600 cycles after reset, 3.5 min at 2.6 GB. These runs are of the layouts of this row, no run had every laid-out design in place at once, key_build alone in top_smoke, after the other runs: 200 results, 0 errors, 14 min at 1.42 GB, and from unknown registers and memories alone: every control output known for 600 cycles after reset, 111 s at 1.79 GB. The EM flow stash alone in top_smoke: 200 results, 0 errors, 11 min at 1.30 GB, and with the EM glue, flow table glue and entry compares from their netlists: 200 results, 0 errors, 11 min at 1.37 GB. From unknown registers and memories with the EM glue, flow table glue, entry compare, flow stash and key_build together: every control output known for 600 cycles after reset, 141 s at 2.20 GB. The ACL bucket with its glue, three return slices, eight slot compares and bank 0 from their netlists: 200 results, 0 errors, 15 min at 1.44 GB beside a CI run, and from unknown registers and memories with those four designs together: every control output known for 600 cycles after reset, 142 s at 1.89 GB. The EM host table and the flow choice bank, each alone in top_smoke from its netlist: 200 results, 0 errors each, 10 and 7 min at 1.37 GB, csr_stats alone: 200 results, 0 errors, 9 min at 1.37 GB, and LPM node stage 15 alone: 200 results, 0 errors, 9 min at 1.65 GB. From unknown registers and memories with the host table alone: every control output known for 600 cycles after reset, 125 s at 1.84 GB, with the host table and choice bank together, 101 s at 2.09 GB, and with csr_stats, the host table and the choice bank together, 137 s at 2.48 GB. These layouts were made on a later machine than the rest of this row, so no run had them beside the other netlists. The update unit from all four netlists was not run with the update_axi layout at these constraints | `make netlist-unit NETLIST_FILE=6_final.v NETLIST_UNIT=<unit>`, `make netlist-parts NETLIST_FILE=6_final.v NETLIST_PARTS="bw_em_pnr_glue bw_em_pnr_flow_glue bw_em_pnr_flow_match"`, `make netlist-reset-units NETLIST_FILE=6_final.v NETLIST_UNITS="bw_ecmp bw_em_pnr_glue bw_em_pnr_flow_glue bw_em_pnr_flow_match"`, `NETLIST_UNITS=bw_key_build`, `NETLIST_UNITS="bw_em_pnr_glue bw_em_pnr_flow_glue bw_em_pnr_flow_match bw_em_pnr_flow_stash bw_key_build"`, `make netlist-parts NETLIST_FILE=6_final.v NETLIST_PARTS=bw_em_pnr_flow_stash` and `NETLIST_PARTS="bw_em_pnr_glue bw_em_pnr_flow_glue bw_em_pnr_flow_match bw_em_pnr_flow_stash"`, `NETLIST_PARTS="bw_acl_bucket_pnr_glue bw_acl_bucket_ret bw_acl_bucket_pnr_match bw_acl_bucket_pnr_bank:0"` and the same four as `NETLIST_UNITS` of `make netlist-reset-units`, `NETLIST_PARTS="bw_lpm_pnr_glue bw_lpm_ret bw_lpm_pnr_result_bank"`, `"bw_acl_bucket_pnr_glue bw_acl_bucket_ret bw_acl_bucket_pnr_match"`, `"bw_acl_walk_pnr_glue bw_acl_walk_ret"`, `NETLIST_UNITS="bw_lpm_pnr_glue bw_lpm_ret bw_lpm_pnr_result_bank bw_acl_bucket_pnr_glue bw_acl_bucket_ret bw_acl_bucket_pnr_match bw_acl_walk_pnr_glue bw_acl_walk_ret"`, `make netlist-parts NETLIST_FILE=6_final.v NETLIST_PARTS="bw_hdr_parse_pnr_glue bw_hdr_entry bw_hdr_result"`, `NETLIST_PARTS="bw_update_pnr_glue bw_update_cmd bw_update_exec"`, `NETLIST_TEST=top_deep_walk NETLIST_PARTS=bw_hdr_parse_pnr_step:<N>`, `make netlist-reset-units NETLIST_FILE=6_final.v NETLIST_UNITS="bw_route_sel bw_resolve bw_result_fifo bw_admit bw_update_pnr_glue bw_update_cmd bw_hdr_parse_pnr_glue bw_hdr_result bw_ecc bw_hdr_entry"`,, `make netlist-parts NETLIST_FILE=6_final.v NETLIST_PARTS=bw_em_pnr_host`, `NETLIST_PARTS=bw_em_pnr_flow_choice:0`, `NETLIST_PARTS=bw_lpm_pnr_node:15_1`, `make netlist-unit NETLIST_FILE=6_final.v NETLIST_UNIT=bw_csr_stats`, `make netlist-reset-units NETLIST_FILE=6_final.v NETLIST_UNITS=bw_em_pnr_host`, `NETLIST_UNITS="bw_em_pnr_host bw_em_pnr_flow_choice:0"` and `NETLIST_UNITS="bw_csr_stats bw_em_pnr_host bw_em_pnr_flow_choice:0"`, each with `PNR_WORK=<layout folder>` |
| top_smoke with bw_ecmp replaced by its synthesized ASAP7 netlist, BW_CFG_MIN | results equal to the reference model | 200 results, 0 errors | `make netlist-unit` (top_smoke_netlist_bw_ecmp) |
| top_smoke with one laid-out unit replaced by its routed ASAP7 netlist, BW_CFG_MIN, layouts at 2,780 ps | results equal to the reference model | route_sel, resolve, result_fifo, admit, ecc, ecmp, csr_stats and key_build: 200 results, 0 errors each (admit on its earlier layout, resolve and result_fifo on both of theirs). The key_build netlist and the earlier ecmp netlist are of their RTL before the bucket mix, the reads during the parse and the one-read ECMP tree, so those two runs are no pass for the current RTL. Repeated on the RTL after those changes: route_sel with its layout of that RTL, 8 min at 1.2 GB, ecmp with its layout of that RTL, 200 results, 0 errors, 7 min at 1.5 GB, and key_build with its layout of that RTL, 200 results, 0 errors, 25 min at 1.7 GB. None of the others was repeated | `make netlist-unit NETLIST_FILE=6_final.v NETLIST_UNIT=<unit>`, one run per unit (top_smoke_netlist_bw_route_sel, top_smoke_netlist_bw_resolve, top_smoke_netlist_bw_result_fifo, top_smoke_netlist_bw_admit, top_smoke_netlist_bw_ecc, top_smoke_netlist_bw_ecmp, top_smoke_netlist_bw_csr_stats, top_smoke_netlist_bw_key_build) |
| top_smoke with a unit laid out in parts rebuilt from the routed ASAP7 netlists of its designs, BW_CFG_MIN, layouts at 2,780 ps | results equal to the reference model | update unit from its four netlists (glue, command, execution, AXI): 200 results, 0 errors, 29 min at 1.4 GB; parser with step 6, 7 or 8 from its netlist and the rest RTL: 200 results, 0 errors each, 23 to 24 min at 1.1 to 1.3 GB, and with the three together: 200 results, 0 errors, 47 min at 1.3 GB; the LPM result bank, the ACL slot compare (its eight instances) and the EM glue, each from its netlist and the rest RTL: pass on tree 06d6112 (the run exited 0; its logs were not kept, so its result count and run time are not given). On a later tree: the ACL bucket with its glue, key line, three return slices and eight slot compares from their netlists and its banks RTL: pass, 14 min at 1.4 GB; the ACL walk with its glue and return slices from their netlists and its levels RTL: pass, 9 min at 1.3 GB; the LPM with its glue and five return slices from their netlists and its stages and banks RTL: pass, 10 min at 1.7 GB; the parser with its glue, entry and result registers from their netlists and its steps RTL: pass, 5 min at 1.2 GB; the ACL walk with level 0 from its routed netlist and the rest RTL: 200 results, 0 errors, 9 min at 1.7 GB. The EM flow table, a glue inside the EM unit, is rebuilt in the same way. From synthesized netlists (the flow's synthesis at BW_CFG_MIN, not routed): the flow table with its glue, entry compare, stash, return merge and choice bank 0 from their netlists, choice bank 1 and the rest of the EM unit RTL: 200 results, 0 errors, 12 min at 2.0 GB; the EM unit with those designs, its glue and its host table from their netlists: 200 results, 0 errors, 15 min at 2.5 GB. Each of these layouts elaborated at BW_CFG_MIN to the same Verilog as the RTL of its run | `make netlist-parts NETLIST_FILE=6_final.v PNR_WORK=<layout folder> NETLIST_PARTS="bw_update_pnr_glue bw_update_cmd bw_update_exec bw_update_axi"`, and `NETLIST_PARTS=bw_hdr_parse_pnr_step:6`, `:7`, `:8` and `"bw_hdr_parse_pnr_step:6 bw_hdr_parse_pnr_step:7 bw_hdr_parse_pnr_step:8"`, and `NETLIST_PARTS=bw_lpm_pnr_result_bank`, `bw_acl_bucket_pnr_match` and `bw_em_pnr_glue`, `NETLIST_PARTS="bw_acl_bucket_pnr_glue bw_acl_bucket_key bw_acl_bucket_ret bw_acl_bucket_pnr_match"`, `"bw_acl_walk_pnr_glue bw_acl_walk_ret"`, `bw_acl_walk_pnr_level:0`, `"bw_lpm_pnr_glue bw_lpm_ret"` and `"bw_hdr_parse_pnr_glue bw_hdr_entry bw_hdr_result"`, and with `NETLIST_FILE=1_2_yosys.v` `NETLIST_PARTS="bw_em_pnr_flow_glue bw_em_pnr_flow_match bw_em_pnr_flow_stash bw_em_ret bw_em_pnr_flow_choice:0"` and the same with `bw_em_pnr_glue bw_em_pnr_host` (top_smoke_netlist_bw_em_pnr_flow_glue, top_smoke_netlist_bw_update, top_smoke_netlist_bw_hdr_parse, top_smoke_netlist_bw_acl_bucket, top_smoke_netlist_bw_acl_walk, top_smoke_netlist_bw_acl_walk_pnr_level_0, top_smoke_netlist_bw_lpm, top_smoke_netlist_bw_lpm_pnr_result_bank, top_smoke_netlist_bw_acl_bucket_pnr_match, top_smoke_netlist_bw_em, top_smoke_netlist_bw_hdr_parse_pnr_step_6, top_smoke_netlist_bw_hdr_parse_pnr_step_7, top_smoke_netlist_bw_hdr_parse_pnr_step_8) |
| top_deep_walk with one parser step rebuilt from its routed ASAP7 netlist and the rest RTL, BW_CFG_MIN, layouts at 2,780 ps | results equal to the reference model, at least half of the headers walked to step 8 | steps 4, 5, 6, 7 and 8, each alone: 240 results, 0 errors, 203 headers walked to step 8 and 36 to step 7, 10 to 12 min at 1.1 to 1.3 GB each, two runs at once. Step 3 alone: 240 results, 0 errors, 6 min at 1.3 GB. Step 1 alone: 240 results, 0 errors, 205 headers walked to step 8, 34 to step 7 and 1 to step 6, 8 min at 1.5 GB beside the ecmp layout. top_smoke with step 4 from its netlist: 200 results, 0 errors, 12 min at 1.3 GB | `make netlist-parts NETLIST_FILE=6_final.v PNR_WORK=<layout folder> NETLIST_TEST=top_deep_walk NETLIST_PARTS=bw_hdr_parse_pnr_step:4`, `:5`, `:6`, `:7`, `:8`, `:3` and `:1`, and top_smoke with `:4` (top_deep_walk_netlist_bw_hdr_parse_pnr_step_1, top_deep_walk_netlist_bw_hdr_parse_pnr_step_3, top_deep_walk_netlist_bw_hdr_parse_pnr_step_4, top_smoke_netlist_bw_hdr_parse_pnr_step_4, top_deep_walk_netlist_bw_hdr_parse_pnr_step_5, top_deep_walk_netlist_bw_hdr_parse_pnr_step_6, top_deep_walk_netlist_bw_hdr_parse_pnr_step_7, top_deep_walk_netlist_bw_hdr_parse_pnr_step_8) |
| bw_top netlist at BW_CFG_MIN from unknown registers and memories in Icarus | every control output known after reset | not run: the hierarchical bw_top synthesis at BW_CFG_MIN did not reach the end of technology mapping (doc/implementation.rst section 7) | `make netlist-reset` |
| bw_top RTL at BW_CFG_MIN with laid-out units replaced by their routed netlists, layouts at 2,780 ps, from unknown registers and memories in Icarus | every control output known after reset | pass with route_sel, resolve, result_fifo and admit, each alone and the four together, with ecc and route_sel together, with ecmp, ecc and route_sel together, with csr_stats, ecmp, ecc and route_sel together, and with key_build added to those four; pass with the update unit rebuilt from its four netlists (105 s, 1.6 GB), and with those and parser steps 6, 7 and 8 together (155 s, 1.9 GB); on a later tree, pass with the ACL bucket (glue, key line, return slices, slot compares), the ACL walk (glue, return slices), the LPM (glue, return slices) and the parser (glue, result register) from their netlists together, the rest RTL (129 s, 2.1 GB), with the ecmp layout of the RTL after its ranking tree alone (55 s, 1.3 GB), and with the key_build, ecmp and parser step 1 layouts of their later RTL together (81 s, 1.9 GB), and with the ACL walk level alone (60 s, 1.6 GB) and with it and the route_sel layout after its reset change together (70 s, 1.6 GB); these were the routed netlists on the build machine at the time, so no run had every laid-out design in place at once; with the synthesized netlists of the EM flow table designs (99 s, 1.8 GB), and of those with the EM glue and host table (109 s, 2.2 GB). The earlier runs with ecmp and key_build used their layouts of the earlier RTL | `make netlist-reset-units NETLIST_FILE=6_final.v NETLIST_UNITS="bw_route_sel bw_resolve bw_result_fifo bw_admit"`, each unit alone, `NETLIST_UNITS="bw_ecc bw_route_sel"` `NETLIST_UNITS="bw_ecmp bw_ecc bw_route_sel"` `NETLIST_UNITS="bw_csr_stats bw_ecmp bw_ecc bw_route_sel"` and `NETLIST_UNITS="bw_key_build bw_csr_stats bw_ecmp bw_ecc bw_route_sel"`, `NETLIST_UNITS="bw_update_pnr_glue bw_update_cmd bw_update_exec bw_update_axi"` and the same with `bw_hdr_parse_pnr_step:6 bw_hdr_parse_pnr_step:7 bw_hdr_parse_pnr_step:8` added, `NETLIST_UNITS="bw_acl_bucket_pnr_glue bw_acl_bucket_key bw_acl_bucket_ret bw_acl_bucket_pnr_match bw_acl_walk_pnr_glue bw_acl_walk_ret bw_lpm_pnr_glue bw_lpm_ret bw_hdr_parse_pnr_glue bw_hdr_result"`, `NETLIST_UNITS="bw_key_build bw_ecmp bw_hdr_parse_pnr_step:1"`, `NETLIST_UNITS=bw_acl_walk_pnr_level:0`, with `PNR_WORK=<layout folder>`, and `make netlist-reset-units NETLIST_FILE=1_2_yosys.v NETLIST_UNITS="bw_em_pnr_flow_glue bw_em_pnr_flow_match bw_em_pnr_flow_stash bw_em_ret bw_em_pnr_flow_choice:0"` and the same with `bw_em_pnr_glue bw_em_pnr_host` |
| Line coverage of rtl/ over the 252 unit and top-level tests that pass | at least 90 percent | 98.54 percent (2,502 of 2,539 lines), in the CI run of tree 0d34645 | `make coverage` |
| Branch coverage of rtl/ (both arms of every if and ?:) | at least 90 percent | 98.45 percent (764 of 776 arms), in the CI run of tree 0d34645 | `make coverage` |
| Covergroup bins of the test plan | every bin hit or excluded with its reason | 185 of 186 hit, 1 excluded (see doc/verification.rst section 7) | `make coverage` |
| Result order and version isolation | proved | proved at small sizes, unbounded | `make formal` |
| Access order of table banks with 0, 1 and 2 extra access stages (lookups see exactly the writes accessed before them, read returns at the bank latency plus one, no false flags, the initialization sweep) | proved | proved by k-induction at depth 2 on four 4-row banks of the stage test build, covers reached (doc/formal.rst section 4) | `make formal` (bank.sby) |
| Update protocol models | no error | both models as designed without error (message model 6,432,068 states, pipeline model 739,293). Each of 9 copies with one switch off prints the exact report of the property that switch protects, and 2 copies pass as expected with their covers hit (lookups without the drain wait, copy-on-write reuse right after the retiring commit). 14 min at a peak of 0.64 GB | `make model` |
| Single and double bit flips in every bank kind under random traffic, results, error counts, log and interrupt checked | corrected lookups unchanged, uncorrectable ones punted with the table's code | 37,606 results at BW_CFG_MAX without a mismatch, flips in all 14 bank kinds, both builds pass, every uncorrectable profile word logged while one is damaged at a time | `make test` (top_ecc_all_banks, top_ecc_all_banks_max) |
| Seed sweep, 20 top-level random and stress tests over seeds 1001 to 1020 (18 at BW_CFG_MIN, top_random_default, top_random_max) | every run passes | 400 passed, 0 failed, 29.3 CPU min of runs. An earlier sweep of 541 runs made by hand found two testbench faults (a reference parser check on TCP options past the beat, a result watchdog that counted the test's own stall) and no design fault | `make sweep` |
| Mutants, one-line faults across the units | 30 rows, each killed or proved equivalent, at most two waived | 27 of 30 rows killed, M32 proved equivalent by `python3 dv/mutants/equiv.py M32 --top bw_hdr_step --param STEP=8`, M18 proved equivalent at all three builds with a proved invariant of the scrub walk, M27 waived with its reason (not proved by `dv/mutants/equiv.py`) | `make mutants` |

## Known issues

- The clock period is 2,777 ps (360 MHz) and the port delays are counted
  from a clock sink of each design, with a neighbour launching no earlier
  than 40 ps before it plus the fast-corner clock-to-Q and capturing no
  later than 40 ps after it plus the fast-corner hold time
  (doc/implementation.rst section 2). The designs of the layout row of
  the measured results were laid out with these constraints, and `make
  synth` at BW_CFG_MAX was run at them. The BW_CFG_MIN synthesis figures
  and every placement figure of this README were made at 2,780 ps with
  port delays counted from the clock pin with an insertion estimate and
  minimum delays that asked less than a neighbour gives, and none of them
  is signed off at the current constraints.
- The 40 ps skew between neighbouring designs is a requirement on a
  top-level clock tree that has not been built (doc/implementation.rst
  section 2). Several layouts at 2,777 ps spread wider by themselves than
  the 40 ps that this gives each tree, parser step 3 by 59 ps at the slow
  corner, and bw_ecmp spreads 104 ps, so no top-level tree can bring every
  one of its sinks within 40 ps of a neighbour's (`make pnr`, listed in
  section 2). The LPM designs count their port delays from a sink of
  their own like every other design, so the top-level tree must delay the
  clock pins of their neighbours by the difference in tree depth. Node
  stage 15 at 2,777 ps spreads 268 to 438 ps at the slow corner, and the
  node stage trees at 2,780 ps reached about 1 ns.
- `env.drain_results()` of the whole-block testbench can return while the
  last header still waits in the header driver, before it is admitted. A
  test that acts on the tables right after it can meet that header in
  flight. top_ecc_log_empty waits on the scoreboard count instead; the
  other callers were not reviewed.

- The throughput figures sit at their limits by construction. With headers
  always waiting a maintenance slot takes one cycle in 16, and writes are
  offered at exactly one per 16 cycles, so the write count passes by one.
- While software rewrites many words of the bank that the scrubber is in,
  each slot carries one of those writes and the scrubber waits, within the
  allowance of the throughput tests for those writes (measured results).
- The latency of the larger builds rests on three forms that failed the
  period when placed alone at BW_CFG_MAX (measured results,
  doc/implementation.rst section 6.1.6.5). The IPv4 prefix arrays of
  65,536 rows with three read stages fail into their correction stage and
  need the syndrome in a cycle of its own. The deep walk loop with the
  child bit taken from the corrected word fails at two cycles, and the
  form that meets needs the raw code word of the walk array out of
  `bw_tbl_bank`. The ACL level loop fails at four cycles from a node macro
  through SECDED, and a read stage on the ACL node banks would keep it at
  four cycles. None of these changes is built.
- The ACL capacity runs at 4,096 rules (acl_unit_rules4096 and its seeds)
  pass with the new hash, but their random rule sets build no hash node, so
  the new hash row is checked by acl_unit_hash_sets, acl_unit_directed and
  the top-level hash tests, not by the capacity runs.

- bank_prove and bank_cover_short of `make formal` meet their 300-second
  limit alone (17 and 23 s) but bank_cover_short passed that limit beside
  other builds on a loaded machine. The builds that
  differ only in BW_CONFIG or BW_STAGE_TEST (whole-block, LPM, EM, ACL and
  ECMP testbenches) still build once each, because both defines select the
  package configuration of the RTL.
- The per-group address copies and read registers of the macro build
  were elaborated by slang and simulated, not synthesized.
- Layout (`make pnr`) at 2,777 ps is missing for six of the 47 designs,
  so the LPM unit and the ACL walk have no passing layout of every one of
  their designs (doc/implementation.rst section 6). LPM
  node stages 15 (IPv6) and 1 (IPv4) now count their port delays from a
  sink of their own, like every other design, and met setup with no
  global routing overflow (doc/implementation.rst section 6).
  Stage 15 passes (measured results). Stage 1 was stopped in its first minute of detailed
  routing to free the machine for a CI run, so it counts as no attempt.
  LPM node stages 3 (IPv4) and 1 (IPv6) and the level-0 bank were not laid
  out at these constraints. Node stage 2 (IPv4, 36 macros) failed setup
  after clock tree synthesis by 316 ps at `err_o` and `walk_o`, which the
  stage decodes in the cycle its word arrives, and its run was stopped by
  the kernel for lack of memory in the repair after global routing, so it
  counts as no attempt. The ACL walk level (bw_acl_walk_pnr_level:0)
  passed global routing at these constraints, and its detailed router was
  stopped by the kernel for lack of memory at 20.8 GB in its second pass,
  beside a CI run, so it has no routed figures and counts as no attempt.
  The detailed routers of the layouts at 2,777 ps took more memory than
  at 2,780 ps (EM host table 22.6 GB against 16.6 GB), so a router beside
  other work can exhaust the machine's 23 GB. The layouts at 2,780 ps of
  the LPM node stages, with port delays counted from the clock pin,
  failed hold repair (doc/implementation.rst section 7).
- The LPM unit is synthesized without Yosys's resource sharing, and the
  LPM, ACL walk and parser units with ABC's area script
  (doc/implementation.rst section 4). Both settings were chosen on earlier
  RTL, on which the runs did not finish without them, and were not tried
  again on the current RTL.
- A submodule design that passes alone does not time the paths that cross
  its boundary without a register. `make boundary` has not been run on the
  current RTL, so its crossing counts (doc/implementation.rst section 6.2)
  are of the tree before the family split, and the instance paths in
  `syn/boundary.py` and the netlist scripts were checked on a stand-in
  mapping only. `make boundary-delays` has not been run, so the receiving
  designs have not been timed with the port delays of their drivers and
  these paths are not yet proved. A layout that stands for several
  identical instances passes for all of them, but its netlist stands in
  only for its own instance.
- `make netlist-reset`, the whole block from unit netlists, has not run,
  because the hierarchical bw_top synthesis at BW_CFG_MIN has not finished
  and most units have no netlist at that build (doc/implementation.rst
  section 7). The reset check runs instead on the bw_top RTL with the
  laid-out units replaced by their routed netlists (`make
  netlist-reset-units`). Icarus cannot read the RTL, so Yosys elaborates it
  into plain Verilog first, which is where that check differs from a
  netlist.
- Verilator takes the ASAP7 sequential cells in `make netlist-unit` from
  `dv/netlist/asap7_seq_cells.sv`, because it updates the PDK's UDP flops
  at once, which made every result wrong. `make netlist-cells` checks
  those models against the PDK's in Icarus.
- The macro models of `dv/macros/` register read data at the clock edge
  without the 218 ps delay of the Liberty files, and hold no read data across
  a write or idle cycle.
- Code review left these open: the `kind` fields of the bank operation and
  read return structs of `bw_pkg` are plain two-bit vectors, not the
  operation kind enum that the update unit now uses; `kb_dbe` of the
  metadata struct keeps its short name; the match stage of the ACL rule
  match carries a constant `match` field; the test-side register ports
  (`dv/tb/bw_port_if.sv`, `dv/netlist/tb_netlist_reset.sv`) spell the 12-bit
  register address width as a number; slang reports a reference to an
  automatic variable in `dv/unit/csr_stats/tb_csr_stats.sv` (line 543),
  which Verilator accepts.
- An EM move never lands between a scrub read and its write-back (the move's
  own read waits for the scrub read to return), so top_scrub_race meets the
  race with rewrites of an EM entry and a free trie node, and its move sweep
  checks only that the moved entry survives at every offset.
- The EM figures come from the testbench placer (breadth-first displacement
  over at most 2,048 slots, stash last). At BW_CFG_MIN the search can reach
  every slot of a table, so a failed insertion there means that no
  placement exists, while at BW_CFG_DEFAULT and BW_CFG_MAX every first
  failure came at the search limit. All-host and all-flow loads were not
  run as tests, because the rating covers both tables together and the
  rated count fills 99.6 percent of one table, above the 96.7 to 98.1
  percent at which a table first fails with random keys.
- In top_lpm_full_max the second version changes prefixes of only two VRFs,
  because the testbench builder rebuilds the whole trie of a changed VRF and
  family, and two full copies of every trie do not fit LPM_N2.
- The six corner-case tests of the requirements also run at BW_CFG_MAX
  (top_fragment_flow_max, top_ipv6_past_window_max, top_acl_commit_stall_max,
  top_em_move_max, top_ecc_trie_max and top_ecmp_remove_max). Besides these,
  top_throughput_max, top_ecc_all_banks_max, top_ecc_log_order_max,
  top_random_default, top_random_max, top_reset_default, top_reset_max,
  top_toeplitz_key_max and the EM capacity tests run at the build their
  names give, and the other top-level tests at BW_CFG_MIN.
- In the update models the drain wait protects only the drain-end point:
  without it the drain ends while a header two epochs old is in flight,
  but lookups still never mix versions. Reusing a copy-on-write word right
  after the commit that retires it is safe, because the write trails every
  header of the retired generation, so that copy is checked as an expected
  pass. The message model commits once, so only the pipeline model reaches
  a commit during a drain.
- The version-isolation proof leaves out scrub write-backs, which rewrite the
  word they read and are cancelled by a later software write. Since only a
  commit waits for a drain, the proof harness holds no property about writes
  to version-addressed storage. The Murphi models check that ordering. Nor
  does the proof check that software writes name the version that is not
  current.
- The proofs of `make formal` hold for a result FIFO of depth 4 and a slot
  pipeline of 3 cycles in place of the lookup units. Depth 8 is not run,
  because abc pdr did not finish in 10 minutes there and bounded model
  checking reached only step 24 (doc/formal.rst section 6).
- The mutant table holds 30 rows. 27 are killed, M32 and M18 are proved
  equivalent and M27 is waived. M21 left the
  table when its line changed with the uncorrectable-first error event, M09
  and M10 when their lines were edited away, and
  M17, M23 and M33 because slang refuses their copies (an index one past a
  generate range or a constant table), which `make mutants` now checks
  before it runs the test. M34 left when the scrubber's own table of bank
  depths, which held its line, gave way to `bank_op_depth` of the package.
  M20 left when the hash read of the ACL level moved into the descriptor
  pipeline and its line changed. Of the rows drawn to replace them (M31,
  M32, M34, M35, M36, M37, M38), M32 widens a zero pad beyond the register it feeds, so it
  cannot change any signal. `make mutants` runs the proofs of M32 and M18 in
  place of their tests. M18 is proved at BW_CFG_MIN, BW_CFG_DEFAULT and
  BW_CFG_MAX under the invariant that the scrub walk stands on a bank of the
  build, which `dv/mutants/equiv.py` first proves on the RTL by induction
  from reset. `dv/mutants/equiv.py` does not prove M27. At BW_CFG_MIN Yosys
  runs out of its 4 GB limit on bw_ecmp. Trials with the member bank as a
  shared black box had to leave the member data of the unused leaf unmatched,
  because it does differ while its valid bit is 0, and then ran out of memory
  or time in `equiv_induct`. M27 is not killed by its
  test, and its reason is in `dv/mutants/waivers.tsv` and section 8 of
  doc/verification.rst. Note that draw names
  sharing their first characters draw the same first line, because draw.sh
  seeds shuf with the repeated name.
- The ECC test accepts a range for the error counts of headers in flight
  while a word is flipped. Under random flips it checks that the log is
  complete, but it excuses a missed word when every header that named it had
  a neighbour admitted at most one flight time (the build's latency and two
  cycles) apart with an uncorrectable read at another access stage, and it
  skips the completeness check of a segment in which the log overflowed.
  The window is wider than the exact meeting cycles of two stages, so it can
  excuse a word that was missed without a meeting. The random PROFILE segment of top_ecc_all_banks overflows,
  because more than eight damaged profile words are read in turn by headers
  arriving about every cycle, so the eight remembered entries forget each
  word before its next read, and the register pops stop halfway. That
  segment is checked against the overflow rules instead. The overflow flag
  must be seen and is never read below a full log, and once the log is
  drained each damaged profile word is read again by one header and must be
  logged unless its entry is among the last eight. Completeness for profile
  words comes from a phase before it, in which profile words are damaged,
  read and repaired one at a time. There the log must not overflow and every
  word named uncorrectable must be logged (13 words at BW_CFG_MIN and 10 at
  BW_CFG_MAX in the runs of top_ecc_all_banks and top_ecc_all_banks_max in
  `make test`).
- The level after an uncorrectable walk word is read at the row that the
  data bits of the damaged word decode to (doc/lpm.rst section 7). The
  testbench models cannot decode a walk word damaged by backdoor flips,
  because the position of the data bits in the SECDED code word is not
  specified. The LPM unit testbench predicts that read exactly for walk
  words written with poison (lpm_late_read_min, lpm_late_read_stage,
  lpm_late_read_max), and it reports an error when a lookup reads the level
  after a flipped walk word while that level holds a damaged word. The
  whole-block model allows one more error event in each bank of that level
  that holds a damaged word, and does not require it.
- `.ci/run` was not run on a 2-core machine, where CI cuts a run off after
  120 minutes (CI run time).
- The ACL leaf banks at BW_CFG_MAX hold 16,384 rows (61.6 Mb with SECDED,
  30.8 Mb more than 8,192 rows), because two versions of a random 4,096-rule
  set take up to 96 percent of 8,192 rows (measured results), which leaves
  no margin for other rule sets. Rules with a wildcard destination are still
  replicated into every destination region (9.79 rule slots per rule in
  the first version of acl_unit_rules4096), and a 4 percent update writes
  2,300 to 3,000 leaves.
