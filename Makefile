# ============================================================================
# Makefile : lint, elaboration and test targets
# ============================================================================

PYTHON  ?= python3
BUILD   ?= build
JOBS    ?= $(shell nproc)
TOP     := vl_top
RTL_F   := rtl/vl_top.f
MODEL_F := rtl/vl_models.f
MODEL_FILES := $(shell cat $(MODEL_F))
TB_F    := dv/tb.f
TESTS   := dv/cases/tests.txt
ONLY    ?=
UNIT_TESTS := vl_nwt_tb vl_fsc_meas_tb vl_fsc_ctl_tb vl_cap_farrow_tb

include tools/tools.mk
include syn/libs.mk

.PHONY: all lint lint-verilator lint-slang elab test test-model test-header \
        test-sim test-unit test-verilator test-top coverage formal targets synth gls xstart \
        gate-netlist pnr pnr-report mutants mutants-prove tables clean

all: lint test elab

# ----------------------------------------------------------------------------
# Lint of every shipped build
# ----------------------------------------------------------------------------
# The builds are the default, every parameter set of the test list and both
# ends of each range of the specification, NUM_CARRIERS=8 being the default.
# LINT_BUILD names one build as NAME=value words joined by commas, so one
# tool on one build runs as make lint-slang LINT_BUILD=DPD_ORDER=3. JOBS
# builds run side by side, and a build passes when both tools pass.
comma       := ,
LINT_ENDS   := NUM_CARRIERS=1 DPD_ORDER=3 DPD_ORDER=9 DPD_MEMORY=1 DPD_MEMORY=6 \
               CAP_DEPTH=1024 CAP_DEPTH=8192
LINT_BUILD  ?= default
LINT_PARAMS  = $(filter-out default,$(subst $(comma), ,$(LINT_BUILD)))
LINT_LOG     = $(BUILD)/lint/$(subst $(comma),_,$(subst =,,$(LINT_BUILD)))

lint:
	@rm -rf $(BUILD)/lint
	@mkdir -p $(BUILD)/lint
	@start=$$(date +%s); \
	tested=$$($(PYTHON) dv/run_tests.py --list $(TESTS) --builds) || exit 1; \
	printf '%s\n' default $$tested $(LINT_ENDS) | sort -u >$(BUILD)/lint/builds.txt; \
	touch $(BUILD)/lint/failed.txt; \
	xargs -P $(JOBS) -I {} sh -c '$(MAKE) --no-print-directory -k lint-verilator lint-slang \
	    LINT_BUILD=$$1 || echo $$1 >>$(BUILD)/lint/failed.txt' lint {} <$(BUILD)/lint/builds.txt || exit 1; \
	builds=$$(wc -l <$(BUILD)/lint/builds.txt); \
	failed=$$(wc -l <$(BUILD)/lint/failed.txt); \
	echo "lint: $$((builds - failed)) passed, $$failed failed, $$(( $$(date +%s) - start )) s"; \
	[ $$failed -eq 0 ]

lint-verilator:
	@mkdir -p $(BUILD)/lint
	@verilator --lint-only -Wall --top-module $(TOP) $(addprefix -G,$(LINT_PARAMS)) \
	    rtl/vl_lint.vlt -f $(RTL_F) -f $(MODEL_F) >$(LINT_LOG).verilator.log 2>&1 \
	  && echo "$(LINT_BUILD): Verilator passed" \
	  || { cat $(LINT_LOG).verilator.log; echo "$(LINT_BUILD): Verilator failed"; exit 1; }

lint-slang:
	@mkdir -p $(BUILD)/lint
	@slang --top $(TOP) -Wextra -Werror $(addprefix -G ,$(LINT_PARAMS)) \
	    -f $(RTL_F) -f $(MODEL_F) >$(LINT_LOG).slang.log 2>&1 \
	  && echo "$(LINT_BUILD): slang passed" \
	  || { cat $(LINT_LOG).slang.log; echo "$(LINT_BUILD): slang failed"; exit 1; }

# ----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# ----------------------------------------------------------------------------
elab:
	$(ELAB_CMD) $(RTL_F)

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test: test-model test-header test-unit test-top

# The top-level list in the simulator and in Verilator from one pool of JOBS
# jobs, so that the Verilator builds overlap the simulator runs
test-top:
	$(PYTHON) dv/run_tests.py --list $(TESTS) --out $(BUILD)/sim -j $(JOBS) \
	    --sim '$(SIM_TEMPLATE)' --sim-random-init '$(SIM_RANDOM_INIT)' \
	    --sim-define '$(SIM_DEFINE)' \
	    --verilator --verilator-out $(BUILD)/verilator --coverage $(if $(ONLY),--only $(ONLY))

test-model:
	$(PYTHON) -m pytest -q dv/model/test_model.py dv/model/test_cfr_figures.py

