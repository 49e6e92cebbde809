# Porgy-LLC slice

BUILD   ?= build
JOBS    ?= 2
PAR     ?= 2
export BUILD JOBS PAR
VERILATOR ?= verilator
SLANG   ?= slang
YOSYS   ?= yosys

# Cache the C++ compiles of the Verilator builds under BUILD
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR ?= $(CURDIR)
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR

TOP_F   := rtl/plc_slice.f
VL_WAIVE := rtl/lint/verilator.vlt

# Shipped geometries: default, smallest, and the other tag and super-block sizes
BUILDS  := default tags16 sb32 small
DEFS_default :=
DEFS_tags16  := +define+PLC_TAGS=16
DEFS_sb32    := +define+PLC_SB_LINES=32
DEFS_small   := +define+PLC_SETS=64 +define+PLC_TAGS=16 +define+PLC_SB_LINES=32
SLANG_DEFS = $(subst +define+,-D,$(DEFS_$(1)))

.PHONY: all regs lint lint-regs lint-verilator lint-slang test test-unit test-top test-ref coverage elab model mutants formal synth gls xcheck pnr clean

all: lint test elab

# Register header, table and constant package from sw/plc_regs.csv
regs:
	python3 sw/gen_regs.py

# Lint every shipped build with both front ends, after checking the generated register files
lint: lint-regs lint-verilator lint-slang

lint-regs:
	@echo "lint: register files"; python3 sw/gen_regs.py --check
	@cc -fsyntax-only -Wall -Werror sw/plc_regs.h

lint-verilator:
	@set -e; for b in $(BUILDS); do \
	  echo "lint: verilator -Wall ($$b)"; \
	  $(VERILATOR) --lint-only -Wall $(VL_WAIVE) -f $(TOP_F) --top-module plc_slice $(DEFS_$$b); \
	done

lint-slang:
	@set -e; \
	echo "lint: slang (default)"; $(SLANG) -q -f $(TOP_F) --top plc_slice; \
	echo "lint: slang (tags16)"; $(SLANG) -q -f $(TOP_F) --top plc_slice -DPLC_TAGS=16; \
	echo "lint: slang (sb32)"; $(SLANG) -q -f $(TOP_F) --top plc_slice -DPLC_SB_LINES=32; \
	echo "lint: slang (small)"; $(SLANG) -q -f $(TOP_F) --top plc_slice -DPLC_SETS=64 -DPLC_TAGS=16 -DPLC_SB_LINES=32

# Unit, reference-model and top-level tests
test:
	@bash dv/scripts/run_tests.sh all

test-unit:
	@bash dv/scripts/run_tests.sh unit

test-top:
	@bash dv/scripts/run_tests.sh top

test-ref:
	@bash dv/scripts/run_tests.sh ref

# Line, branch and cover point coverage of the RTL over the tests
coverage:
	@bash dv/coverage/run.sh

# Structural checks of the simulation and synthesis views in Yosys
# The synthesis view reads the RAM macros from the ASAP7 platform in FLOW_HOME.
elab:
	@mkdir -p $(BUILD)/elab
	@$(YOSYS) -q -l $(BUILD)/elab/elab.log -c syn/elab.tcl
	@echo "elab: passed"

# Mutant table against the unit and top-level tests
mutants:
	@bash dv/mutants/run.sh

FORMAL_INDICES := 0 1 2 3 4 5 6 7
FORMAL_TASKS := positions list_head list_entries list_order \
	$(foreach i,$(FORMAL_INDICES),choice_fit_$(i)) \
	$(foreach i,$(FORMAL_INDICES),choice_run_$(i)) \
	$(foreach i,$(FORMAL_INDICES),pick_$(i)) \
	$(foreach i,$(FORMAL_INDICES),glue_overlap_$(i)) \
	result_hole result_lru result_max_min result_max_avg result_best_run order_match order_runs choice_steps pipeline_lru transfer glue_kept \
	cover_hole overlap_lru overlap_max_avg overlap_max_min max_min lru cover
FORMAL_JOBS ?= 2

# Victim selector proofs in SymbiYosys, one folder per task, FORMAL_JOBS at a time
formal:
	@mkdir -p $(BUILD)/formal
	@printf '%s\n' $(FORMAL_TASKS) | xargs -P $(FORMAL_JOBS) -I '{}' sh -c \
	  'sby -f -d $(BUILD)/formal/{} dv/formal/plc_victim_sel.sby {} > $(BUILD)/formal/{}.log 2>&1; \
	   echo "formal: {}: $$(grep -E "DONE" $(BUILD)/formal/{}.log | tail -n 1 | sed "s/.*DONE/DONE/")"'
	@passed=0; failed=0; \
	for task in $(FORMAL_TASKS); do \
	  if grep -q "DONE (PASS" $(BUILD)/formal/$$task.log; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	    echo "failed: $$task"; tail -n 5 $(BUILD)/formal/$$task.log; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# Full-size synthesis and slow-corner timing on ASAP7 (outside CI)
synth:
	@bash syn/synth.sh $(abspath $(BUILD))/synth

# Netlist of the 64-set slice for the gate-level checks (outside CI)
GLS_DIR     := $(BUILD)/gls
GLS_NETLIST := $(GLS_DIR)/synth/results/asap7/plc_slice/base/1_2_yosys.v
GLS_TEST    ?= smoke
GLS_SEED    ?= 1

$(GLS_NETLIST): $(wildcard rtl/*.f rtl/*/*.f rtl/*/*.sv rtl/include/*.svh) syn/config.mk syn/constraint.sdc
	@VERILOG_DEFINES=-DPLC_SETS=64 bash syn/synth.sh $(abspath $(GLS_DIR))/synth

# Top-level test of the netlist in Verilator
gls: $(GLS_NETLIST)
	@bash dv/gls/run_gls.sh $(GLS_NETLIST) $(GLS_TEST) $(GLS_SEED)

# Netlist reset from X in Icarus
xcheck: $(GLS_NETLIST)
	@bash dv/gls/run_xcheck.sh $(GLS_NETLIST)

# Unit layouts on ASAP7 at 64 sets, smallest first, one at a time (outside CI)
# A unit given as NAME:sb32 is built with 32 lines per super-block.
PNR_UNITS ?= plc_front_end plc_set_chain plc_csr plc_predictor plc_far_sched plc_hold_queue \
	plc_victim_sel plc_near_sched:sb32 plc_resp_sched:sb32 plc_attach:sb32 \
	plc_wb_engine:sb32 plc_miss_engine:sb32 plc_tag_pipe:sb32
pnr:
	@bash syn/pnr.sh $(abspath $(BUILD))/pnr $(PNR_UNITS)

# Murphi ordering models (outside CI)
model:
	@bash dv/scripts/run_models.sh

clean:
	rm -rf $(BUILD)
