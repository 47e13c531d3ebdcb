# =============================================================================
# Makefile : lint, test, elaboration, models and implementation
# =============================================================================

CONFIGS    := BW_CFG_MIN BW_CFG_DEFAULT BW_CFG_MAX
MACRO_CFGS := BW_CFG_MIN BW_CFG_MAX
MACRO_LIB  := dv/macros
TOP        := bw_top
FLIST      := rtl/bw_top.f
BUILD      := build
PYTHON     ?= python3
export TMPDIR ?= /tmp

.PHONY: all setup lint lint-verilator lint-slang lint-format lint-docs test elab formal mutants check-bugs model corpus capacity sweep em-seeds clean
.PHONY: flow-check synth pnr pnr-retime boundary boundary-delays lpm-stage bank-place walk-place netlist-check netlist-reset netlist-reset-units netlist-unit netlist-parts netlist-cells sram-map

all: lint test elab

setup:
	$(PYTHON) -m pip install --quiet scapy==2.8.0

# -----------------------------------------------------------------------------
# lint
# -----------------------------------------------------------------------------

lint: lint-verilator lint-slang lint-format lint-docs

# The macro build is the one synthesis reads, with the macro models of
# dv/macros standing in for the PDK macros.
lint-verilator:
	@set -e; for cfg in $(CONFIGS); do \
	  echo "verilator -Wall $$cfg"; \
	  verilator --lint-only -Wall +define+BW_CONFIG=$$cfg rtl/lint.vlt -f $(FLIST) --top-module $(TOP); \
	done; \
	for cfg in $(MACRO_CFGS); do \
	  echo "verilator -Wall $$cfg BW_MACROS"; \
	  verilator --lint-only -Wall +define+BW_CONFIG=$$cfg +define+BW_MACROS rtl/lint.vlt \
	    -y $(MACRO_LIB) -f $(FLIST) --top-module $(TOP); \
	done

lint-slang:
	@set -e; for cfg in $(CONFIGS); do \
	  echo "slang $$cfg"; \
	  slang -DBW_CONFIG=$$cfg -DSYNTHESIS -f $(FLIST) --top $(TOP) -q; \
	done; \
	for cfg in $(MACRO_CFGS); do \
	  echo "slang $$cfg BW_MACROS"; \
	  slang -DBW_CONFIG=$$cfg -DBW_MACROS -DSYNTHESIS -y $(MACRO_LIB) -f $(FLIST) --top $(TOP) -q; \
	done

lint-docs:
	@$(PYTHON) dv/check_docs.py

lint-format:
	@set -e; for file in $$(grep '^rtl/' $(FLIST)); do \
	  verible-verilog-format --flagfile=rtl/verible.flags --verify $$file >/dev/null \
	    || { echo "not formatted: $$file"; exit 1; }; \
	done; echo "verible format: clean"

# -----------------------------------------------------------------------------
# test
# -----------------------------------------------------------------------------

# The test builds carry coverage, so make coverage merges the data of this run.
test:
	$(PYTHON) dv/run_tests.py --coverage

corpus:
	$(PYTHON) dv/tests/cases/gen_parse_corpus.py

# -----------------------------------------------------------------------------
# elab
# -----------------------------------------------------------------------------

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: no latch, loop, undriven or multiply driven net"

# Macro, tiles and Liberty area of every bank in the macro build
sram-map: flow-check
	@mkdir -p $(BUILD)
	@$(PYTHON) syn/sram_map.py --lib-dir $(FLOW_HOME)/platforms/asap7/lib/NLDM $(CONFIGS) \
	  > $(BUILD)/sram_map.txt; status=$$?; cat $(BUILD)/sram_map.txt; exit $$status

# -----------------------------------------------------------------------------
# formal and mutants
# -----------------------------------------------------------------------------

formal:
	bash dv/formal/run_formal.sh

mutants:
	$(PYTHON) dv/mutants/run.py

# -----------------------------------------------------------------------------
# coverage
# -----------------------------------------------------------------------------

.PHONY: coverage

coverage:
	$(PYTHON) dv/coverage/run_coverage.py

# -----------------------------------------------------------------------------
# outside CI
# -----------------------------------------------------------------------------

model:
	bash dv/model/run_models.sh

capacity:
	$(PYTHON) dv/run_tests.py --list dv/capacity.list --jobs 2 --timeout 3600

# deliberate bugs of dv/mutants/check_bugs.tsv, each on a copy, every row to be killed
CHECK_BUGS_JOBS ?= 2

check-bugs:
	$(PYTHON) dv/mutants/run.py --table dv/mutants/check_bugs.tsv --jobs $(CHECK_BUGS_JOBS)

# Tests of dv/tests.list repeated over a seed range (1001-1020 or 1001,2001-2004),
# each run named after its test and seed, without coverage
SWEEP_TESTS ?= top_random_min top_commit_traffic top_bulk_load top_em_move top_acl_commit_stall \
               top_ecc_all_banks top_ecmp_remove top_ecmp_weighted top_ecc_trie top_ecc_log_order \
               top_scrub_race top_throughput_commits top_throughput top_em_capacity_min \
               top_rule_snap top_reset_mid_traffic top_smoke top_exc_profiles \
               top_random_default top_random_max
