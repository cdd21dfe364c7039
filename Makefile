SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

BUILD ?= build
NPROC ?= $(shell nproc)
SEED ?= 1

include tools/tools.mk

TOP_F := rtl/rsp_top.f
TB_F := dv/tb/tb.f
CHK_F := rtl/rsp_chk.f
LINT_CFG := rtl/rsp_lint.vlt
VERILATOR_FLAGS := --timing --assert -Wno-fatal --x-assign unique --x-initial unique

export SIM_RUN SIM_SEED BUILD NPROC VERILATOR_FLAGS

.PHONY: ci ci-long lint lint-verilator lint-slang regs regs-check hash hash-check test test-full test-unit test-top test-only \
	test-unit-verilator test-verilator coverage cover-points elab servo-model mutants mutants-draw mutants-relocate model formal synth latency \
	tc-accuracy oc-accuracy failover reconfig synth-units top-netlist pnr pnr-top equiv equiv-top netlist-test netlist-reset signoff clean

# CI
ci: lint elab
	$(MAKE) --no-print-directory ci-long

# The test runner keeps NPROC job slots busy with the tests, longest first, and runs the proofs,
# the servo model, the coverage subset and the mutants as steps beside them, each in the slots it keeps busy.
# The steps' make is named through STEP_MAKE, so that make -n prints this recipe and runs none of it.
MUTANT_JOBS ?= 3
COV_JOBS ?= 3
STEP_MAKE = $(MAKE) --no-print-directory
ci-long:
	python3 dv/run_tests.py --all \
		--step $(FORMAL_JOBS) formal "$(STEP_MAKE) formal" \
		--step 1 servo-model "$(STEP_MAKE) servo-model" \
		--step $(COV_JOBS) coverage "$(STEP_MAKE) coverage COV_LIST=dv/coverage/cov_ci.txt NPROC=$(COV_JOBS)" \
		--step $(MUTANT_JOBS) mutants "$(STEP_MAKE) mutants NPROC=$(MUTANT_JOBS)"

# LINT
lint: lint-verilator lint-slang regs-check hash-check

lint-verilator:
	verilator --lint-only -Wall $(LINT_CFG) -f $(TOP_F) --top-module rsp_top
	verilator --lint-only -Wall $(LINT_CFG) -f $(TOP_F) -f $(CHK_F) --top-module rsp_top

lint-slang:
	slang --quiet -Werror -f $(TOP_F) --top rsp_top
	slang --quiet -Werror -f $(TOP_F) -f $(CHK_F) --top rsp_top

# REGISTER TABLE
regs:
	python3 sw/gen_regs.py

regs-check:
	python3 sw/gen_regs.py --check

# DUPLICATE-TABLE HASH ROWS
hash:
	python3 rtl/dupdisc/gen_hash.py

hash-check:
	python3 rtl/dupdisc/gen_hash.py --check

# TESTS
test:
	python3 dv/run_tests.py --all

test-unit:
	python3 dv/run_tests.py --unit

test-top:
	python3 dv/run_tests.py --top

# The full forms of the tests that CI runs shortened, outside CI
# TEST_TIMEOUT raises the runner's wall-clock limit per test on a loaded machine.
FULL_LIST := dv/tests/cases/top_full.txt
TEST_TIMEOUT ?= 1800
test-full:
	python3 dv/run_tests.py --top --list $(FULL_LIST) --timeout $(TEST_TIMEOUT)

# One or more tests by name: make test-only ONLY="unit_tc ring_sync"
# LIST=$(FULL_LIST) takes the full form of a test that CI runs shortened.
ONLY ?=
LIST ?=
test-only:
	python3 dv/run_tests.py --only $(ONLY) $(if $(LIST),--list $(LIST))

# The unit testbenches built by Verilator, all or those of ONLY, with VERILATOR_SEED if given
VERILATOR_SEED ?=
test-unit-verilator:
	python3 dv/run_tests.py --verilator $(if $(ONLY),--only $(ONLY),--unit) \
		$(if $(VERILATOR_SEED),--seed $(VERILATOR_SEED))