# The header check reads the bits that a sweep of the register unit stores
# and returns in two builds, the second setting the BUILD bits that the
# default leaves clear. A sweep that fails leaves an incomplete log.
header_define = $(subst {name},$(1),$(subst {value},$(2),$(SIM_DEFINE)))
header_sim    = $(subst {flist},dv/unit/vl_reg_bits_tb.f,$(subst {top},vl_reg_bits_tb,$(subst {seed},1,$(subst {defines},$(1),$(subst {plusargs},,$(SIM_TEMPLATE))))))
HEADER_SECOND = $(call header_define,TB_NUM_CARRIERS,7) $(call header_define,TB_DPD_ORDER,9) \
                $(call header_define,TB_DPD_MEMORY,3) $(call header_define,TB_CAP_DEPTH,2048)

test-header:
	@mkdir -p $(BUILD)/header
	@status=0; \
	$(call header_sim,) >$(BUILD)/header/vl_reg_bits_default.log 2>&1 || status=1; \
	$(call header_sim,$(HEADER_SECOND)) >$(BUILD)/header/vl_reg_bits_second.log 2>&1 || status=1; \
	[ $$status -eq 0 ] || echo "register sweep failed, logs in $(BUILD)/header"; \
	$(PYTHON) dv/check_header.py --bits $(BUILD)/header/vl_reg_bits_default.log \
	    --bits $(BUILD)/header/vl_reg_bits_second.log && [ $$status -eq 0 ]

test-sim:
	$(PYTHON) dv/run_tests.py --list $(TESTS) --out $(BUILD)/sim -j $(JOBS) $(if $(ONLY),--only $(ONLY)) \
	    --sim '$(SIM_TEMPLATE)' --sim-random-init '$(SIM_RANDOM_INIT)' \
	    --sim-define '$(SIM_DEFINE)'

# Unit testbenches, one per top, each with its own file list dv/unit/TOP.f.
# A run that exits nonzero without a failed test line counts as one failure.
# Each top runs twice: from a random initial state of the unit under test,
# named TOP without _tb, into TOP.log, and with no initial-state option, every
# variable starting at X, into TOP_xstart.log.
UNIT_SIM  = $(subst {flist},dv/unit/$$top.f,$(subst {top},$$top,$(subst {seed},1,$(subst {defines},,$(subst {plusargs},,$(SIM_TEMPLATE))))))
UNIT_INIT = $(subst {seed},1,$(subst vl_top,$${top%_tb},$(SIM_RANDOM_INIT)))

# Unit runs take no plusargs, so the fair-share control testbench reads its
# vectors from this fixed path whatever BUILD is
FSC_CTL_VECTORS := build/unit/vl_fsc_ctl_vectors.txt

$(FSC_CTL_VECTORS): dv/unit/vl_fsc_ctl_vectors.py
	@mkdir -p $(@D)
	$(PYTHON) $< --out $@

test-unit: $(FSC_CTL_VECTORS)
	@mkdir -p $(BUILD)/unit
	@passed=0; failed=0; \
	for top in $(UNIT_TESTS); do \
	  for state in random xstart; do \
	    if [ $$state = random ]; then \
	      log=$(BUILD)/unit/$$top.log; init="$(UNIT_INIT)"; \
	    else \
	      log=$(BUILD)/unit/$${top}_xstart.log; init=; \
	    fi; \
	    start=$$(date +%s); \
	    $(UNIT_SIM) $$init >$$log 2>&1; \
	    status=$$?; \
	    grep -E '^TEST ' $$log; \
	    echo "$$top $$state: exit $$status, $$(( $$(date +%s) - start )) s, log $$log"; \
	    pass=$$(grep -cE '^TEST .* PASS$$' $$log); \
	    fail=$$(grep -cE '^TEST .* FAIL$$' $$log); \
	    if [ $$status -ne 0 ] && [ $$fail -eq 0 ]; then fail=1; fi; \
	    passed=$$((passed + pass)); \
	    failed=$$((failed + fail)); \
	  done; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

# The Verilator run always collects RTL coverage, so that make coverage only
# merges and judges the files it left in each test folder
test-verilator:
	$(PYTHON) dv/run_tests.py --list $(TESTS) --out $(BUILD)/verilator -j $(JOBS) $(if $(ONLY),--only $(ONLY)) \
	    --verilator --coverage

# ----------------------------------------------------------------------------
# Coverage of the last test-verilator run
# ----------------------------------------------------------------------------
coverage:
	$(PYTHON) dv/coverage_report.py --list $(TESTS) --runs $(BUILD)/verilator \
	    --out $(BUILD)/coverage

# ----------------------------------------------------------------------------
# Long target measurements, outside CI
# ----------------------------------------------------------------------------
targets:
	$(PYTHON) dv/run_tests.py --list dv/cases/targets.txt --out $(BUILD)/targets -j $(JOBS) \
	    --sim '$(SIM_TEMPLATE)' --sim-random-init '$(SIM_RANDOM_INIT)' \
	    --sim-define '$(SIM_DEFINE)'

