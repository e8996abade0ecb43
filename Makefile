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

# Jobs follow the machine. A plain make runs in parallel, and a make started
# under another make's jobserver (the mutant copies) shares its slots.
JOBS ?= $(shell nproc 2>/dev/null || echo 2)
ifeq ($(filter -j% --jobserver-auth=%,$(MAKEFLAGS)),)
MAKEFLAGS += -j$(JOBS) --output-sync=target
endif

# Verilator leaves out its own -j when MAKEFLAGS names a jobserver, so every
# build compiles in the slots of this make and --build-jobs only counts for a
# build started by hand. Model code is compiled with -O2 and the code that
# runs once at start-up (the __Slow files) without optimization. A bench that
# runs in about a second is compiled without optimization.
VL_BUILD_FLAGS   := --build-jobs $(JOBS)
VL_OPT_FULL_MAKE := OPT_FAST=-O2 OPT_GLOBAL=-O2 OPT_SLOW=-O0
VL_OPT_FULL      := $(addprefix -MAKEFLAGS ,$(VL_OPT_FULL_MAKE))
VL_OPT_NONE      := -CFLAGS -O0

.PHONY: all lint test elab model mutants formal coverage synth pnr clean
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

UNIT_TESTS := $(filter-out tb long coverage,$(basename $(notdir $(UNIT_MK))))

# The top-level testbench builds are the longest path, so they start first.
test: build-tb-large build-tb-small test-top model-selftest $(addprefix test-,$(UNIT_TESTS))

model-selftest:
	$(PYTHON) -m zb_model.selftest

# =============================================================================
# Mutants
# =============================================================================
# One mutant per core, each copy's make in the slots of this one. MUTANT_IDS
# selects rows by id, for example 43-60, and MUTANT_TIMEOUT is the wall-clock
# limit of one row in seconds.
MUTANT_IDS     ?=
MUTANT_TIMEOUT ?= 1800

mutants:
	+$(PYTHON) dv/mutants/run_mutants.py --table dv/mutants/mutants.tsv \
	  --build $(BUILD)/mutants --jobs $(JOBS) --ids "$(MUTANT_IDS)" --timeout $(MUTANT_TIMEOUT)

# =============================================================================
# Formal proofs and coverage
# =============================================================================
# Each harness runs in SymbiYosys from its own folder under build/formal. A
# proof that fails, stays undecided or passes its time limit fails the target.
FORMAL_SBY     := $(sort $(wildcard dv/formal/*.sby))
FORMAL_NAMES   := $(basename $(notdir $(FORMAL_SBY)))
FORMAL_TIMEOUT ?= 300

formal: $(addprefix formal-,$(FORMAL_NAMES))
	@cat $(foreach n,$(FORMAL_NAMES),$(BUILD)/formal/$(n).status)
	@! grep -v -q '^PASS' $(foreach n,$(FORMAL_NAMES),$(BUILD)/formal/$(n).status)

# one status line per task
formal-%: dv/formal/%.sby
	@mkdir -p $(BUILD)/formal
	@rm -rf $(BUILD)/formal/$* $(BUILD)/formal/$*_* $(BUILD)/formal/$*.status
	@cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f --prefix $(abspath $(BUILD)/formal/$*) $*.sby \
	  > $(abspath $(BUILD)/formal/$*.log) 2>&1; \
	  code=$$?; cd $(CURDIR); \
	  sed -n -E 's/.*\[.*\/([^]/]*)\] DONE \(([A-Z]+).*/\2 \1/p' $(BUILD)/formal/$*.log \
	    > $(BUILD)/formal/$*.status; \
	  [ $$code -ne 124 ] || echo "TIMEOUT $*" >> $(BUILD)/formal/$*.status; \
	  [ -s $(BUILD)/formal/$*.status ] || echo "ERROR $*" > $(BUILD)/formal/$*.status

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

clean:
	rm -rf $(BUILD)