# The same top-level testbench built by Verilator, for one test at a time.
NODES ?= 1
TEST ?= apb_regs
test-verilator:
	mkdir -p $(BUILD)/verilator/n$(NODES)
	verilator --binary $(VERILATOR_FLAGS) -j $(NPROC) -Wno-lint -Wno-style \
		-fno-inline-funcs -Wno-IMPURE \
		--timescale 1ns/1ps -GNUM_NODES=$(NODES) -Mdir $(BUILD)/verilator/n$(NODES) \
		-f $(TOP_F) -f $(CHK_F) -f dv/tb/tb.f --top-module tb_top
	$(BUILD)/verilator/n$(NODES)/Vtb_top +test=$(TEST) +seed=$(SEED) \
		+rundir=$(BUILD)/verilator/runs/$(TEST)@$(SEED) +verilator+error+limit+1000 \
		| tee $(BUILD)/verilator/$(TEST)@$(SEED).log
	grep -q "TEST $(TEST) PASSED" $(BUILD)/verilator/$(TEST)@$(SEED).log
	! grep -q -e "TEST $(TEST) FAILED" -e "%Error" $(BUILD)/verilator/$(TEST)@$(SEED).log

# LINE, BRANCH AND COVER-POINT COVERAGE
# The tests of COV_LIST, built by Verilator with coverage
COV_LIST ?= dv/coverage/cov_tests.txt
coverage:
	python3 dv/coverage/run_coverage.py --list $(COV_LIST)

# The cover points alone, from the tests of dv/coverage/cover_tests.txt in the simulator
cover-points:
	python3 dv/coverage/run_coverage.py --simulator --list dv/coverage/cover_tests.txt

# SYNTHESIS LINT
elab:
	mkdir -p $(BUILD)/elab
	$(ELAB_RUN) --top rsp_top -f $(TOP_F) 2>&1 | tee $(BUILD)/elab/elab.log

# MUTANTS
# Rows by number or unit, enabled or not: make mutants ONLY="44 bufmgr_rd"
mutants:
	python3 dv/mutants/run_mutants.py $(if $(ONLY),--only $(ONLY))

mutants-draw:
	python3 dv/mutants/draw_mutants.py

# Rows whose line moved follow their old text; a row whose text is gone is reported.
mutants-relocate:
	python3 dv/mutants/relocate_mutants.py

# SERVO AGAINST ITS NUMPY MODEL
servo-model:
	mkdir -p $(BUILD)/servo
	$(SIM_RUN) -f dv/unit/servo/tb.f --top tb +dump=$(BUILD)/servo/servo_dump.txt \
		| tee $(BUILD)/servo/servo_tb.log
	grep -Eq '^[1-9][0-9]* passed, 0 failed' $(BUILD)/servo/servo_tb.log
	python3 dv/unit/servo/servo_model.py $(BUILD)/servo/servo_dump.txt

# PROTOCOL MODELS (outside CI)
model:
	python3 dv/model/run_models.py

# FORMAL PROOFS
# One or more proofs by unit or unit:task: make formal ONLY="commit dupdisc:first_copy"
# Three tasks at once keep the run within its share of the CI time beside the other targets.
FORMAL_JOBS ?= 3
formal:
	python3 dv/formal/run_formal.py --jobs $(FORMAL_JOBS) $(ONLY)

# MEASUREMENTS
latency:
	python3 dv/run_tests.py --measure latency

tc-accuracy:
	python3 dv/run_tests.py --measure tc

# The servo rules on the same noise model give the spread to expect.
oc-accuracy:
	python3 dv/tests/oc_predict.py
	python3 dv/run_tests.py --measure oc

failover:
	python3 dv/run_tests.py --measure failover

# 1,000 random commits under load, as the seeds of dv/tests/cases/reconfig_seeds.txt (outside CI)
reconfig:
	python3 dv/run_tests.py --measure reconfig --timeout 10800

# SYNTHESIS (outside CI)
# Each netlist is stored with the digest of the sources it was made from, and a target
# that reads a netlist refuses one whose digest is not that of the tree.
RTL_SOURCES = $(shell grep -hv -e '^\s*$$' -e '^\s*\#' -e '^\s*//' $(TOP_F) rtl/rsp_macros.f)
UNIT_LIST = syn/units.txt
SYNTH_SOURCES = $(TOP_F) rtl/rsp_macros.f $(RTL_SOURCES) syn/rsp_top.sdc syn/rsp_unit.sdc $(UNIT_LIST) \
	$(wildcard tools/synth.*)
