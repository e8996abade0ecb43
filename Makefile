# =============================================================================
# Makefile : lint, test, elab and sign-off targets
# =============================================================================

SHELL      := /bin/bash
BUILD      ?= build
PYTHON     ?= python3
BUILDS     := large small
TOP        := zb_ofdm_top
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
export TMPDIR ?= /tmp
export PYTHONPATH := $(CURDIR)/dv/model

.PHONY: all lint test elab model mutants synth pnr clean
.DEFAULT_GOAL := all

all: lint test elab

# =============================================================================
# Lint
# =============================================================================
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall dv/lint/zb_waivers.vlt -f rtl/zb_$*.f --top-module $(TOP)
	$(SLANG) -f rtl/zb_$*.f --top $(TOP) -Wextra -Werror --error-limit 50

# =============================================================================
# Elaboration checks
# =============================================================================
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/$*.log -p "read_slang -DSYNTHESIS -f rtl/zb_$*.f --top $(TOP); \
	  hierarchy -check -top $(TOP); proc; flatten; opt_clean; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"
	@echo "elab $*: no latch, loop, undriven or multiply driven net"

# =============================================================================
# Tests
# =============================================================================
UNIT_MK := $(sort $(wildcard dv/*/*.mk))
include $(UNIT_MK)

UNIT_TESTS := $(filter-out tb,$(basename $(notdir $(UNIT_MK))))

test: model-selftest $(addprefix test-,$(UNIT_TESTS)) test-top

model-selftest:
	$(PYTHON) -m zb_model.selftest

# =============================================================================
# Outside CI
# =============================================================================
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv --build $(BUILD)/mutants --jobs 6

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

clean:
	rm -rf $(BUILD)