SWEEP_SEEDS ?= 1001-1020
SWEEP_JOBS  ?= 2
SWEEP_LIST  := $(BUILD)/sweep/tests.list

sweep:
	@mkdir -p $(dir $(SWEEP_LIST))
	$(PYTHON) dv/sweep.py --seeds "$(SWEEP_SEEDS)" --out $(SWEEP_LIST) $(SWEEP_TESTS)
	$(PYTHON) dv/run_tests.py --list $(SWEEP_LIST) --jobs $(SWEEP_JOBS)

# EM capacity at BW_CFG_MIN over many seeds of each key pattern and host share.
# A run that cannot place the rated entries fails, so the closing line counts
# the seeds below the rating.
EM_SEED_CASES ?= clustered:50 spread:50 clustered:80 spread:80 clustered:90 spread:90 \
                 clustered:10 spread:10
EM_SEEDS      ?= $(shell seq 1000 1019)
EM_SEED_WORK  := $(BUILD)/em_seeds

em-seeds:
	@mkdir -p $(EM_SEED_WORK)
	@for case in $(EM_SEED_CASES); do \
	  pattern=$${case%:*}; host=$${case#*:}; \
	  for seed in $(EM_SEEDS); do \
	    echo "em_seeds_$${pattern}_host$${host}_$$seed tb_top dv/tb/files.f" \
	      "+define+BW_CONFIG=BW_CFG_MIN +test=em_capacity +seed=$$seed" \
	      "+key_pattern=$$pattern +host_pct=$$host"; \
	  done; \
	done > $(EM_SEED_WORK)/tests.list
	$(PYTHON) dv/run_tests.py --list $(EM_SEED_WORK)/tests.list --jobs 2

# -----------------------------------------------------------------------------
# synthesis, layout and netlist checks, outside CI
# -----------------------------------------------------------------------------

SYN_CONFIG  := $(CURDIR)/syn/config.mk
FLOW         = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(SYN_CONFIG)
SYNTH_CONFIG ?= BW_CFG_MAX
SYNTH_CORES ?= 2
SYNTH_WORK  := $(CURDIR)/$(BUILD)/synth/$(shell echo $(SYNTH_CONFIG:BW_CFG_%=%) | tr A-Z a-z)
SYNTH_UNITS ?= bw_admit bw_hdr_parse bw_key_build bw_lpm bw_em bw_acl_walk bw_acl_bucket \
               bw_route_sel bw_ecmp bw_resolve bw_update bw_ecc bw_csr_stats bw_result_fifo \
               bw_top_glue
PNR_CONFIG  ?= BW_CFG_MIN
PNR_UNITS   ?= bw_resolve bw_result_fifo bw_admit bw_route_sel bw_ecc bw_ecmp bw_key_build
# The units above 40,000 cells at BW_CFG_MIN are laid out as these designs
# (doc/implementation.rst section 6.2), smallest first by estimated cells and
# the level-0 bank with its 256 macros last. An entry design:index lays out
# the instance of a wrapper given by its index parameters (their values
# joined by underscores), in a folder and under a report name of its own
# (bw_lpm_pnr_node:4_1, IPv6 stage 4, in bw_lpm_pnr_node_4_1).
# Instances that differ only in a bank number or a bit select are laid out
# once, so not every instance has an entry.
# make pnr PNR_UNITS='$(PNR_SUBMODULES)'
PNR_SUBMODULES := bw_acl_bucket_key bw_lpm_pnr_result_bank bw_em_ret bw_update_pnr_glue \
                  bw_em_pnr_flow_glue bw_lpm_ret bw_acl_bucket_pnr_glue bw_lpm_pnr_glue bw_em_pnr_glue \
                  bw_hdr_result bw_hdr_entry bw_em_pnr_flow_match bw_acl_walk_ret bw_acl_bucket_ret \
                  bw_acl_bucket_pnr_match bw_acl_walk_pnr_glue bw_hdr_parse_pnr_glue bw_update_cmd \
                  bw_hdr_parse_pnr_step:8 \
                  bw_hdr_parse_pnr_step:7 bw_hdr_parse_pnr_step:6 \
                  bw_hdr_parse_pnr_step:5 bw_update_axi bw_hdr_parse_pnr_step:4 \
                  bw_acl_bucket_pnr_bank:0 bw_hdr_parse_pnr_step:3 bw_em_pnr_flow_stash \
                  bw_em_pnr_flow_choice:0 bw_hdr_parse_pnr_step:2 bw_update_exec bw_hdr_parse_pnr_step:1 \
                  bw_lpm_pnr_node:1_0 bw_lpm_pnr_node:2_0 bw_lpm_pnr_node:3_0 bw_lpm_pnr_node:15_1 \
                  bw_lpm_pnr_node:1_1 bw_acl_walk_pnr_level:0 bw_em_pnr_host bw_lpm_pnr_l0_bank
PNR_WORK    := $(CURDIR)/$(BUILD)/pnr
PNR_CORES   ?= 8
# The detailed router peaks lower with jemalloc than with the C library's
# allocator (route_sel: 1,246 MB against 1,549 MB), so the layout steps run
# with jemalloc where the machine has it.
PNR_MALLOC  ?= $(wildcard /usr/lib/x86_64-linux-gnu/libjemalloc.so.2)
# With PNR_ROUTE_LOCK naming a file, each layout runs to global routing,
# then waits for a lock on that file (flock) and holds it through detailed
# routing and the final report, on PNR_ROUTE_CORES threads. Layouts started
# side by side then never route at once: the detailed router takes most of
# a layout's memory (17.7 GB for the EM flow choice bank, doc/implementation.rst
# section 6), the steps before it up to about 3 GB.
PNR_ROUTE_LOCK  ?=
PNR_ROUTE_CORES ?= $(PNR_CORES)

flow-check:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "FLOW_HOME must name the OpenROAD flow scripts"; exit 1; }

