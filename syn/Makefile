# =============================================================================
# Makefile : unit synthesis and static timing for SG13G2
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

.PHONY: synth runs
.DELETE_ON_ERROR:

synth:
	$(MAKE) -j$(JOBS) runs
	$(PYTHON) zb_synth_report.py $(OUT) $(BUILDS) -- $(UNITS)

runs: $(foreach r,$(RUNS),$(OUT)/$(r)/slack.txt) \
      $(foreach b,$(BUILDS),$(OUT)/$(b)/ast.json)

# -----------------------------------------------------------------------------
# RAM wrapper inventory
# -----------------------------------------------------------------------------
$(OUT)/%/ast.json: $(RTL)
	@mkdir -p $(@D)
	cd $(ROOT) && $(SLANG) -q -f rtl/zb_$*.f --top zb_ofdm_top --ast-json $@

# -----------------------------------------------------------------------------
# Synthesis and timing per unit
# -----------------------------------------------------------------------------
define unit_rules
$(OUT)/$(1)/$(2)/netlist.v: $(SHARED_RTL) $(wildcard $(DIRS_$(2):%=$(ROOT)/rtl/%/*.sv)) \
                            zb_synth.tcl zb_abc.script
	@mkdir -p $$(@D)
	cd $(ROOT) && ZB_TOP=zb_$(2) ZB_FLIST=rtl/zb_$(1).f ZB_OUT=$$(@D) \
	  ZB_PERIOD_PS=$(PERIOD_PS) /usr/bin/time -f "%e s %M KB" -o $$(@D)/runtime.txt \
	  $(YOSYS) -q -l $$(@D)/yosys.log -c syn/zb_synth.tcl > /dev/null

$(OUT)/$(1)/$(2)/slack.txt: $(OUT)/$(1)/$(2)/netlist.v zb_sta.tcl zb_ofdm.sdc
	ZB_TOP=zb_$(2) ZB_OUT=$$(@D) ZB_SDC=$(SDC) \
	  $(OPENROAD) -no_init -no_splash -exit zb_sta.tcl > $$(@D)/sta.log 2>&1 \
	  || { tail -5 $$(@D)/sta.log; exit 1; }
endef

$(foreach b,$(BUILDS),$(foreach u,$(UNITS),$(eval $(call unit_rules,$(b),$(u)))))
