# =============================================================================
# tb.mk : top-level testbench builds and case runs
# =============================================================================

TB_DIR        := dv/tb
TB_TOP        := zb_tb_top
TB_SOURCES    := $(addprefix $(TB_DIR)/,zb_apb_bfm.sv zb_src_bfm.sv zb_sink_bfm.sv zb_host.sv \
                   zb_tb_scoreboard.sv zb_tb_protocol.sv zb_tb_reset.sv zb_tb_apb_test.sv \
                   zb_tb_top.sv)
TB_HEADER     := sw/zb_ofdm_regs.h
TB_CASE_YAML  := $(sort $(wildcard dv/tests/cases/*.yaml))
TB_CASES      := $(BUILD)/cases
TB_KNOWN      := $(TB_DIR)/known_failing.txt
TB_TIMEOUT    ?= 1800
TB_BASE_CASE  ?= awgn_1k
TB_BENCH_RUNS := $(foreach t,hard_reset soft_reset apb_errors,$(t)_large $(t)_small)

TB_FILELIST_large ?= rtl/zb_large.f
TB_FILELIST_small ?= rtl/zb_small.f

# Lint findings stop the lint target, not the simulation build, so a warning
# in one unit does not hide the test results of the others.
TB_VFLAGS := --binary --timing --assert --top-module $(TB_TOP) \
             --x-initial unique --x-assign unique \
             --timescale 1ns/100fs -CFLAGS -O2 --build-jobs 2 -Wno-fatal
TB_RUNFLAGS := +verilator+rand+reset+2

.PHONY: build-tb-large build-tb-small test-top
.PRECIOUS: $(BUILD)/tb_%/zb_ofdm_regs.svh

# =============================================================================
# Builds
# =============================================================================
build-tb-large: $(BUILD)/tb_large/V$(TB_TOP)
build-tb-small: $(BUILD)/tb_small/V$(TB_TOP)

# register header as SystemVerilog defines, plain numeric values only
$(BUILD)/tb_%/zb_ofdm_regs.svh: $(TB_HEADER)
	@mkdir -p $(@D)
	sed -n -E \
	  -e 's/^#define[[:space:]]+(ZB_[A-Z0-9_]+)[[:space:]]+0x([0-9A-Fa-f]+)u?[[:space:]]*$$/`define \1 32'"'"'h\2/p' \
	  -e 's/^#define[[:space:]]+(ZB_[A-Z0-9_]+)[[:space:]]+([0-9]+)u?[[:space:]]*$$/`define \1 \2/p' \
	  $< > $@

$(BUILD)/tb_%/V$(TB_TOP): $(TB_SOURCES) $(BUILD)/tb_%/zb_ofdm_regs.svh rtl/zb_%.f \
                          $(wildcard rtl/*/*.sv rtl/*/*.svh)
	$(VERILATOR) $(TB_VFLAGS) -Mdir $(@D) -f $(TB_FILELIST_$*) +incdir+$(@D) $(TB_SOURCES) \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
	@grep -c '^%Warning' $(@D)/build.log | xargs -I{} echo "tb_$*: built with {} warnings"

# =============================================================================
# Case runs
# =============================================================================
# One line per run and a final count. Runs named in the known-failing list are
# printed but do not set the exit code. A case whose YAML holds "build: small"
# runs on the Small build. The bench's own tests run on the input of the base
# case, on both builds.
test-top: build-tb-large build-tb-small
	@pass=0; fail=0; known=0; \
	run_sim() { \
	  local build=$$1 dir=$$2 log=$$3; shift 3; \
	  local seed=$$(sed -n -E 's/^seed[[:space:]]*=[[:space:]]*([0-9]+).*/\1/p' $$dir/case.cfg); \
	  timeout $(TB_TIMEOUT) $(BUILD)/tb_$$build/V$(TB_TOP) +case_dir=$$dir $(TB_RUNFLAGS) \
	    +verilator+seed+$${seed:-1} "$$@" > $$log 2>&1; \
	  local code=$$?; \
	  if grep -q '^TB RESULT: PASS' $$log; then \
	    [ $$code -eq 0 ] && return 0; reason="simulator exit $$code"; return 1; \
	  fi; \
	  reason=$$(sed -n -E 's/^TB RESULT: FAIL [^ ]* \((.*)\)$$/\1/p' $$log | head -1); \
	  [ $$code -eq 124 ] && reason="wall-clock timeout"; \
	  [ -n "$$reason" ] || reason="simulator exit $$code: $$(grep -m1 -o '%Error.*' $$log | cut -c1-110)"; \
	  return 1; \
	}; \
	report() { \
	  local name=$$1 result=$$2; \
	  local why=$$(sed -n -E "s/^$$name[[:space:]]+//p" $(TB_KNOWN) 2>/dev/null | head -1); \
	  if [ -n "$$why" ]; then known=$$((known + 1)); \
	    printf '%-5s %-32s %s [known: %s]\n' "$$result" "$$name" "$$reason" "$$why"; \
	  elif [ "$$result" = PASS ]; then pass=$$((pass + 1)); printf 'PASS  %s\n' "$$name"; \
	  else fail=$$((fail + 1)); printf 'FAIL  %-32s %s\n' "$$name" "$$reason"; fi; \
	}; \
	for yaml in $(TB_CASE_YAML); do \
	  name=$$(basename $$yaml .yaml); dir=$(TB_CASES)/$$name; reason=""; \
	  build=large; grep -Eq '^build:[[:space:]]*small' $$yaml && build=small; \
	  rm -rf $$dir; mkdir -p $$dir; \
	  if ! $(PYTHON) -m zb_model.cases $$yaml $$dir > $$dir/cases.log 2>&1; then \
	    reason="case generation failed"; report $$name FAIL; continue; fi; \
	  if ! run_sim $$build $$dir $$dir/tb.log; then report $$name FAIL; continue; fi; \
	  if grep -Eq '^mode[[:space:]]*=[[:space:]]*metric' $$dir/case.cfg; then \
	    if ! $(PYTHON) -m zb_model.check $$dir > $$dir/check.log 2>&1; then \
	      reason="metric check: $$(tail -1 $$dir/check.log)"; report $$name FAIL; continue; fi; \
	  fi; \
	  report $$name PASS; \
	done; \
	for run in $(TB_BENCH_RUNS); do \
	  test=$${run%_*}; build=$${run##*_}; name=$$run; reason=""; \
	  dir=$(TB_CASES)/$(TB_BASE_CASE); out=$(BUILD)/tb/$$name; mkdir -p $$out; \
	  if [ -z "$(TB_BASE_CASE)" ] || [ ! -f $$dir/case.cfg ]; then \
	    reason="base case $(TB_BASE_CASE) not generated"; report $$name FAIL; continue; fi; \
	  if run_sim $$build $$dir $$out/tb.log +test=$$test +out=$$out/out.hex; then \
	    report $$name PASS; else report $$name FAIL; fi; \
	done; \
	echo "$$known known failing, not counted"; \
	echo "$$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]