# bw_top_glue is bw_top with every unit a black box (syn/config.mk)
SYNTH_TIME = /usr/bin/time -f 'Elapsed time: %E[h:]min:sec. CPU time: user %U sys %S (%P). Peak memory: %MKB.'

synth: flow-check
	@status=0; for unit in $(SYNTH_UNITS); do \
	  work=$(SYNTH_WORK)/$$unit; \
	  case $$unit in \
	    bw_top_glue) design="DESIGN_NAME=bw_top BW_GLUE=1" ;; \
	    *) design="DESIGN_NAME=$$unit" ;; \
	  esac; \
	  flow="$(FLOW) WORK_HOME=$$work BW_CONFIG=$(SYNTH_CONFIG) NUM_CORES=$(SYNTH_CORES) $$design"; \
	  $$flow synth \
	  && $(SYNTH_TIME) -o $$work/logs/asap7/$$unit/base/bw_units_time.log \
	    env BW_STAGE_ODB=1_synth.odb BW_STAGE_SDC=1_synth.sdc \
	    BW_UNIT_REPORT=$$work/reports/asap7/$$unit/base/bw_units.rpt \
	    $$flow RUN_SCRIPT=$(CURDIR)/syn/unit_timing.tcl RUN_LOG_NAME_STEM=bw_units run \
	  || status=1; \
	done; \
	$(PYTHON) syn/report.py synth $(SYNTH_WORK) --config $(SYNTH_CONFIG) --designs $(SYNTH_UNITS) \
	  > $(SYNTH_WORK)/synth.txt || status=1; \
	cat $(SYNTH_WORK)/synth.txt; exit $$status

# Shell lines that split an entry of PNR_UNITS into its design, the flow
# arguments and the run name
PNR_ENTRY = case $$entry in \
	      *:*) design=$${entry%%:*}; index=$${entry\#*:}; run=$${design}_$$index; \
	           design_args="DESIGN_NAME=$$design BW_INDEX=$$index" ;; \
	      *) design=$$entry; run=$$entry; design_args="DESIGN_NAME=$$entry" ;; \
	    esac

# The results, logs and reports of an earlier run are removed first, because
# the flow does not see a change of syn/config.mk and would resume from
# them. A failed flow step fails the target without reading any report.
pnr: flow-check
	@status=0; for entry in $(PNR_UNITS); do \
	  $(PNR_ENTRY); \
	  work=$(PNR_WORK)/$$run; \
	  reports=$$work/reports/asap7/$$run/base; \
	  rm -rf $$work/results $$work/logs $$work/reports $$work/objects; \
	  flow="$(if $(PNR_MALLOC),env LD_PRELOAD=$(PNR_MALLOC)) $(FLOW) WORK_HOME=$$work BW_CONFIG=$(PNR_CONFIG) $$design_args"; \
	  if $(if $(PNR_ROUTE_LOCK),$$flow NUM_CORES=$(PNR_CORES) grt \
	    && flock $(PNR_ROUTE_LOCK) $$flow NUM_CORES=$(PNR_ROUTE_CORES) finish, \
	    $$flow NUM_CORES=$(PNR_CORES) finish) \
	    && BW_LAYOUT_REPORT=$$reports/bw_layout.rpt \
	      $(FLOW) WORK_HOME=$$work BW_CONFIG=$(PNR_CONFIG) $$design_args \
	      RUN_SCRIPT=$(CURDIR)/syn/layout_report.tcl RUN_LOG_NAME_STEM=bw_layout run; then \
	    $(PYTHON) syn/report.py layout $$work --design $$run --config $(PNR_CONFIG) || status=1; \
	  else \
	    echo "$$run: layout flow failed"; status=1; \
	  fi; \
	done; exit $$status