# ----------------------------------------------------------------------------
# Synthesis and timing of the default build at the slow corner
# ----------------------------------------------------------------------------
synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(BUILD)/synth
	$(SYNTH_CMD) $(BUILD)/synth syn/vl_top.sdc $(RTL_F) $(JOBS) $(ASAP7_SLOW_LIBS) $(ASAP7_MACRO_LIBS) \
	    > $(BUILD)/synth/synth.log 2>&1 || { tail -n 20 $(BUILD)/synth/synth.log; exit 1; }
	cat $(BUILD)/synth/summary.txt

# ----------------------------------------------------------------------------
# Formal proofs at small sizes, one line per property
# ----------------------------------------------------------------------------
formal:
	$(PYTHON) scripts/formal.py --list dv/formal/proofs.txt --out $(BUILD)/formal -j $(JOBS)

# ----------------------------------------------------------------------------
# Gate-level runs of the synthesized netlist, outside CI
# ----------------------------------------------------------------------------
# Both runs take the netlist that make synth left in BUILD and fail without it.
GLS_NETLIST  = $(BUILD)/synth/vl_top.v
GLS_TEST     = cfr8 regs reset_mid
GLS_TIMEOUT  = 3600

gate-netlist:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -s $(GLS_NETLIST) || { echo "no netlist $(GLS_NETLIST), run make synth first"; exit 1; }

gls: gate-netlist
	$(PYTHON) dv/run_tests.py --list $(TESTS) --only $(GLS_TEST) --out $(BUILD)/gls -j 1 \
	    --tb-list dv/gate/vl_gls.f --sim '$(GLS_SIM_TEMPLATE)' \
	    --sim-define '$(SIM_DEFINE)' --timeout $(GLS_TIMEOUT)

# The run passes only on exit 0 with its result line, so a compile error, a
# missing cell model or a failed assertion each fail it.
xstart: gate-netlist
	@mkdir -p $(BUILD)/xstart
	@start=$$(date +%s); \
	$(XSTART_SIM) > $(BUILD)/xstart/sim.log 2>&1; \
	status=$$?; \
	grep -E '^TEST ' $(BUILD)/xstart/sim.log; \
	echo "xstart: exit $$status, $$(( $$(date +%s) - start )) s, log $(BUILD)/xstart/sim.log"; \
	[ $$status -eq 0 ] && grep -qE '^TEST xstart PASS$$' $(BUILD)/xstart/sim.log

# ----------------------------------------------------------------------------
# Layout and equivalence, unit by unit, outside CI
# ----------------------------------------------------------------------------
# Each run is UNIT-SIZE. A reduced size lists its parameters in
# PNR_PARAMS_UNIT-SIZE as NAME=VALUE words. Every run is attempted before the
# report gives the verdict. PNR_PARALLEL runs start side by side, each with
# JOBS threads.
PNR_RUNS     ?= vl_cap-default vl_nwt-default vl_fsc-default vl_act-default \
                vl_cpg-default vl_reg-default vl_seq-default vl_pk-default
PNR_PARALLEL ?= 1
PNR_DIRS      = $(addprefix $(BUILD)/pnr/,$(PNR_RUNS))

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@status=0; \
	printf '%s\n' $(PNR_RUNS) | \
	  xargs -P $(PNR_PARALLEL) -I {} $(MAKE) --no-print-directory pnr-{} || status=1; \
	$(PYTHON) scripts/pnr_report.py $(PNR_DIRS) || status=1; \
	exit $$status

pnr-report:
	$(PYTHON) scripts/pnr_report.py $(PNR_DIRS)

pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(PNR_UNIT_CMD) $(BUILD)/pnr/$* $(firstword $(subst -, ,$*)) $(lastword $(subst -, ,$*)) \
	    $(JOBS) $(PNR_PARAMS_$*)

# ----------------------------------------------------------------------------
# Mutants: deliberate one-line faults, each run on a copy of the tree
# ----------------------------------------------------------------------------
mutants:
	$(PYTHON) scripts/mutants.py run --out $(BUILD)/mutants --jobs $(JOBS) -- \
	    $(PYTHON) dv/run_tests.py --list $(TESTS) -j 1 \
	    --sim '$(SIM_TEMPLATE)' --sim-random-init '$(SIM_RANDOM_INIT)' \
	    --sim-define '$(SIM_DEFINE)'

# ----------------------------------------------------------------------------
# Constant tables
# ----------------------------------------------------------------------------
tables:
	$(PYTHON) scripts/gen_tables.py

clean:
	rm -rf $(BUILD)

mutants-prove:
	$(PYTHON) scripts/mutants.py prove --out $(BUILD)/mutants-prove --jobs $(JOBS)
