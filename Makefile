# =============================================================================
# Makefile : lint, test, elaboration, models and implementation
# =============================================================================

CONFIGS    := BW_CFG_MIN BW_CFG_DEFAULT BW_CFG_MAX
TOP        := bw_top
FLIST      := rtl/bw_top.f
BUILD      := build
PYTHON     ?= python3
export TMPDIR ?= /tmp

.PHONY: all setup lint lint-verilator lint-slang lint-format test elab formal mutants model corpus capacity clean

all: lint test elab

setup:
	$(PYTHON) -m pip install --quiet scapy==2.8.0

# -----------------------------------------------------------------------------
# lint
# -----------------------------------------------------------------------------

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@set -e; for cfg in $(CONFIGS); do \
	  echo "verilator -Wall $$cfg"; \
	  verilator --lint-only -Wall +define+BW_CONFIG=$$cfg rtl/lint.vlt -f $(FLIST) --top-module $(TOP); \
	done

lint-slang:
	@set -e; for cfg in $(CONFIGS); do \
	  echo "slang $$cfg"; \
	  slang -DBW_CONFIG=$$cfg -DSYNTHESIS -f $(FLIST) --top $(TOP) -q; \
	done

lint-format:
	@set -e; for file in $$(grep '^rtl/' $(FLIST)); do \
	  verible-verilog-format --flagfile=rtl/verible.flags --verify $$file >/dev/null \
	    || { echo "not formatted: $$file"; exit 1; }; \
	done; echo "verible format: clean"

# -----------------------------------------------------------------------------
# test
# -----------------------------------------------------------------------------

test:
	$(PYTHON) dv/run_tests.py

corpus:
	$(PYTHON) dv/tests/cases/gen_parse_corpus.py

# -----------------------------------------------------------------------------
# elab
# -----------------------------------------------------------------------------

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@echo "elab: no latch, loop, undriven or multiply driven net"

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

clean:
	rm -rf $(BUILD)