# A finished layout timed again with the current syn/bw_top.sdc, for layouts
# made before a change of the constraints (doc/implementation.rst section 2).
pnr-retime: flow-check
	@status=0; for entry in $(PNR_UNITS); do \
	  $(PNR_ENTRY); \
	  work=$(PNR_WORK)/$$run; \
	  results=$$work/results/asap7/$$run/base; \
	  if [ ! -f $$results/6_final.odb ]; then echo "$$run: no finished layout"; status=1; continue; fi; \
	  rm -f $$work/reports/asap7/$$run/base/bw_retime.rpt $$work/reports/asap7/$$run/base/bw_retime_ports.rpt; \
	  cp syn/bw_top.sdc $$results/bw_retime.sdc \
	  && BW_LAYOUT_SDC=bw_retime.sdc BW_LAYOUT_REPORT=$$work/reports/asap7/$$run/base/bw_retime.rpt \
	    $(FLOW) WORK_HOME=$$work BW_CONFIG=$(PNR_CONFIG) $$design_args \
	    RUN_SCRIPT=$(CURDIR)/syn/layout_report.tcl RUN_LOG_NAME_STEM=bw_retime run \
	  && $(PYTHON) syn/report.py layout $$work --design $$run --config $(PNR_CONFIG) \
	    --report bw_retime.rpt || status=1; \
	done; exit $$status

# Port bits and crossings of the designs of PNR_SUBMODULES at PNR_CONFIG
# (doc/implementation.rst section 6.2): each design and each unit with its
# laid-out instances as boxes is elaborated by Yosys, two at a time, each
# below 2.5 GB. The report is build/boundary/boundary.txt, the crossings
# for boundary-delays build/boundary/crossings.json.
BOUNDARY_WORK   := $(CURDIR)/$(BUILD)/boundary
# Output port arrivals of syn/layout_report.tcl in each layout's report
# folder (bw_retime_ports.rpt after make pnr-retime)
BOUNDARY_REPORT ?= bw_layout_ports.rpt

boundary: flow-check
	nice -n 10 $(PYTHON) syn/boundary.py --config $(PNR_CONFIG) --work $(BOUNDARY_WORK) --jobs 2

# Port delays of the untimed crossings of make boundary from the finished
# layouts of their driving designs under PNR_WORK, written to
# syn/port_delays/$(PNR_CONFIG)/, one file per design, which syn/bw_top.sdc
# sources. A design whose driving layouts are not finished keeps the port
# delays of syn/bw_top.sdc.
boundary-delays:
	$(PYTHON) syn/boundary.py --delays --work $(BOUNDARY_WORK) --pnr-work $(PNR_WORK) --report $(BOUNDARY_REPORT)

# The LPM node stage and the level-0 bank, each synthesized at
# LPM_STAGE_CONFIG, placed alone and buffered by the flow, then timed with
# placement parasitics by syn/placed_timing.tcl. With LPM_STAGE_REPAIR=1 the
# same script then runs setup repair (repair_timing -setup with
# LPM_STAGE_REPAIR_ARGS) and times the design again. Detailed placement,
# which only legalizes, is left out to save its run time. The flow steps
# resume from their last result, and syn/report.py checks every report and
# log of the run (syn/config.mk, doc/implementation.rst section 6.1). The
# ACL level loop bw_acl_pnr_loop runs through the same steps with
# LPM_STAGE_DESIGNS=bw_acl_pnr_loop.
LPM_STAGE_CONFIG      ?= BW_CFG_MAX
LPM_STAGE_DESIGNS     ?= bw_lpm_pnr_stage bw_lpm_pnr_l0
LPM_STAGE_CORES       ?= 4
LPM_STAGE_REPAIR      ?= 1
LPM_STAGE_REPAIR_ARGS ?= -max_passes 10 -max_iterations 500 -repair_tns 1
LPM_STAGE_WORK        := $(CURDIR)/$(BUILD)/lpm_stage/$(shell echo $(LPM_STAGE_CONFIG:BW_CFG_%=%) | tr A-Z a-z)

lpm-stage: flow-check
	@case "$(LPM_STAGE_REPAIR)" in 0|1) ;; *) echo "LPM_STAGE_REPAIR must be 0 or 1"; exit 1 ;; esac
	@status=0; for design in $(LPM_STAGE_DESIGNS); do \
	  work=$(LPM_STAGE_WORK)/$$design; \
	  logs=$$work/logs/asap7/$$design/base; \
	  flow="$(FLOW) WORK_HOME=$$work BW_CONFIG=$(LPM_STAGE_CONFIG) DESIGN_NAME=$$design NUM_CORES=$(LPM_STAGE_CORES)"; \
	  case $$design in bw_lpm_pnr_l0|bw_acl_pnr_loop) optional=result ;; *) optional= ;; esac; \
	  rm -f $$work/lpm_stage.txt $$logs/bw_placed_time.log $$work/reports/asap7/$$design/base/bw_placed.rpt*; \
	  $$flow $$work/results/asap7/$$design/base/3_4_place_resized.odb \
	  && $(SYNTH_TIME) -o $$logs/bw_placed_time.log \
	    env BW_STAGE_ODB=3_4_place_resized.odb BW_STAGE_SDC=2_floorplan.sdc \
	    BW_PLACED_REPORT=$$work/reports/asap7/$$design/base/bw_placed.rpt \
	    BW_PLACED_REPAIR=$(LPM_STAGE_REPAIR) BW_REPAIR_ARGS="$(LPM_STAGE_REPAIR_ARGS)" \
	    $$flow RUN_SCRIPT=$(CURDIR)/syn/placed_timing.tcl RUN_LOG_NAME_STEM=bw_placed run \
	  || status=1; \
	  mkdir -p $$work; \
	  $(PYTHON) syn/report.py placed $$work --design $$design --config $(LPM_STAGE_CONFIG) \
	    $(if $(filter 1,$(LPM_STAGE_REPAIR)),--repair) --optional-kinds $$optional \
	    > $$work/lpm_stage.txt || status=1; \
	  cat $$work/lpm_stage.txt; \
	done; exit $$status

