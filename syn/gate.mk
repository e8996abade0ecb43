# =============================================================================
# gate.mk : gate-level checks of the synthesized and laid-out netlists
# =============================================================================

IVERILOG  ?= iverilog
VVP       ?= vvp
VERILATOR ?= verilator

GATE_OUT   := $(dir $(OUT))gate
GATE_DIR   := $(ROOT)/dv/gate
GATE_LIBS  := $(PDK_ROOT)/ihp-sg13g2/libs.ref
GATE_CELLS := $(GATE_LIBS)/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
              $(GATE_LIBS)/sg13g2_stdcell/verilog/sg13g2_udp.v
GATE_SRAMS := $(wildcard $(GATE_LIBS)/sg13g2_sram/verilog/RM_IHPSG13_*_bm_bist*.v)
GATE_PORTS := $(GATE_DIR)/zb_gate_ports.awk
GATE_TIME  := /usr/bin/time -f "%e s %M KB"

# The netlist top is renamed, so that the wrapper can take the RTL name.
GATE_RENAME := 1,/^module /s/^module [^ (]+/module zb_gate_netlist/

# Flat tops of both builds, and every unit layout that has reached its final
# netlist. GATE_LAYOUTS can name <unit>_<build> layouts that must be there.
GATE_FLAT    ?= $(BUILDS)
GATE_PNR     := $(dir $(OUT))pnr
GATE_FINAL    = $(GATE_PNR)/$(1)/results/ihp-sg13g2/$(1)/base/6_final.v
GATE_FOUND   := $(foreach f,$(wildcard $(call GATE_FINAL,*)),$(firstword $(subst /, ,$(f:$(GATE_PNR)/%=%))))
GATE_LAYOUTS ?= $(GATE_FOUND)
GATE_XCHECKS := $(addprefix flat_,$(GATE_FLAT)) $(GATE_LAYOUTS)

# one bit-true top-level case on each flat top
GATE_CASE         ?= p1_to_llr_1k_ideal
GATE_CASE_BUILDS  ?= $(GATE_FLAT)
GATE_TIMEOUT      ?= 900
GATE_CASE_TIMEOUT ?= 5400

GATE_RESULTS = $(foreach n,$(GATE_XCHECKS),$(GATE_OUT)/xcheck_$(n)/result) \
               $(foreach b,$(GATE_CASE_BUILDS),$(GATE_OUT)/case_$(b)/result)

.PHONY: gate $(addprefix gate-xcheck-,$(GATE_XCHECKS)) $(addprefix gate-case-,$(GATE_CASE_BUILDS))

gate: $(addprefix gate-xcheck-,$(GATE_XCHECKS)) $(addprefix gate-case-,$(GATE_CASE_BUILDS))
	@echo "gate-level checks:"
	@fail=0; for result in $(GATE_RESULTS); do \
	  cat $$result 2>/dev/null || echo "FAIL no result in $$result"; \
	  grep -q -s '^PASS' $$result || fail=1; \
	done; exit $$fail

# register header as SystemVerilog defines
$(GATE_OUT)/zb_ofdm_regs.svh: $(ROOT)/sw/zb_ofdm_regs.h
	@mkdir -p $(@D)
	sed -n -E \
	  -e 's/^#define[[:space:]]+(ZB_[A-Z0-9_]+)[[:space:]]+0x([0-9A-Fa-f]+)u?[[:space:]]*$$/`define \1 32'"'"'h\2/p' \
	  -e 's/^#define[[:space:]]+(ZB_[A-Z0-9_]+)[[:space:]]+([0-9]+)u?[[:space:]]*$$/`define \1 \2/p' \
	  $< > $@

# -----------------------------------------------------------------------------
# Reset from X in Icarus
# -----------------------------------------------------------------------------
# Each check writes its result line whether it passes or not, so that every
# netlist is checked, and gate fails afterwards on any line that is not a
# pass. The SRAM models run in their functional form, without timing checks.
# The compile of a flat top takes about 6 GB, so it waits on the lock of the
# large synthesis runs, as does the Verilator build below.
# $(1) check name, $(2) netlist, $(3) netlist to be made first, $(4) lock
define gate_xcheck_rule
gate-xcheck-$(1): $(3) $(GATE_OUT)/zb_ofdm_regs.svh
	@rm -rf $(GATE_OUT)/xcheck_$(1) && mkdir -p $(GATE_OUT)/xcheck_$(1)
	@cd $(GATE_OUT)/xcheck_$(1) && \
	if [ ! -f $(2) ]; then echo "FAIL xcheck $(1): no netlist $(2)" > result; \
	elif ! awk -f $(GATE_PORTS) $(2) > zb_gate_ports.svh || \
	     ! awk -v part=conn -f $(GATE_PORTS) $(2) > zb_gate_conn.svh || \
	     ! sed -E '$(GATE_RENAME)' $(2) > zb_gate_netlist.v || \
	     ! $(if $(4),flock $(LOCK)) $(GATE_TIME) -o compile_time.txt \
	       $(IVERILOG) -g2012 -DFUNCTIONAL -s zb_gate_xcheck_tb \
	       -I. -I$(GATE_OUT) -o xcheck.vvp $(GATE_DIR)/zb_gate_xcheck_tb.sv zb_gate_netlist.v \
	       $(GATE_CELLS) $(GATE_SRAMS) > compile.log 2>&1; then \
	  echo "FAIL xcheck $(1): compile error $$$$(grep -v -m1 sorry compile.log)" > result; \
	else \
	  $(GATE_TIME) -o run_time.txt timeout $(GATE_TIMEOUT) $(VVP) -n xcheck.vvp > xcheck.log 2>&1; \
	  line=$$$$(sed -n 's/^GATE XCHECK //p' xcheck.log); \
	  grep -q 'status 124' run_time.txt && line="FAIL time-out after $(GATE_TIMEOUT) s"; \
	  echo "$$$${line:-FAIL no result} (compile $$$$(cut -d' ' -f1 compile_time.txt) s, run $$$$(grep -o '^[0-9.]* s' run_time.txt))" | \
	    sed -E 's/^(PASS|FAIL) /\1 xcheck $(1): /' > result; \
	fi
	@cat $(GATE_OUT)/xcheck_$(1)/result

endef

$(foreach b,$(GATE_FLAT),$(eval $(call gate_xcheck_rule,flat_$(b),$(OUT)/$(b)/flat/netlist.v,$(OUT)/$(b)/flat/netlist.v,lock)))
$(foreach l,$(GATE_LAYOUTS),$(eval $(call gate_xcheck_rule,$(l),$(call GATE_FINAL,$(l)))))

# -----------------------------------------------------------------------------
# Top-level case in Verilator
# -----------------------------------------------------------------------------
# The testbench of dv/tb runs unchanged around the netlist, which is renamed
# and placed behind the RTL ports by zb_gate_top.sv. Only the packages of the
# file list are read.
GATE_TB_SOURCES := $(filter-out %/zb_tb_coverage.sv,$(wildcard $(ROOT)/dv/tb/*.sv)) \
                   $(GATE_DIR)/zb_gate_coverage.sv $(GATE_DIR)/zb_gate_top.sv \
                   $(GATE_DIR)/zb_gate_recrem.sv
GATE_TB_FLAGS   := --cc --exe --main --timing --assert -Wall --top-module zb_tb_top \
                   --x-initial unique --x-assign unique --timescale 1ns/100fs -DFUNCTIONAL --stats \
                   --build --build-jobs 2 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 \
                   -MAKEFLAGS OPT_GLOBAL=-O1

define gate_case_rule
$(GATE_OUT)/tb_$(1)/Vzb_tb_top: $(OUT)/$(1)/flat/netlist.v $(GATE_TB_SOURCES) $(GATE_PORTS) \
                                $(GATE_OUT)/zb_ofdm_regs.svh $(ROOT)/rtl/zb_$(1).f
	@rm -rf $$(@D) && mkdir -p $$(@D)
	sed -E '$(GATE_RENAME)' $$< > $$(@D)/zb_gate_netlist.v
	awk -v part=conn -f $(GATE_PORTS) $$< > $$(@D)/zb_gate_conn.svh
	cd $(ROOT) && grep -E '^\+|/zb_pkg\.sv$$$$' rtl/zb_$(1).f > $$(@D)/packages.f
	cd $(ROOT) && flock $(LOCK) $(GATE_TIME) -o $$(@D)/build_time.txt $(VERILATOR) $(GATE_TB_FLAGS) \
	  -Mdir $$(@D) \
	  dv/lint/zb_waivers.vlt dv/tb/tb.vlt dv/gate/gate.vlt -f $$(@D)/packages.f \
	  +incdir+$$(@D) +incdir+$(GATE_OUT) $$(@D)/zb_gate_netlist.v $(GATE_CELLS) $(GATE_SRAMS) \
	  $(GATE_TB_SOURCES) > $$(@D)/build.log 2>&1 || { tail -30 $$(@D)/build.log; exit 1; }

gate-case-$(1): $(GATE_OUT)/tb_$(1)/Vzb_tb_top
	@rm -rf $(GATE_OUT)/case_$(1) && mkdir -p $(GATE_OUT)/case_$(1)
	@cd $(ROOT) && PYTHONPATH=dv/model $(PYTHON) -m zb_model.cases dv/tests/cases/$(GATE_CASE).yaml \
	  $(GATE_OUT)/case_$(1) > $(GATE_OUT)/case_$(1)/cases.log 2>&1 || \
	  echo "FAIL case $(1): case generation failed" > $(GATE_OUT)/case_$(1)/result
	@cd $(GATE_OUT)/case_$(1) && [ -f result ] || { \
	  seed=$$$$(sed -n -E 's/^seed *= *([0-9]+).*/\1/p' case.cfg); \
	  $(GATE_TIME) -o run_time.txt timeout $(GATE_CASE_TIMEOUT) $$< +case_dir=$(GATE_OUT)/case_$(1) \
	    +verilator+rand+reset+2 +verilator+seed+$$$${seed:-1} > tb.log 2>&1; code=$$$$?; \
	  build=$$$$(cut -d' ' -f1 $(GATE_OUT)/tb_$(1)/build_time.txt); \
	  run=$$$$(grep -o '^[0-9.]* s' run_time.txt); \
	  if [ $$$$code -eq 0 ] && grep -q '^TB RESULT: PASS' tb.log; then \
	    echo "PASS case $(1): $(GATE_CASE) $$$$(sed -n 's/^cycles *//p' tb.log) cycles (build $$$$build s, run $$$$run)"; \
	  elif [ $$$$code -eq 124 ]; then \
	    echo "FAIL case $(1): $(GATE_CASE) time-out after $(GATE_CASE_TIMEOUT) s"; \
	  else \
	    echo "FAIL case $(1): $(GATE_CASE) $$$$(grep -m1 -E '^TB RESULT|%Error' tb.log || echo exit $$$$code)"; \
	  fi > result; }
	@cat $(GATE_OUT)/case_$(1)/result

endef

$(foreach b,$(GATE_CASE_BUILDS),$(eval $(call gate_case_rule,$(b))))
