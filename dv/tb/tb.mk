# =============================================================================
# tb.mk : top-level testbench builds and case runs
# =============================================================================

TB_DIR        := dv/tb
TB_TOP        := zb_tb_top
TB_SOURCES    := $(addprefix $(TB_DIR)/,zb_apb_bfm.sv zb_src_bfm.sv zb_sink_bfm.sv zb_host.sv \
                   zb_tb_scoreboard.sv zb_tb_protocol.sv zb_tb_reset.sv zb_tb_apb_test.sv \
                   zb_tb_win_monitor.sv zb_tb_coverage.sv \
                   zb_tb_top.sv)
TB_WAIVERS    := dv/lint/zb_waivers.vlt $(TB_DIR)/tb.vlt
TB_HEADER     := sw/zb_ofdm_regs.h
TB_CASE_YAML  := $(sort $(wildcard dv/tests/cases/*.yaml))
TB_CASE_NAMES := $(basename $(notdir $(TB_CASE_YAML)))
TB_SMALL_CASES := $(basename $(notdir $(shell grep -l -E '^build:[[:space:]]*small' \
                   $(TB_CASE_YAML) /dev/null)))
TB_CASES      := $(BUILD)/cases
TB_RUNS       := $(BUILD)/tb
TB_KNOWN      := $(TB_DIR)/known_failing.txt
TB_TIMEOUT    ?= 1800
TB_BASE_CASE  ?= awgn_1k
TB_BENCH_RUNS := $(foreach t,hard_reset soft_reset apb_errors reg_map bank_commit reg_update,$(t)_large \
                   $(t)_small)
TB_MODEL      := $(wildcard dv/model/zb_model/*.py)

TB_FILELIST_large ?= rtl/zb_large.f
TB_FILELIST_small ?= rtl/zb_small.f

TB_VFLAGS := --cc --exe --main --timing --assert -Wall --top-module $(TB_TOP) \
             --x-initial unique --x-assign unique --timescale 1ns/100fs

export TB_KNOWN TB_TIMEOUT PYTHON

.PHONY: build-tb-large build-tb-small test-top

# =============================================================================
# Builds
# =============================================================================
build-tb-large: $(BUILD)/tb_large/V$(TB_TOP)
build-tb-small: $(BUILD)/tb_small/V$(TB_TOP)

# The register header becomes SystemVerilog defines (plain numeric values
# only) in the same recipe as the build, so the build is the first job make
# starts.
#
# The largest C++ file holds the initial block of the bench, one coroutine of
# over 100,000 lines that cannot be split. With -O2 it takes about 9 minutes
# of CPU to compile, against 40 seconds without optimization, and every case
# waits for it, so it is compiled without optimization (and without the
# precompiled header, which must match the optimization level). A 1K case then
# takes about a third more CPU time (awgn_1k 28 s against 20 s). The header is
# built alone first and the file is then named as the first goal, so make
# starts it at once. The compile runs as a plain recipe line, as it would
# inside Verilator, so make -n only prints it.
TB_SUBMAKE := $(MAKE)
TB_OBJMAKE  = $(TB_SUBMAKE) -C $(@D) -f V$(TB_TOP).mk $(VL_OPT_FULL_MAKE)

$(BUILD)/tb_%/V$(TB_TOP): $(TB_SOURCES) $(TB_WAIVERS) $(TB_HEADER) rtl/zb_%.f \
                          $(wildcard rtl/*/*.sv rtl/*/*.svh)
	@mkdir -p $(@D)
	sed -n -E \
	  -e 's/^#define[[:space:]]+(ZB_[A-Z0-9_]+)[[:space:]]+0x([0-9A-Fa-f]+)u?[[:space:]]*$$/`define \1 32'"'"'h\2/p' \
	  -e 's/^#define[[:space:]]+(ZB_[A-Z0-9_]+)[[:space:]]+([0-9]+)u?[[:space:]]*$$/`define \1 \2/p' \
	  $(TB_HEADER) > $(@D)/zb_ofdm_regs.svh
	$(VERILATOR) $(TB_VFLAGS) -Mdir $(@D) $(TB_WAIVERS) -f $(TB_FILELIST_$*) +incdir+$(@D) \
	  $(TB_SOURCES) > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
	{ $(TB_OBJMAKE) V$(TB_TOP)__pch.h.fast.gch && \
	  largest=$$(basename $$(ls -S $(@D)/*.cpp | head -1) .cpp).o && \
	  $(TB_OBJMAKE) --eval="$$largest: override OPT_FAST := -O0" \
	    --eval="$$largest: override VK_PCH_I_FAST :=" $$largest V$(TB_TOP); } \
	  >> $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# =============================================================================
# Case runs
# =============================================================================
# Every case and bench test is a target of its own, so make runs them in
# parallel. Each prints one line and leaves a result file, and test-top counts
# them. A run whose every failed check is listed for it in the known-failing
# list, within its figure, is printed as KNOWN and does not set the exit
# code. A case whose YAML holds "build: small" runs on the Small build, and
# the bench tests run on the input of the base case, on both builds.
#
# A soft-bit run whose reference comes from an equalized-cell run of the same
# input is two targets, the simulation (tb-sim-<name>) and the checks with the
# line (tb-run-<name>), so that only its checks wait for the other run.
$(TB_CASES)/%/generated: dv/tests/cases/%.yaml $(TB_MODEL)
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@$(PYTHON) -m zb_model.cases $< $(@D) > $(@D)/cases.log 2>&1 && files=$$(ls $(@D)) \
	  && echo "$$files" > $(@D)/inputs && touch $@ || true

tb_build = $(if $(filter $(1),$(TB_SMALL_CASES)),small,large)
tb_sim   = $(BUILD)/tb_$(1)/V$(TB_TOP)

# Large cases that also run on the Small build, each from its own case
# directory so that the two runs never share an output file. The directory
# gets a copy of the input of the Large run, which the model generated once.
TB_ALSO_SMALL := awgn_1k two_path_1k p1_to_llr_1k_ideal cold_start_1k sink_stall_1k \
                 fc_backpressure_1k p2_segments_1k rotated_sink_stall guard_echo_1k_1_4_p50 \
                 mid_frame_commit_segments noise_only fef_only_1k fef_between_frames_1k \
                 rotated_join_walk_1k
TB_SMALL_RUNS := $(addsuffix _small,$(TB_ALSO_SMALL))

$(TB_CASES)/%_small/generated: $(TB_CASES)/%/generated
	@rm -rf $(@D)
	@mkdir -p $(@D)
	@[ -f $< ] && sed 's|^|$(<D)/|' $(<D)/inputs | xargs cp -t $(@D) && touch $@ || true

define TB_SMALL_RULE
.PHONY: tb-run-$(1)_small
tb-run-$(1)_small: $(call tb_sim,small) $(TB_CASES)/$(1)_small/generated
	@$(TB_DIR)/run_case.sh $(1)_small $$< $(TB_CASES)/$(1)_small $(TB_CASES)/$(1)_small
endef

define TB_CASE_RULE
.PHONY: tb-run-$(1)
tb-run-$(1): $(call tb_sim,$(call tb_build,$(1))) $(TB_CASES)/$(1)/generated
	@$(TB_DIR)/run_case.sh $(1) $$< $(TB_CASES)/$(1) $(TB_CASES)/$(1)
endef

define TB_SPLIT_RULE
.PHONY: tb-sim-$(1) tb-run-$(1)
tb-sim-$(1): $(call tb_sim,$(call tb_build,$(1))) $(TB_CASES)/$(1)/generated
	@$(TB_DIR)/run_case.sh --sim $(1) $$< $(TB_CASES)/$(1) $(TB_CASES)/$(1)
tb-run-$(1): tb-sim-$(1)
	@$(TB_DIR)/run_case.sh --check $(1) $(call tb_sim,$(call tb_build,$(1))) $(TB_CASES)/$(1) \
	  $(TB_CASES)/$(1)
endef

tb_bench_build = $(lastword $(subst _, ,$(1)))
tb_bench_test  = $(patsubst %_$(call tb_bench_build,$(1)),%,$(1))

define TB_BENCH_RULE
.PHONY: tb-run-$(1)
tb-run-$(1): $(call tb_sim,$(call tb_bench_build,$(1))) $(TB_CASES)/$(TB_BASE_CASE)/generated
	@$(TB_DIR)/run_case.sh $(1) $$< $(TB_CASES)/$(TB_BASE_CASE) $(TB_RUNS)/$(1) \
	  +test=$(call tb_bench_test,$(1)) +out=$(TB_RUNS)/$(1)/out.hex
endef

# soft-bit runs and the equalized-cell runs that give their reference
TB_SPLIT := llr_quality_1k rotated_fade_1k rotated_short_block_1k rotated_stall_16k llr_dx12_1k \
            llr_dx24_2k

$(foreach c,$(filter-out $(TB_SPLIT),$(TB_CASE_NAMES)),$(eval $(call TB_CASE_RULE,$(c))))
$(foreach c,$(TB_SPLIT),$(eval $(call TB_SPLIT_RULE,$(c))))
$(foreach c,$(TB_ALSO_SMALL),$(eval $(call TB_SMALL_RULE,$(c))))
$(foreach r,$(TB_BENCH_RUNS),$(eval $(call TB_BENCH_RULE,$(r))))

tb-run-llr_quality_1k: tb-run-eqcell_quality_1k
tb-run-rotated_fade_1k: tb-run-rotated_fade_cells_1k
tb-run-rotated_short_block_1k: tb-run-rotated_short_block_cells_1k
tb-run-rotated_stall_16k: tb-run-rotated_stall_cells_16k
tb-run-llr_dx12_1k: tb-run-eqcell_dx12_1k
tb-run-llr_dx24_2k: tb-run-eqcell_dx24_2k

# Make starts runs in the order of the list below, and case generation with
# them. The cases at 8K and above run longest, so they go first and the last
# run to finish is a short one.
TB_FIRST := $(basename $(notdir $(shell grep -l -E '^[[:space:]]+size:[[:space:]]*(8|16|32)K' \
              $(TB_CASE_YAML) /dev/null)))
TB_ORDER := $(filter $(TB_FIRST),$(TB_CASE_NAMES)) $(filter-out $(TB_FIRST),$(TB_CASE_NAMES)) \
            $(TB_SMALL_RUNS) $(TB_BENCH_RUNS)

TB_RESULTS = $(foreach c,$(TB_CASE_NAMES) $(TB_SMALL_RUNS),$(TB_CASES)/$(c)/result) \
             $(foreach r,$(TB_BENCH_RUNS),$(TB_RUNS)/$(r)/result)

test-top: $(addprefix tb-run-,$(TB_ORDER))
	@pass=0; fail=0; known=0; stale=0; \
	for result in $(TB_RESULTS); do \
	  case "$$(cut -d' ' -f1 $$result 2>/dev/null)" in \
	    PASS) pass=$$((pass + 1)) ;; \
	    KNOWN) known=$$((known + 1)) ;; \
	    *) fail=$$((fail + 1)) ;; \
	  esac; \
	  grep -q ' stale$$' $$result 2>/dev/null && stale=$$((stale + 1)); \
	done; \
	echo "$$known known failing, not counted"; \
	echo "$$stale listed as known failing but passing, entries to be removed"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