# Table banks placed alone in bw_bank_pnr, each at BANK_PLACE_CONFIG with its
# own floorplan from syn/bank_floorplan.py, through the same steps and checks
# as lpm-stage. BANK_PLACE_BANKS lists folder:bank pairs, the bank an index of
# bw_pkg::bw_bank_e, and folder:bank:width places the bank with another data
# width. BANK_PLACE_ABC_AREA=0 maps with ABC's speed script
# (doc/implementation.rst sections 6.1.3 and 6.1.6).
BANK_PLACE_CONFIG      ?= BW_CFG_MAX
BANK_PLACE_BANKS       ?= em_flow0:21 acl_node0:26 lpm_result:18 acl_leaf0:42 lpm_node4:6 \
                          lpm_level0:2 lpm_node1:3
BANK_PLACE_CORES       ?= 4
BANK_PLACE_REPAIR      ?= 1
BANK_PLACE_REPAIR_ARGS ?= -max_passes 10 -max_iterations 500 -repair_tns 1
BANK_PLACE_ABC_AREA    ?= 1
BANK_PLACE_WORK        := $(CURDIR)/$(BUILD)/bank_place/$(shell echo $(BANK_PLACE_CONFIG:BW_CFG_%=%) | tr A-Z a-z)

bank-place: flow-check
	@case "$(BANK_PLACE_REPAIR)" in 0|1) ;; *) echo "BANK_PLACE_REPAIR must be 0 or 1"; exit 1 ;; esac
	@for entry in $(BANK_PLACE_BANKS); do \
	  case $$entry in [a-z]*:[0-9]*:[0-9]*|[a-z]*:[0-9]*) ;; *) echo "bank-place: $$entry is not folder:bank[:width]"; exit 1 ;; esac; \
	done
	@status=0; design=bw_bank_pnr; for entry in $(BANK_PLACE_BANKS); do \
	  set -- $$(echo $$entry | tr : ' '); name=$$1; bank=$$2; width=$${3:-}; \
	  work=$(BANK_PLACE_WORK)/$$name; \
	  logs=$$work/logs/asap7/$$design/base; \
	  flow="$(FLOW) WORK_HOME=$$work BW_CONFIG=$(BANK_PLACE_CONFIG) DESIGN_NAME=$$design BW_BANK=$$bank BW_BANK_WIDTH=$$width BW_BANK_ABC_AREA=$(BANK_PLACE_ABC_AREA) NUM_CORES=$(BANK_PLACE_CORES)"; \
	  mkdir -p $$work; \
	  rm -f $$work/bank_place.txt $$logs/bw_placed_time.log $$work/reports/asap7/$$design/base/bw_placed.rpt*; \
	  set -- $$($$flow print-BW_MACRO_CHANNEL print-BW_MACRO_GAP print-MACRO_PLACE_HALO | sed 's/^[^:]*: //'); \
	  $(PYTHON) syn/bank_floorplan.py --config $(BANK_PLACE_CONFIG) --bank $$bank \
	    $${width:+--param DATA_W=$$width} --lef-dir $(FLOW_HOME)/platforms/asap7/lef --channel "$$1" --gap "$$2" --halo "$$4" \
	    > $$work/bank_floorplan.txt \
	  && $$flow $$work/results/asap7/$$design/base/3_4_place_resized.odb \
	  && $(SYNTH_TIME) -o $$logs/bw_placed_time.log \
	    env BW_STAGE_ODB=3_4_place_resized.odb BW_STAGE_SDC=2_floorplan.sdc \
	    BW_PLACED_REPORT=$$work/reports/asap7/$$design/base/bw_placed.rpt \
	    BW_PLACED_REPAIR=$(BANK_PLACE_REPAIR) BW_REPAIR_ARGS="$(BANK_PLACE_REPAIR_ARGS)" \
	    $$flow RUN_SCRIPT=$(CURDIR)/syn/placed_timing.tcl RUN_LOG_NAME_STEM=bw_placed run \
	  || status=1; \
	  $(PYTHON) syn/report.py placed $$work --design $$design --config $(BANK_PLACE_CONFIG) \
	    --title "$$design $$name (bank $$bank$${width:+, $$width data bits})" \
	    $(if $(filter 1,$(BANK_PLACE_REPAIR)),--repair) --optional-kinds result \
	    > $$work/bank_place.txt || status=1; \
	  cat $$work/bank_floorplan.txt $$work/bank_place.txt; \
	done; exit $$status

