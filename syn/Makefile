# =============================================================================
# Makefile : unit and top synthesis and static timing for SG13G2
# =============================================================================

SHELL      := /bin/bash
ROOT       := $(abspath ..)
BUILD      ?= build
OUT        := $(if $(filter /%,$(BUILD)),$(BUILD),$(ROOT)/$(BUILD))/synth
YOSYS      ?= yosys
OPENROAD   ?= openroad
SLANG      ?= slang
PYTHON     ?= python3
JOBS       ?= 3

export TMPDIR := /tmp

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------
BUILDS     := large small
UNITS      := eq_demap chan_est p1_detect window_ctrl fft pilot_track \
              frame_ctrl input_cond out_stage
PART_UNITS := eq_demap p1_detect
PART_BUILD := large
FLAT       ?= large small
LARGE_RUNS := p1_detect eq_demap flat
PERIOD_PS  := 15625
SDC        := $(CURDIR)/zb_ofdm.sdc
RTL        := $(wildcard $(ROOT)/rtl/*/*.sv $(ROOT)/rtl/*/*.svh $(ROOT)/rtl/*.f)
SHARED_RTL := $(wildcard $(ROOT)/rtl/common/* $(ROOT)/rtl/*/*_pkg.sv $(ROOT)/rtl/*.f)

# folders read by each unit besides the shared files
DIRS_input_cond  := input_cond
DIRS_p1_detect   := p1_detect fft
DIRS_window_ctrl := window_ctrl
DIRS_fft         := fft
DIRS_pilot_track := pilot_track
DIRS_chan_est    := chan_est
DIRS_eq_demap    := eq_demap
DIRS_frame_ctrl  := frame_ctrl
DIRS_out_stage   := top

export ZB_MACRO_FILES := rtl/common/zb_sram_macro_1p.sv rtl/common/zb_sram_macro_2p.sv \
                         rtl/common/zb_sram_tile_sp.sv rtl/common/zb_sram_tile_2p.sv

RUNS       := $(foreach b,$(BUILDS),$(foreach u,$(UNITS),$(b)/$(u)))
LOCK       := $(OUT)/large_run.lock

.PHONY: synth runs flat pnr pnr-report
.DELETE_ON_ERROR:

synth:
	$(MAKE) -j$(JOBS) runs
	$(PYTHON) zb_synth_report.py $(OUT) $(BUILDS) -- $(UNITS) -- $(PART_UNITS) \
	  -- $(PART_BUILD) $(BUILDS)

runs: $(foreach r,$(RUNS),$(OUT)/$(r)/slack.txt) \
      $(foreach b,$(BUILDS),$(OUT)/$(b)/ast.json) \
      $(foreach u,$(PART_UNITS),$(OUT)/$(PART_BUILD)/$(u)/parts/parts.txt) \
      $(foreach b,$(BUILDS),$(OUT)/$(b)/flat/slack.txt)

# flat tops alone, FLAT naming the builds
flat:
	$(MAKE) -j$(JOBS) $(foreach b,$(FLAT),$(OUT)/$(b)/flat/slack.txt)
	$(PYTHON) zb_synth_report.py --flat $(OUT) $(FLAT) -- $(UNITS)

# -----------------------------------------------------------------------------
# RAM wrapper inventory
# -----------------------------------------------------------------------------
$(OUT)/%/ast.json: $(RTL)
	@mkdir -p $(@D)
	cd $(ROOT) && $(SLANG) -q -f rtl/zb_$*.f --top zb_ofdm_top --ast-json $@

# -----------------------------------------------------------------------------
# Synthesis and timing
# -----------------------------------------------------------------------------
# Runs of the P1 detector, the equalizer and the flat top need the most
# memory, so they wait for one another on a lock.
# $(1) build, $(2) top module, $(3) output folder, $(4) large run, $(5) environment
define yosys_run
	(mkdir -p $(3) && cd $(ROOT) && $(5) ZB_TOP=$(2) ZB_FLIST=rtl/zb_$(1).f ZB_OUT=$(3) \
	  ZB_PERIOD_PS=$(PERIOD_PS) $(if $(4),flock $(LOCK)) \
	  /usr/bin/time -f "%e s %M KB" -o $(3)/runtime.txt \
	  $(YOSYS) -q -l $(3)/yosys.log -c syn/zb_synth.tcl > /dev/null)
endef

# $(1) top module, $(2) output folder, $(3) environment
define sta_run
	$(3) ZB_TOP=$(1) ZB_OUT=$(2) ZB_SDC=$(SDC) \
	  /usr/bin/time -f "%e s %M KB" -o $(2)/sta_runtime.txt \
	  $(OPENROAD) -no_init -no_splash -exit zb_sta.tcl > $(2)/sta.log 2>&1 \
	  || { tail -5 $(2)/sta.log; exit 1; }
endef

define unit_rules
$(OUT)/$(1)/$(2)/netlist.v: $(SHARED_RTL) $(wildcard $(DIRS_$(2):%=$(ROOT)/rtl/%/*.sv)) \
                            zb_synth.tcl zb_abc.script
	$$(call yosys_run,$(1),zb_$(2),$$(@D),$(filter $(2),$(LARGE_RUNS)))

$(OUT)/$(1)/$(2)/slack.txt: $(OUT)/$(1)/$(2)/netlist.v zb_sta.tcl zb_ofdm.sdc
	$$(call sta_run,zb_$(2),$$(@D))

endef

$(foreach b,$(BUILDS),$(foreach u,$(UNITS),$(eval $(call unit_rules,$(b),$(u)))))

# -----------------------------------------------------------------------------
# Submodule counts
# -----------------------------------------------------------------------------
$(OUT)/$(PART_BUILD)/%/parts/parts.txt: $(RTL) zb_synth.tcl zb_abc.script
	$(call yosys_run,$(PART_BUILD),zb_$*,$(@D)/top,,ZB_PART=top)
	cp $(@D)/top/parts.txt $@
	for part in $$(cat $@); do \
	  $(call yosys_run,$(PART_BUILD),zb_$*,$(@D)/$$part,,ZB_PART=$$part) || exit 1; \
	done

# -----------------------------------------------------------------------------
# Flat top
# -----------------------------------------------------------------------------
define flat_rules
$(OUT)/$(1)/flat/netlist.v: $(RTL) zb_synth.tcl zb_abc.script
	$$(call yosys_run,$(1),zb_ofdm_top,$$(@D),flat)

$(OUT)/$(1)/flat/slack.txt: $(OUT)/$(1)/flat/netlist.v zb_sta.tcl zb_ofdm.sdc
	$$(call sta_run,zb_ofdm_top,$$(@D),ZB_PARTS="$(UNITS)")

endef

$(foreach b,$(BUILDS),$(eval $(call flat_rules,$(b))))

# -----------------------------------------------------------------------------
# Layout
# -----------------------------------------------------------------------------
# Every unit of the Large build is laid out, and of the Small build those
# whose netlist differs from Large. PNR_RUNS names the runs as <unit>_<build>,
# and DESIGN with PNR_BUILD selects one. PNR_JOBS runs go at once, each with
# PNR_CORES threads. The flow is started outside the jobserver of this make,
# and a run that fails does not stop the others, so that every run reaches
# the summary with its figures.
PNR_LARGE  := chan_est eq_demap p1_detect fft window_ctrl pilot_track input_cond \
              frame_ctrl out_stage
PNR_SMALL  := chan_est eq_demap fft window_ctrl frame_ctrl
PNR_RUNS   ?= $(PNR_LARGE:%=%_large) $(PNR_SMALL:%=%_small)
PNR_BUILD  ?= large
ifdef DESIGN
PNR_RUNS   := $(DESIGN)_$(PNR_BUILD)
endif
PNR_JOBS   ?= 4
PNR_CORES  ?= 2
PNR_TARGET ?= finish
PNR_HOME   := $(if $(filter /%,$(BUILD)),$(BUILD),$(ROOT)/$(BUILD))/pnr
PLATFORM   := ihp-sg13g2

# $(1) run, $(2) flow target and arguments
run_build = $(lastword $(subst _, ,$(1)))
pnr_flow  = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -C $(FLOW_HOME) -j1 \
            DESIGN_CONFIG=$(CURDIR)/pnr/config.mk WORK_HOME=$(PNR_HOME)/$(1) \
            NUM_CORES=$(PNR_CORES) ZB_UNIT=$(patsubst %_$(call run_build,$(1)),%,$(1)) \
            ZB_BUILD=$(call run_build,$(1)) $(2)

.PHONY: pnr-check pnr-runs pnr-report $(PNR_RUNS:%=pnr-%)

# The gate-level checks run after the report, so that both give their
# figures before the target fails.
pnr: pnr-check
	$(MAKE) -j$(PNR_JOBS) pnr-runs
	$(MAKE) pnr-report; report=$$?; $(MAKE) gate; gate=$$?; \
	  [ $$report -eq 0 ] && [ $$gate -eq 0 ]

pnr-check:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$(PDK_ROOT)" || { echo "pnr: PDK_ROOT is not set"; exit 1; }
	@for run in $(PNR_RUNS); do \
	  case "$$run" in \
	    *_large) unit=$${run%_large} ;; \
	    *_small) unit=$${run%_small} ;; \
	    *) echo "pnr: $$run is not <unit>_large or <unit>_small"; exit 1 ;; \
	  esac; \
	  case " $(UNITS) " in *" $$unit "*) ;; *) echo "pnr: no unit $$unit"; exit 1 ;; esac; \
	done

pnr-runs: $(PNR_RUNS:%=pnr-%)

# The flow log of a run goes to flow.log in its folder. A rerun continues
# from the last stage written, and the slacks are then taken per corner from
# the last database, so a run that stopped early still gives its figures.
$(PNR_RUNS:%=pnr-%): pnr-%:
	@mkdir -p $(PNR_HOME)/$*
	@echo "pnr: $* started, log in $(PNR_HOME)/$*/flow.log"
	@$(call pnr_flow,$*,$(PNR_TARGET)) > $(PNR_HOME)/$*/flow.log 2>&1; \
	  echo $$? > $(PNR_HOME)/$*/flow.status
	@results=$(PNR_HOME)/$*/results/$(PLATFORM)/$*/base; \
	  report=$(PNR_HOME)/$*/reports/$(PLATFORM)/$*/base/zb_corners.rpt; \
	  last=$$(ls -t $$results/[1-6]_*.odb 2>/dev/null | head -1); \
	  if [ -z "$$last" ]; then \
	    echo "pnr: $* has no database to time"; \
	  elif [ ! "$$report" -nt "$$last" ]; then \
	    $(call pnr_flow,$*,run RUN_SCRIPT=$(CURDIR)/pnr/corners.tcl RUN_LOG_NAME_STEM=zb_corners) \
	      > $(PNR_HOME)/$*/corners.log 2>&1 || echo "pnr: $* could not be timed"; \
	  fi
	@echo "pnr: $* ended with flow status $$(cat $(PNR_HOME)/$*/flow.status)"

pnr-report:
	$(PYTHON) zb_pnr_report.py $(PNR_HOME) $(PLATFORM) $(PNR_RUNS)

include gate.mk