LAYOUT_SOURCES = $(SYNTH_SOURCES) $(wildcard syn/*.mk syn/*.tcl tools/pnr.sh tools/layout_*.tcl)
digest = cat $(1) | sha256sum | cut -d' ' -f1
SYNTH_DIR = $(BUILD)/synth

synth:
	rm -rf $(SYNTH_DIR)/rsp_top_net.v $(SYNTH_DIR)/stages $(SYNTH_DIR)/sources.sha256
	@digest=$$($(call digest,$(SYNTH_SOURCES))); \
	$(SYNTH_RUN) && echo $$digest > $(SYNTH_DIR)/sources.sha256

# LAYOUT AND SIGN-OFF (outside CI)
# Every unit that rsp_top instantiates is laid out and checked alone, as listed with its
# parameters in syn/units.txt. UNITS picks some of them. The flow runs on NUM_CORES cores.
NUM_CORES ?= 4
UNITS ?= $(shell cut -d' ' -f1 $(UNIT_LIST))
LAYOUT_TOP ?= rsp_top
LAYOUT_NETLIST ?= $(SYNTH_DIR)/rsp_top_net.v
ROUTED_NETLIST = $(BUILD)/pnr/$(LAYOUT_TOP)/results/asap7/$(LAYOUT_TOP)/base/6_final.v
export NUM_CORES

# Synthesis's netlist of the whole top, made again when its sources have changed
top-netlist:
	@if [[ "$$(cat $(dir $(LAYOUT_NETLIST))sources.sha256 2>/dev/null)" != "$$($(call digest,$(SYNTH_SOURCES)))" ]]; then \
	  [[ "$(LAYOUT_NETLIST)" == "$(SYNTH_DIR)/rsp_top_net.v" ]] \
	    || { echo "$(LAYOUT_NETLIST) was not made from the sources of this tree"; exit 1; }; \
	  $(MAKE) --no-print-directory synth; \
	fi

synth-units:
	$(foreach unit,$(UNITS),$(SYNTH_RUN) $(unit) $(call unit_parameters,$(unit));)

unit_parameters = $(wordlist 2,99,$(shell grep -E '^$(1)( |$$)' $(UNIT_LIST)))

# Each unit is synthesized and laid out afresh in emptied folders, so that no netlist or
# report of an earlier run can be checked. A unit that fails at any step is reported with
# the tail of its log and the others still run. The recipe fails at the end.
pnr:
	@failed=""; \
	for unit in $(UNITS); do \
	  synth=$(SYNTH_DIR)/$$unit; \
	  work=$(BUILD)/pnr/$$unit; \
	  rm -rf $$synth $$work; \
	  mkdir -p $$work; \
	  digest=$$($(call digest,$(LAYOUT_SOURCES))); \
	  if ! $(SYNTH_RUN) $$unit $$(grep -E "^$$unit( |$$)" $(UNIT_LIST) | cut -s -d' ' -f2-) \
	      > $$work/synth_run.log 2>&1; then \
	    tail -n 20 $$work/synth_run.log; \
	    echo "FAIL $$unit: synthesis failed"; \
	    failed="$$failed $$unit"; \
	    continue; \
	  fi; \
	  if ! LAYOUT_TOP=$$unit LAYOUT_NETLIST=$$synth/$${unit}_net.v $(PNR_RUN) > $$work/pnr_run.log 2>&1; then \
	    tail -n 30 $$work/pnr_run.log; \
	    echo "FAIL $$unit: layout flow failed"; \
	    failed="$$failed $$unit"; \
	    continue; \
	  fi; \
	  echo $$digest > $$work/sources.sha256; \
	  python3 syn/check_layout.py $$work --design $$unit | tee $$work/check.txt \
	    || failed="$$failed $$unit"; \
	done; \
	[[ -z "$$failed" ]] || { echo "layout failed:$$failed"; exit 1; }

pnr-top: top-netlist
	rm -rf $(BUILD)/pnr/$(LAYOUT_TOP)
	mkdir -p $(BUILD)/pnr/$(LAYOUT_TOP)
	@digest=$$($(call digest,$(LAYOUT_SOURCES))); \
	LAYOUT_TOP=$(LAYOUT_TOP) LAYOUT_NETLIST=$(LAYOUT_NETLIST) $(PNR_RUN) \
	  && echo $$digest > $(BUILD)/pnr/$(LAYOUT_TOP)/sources.sha256
	python3 syn/check_layout.py $(BUILD)/pnr/$(LAYOUT_TOP) --design $(LAYOUT_TOP) \
		| tee $(BUILD)/pnr/$(LAYOUT_TOP)/check.txt

# Each routed unit against its RTL. Only a proof passes, and only on the layout of the
# sources of this tree.
equiv:
	@failed=""; \
	digest=$$($(call digest,$(LAYOUT_SOURCES))); \
	for unit in $(UNITS); do \
	  log=$(BUILD)/equiv/$$unit/routed_run.log; \
	  mkdir -p $(BUILD)/equiv/$$unit; \
	  if [[ "$$(cat $(BUILD)/pnr/$$unit/sources.sha256 2>/dev/null)" != "$$digest" ]]; then \
	    echo "FAIL $$unit: no finished layout of the sources of this tree, run make pnr"; \
	    failed="$$failed $$unit"; \
	  elif $(EQUIV_RUN) $(BUILD)/pnr/$$unit/results/asap7/$$unit/base/6_final.v routed $$unit \
	      $$(grep -E "^$$unit( |$$)" $(UNIT_LIST) | cut -s -d' ' -f2-) > $$log 2>&1; then \
	    echo "PASS $$unit"; \
	  else \
	    tail -n 10 $$log; \
	    echo "FAIL $$unit"; \
	    failed="$$failed $$unit"; \
	  fi; \
	done; \
	[[ -z "$$failed" ]] || { echo "equivalence failed:$$failed"; exit 1; }

# Synthesis's netlist of the whole top is checked alone with EQUIV_NETLIST=$(BUILD)/synth/rsp_top_net.v EQUIV_NAME=synth.
EQUIV_NETLIST ?= $(ROUTED_NETLIST)
EQUIV_NAME ?= routed
ifeq ($(EQUIV_NETLIST),$(ROUTED_NETLIST))
EQUIV_RECORD = $(BUILD)/pnr/$(LAYOUT_TOP)/sources.sha256
EQUIV_SOURCES = $(LAYOUT_SOURCES)
else
EQUIV_RECORD = $(dir $(EQUIV_NETLIST))sources.sha256
EQUIV_SOURCES = $(SYNTH_SOURCES)
endif

equiv-top:
	@[[ "$$(cat $(EQUIV_RECORD) 2>/dev/null)" == "$$($(call digest,$(EQUIV_SOURCES)))" ]] \
		|| { echo "$(EQUIV_NETLIST) was not made from the sources of this tree"; exit 1; }
	$(EQUIV_RUN) $(EQUIV_NETLIST) $(EQUIV_NAME)

# NETLIST SIMULATION (outside CI)
# Synthesis's netlist with the PDK's cell models and the macro models of syn/models.
NETLIST_TEST ?= ring_sync
NETLIST_SEED ?= 1
NETLIST_NODES ?= 4
CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_RVT_*.v)) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
MACRO_MODELS = $(sort $(wildcard syn/models/*.sv))
RTL_PACKAGES = $(shell grep -E '_pkg\.sv$$' $(TOP_F))
NETLIST_SOURCES = $(RTL_PACKAGES) $(CELL_MODELS) $(MACRO_MODELS) $(LAYOUT_NETLIST)

# The cover-point collectors and the generator time check bind to signals inside the
# design that a flat netlist no longer has.
netlist-test: top-netlist
	mkdir -p $(BUILD)/netlist
	grep -v -e 'rsp_cov_' -e 'rsp_gen_time_check' $(TB_F) > $(BUILD)/netlist/tb.f
	$(NETLIST_SIM_RUN) $(NETLIST_SOURCES) -f $(BUILD)/netlist/tb.f --top tb_top -GNUM_NODES=$(NETLIST_NODES) +test=$(NETLIST_TEST) \
		+seed=$(NETLIST_SEED) $(SIM_SEED) $(NETLIST_SEED) +rundir=$(BUILD)/netlist/$(NETLIST_TEST) \
		| tee $(BUILD)/netlist/$(NETLIST_TEST).log
	grep -q "TEST $(NETLIST_TEST) PASSED" $(BUILD)/netlist/$(NETLIST_TEST).log
	! grep -q "TEST $(NETLIST_TEST) FAILED" $(BUILD)/netlist/$(NETLIST_TEST).log

netlist-reset: top-netlist
	mkdir -p $(BUILD)/netlist
	$(NETLIST_SIM_RUN) $(NETLIST_SOURCES) syn/tests/rsp_netlist_reset_tb.sv \
		--top rsp_netlist_reset_tb | tee $(BUILD)/netlist/reset.log
	grep -Eq '^1 passed, 0 failed' $(BUILD)/netlist/reset.log

signoff: pnr equiv netlist-test netlist-reset

clean:
	rm -rf $(BUILD)