# Trie walk loops placed alone in bw_lpm_pnr_walk, each at WALK_PLACE_CONFIG
# with the floorplan rule of bank-place and through the same steps and
# checks. WALK_PLACE_LOOPS lists folder:level:cycles entries, the level 0, 1
# (node stages 1 to 3) or 4 (stages 4 to 15) and 2 to 5 cycles a level, and
# folder:level:cycles:1 builds a node loop of 2 to 4 cycles with the rank add
# beside each tile group (doc/implementation.rst section 6.1.6), which takes
# the child bit from the raw bitmap and its syndrome, or from the corrected
# word as bw_lpm_stage does with folder:level:cycles:1:0.
WALK_PLACE_DESIGN      := bw_lpm_pnr_walk
WALK_PLACE_CONFIG      ?= BW_CFG_MAX
WALK_PLACE_LOOPS       ?= walk_deep2:4:2 walk_deep2_local:4:2:1 walk_node1_3:1:3 walk_level0_3:0:3
WALK_PLACE_CORES       ?= 4
WALK_PLACE_REPAIR      ?= 1
WALK_PLACE_REPAIR_ARGS ?= -max_passes 10 -max_iterations 500 -repair_tns 1
WALK_PLACE_WORK        := $(CURDIR)/$(BUILD)/walk_place/$(shell echo $(WALK_PLACE_CONFIG:BW_CFG_%=%) | tr A-Z a-z)

walk-place: flow-check
	@case "$(WALK_PLACE_REPAIR)" in 0|1) ;; *) echo "WALK_PLACE_REPAIR must be 0 or 1"; exit 1 ;; esac
	@for entry in $(WALK_PLACE_LOOPS); do \
	  case $$entry in [a-z]*:[014]:[2-5]|[a-z]*:[014]:[2-5]:0|[a-z]*:[14]:[2-4]:1|[a-z]*:[14]:[2-4]:1:[01]) ;; *) echo "walk-place: $$entry is not folder:level:cycles[:local[:raw]]"; exit 1 ;; esac; \
	done
	@status=0; design=$(WALK_PLACE_DESIGN); for entry in $(WALK_PLACE_LOOPS); do \
	  set -- $$(echo $$entry | tr : ' '); name=$$1; level=$$2; cycles=$$3; local=$${4:-0}; raw=$${5:-1}; \
	  case $$local in 1) variant=", rank add beside each tile group" ;; *) variant= ;; esac; \
	  case $$raw in 0) variant="$$variant, child bit from the corrected word" ;; esac; \
	  work=$(WALK_PLACE_WORK)/$$name; \
	  logs=$$work/logs/asap7/$$design/base; \
	  flow="$(FLOW) WORK_HOME=$$work BW_CONFIG=$(WALK_PLACE_CONFIG) DESIGN_NAME=$$design BW_WALK_LEVEL=$$level BW_WALK_CYCLES=$$cycles BW_WALK_LOCAL=$$local BW_WALK_RAW_CHILD=$$raw NUM_CORES=$(WALK_PLACE_CORES)"; \
	  mkdir -p $$work; \
	  rm -f $$work/walk_place.txt $$logs/bw_placed_time.log $$work/reports/asap7/$$design/base/bw_placed.rpt*; \
	  set -- $$($$flow print-BW_MACRO_CHANNEL print-BW_MACRO_GAP print-MACRO_PLACE_HALO | sed 's/^[^:]*: //'); \
	  $(PYTHON) syn/bank_floorplan.py --config $(WALK_PLACE_CONFIG) --design $$design \
	    --param LEVEL=$$level --param CYCLES=$$cycles --param LOCAL_RANK=$$local \
	    --lef-dir $(FLOW_HOME)/platforms/asap7/lef --channel "$$1" --gap "$$2" --halo "$$4" \
	    > $$work/walk_floorplan.txt \
	  && $$flow $$work/results/asap7/$$design/base/3_4_place_resized.odb \
	  && $(SYNTH_TIME) -o $$logs/bw_placed_time.log \
	    env BW_STAGE_ODB=3_4_place_resized.odb BW_STAGE_SDC=2_floorplan.sdc \
	    BW_PLACED_REPORT=$$work/reports/asap7/$$design/base/bw_placed.rpt \
	    BW_PLACED_REPAIR=$(WALK_PLACE_REPAIR) BW_REPAIR_ARGS="$(WALK_PLACE_REPAIR_ARGS)" \
	    $$flow RUN_SCRIPT=$(CURDIR)/syn/placed_timing.tcl RUN_LOG_NAME_STEM=bw_placed run \
	  || status=1; \
	  $(PYTHON) syn/report.py placed $$work --design $$design --config $(WALK_PLACE_CONFIG) \
	    --title "$$design $$name (level $$level, $$cycles cycles a level$$variant)" \
	    $(if $(filter 1,$(WALK_PLACE_REPAIR)),--repair) --optional-kinds result \
	    > $$work/walk_place.txt || status=1; \
	  cat $$work/walk_floorplan.txt $$work/walk_place.txt; \
	done; exit $$status

# The reset check runs the bw_top netlist at BW_CFG_MIN in Icarus. The unit
# check runs a test with one laid-out unit replaced by its synthesized
# netlist (NETLIST_FILE=6_final.v takes the routed one).
NETLIST_UNIT ?= bw_ecmp
NETLIST_WORK := $(BUILD)/netlist

# The netlist runs take the test, seed and plusargs of the tb_top entry of
# dv/tests.list named by NETLIST_TEST, which must run at BW_CFG_MIN.
# NETLIST_ARGS goes first, so that its plusargs (+headers=60) take precedence.
NETLIST_TEST    ?= top_smoke
NETLIST_ARGS    ?=
NETLIST_ENTRY    = $(shell awk '$$1 == "$(NETLIST_TEST)"' dv/tests.list)
NETLIST_DEFINES  = $(filter-out +define+BW_CONFIG=% +define+BW_MACROS,$(filter +define+%,$(NETLIST_ENTRY)))
NETLIST_PLUSARGS = $(NETLIST_ARGS) $(filter-out +define+%,$(wordlist 4,$(words $(NETLIST_ENTRY)),$(NETLIST_ENTRY)))
NETLIST_RUN_ARGS = +define+BW_CONFIG=BW_CFG_MIN +define+BW_MACROS $(NETLIST_DEFINES) $(NETLIST_PLUSARGS)
NETLIST_CHECK    = test "$(word 2,$(NETLIST_ENTRY))" = tb_top -a -n "$(filter +define+BW_CONFIG=BW_CFG_MIN,$(NETLIST_ENTRY))" \
                   || { echo "$(NETLIST_TEST) is no tb_top test of dv/tests.list at BW_CFG_MIN"; exit 1; }
CELL_DIR      = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS   = $(wildcard $(CELL_DIR)/*RVT*.v) $(CELL_DIR)/empty.v

# Verilator updates the outputs of the PDK's sequential UDPs at once, so a
# value passes through several flops on one edge. It takes the sequential
# cells from dv/netlist/asap7_seq_cells.sv instead.
CELL_MODELS_VLT = $(filter-out $(wildcard $(CELL_DIR)/*_SEQ_*.v),$(CELL_MODELS)) dv/netlist/asap7_seq_cells.sv
NETLIST_FILE ?= 1_2_yosys.v
NETLIST_HIER ?= 1
UNIT_NETLIST  = $(PNR_WORK)/$(NETLIST_UNIT)/results/asap7/$(NETLIST_UNIT)/base/$(NETLIST_FILE)

netlist-check: netlist-reset netlist-unit

# The reset check needs gates, not timing, so ABC maps with its area script,
# which maps once where the speed script iterates five times.
netlist-reset: flow-check
	$(FLOW) WORK_HOME=$(CURDIR)/$(NETLIST_WORK)/top BW_CONFIG=BW_CFG_MIN SYNTH_HIERARCHICAL=$(NETLIST_HIER) \
	  ABC_AREA=1 synth
	@rm -f $(NETLIST_WORK)/reset.vvp $(NETLIST_WORK)/reset.log
	iverilog -g2012 -s tb_netlist_reset -o $(NETLIST_WORK)/reset.vvp dv/netlist/tb_netlist_reset.sv \
	  $(NETLIST_WORK)/top/results/asap7/bw_top/base/1_2_yosys.v dv/macros/*.sv $(CELL_MODELS)
	vvp -n $(NETLIST_WORK)/reset.vvp > $(NETLIST_WORK)/reset.log
	@cat $(NETLIST_WORK)/reset.log
	@grep -q "TEST PASSED" $(NETLIST_WORK)/reset.log

# The same check on the RTL of bw_top with the units of NETLIST_UNITS replaced
# by their netlists. Icarus cannot read the RTL, so Yosys elaborates the rest
# into plain Verilog with its hierarchy kept. A flat file of the whole block
# did not compile in Icarus within 20 minutes. The netlists drop the
# parameters of their units, whose overrides slang is told to ignore. The
# entries are those of PNR_UNITS (bw_ecmp, bw_lpm_pnr_node:4).
# dv/netlist/unit_netlists.py renames the netlist of an indexed layout after
# its run, because every instance of a wrapper is written under the
# wrapper's module name, and retypes only the instances that it was laid
# out for.
NETLIST_UNITS ?=
RESET_WORK     = $(NETLIST_WORK)/reset_units
MACRO_LIBS     = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fake*.lib)

netlist-reset-units: flow-check
	@test -n "$(NETLIST_UNITS)" || { echo "NETLIST_UNITS must name laid-out units"; exit 1; }
	@rm -rf $(RESET_WORK)
	@mkdir -p $(RESET_WORK)
	$(PYTHON) dv/netlist/unit_netlists.py --work $(PNR_WORK) --netlist $(NETLIST_FILE) --flist $(FLIST) \
	  --macro-libs $(MACRO_LIBS) \
	  --out $(RESET_WORK) $(NETLIST_UNITS)
	yosys -q -l $(RESET_WORK)/yosys.log -p "read_liberty -lib $(MACRO_LIBS); \
	  script $(RESET_WORK)/read.ys; \
	  read_slang -DSYNTHESIS -DBW_MACROS -DBW_CONFIG=BW_CFG_MIN -f $(RESET_WORK)/files.f --top bw_top \
	    --keep-hierarchy -Wno-undefined-param-override -Werror=port-width-trunc -Werror=port-width-expand; \
	  script $(RESET_WORK)/substitute.ys; \
	  hierarchy -top bw_top; proc; opt_clean -purge; bmuxmap; demuxmap; bwmuxmap; \
	  write_verilog -noattr $(RESET_WORK)/bw_top_rtl.v"
	iverilog -g2012 -s tb_netlist_reset -o $(RESET_WORK)/reset.vvp dv/netlist/tb_netlist_reset.sv \
	  $(RESET_WORK)/bw_top_rtl.v $$(cat $(RESET_WORK)/netlists.f) dv/macros/*.sv $(CELL_MODELS)
	vvp -n $(RESET_WORK)/reset.vvp > $(RESET_WORK)/reset.log
	@cat $(RESET_WORK)/reset.log
	@grep -q "TEST PASSED" $(RESET_WORK)/reset.log

netlist-cells: flow-check
	$(PYTHON) dv/netlist/check_cells.py --cells $(CELL_DIR)

# Only a design with a file of its own in the file list can be replaced here.
netlist-unit: flow-check netlist-cells
	@$(NETLIST_CHECK)
	@grep -q "/$(NETLIST_UNIT).sv$$" $(FLIST) || { echo "$(NETLIST_UNIT) is no module of $(FLIST)," \
	  "make netlist-reset-units takes submodule layouts"; exit 1; }
	@test -f $(UNIT_NETLIST) || { echo "no netlist of $(NETLIST_UNIT), run make pnr"; exit 1; }
	@mkdir -p $(NETLIST_WORK)
	@{ grep -v "/$(NETLIST_UNIT).sv$$" $(FLIST); echo $(UNIT_NETLIST); \
	  for model in $(CELL_MODELS_VLT); do echo $$model; done; echo "-y dv/macros"; \
	  grep -v "^-f $(FLIST)" dv/tb/files.f; echo "-Wno-PINNOTFOUND"; } > $(NETLIST_WORK)/files_$(NETLIST_UNIT).f
	@echo "$(NETLIST_TEST)_netlist_$(NETLIST_UNIT) tb_top $(NETLIST_WORK)/files_$(NETLIST_UNIT).f" \
	  "$(NETLIST_RUN_ARGS)" > $(NETLIST_WORK)/tests.list
	$(PYTHON) dv/run_tests.py --list $(NETLIST_WORK)/tests.list --jobs 1 --timeout 3600

# The same test with a unit laid out in parts rebuilt from the netlists of
# NETLIST_PARTS, layouts of PNR_SUBMODULES that belong to one unit
# (bw_hdr_parse_pnr_step:6, or bw_update_pnr_glue bw_update_cmd ...). The
# instances without a netlist stay RTL, and so does the unit's own logic
# unless its glue design is named (dv/netlist/unit_parts.py). The EM flow
# table, a glue inside the EM unit, is rebuilt in the same way from its own
# designs, and the run is named after the outermost glue named
# (bw_em_pnr_flow_glue, or bw_em with bw_em_pnr_glue). Like the other netlist
# targets it reads the layouts under PNR_WORK, which can name the layout
# folder of another tree.
NETLIST_PARTS ?=
empty        :=
space        := $(empty) $(empty)
PARTS_GLUE    = $(patsubst %_pnr_glue,%,$(filter %_glue,$(NETLIST_PARTS)))
PARTS_RUN     = $(or $(firstword $(sort $(PARTS_GLUE))),$(subst $(space),_,$(subst :,_,$(strip $(NETLIST_PARTS)))))
PARTS_WORK    = $(NETLIST_WORK)/parts/$(NETLIST_TEST)/$(PARTS_RUN)

netlist-parts: flow-check netlist-cells
	@test -n "$(NETLIST_PARTS)" || { echo "NETLIST_PARTS must name layouts of one unit"; exit 1; }
	@$(NETLIST_CHECK)
	@rm -rf $(PARTS_WORK)
	$(PYTHON) dv/netlist/unit_parts.py --work $(PNR_WORK) --netlist $(NETLIST_FILE) --flist $(FLIST) \
	  --macro-libs $(MACRO_LIBS) --out $(PARTS_WORK) $(NETLIST_PARTS)
	@{ cat $(PARTS_WORK)/files.f; for model in $(CELL_MODELS_VLT); do echo $$model; done; echo "-y dv/macros"; \
	  grep -v "^-f $(FLIST)" dv/tb/files.f; echo "-Wno-PINNOTFOUND"; } > $(PARTS_WORK)/files_tb.f
	@echo "$(NETLIST_TEST)_netlist_$(PARTS_RUN) tb_top $(PARTS_WORK)/files_tb.f" \
	  "$(NETLIST_RUN_ARGS)" > $(PARTS_WORK)/tests.list
	$(PYTHON) dv/run_tests.py --list $(PARTS_WORK)/tests.list --jobs 1 --timeout 3600

clean:
	rm -rf $(BUILD)
