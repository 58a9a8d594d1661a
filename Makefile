include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include dv/tests.mk

# BUILDS AND SOURCES
BUILD ?= large small
TOP ?= ihn_top
# RTL_ROOT may point at a copy of rtl/ whose file lists name the copy's files
RTL_ROOT ?= rtl
FILELIST_large ?= $(RTL_ROOT)/ihn_large.f
FILELIST_small ?= $(RTL_ROOT)/ihn_small.f
CHECKERS := $(sort $(wildcard dv/checkers/*.sv))
ASAP7_MODELS := $(RTL_ROOT)/lib/sim/ihn_asap7_models.f
ASAP7_MODEL_FILES = $(shell cat $(ASAP7_MODELS))
ASAP7_DEFINE := IHN_ASAP7

BUILD_DIR := build
TEST_DIR := $(BUILD_DIR)/test
MODEL_DIR := $(BUILD_DIR)/model

# OPEN TOOLS
VERILATOR ?= verilator
SLANG ?= slang
RUMUR ?= rumur
CC := cc
MODEL_CFLAGS := -O2 -mcx16 -pthread

# Width casts in parameterized code are useless only for some parameter values
SLANG_FLAGS := -Wextra -Wno-useless-cast -Werror
VERILATOR_LINT_FLAGS := --lint-only -Wall lint/verilator.vlt

# TEST OPTIONS
# SIM selects the simulator: default (the team simulator) or verilator.
SIM ?= default
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 600
MODEL_TIMEOUT ?= 300
PASS_LINE := TEST PASSED
MISSED_LINE := TEST MISSED ITS TARGET ONLY
VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--timescale 1ns/1ps --x-assign unique --x-initial unique
# C++ compiles at once in each Verilator build of make test SIM=verilator
VERILATOR_BUILD_JOBS ?= 1
# C++ optimization of those builds in place of Verilator's own (say -O0)
VERILATOR_BUILD_OPT ?=

MODEL_SRC_DIR ?= model
MODELS ?= $(MODEL_SRC_DIR)/ihn_msg.m $(MODEL_SRC_DIR)/ihn_pipe.m

.PHONY: all ci ci-targets tools-check lint elab test test-runs test-batches model synth pnr pnr-gates verilator-faults clean FORCE
.DELETE_ON_ERROR:

all: ci

# The test summary is repeated last, so that it closes the output of a passing run.
# Its closing line counts as failed every run that fails CI. The runs of tests
# marked known that missed only their targets are counted on the line before it.
CI_TARGETS := lint test elab mutants coverage formal
ci: $(CI_TARGETS)
	@cat $(TEST_DIR)/summary.txt

ci-targets:
	@echo $(CI_TARGETS)

# Every command that lint, test and elab call (the simulator builds DPI C with cc)
CI_COMMANDS = $(VERILATOR) $(SLANG) $(firstword $(SIM_RUN)) $(firstword $(ELAB_LINT)) $(CC) \
	timeout awk grep python3 shuf eqy yosys $(SBY) yosys-abc yosys-smtbmc yices-smt2

tools-check:
	@missing=0; for command in $(CI_COMMANDS); do \
		command -v $$command > /dev/null 2>&1 || { echo "error: $$command is not installed" >&2; missing=1; }; \
	done; exit $$missing

# LINT
# The bound checkers are linted by slang only, because Verilator reports every
# disable iff on the reset as a synchronous use of an asynchronous reset.
lint: $(addprefix lint-,$(BUILD))

lint-%: FORCE
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) --top-module $(TOP) -f $(FILELIST_$*)
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) --top-module $(TOP) -D$(ASAP7_DEFINE) \
		-f $(FILELIST_$*) -f $(ASAP7_MODELS)
	$(SLANG) $(SLANG_FLAGS) --top $(TOP) -f $(FILELIST_$*) $(CHECKERS)
	$(SLANG) $(SLANG_FLAGS) --top $(TOP) -D$(ASAP7_DEFINE) -f $(FILELIST_$*) \
		-f $(ASAP7_MODELS) $(CHECKERS)

# ELABORATION
elab: $(addprefix elab-,$(BUILD))

elab-%: FORCE
	$(ELAB_LINT) $(ELAB_TOP) $(TOP) $(ELAB_FILELIST) $(FILELIST_$*)
	$(ELAB_LINT) $(ELAB_TOP) $(TOP) $(ELAB_DEFINE) $(ASAP7_DEFINE) \
		$(addprefix $(ELAB_MACRO_MODEL) ,$(ASAP7_MODEL_FILES)) $(ELAB_FILELIST) $(FILELIST_$*)

# TESTS
# Every run of a test of the selected builds leaves its log and a result word
# (pass, missed, fail, timeout or norun) under $(TEST_DIR). A run passes only
# when the simulator exits 0 and the testbench printed its pass line, and is
# missed when the simulator exits 0 and the testbench printed the line of a run
# whose only fault was a missed target.
# SEEDS=ci runs the first seed of every test, or the seeds of NAME.ci_seeds
# where a test gives them, with the plusargs of NAME.ci_plusargs added, and no
# run of a test with NAME.ci := no, to keep CI within its processor time on two
# cores; SEEDS=all runs every seed of every
# test. It is ci for make ci and all
# for make test. The runs that CI leaves to make test are counted in its summary.
SEEDS ?= $(if $(filter ci all,$(or $(MAKECMDGOALS),all)),ci,all)
ifeq ($(filter ci all,$(SEEDS)),)
$(error SEEDS must be ci or all)
endif
# A top-level test of the large build that has a small-build twin (NAME_small)
# runs in CI on the small build alone, but for the tests of CI_LARGE_TESTS,
# which carry the large build's traffic in CI. make test runs both builds.
ci_twin_left = $(and $($(1).bench),$(filter large,$($(1).build)),$(filter $(1)_small,$(TESTS)),$(filter-out $(CI_LARGE_TESTS),$(1)))
ci_seeds = $(if $(or $(filter no,$($(1).ci)),$(call ci_twin_left,$(1))),,$(or $($(1).ci_seeds),$(firstword $($(1).seeds))))
test_seeds = $(if $(filter ci,$(SEEDS)),$(call ci_seeds,$(1)),$($(1).seeds))

SELECTED_TESTS := $(foreach t,$(TESTS),$(if $(filter $($(t).build),$(BUILD)),$(t)))
SKIPPED_TESTS := $(filter-out $(SELECTED_TESTS),$(TESTS))
RUNS := $(foreach t,$(SELECTED_TESTS),$(addprefix $(t)@,$(call test_seeds,$(t))))
SKIPPED_RUNS := $(foreach t,$(SKIPPED_TESTS),$(call test_seeds,$(t)))
LEFT_TO_TEST_RUNS := $(if $(filter ci,$(SEEDS)),$(foreach t,$(SELECTED_TESTS),\
	$(filter-out $(call ci_seeds,$(t)),$($(t).seeds))))
RESULTS := $(foreach r,$(RUNS),$(TEST_DIR)/$(subst @,_,$(r)).result)

ifneq ($(filter test ci,$(MAKECMDGOALS))$(if $(MAKECMDGOALS),,all),)
$(foreach t,$(TESTS),\
	$(if $(filter large small,$($(t).build)),,$(error test $(t): build must be large or small))\
	$(if $($(t).bench),\
		$(if $(filter $($(t).bench),$(BENCHES)),,$(error test $(t): no bench $($(t).bench)))\
		$(if $($(t).test),,$(error test $(t): no test module))\
		$(if $($(t).top)$($(t).files)$($(t).defines),$(error test $(t): a bench test sets no top, files or defines)),\
		$(if $($(t).top),,$(error test $(t): no top module)))\
	$(if $($(t).seeds),,$(error test $(t): no seeds)))
endif
ifeq ($(filter default verilator,$(SIM)),)
$(error SIM must be default or verilator)
endif

# BENCHES OF THE TOP-LEVEL TESTS
# Every test of a bench and build runs the same compile: the bench's files, the
# test modules of every test of dv/tests.mk on that bench and build (whatever
# TESTS selects), and the top module tb_run that make writes for them.
BENCH_TOP := tb_run
BENCH_TESTS = $(patsubst %.bench,%,$(filter %.bench,$(.VARIABLES)))
bench_modules = $(sort $(foreach t,$(BENCH_TESTS),$(if $(and $(filter $(1),$($(t).bench)),$(filter $(2),$($(t).build))),$($(t).test))))
bench_top_file = $(TEST_DIR)/bench/$(1)_$(2).sv
BENCH_KEYS := $(sort $(foreach t,$(SELECTED_TESTS),$(if $($(t).bench),$($(t).bench)@$($(t).build))))

# Top module, files, defines and plusargs of test $(1)
test_top = $(if $($(1).bench),$(BENCH_TOP),$($(1).top))
test_files = $(if $($(1).bench),$($($(1).bench).files) \
	$(patsubst %,dv/tests/%.sv,$(call bench_modules,$($(1).bench),$($(1).build))) \
	$(call bench_top_file,$($(1).bench),$($(1).build)),$($(1).files))
test_defines = $(if $($(1).bench),$($($(1).bench).defines),$($(1).defines))
# CI runs add NAME.ci_plusargs, and coverage runs take the plusargs of make test
bench_plusargs = $(if $($(1).bench),+test=$($(1).test) $($(1).plusargs))
test_plusargs = $(call bench_plusargs,$(1)) $(if $(filter ci,$(SEEDS)),$($(1).ci_plusargs))
# Tests that share a compile share its folder
test_build_key = $(if $($(1).bench),$($(1).bench)_$($(1).build),$(1))

# Sources of test $(1), after the option $(2) that names a file list. Files of
# the test under rtl/ are taken from RTL_ROOT.
test_sources = $(2) $(FILELIST_$($(1).build)) $(CHECKERS) \
	$(foreach f,$(patsubst rtl/%,$(RTL_ROOT)/%,$(call test_files,$(1))),$(if $(filter %.f,$(f)),$(2) $(f),$(f)))
test_timeout = $(or $($(1).timeout),$(TEST_TIMEOUT))

# The top module of bench $(1) on build $(2). It stops a run whose +test names
# no test of the bench, and is rewritten only when its text changes.
define bench_top_rule
$(call bench_top_file,$(1),$(2)): FORCE
	@mkdir -p $$(@D)
	@{ echo '// Generated by the test rules of the Makefile: bench $(1), $(2) build'; \
	  echo 'module $(BENCH_TOP);'; \
	  echo '  import ihn_tb_pkg::*;'; \
	  echo '  tb_top u_tb ();'; \
	  $(foreach m,$(call bench_modules,$(1),$(2)),echo '  $(m) u_$(m) ();';) \
	  echo '  initial begin'; \
	  echo '    if (!($(foreach m,$(call bench_modules,$(1),$(2)),test_selected("$(m)") ||) 1'"'"'b0))'; \
	  echo '      $$$$fatal(1, "+test=NAME must name a test module of this bench");'; \
	  echo '  end'; \
	  echo 'endmodule'; } > $$@.tmp
	@if cmp -s $$@.tmp $$@; then rm -f $$@.tmp; else mv $$@.tmp $$@; fi
endef

$(foreach k,$(BENCH_KEYS),$(eval $(call bench_top_rule,$(firstword $(subst @, ,$(k))),$(lastword $(subst @, ,$(k))))))

# Classify a finished run from rc, its log and whether it ran
define classify
	if [ "$$rc" = 124 ]; then result=timeout; \
	elif [ "$$ran" != yes ]; then result=norun; \
	elif [ "$$rc" = 0 ] && grep -q '^$(PASS_LINE)' "$$log"; then result=pass; \
	elif [ "$$rc" = 0 ] && grep -q '^$(MISSED_LINE)' "$$log"; then result=missed; \
	else result=fail; fi; \
	echo "$$result" > $(TEST_DIR)/$(1)_$(2).result; \
	echo "$$result: $(1) seed $(2) ($$log)"
endef

# Run test $(1) with seed $(2) in the team simulator
define run_default
	@mkdir -p $(TEST_DIR)
	@log=$(TEST_DIR)/$(1)_$(2).log; status=$(TEST_DIR)/$(1)_$(2).status; rm -f "$$status"; \
	timeout $(call test_timeout,$(1)) $(SIM_RUN) $(SIM_TIMESCALE) \
		$(addprefix $(SIM_DEFINE),$(call test_defines,$(1))) \
		$(call test_sources,$(1),$(SIM_FILELIST)) \
		$(SIM_TOP) $(call test_top,$(1)) $(SIM_SEED) $(2) $(call test_plusargs,$(1)) \
		$(if $($(1).dut),$(call SIM_RANDOM_INIT,$(2),$($(1).dut))) \
		$(call SIM_STATUS,$$status) > "$$log" 2>&1; rc=$$?; \
	ran=no; [ -f "$$status" ] && case " $(SIM_STATUS_RAN) " in \
		*" $$(awk 'NR==1{print $$1}' "$$status") "*) ran=yes;; esac; \
	$(call classify,$(1),$(2))
endef

# Build test $(1) once in Verilator (a top-level test with the other tests of
# its bench and build), then run seed $(2) from a random start state
verilator_dir = $(TEST_DIR)/verilator/$(call test_build_key,$(1))
verilator_binary = $(call verilator_dir,$(1))/V$(call test_top,$(1))

define run_verilator
	@mkdir -p $(TEST_DIR)
	@log=$(TEST_DIR)/$(1)_$(2).log; \
	if [ -x $(call verilator_binary,$(1)) ]; then \
		timeout $(call test_timeout,$(1)) $(call verilator_binary,$(1)) $(call test_plusargs,$(1)) \
			+verilator+seed+$(2) +verilator+rand+reset+2 > "$$log" 2>&1; rc=$$?; ran=yes; \
	else \
		echo "the Verilator build of $(1) failed, see $(call verilator_dir,$(1)).log" > "$$log"; \
		rc=1; ran=no; \
	fi; \
	$(call classify,$(1),$(2))
endef

# The Verilator build of test $(1), once for each unit test and for each bench and build
define verilator_build_rule
$(call verilator_binary,$(1)): FORCE $(if $($(1).bench),$(call bench_top_file,$($(1).bench),$($(1).build)))
	@mkdir -p $(call verilator_dir,$(1))
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) --build-jobs $(VERILATOR_BUILD_JOBS) \
		$(if $(VERILATOR_BUILD_OPT),$(foreach v,OPT_FAST OPT_SLOW OPT_GLOBAL,-MAKEFLAGS $(v)=$(VERILATOR_BUILD_OPT))) \
		$(addprefix -D,$(call test_defines,$(1))) \
		$(call test_sources,$(1),-f) --top-module $(call test_top,$(1)) \
		-Mdir $(call verilator_dir,$(1)) > $(call verilator_dir,$(1)).log 2>&1 \
		|| { echo "Verilator build of $(call test_build_key,$(1)) failed"; rm -f $$@; }
endef

define test_rules
$(foreach s,$(call test_seeds,$(1)),$(TEST_DIR)/$(1)_$(s).result): FORCE \
		$(if $($(1).bench),$(call bench_top_file,$($(1).bench),$($(1).build))) \
		$(if $(filter verilator,$(SIM)),$(call verilator_binary,$(1)))
	$$(call run_$(SIM),$(1),$$(patsubst $(TEST_DIR)/$(1)_%.result,%,$$@))
endef

$(foreach t,$(SELECTED_TESTS),$(eval $(call test_rules,$(t))))

# BATCHES OF THE TOP-LEVEL TESTS
# In the team simulator, make test runs the top-level tests of one bench, build,
# seed and random start state as one batch: one compile, then one run per test.
# Batches run one after another, each with JOBS runs at once, the tests with the
# longest time limit first, and every run of a batch has the longest limit of
# its runs. A run's log and result are those of a single run. TEST_BATCH=no
# runs every test on its own.
TEST_BATCH ?= yes
batch_key = $($(1).bench)_$($(1).build)_$(2)_$(or $($(1).dut),all)
BATCHED := $(if $(and $(filter default,$(SIM)),$(filter yes,$(TEST_BATCH)),$(SIM_BATCH)),yes)
BATCH_RUNS := $(if $(BATCHED),$(foreach r,$(RUNS),$(if $($(firstword $(subst @, ,$(r))).bench),$(r))))
SINGLE_RUNS := $(filter-out $(BATCH_RUNS),$(RUNS))
BATCH_DIR := $(TEST_DIR)/batch
BATCH_KEYS := $(sort $(foreach r,$(BATCH_RUNS),$(call batch_key,$(firstword $(subst @, ,$(r))),$(lastword $(subst @, ,$(r))))))
# Runs of batch $(1), the longest time limit first
batch_runs = $(shell printf '%s %s\n' $(foreach r,$(BATCH_RUNS),$(if $(filter $(1),$(call batch_key,$(firstword $(subst @, ,$(r))),$(lastword $(subst @, ,$(r))))),\
	$(call test_timeout,$(firstword $(subst @, ,$(r)))) $(r))) | sort -s -k1,1nr | cut -d' ' -f2)

# Batch $(1): its first test $(2) gives the bench and build, $(3) the seed
define batch_rule
$(BATCH_DIR)/$(1).done: FORCE $(call bench_top_file,$($(2).bench),$($(2).build))
	@rm -rf $(BATCH_DIR)/$(1); mkdir -p $(BATCH_DIR)/$(1)
	@: > $(BATCH_DIR)/$(1)/rows.txt
	@$$(foreach r,$$(BATCH_ORDER_$(1)),echo '$$(strip $$(call test_plusargs,$$(firstword $$(subst @, ,$$(r)))))' >> $(BATCH_DIR)/$(1)/rows.txt;)
	@$(SIM_BATCH) $(SIM_TIMESCALE) $(addprefix $(SIM_DEFINE),$(call test_defines,$(2))) \
		$(call test_sources,$(2),$(SIM_FILELIST)) $(SIM_TOP) $(BENCH_TOP) $(SIM_SEED) $(3) \
		$(if $($(2).dut),$(call SIM_RANDOM_INIT,$(3),$($(2).dut))) \
		$(SIM_BATCH_ROWS) $(BATCH_DIR)/$(1)/rows.txt $(SIM_BATCH_OUT) $(BATCH_DIR)/$(1)/out \
		$(SIM_BATCH_JOBS) $(JOBS) $(SIM_BATCH_TIMEOUT) $$(call test_timeout,$$(firstword $$(subst @, ,$$(firstword $$(BATCH_ORDER_$(1)))))) \
		> $(BATCH_DIR)/$(1)/batch.log 2>&1 || true
	@row=0; for run in $$(BATCH_ORDER_$(1)); do \
		name=$$$${run%@*}; seed=$$$${run##*@}; log=$(TEST_DIR)/$$$${name}_$$$${seed}.log; \
		set -- $$$$($(SIM_BATCH_ROW) $(BATCH_DIR)/$(1)/out $$$$row "$$$$log"); rc=$$$$1; ran=$$$$2; \
		$$(call classify_batch); row=$$$$((row + 1)); \
	done
	@touch $$@
endef

# Classify a run of a batch, as classify does a single run
define classify_batch
	if [ "$$rc" = 124 ]; then result=timeout; \
		elif [ "$$ran" != yes ]; then result=norun; \
		elif [ "$$rc" = 0 ] && grep -q '^$(PASS_LINE)' "$$log"; then result=pass; \
		elif [ "$$rc" = 0 ] && grep -q '^$(MISSED_LINE)' "$$log"; then result=missed; \
		else result=fail; fi; \
		echo "$$result" > $(TEST_DIR)/$${name}_$${seed}.result; \
		echo "$$result: $$name seed $$seed ($$log)"
endef

$(foreach k,$(BATCH_KEYS),$(eval BATCH_ORDER_$(k) := $(call batch_runs,$(k))))
$(foreach k,$(BATCH_KEYS),$(eval $(call batch_rule,$(k),$(firstword $(subst @, ,$(firstword $(BATCH_ORDER_$(k))))),$(lastword $(subst @, ,$(firstword $(BATCH_ORDER_$(k))))))))
# One build rule for each folder of Verilator builds
VERILATOR_BUILD_TESTS := $(foreach k,$(sort $(foreach t,$(SELECTED_TESTS),$(call test_build_key,$(t)))),\
	$(firstword $(foreach t,$(SELECTED_TESTS),$(if $(filter $(k),$(call test_build_key,$(t))),$(t)))))
$(foreach t,$(VERILATOR_BUILD_TESTS),$(eval $(call verilator_build_rule,$(t))))

test:
	@mkdir -p $(TEST_DIR)
	@rm -f $(RESULTS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) test-runs SEEDS=$(SEEDS) || true
	$(if $(BATCH_KEYS),@$(MAKE) --no-print-directory -k -j1 test-batches SEEDS=$(SEEDS) || true)
	@passed=0; known=0; broken=0; \
	for run in $(RUNS); do \
		name=$${run%@*}; seed=$${run##*@}; file=$(TEST_DIR)/$${name}_$${seed}.result; \
		result=$$(cat "$$file" 2>/dev/null || echo norun); \
		case " $(KNOWN_TESTS) " in *" $$name "*) is_known=yes;; *) is_known=no;; esac; \
		if [ "$$result" = pass ]; then \
			passed=$$((passed + 1)); \
			[ $$is_known = yes ] && echo "known issue now passes: $$name seed $$seed"; \
		elif [ "$$result" = missed ] && [ $$is_known = yes ]; then \
			known=$$((known + 1)); \
			echo "known issue: $$name seed $$seed (missed its target only)"; \
		else \
			broken=$$((broken + 1)); \
			if [ "$$result" = norun ]; then echo "could not run: $$name seed $$seed"; \
			elif [ "$$result" = missed ]; then echo "missed a target, not marked known: $$name seed $$seed"; \
			elif [ $$is_known = yes ]; then echo "known issue failed beyond its target: $$name seed $$seed ($$result)"; fi; \
		fi; \
	done; \
	skipped=$(words $(SKIPPED_RUNS)); \
	left=$(words $(LEFT_TO_TEST_RUNS)); \
	line="$$passed passed, $$broken failed"; \
	[ "$$skipped" -gt 0 ] && line="$$line, $$skipped skipped"; \
	{ [ "$$left" -gt 0 ] && echo "$$left runs of make test are left out of CI (dv/tests.mk)"; \
	  echo "$$known runs of listed known issues missed only their targets (doc/verification.rst)"; \
	  echo "$$line"; } | tee $(TEST_DIR)/summary.txt; \
	[ "$$broken" -eq 0 ]

KNOWN_TESTS := $(foreach t,$(TESTS),$(if $($(t).known),$(t)))

test-runs: $(foreach r,$(SINGLE_RUNS),$(TEST_DIR)/$(subst @,_,$(r)).result)

test-batches: $(addprefix $(BATCH_DIR)/,$(addsuffix .done,$(BATCH_KEYS)))

# VERILATOR FAULTS
# Each file of dv/verilator is a minimal case of a Verilator fault that the
# testbench works around, listed in the known issues of doc/verification.rst.
# Outside CI. A case that prints the pass line shows that the installed Verilator
# has the fault fixed, so that its workaround may go. A case that does not build
# or run fails the target.
VERILATOR_CASES := $(sort $(wildcard dv/verilator/*.sv))
VERILATOR_CASE_DIR := $(BUILD_DIR)/verilator-faults

verilator-faults: FORCE
	@mkdir -p $(VERILATOR_CASE_DIR)
	@rc=0; for source in $(VERILATOR_CASES); do \
		name=$$(basename $$source .sv); log=$(VERILATOR_CASE_DIR)/$$name.log; \
		if ! $(VERILATOR) $(VERILATOR_SIM_FLAGS) $$source --top-module $$name \
			-Mdir $(VERILATOR_CASE_DIR)/$$name > $$log 2>&1; then \
			echo "$$name: build failed, see $$log"; rc=1; continue; fi; \
		$(VERILATOR_CASE_DIR)/$$name/V$$name > $(VERILATOR_CASE_DIR)/$$name.run 2>&1; \
		if grep -q '^$(PASS_LINE)' $(VERILATOR_CASE_DIR)/$$name.run; then \
			echo "$$name: fault no longer seen"; \
		elif grep -q '^TEST FAILED' $(VERILATOR_CASE_DIR)/$$name.run; then \
			echo "$$name: fault seen"; \
		else echo "$$name: no result, see $(VERILATOR_CASE_DIR)/$$name.run"; rc=1; fi; \
	done; exit $$rc

# MODEL CHECKING
# Every model is checked for its invariants and deadlock within MODEL_TIMEOUT seconds.
model: $(patsubst $(MODEL_SRC_DIR)/%.m,$(MODEL_DIR)/%.checked,$(MODELS))

$(MODEL_DIR)/%.checked: $(MODEL_SRC_DIR)/%.m FORCE
	@mkdir -p $(MODEL_DIR)
	$(RUMUR) --output $(MODEL_DIR)/$*.c $<
	$(CC) $(MODEL_CFLAGS) -o $(MODEL_DIR)/$* $(MODEL_DIR)/$*.c
	@rc=0; timeout $(MODEL_TIMEOUT) $(MODEL_DIR)/$* > $(MODEL_DIR)/$*.log 2>&1 || rc=$$?; \
	tail -n 20 $(MODEL_DIR)/$*.log; \
	if [ $$rc = 124 ]; then echo "$*: timed out after $(MODEL_TIMEOUT) s"; exit 1; fi; \
	if [ $$rc != 0 ] || ! grep -q 'No error found' $(MODEL_DIR)/$*.log; then \
		echo "$*: failed, see $(MODEL_DIR)/$*.log"; exit 1; fi
	@touch $@

# SYNTHESIS
# Outside CI. Each build is synthesized for ASAP7 with the register-file macros
# and timed at the slow corner against syn/ihn_top.sdc. The report check fails
# on a missing or unreadable report and on negative setup slack.
SYNTH_BUILD ?= large
SYNTH_DIR := $(BUILD_DIR)/synth
SYNTH_SDC := syn/ihn_top.sdc
SYNTH_THREADS ?= 4

synth: $(addprefix synth-,$(SYNTH_BUILD))

synth-%: FORCE
	$(call synthesize,$*)
	python3 syn/check_synth.py $(SYNTH_DIR)/$*/summary.rpt

# PLACE AND ROUTE
# Outside CI. Both builds are past 40,000 cells, so make pnr lays out the
# small build unit by unit: each unit of PNR_UNITS is synthesized alone and
# laid out by the stock flow with syn/config.mk and syn/ihn_top_layout.sdc.
# The summary of its final reports is checked by syn/check_layout.py, and its
# routed netlist is proved equal to its RTL. The synthesized netlist of the
# whole small build then runs the gate-level tests. Every step runs, and the
# target fails if any step failed. PNR_TOP names the units to lay out in place
# of the list (ihn_top lays out the whole build), and PNR_SYNTH=no lays out
# the netlists of an earlier run.
PNR_BUILD ?= small
PNR_UNITS := ihn_cport ihn_iobridge ihn_xbar ihn_regs ihn_arb ihn_hazard ihn_sf \
	ihn_decide ihn_tracker ihn_snoop ihn_datapath ihn_memif
PNR_TOP ?= $(PNR_UNITS)
PNR_UNIT ?= $(firstword $(PNR_TOP))
PNR_SYNTH ?= yes
PNR_DIR := $(BUILD_DIR)/pnr
PNR_CONFIG := syn/config.mk
PNR_SDC := syn/ihn_top_layout.sdc
PNR_SYNTH_DIR = $(if $(filter $(TOP),$(PNR_UNIT)),$(SYNTH_DIR),$(BUILD_DIR)/synth_$(PNR_UNIT))
pnr_work = $(PNR_DIR)/$(PNR_UNIT)_$(1)
pnr_results = $(call pnr_work,$(1))/results/asap7/$(PNR_UNIT)_$(1)/base
pnr_reports = $(call pnr_work,$(1))/reports/asap7/$(PNR_UNIT)_$(1)/base

pnr: FORCE
	@failed=""; \
	for build in $(PNR_BUILD); do for unit in $(PNR_TOP); do \
		$(MAKE) --no-print-directory pnr-unit-$$build PNR_UNIT=$$unit || failed="$$failed $$unit-$$build"; \
	done; done; \
	$(MAKE) --no-print-directory pnr-gates || failed="$$failed gates"; \
	if [ -n "$$failed" ]; then echo "make pnr failed:$$failed"; exit 1; fi; \
	echo "make pnr passed: $(PNR_TOP) ($(PNR_BUILD)) and the gate-level tests"

# One unit of a build: synthesis, layout, report check and equivalence
pnr-unit-%: FORCE
	@echo "== $(PNR_UNIT) ($*)"
	@failed=""; \
	$(MAKE) --no-print-directory pnr-synth-$* || failed="synthesis"; \
	if [ -z "$$failed" ]; then \
		$(MAKE) --no-print-directory pnr-layout-$* || failed="layout"; fi; \
	if [ -z "$$failed" ]; then \
		$(MAKE) --no-print-directory pnr-check-$* || failed="check"; \
		$(MAKE) --no-print-directory pnr-equiv-$* || failed="$$failed equivalence"; fi; \
	if [ -n "$$failed" ]; then echo "$(PNR_UNIT) ($*) failed: $$failed"; exit 1; fi; \
	echo "$(PNR_UNIT) ($*) passed"

pnr-synth-%: FORCE
ifeq ($(PNR_SYNTH),yes)
	@$(MAKE) --no-print-directory synth-netlist-$* TOP=$(PNR_UNIT) SYNTH_DIR=$(PNR_SYNTH_DIR)
else
	@[ -f $(PNR_SYNTH_DIR)/$*/$(PNR_UNIT).v ] || { echo "no netlist of $* in $(PNR_SYNTH_DIR)/$*"; exit 1; }
endif

# Synthesis alone, without the check of its timing, which make synth makes
synth-netlist-%: FORCE
	$(call synthesize,$*)

pnr-layout-%: FORCE
	rm -rf $(call pnr_work,$*)
	@mkdir -p $(call pnr_work,$*)
	$(call place_and_route,$*,$(call pnr_work,$*),$(PNR_SYNTH_DIR)/$*/$(PNR_UNIT).v,$(call pnr_results,$*),$(PNR_UNIT))

pnr-check-%: FORCE
	python3 syn/check_layout.py $(call pnr_reports,$*)/6_layout_summary.rpt

pnr-equiv-%: FORCE
	$(call check_equivalence,$*,$(call pnr_work,$*)/equivalence,$(call pnr_results,$*)/6_final.v,$(PNR_SYNTH_DIR)/$*/stages,$(PNR_UNIT))

# GATE-LEVEL TESTS
# The synthesized netlist of the small build runs from X: the reset test
# checks that every control output is known once reset ends, and
# tb_top_smoke_small runs as in make test, without the filter backdoor.
GATE_BUILD := small
GATE_DIR := $(BUILD_DIR)/gates
GATE_NETLIST := $(SYNTH_DIR)/$(GATE_BUILD)/$(TOP).v
GATE_PACKAGES := $(shell grep -E '_pkg\.sv|/cfg/' $(FILELIST_$(GATE_BUILD)))
GATE_TESTS := gates_reset gates_smoke_small
gates_reset.top := tb_gates_reset
gates_reset.files := dv/gates/tb_gates_reset.sv
gates_smoke_small.top := $(BENCH_TOP)
gates_smoke_small.files := $(shell cat $(TOP_TB)) dv/tests/tb_top_smoke.sv $(GATE_DIR)/bench.sv
gates_smoke_small.plusargs := +test=tb_top_smoke
GATE_SEED := 1

pnr-gates: FORCE
	$(if $(and $(filter $(GATE_BUILD),$(PNR_BUILD)),$(filter $(TOP),$(PNR_TOP)),$(filter yes,$(PNR_SYNTH))),,@$(MAKE) --no-print-directory synth-netlist-$(GATE_BUILD) TOP=$(TOP))
	@[ -f $(GATE_NETLIST) ] || { echo "no netlist of $(GATE_BUILD) in $(SYNTH_DIR)/$(GATE_BUILD)"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@failed=0; for test in $(GATE_TESTS); do \
		$(MAKE) --no-print-directory $(GATE_DIR)/$$test.result || true; \
		[ "$$(cat $(GATE_DIR)/$$test.result 2>/dev/null)" = pass ] || failed=1; \
	done; exit $$failed

# The smoke test beside the harness, as in its bench
$(GATE_DIR)/bench.sv: FORCE
	@mkdir -p $(GATE_DIR)
	@{ echo '// Generated by the gate-level rules of the Makefile'; \
	  echo 'module $(BENCH_TOP);'; \
	  echo '  tb_top u_tb ();'; \
	  echo '  tb_top_smoke u_tb_top_smoke ();'; \
	  echo 'endmodule'; } > $@

$(GATE_DIR)/%.result: FORCE $(GATE_DIR)/bench.sv
	@mkdir -p $(GATE_DIR)
	@log=$(GATE_DIR)/$*.log; status=$(GATE_DIR)/$*.status; rm -f "$$status"; \
	timeout $(TEST_TIMEOUT) $(SIM_RUN) $(SIM_TIMESCALE) $(GATE_SIM_FLAGS) $(SIM_DEFINE)IHN_TB_NETLIST \
		$(GATE_PACKAGES) $(GATE_NETLIST) $(GATE_CELL_MODELS) $(SIM_FILELIST) $(ASAP7_MODELS) \
		$($*.files) $(SIM_TOP) $($*.top) $(SIM_SEED) $(GATE_SEED) $($*.plusargs) \
		$(call SIM_STATUS,$$status) > "$$log" 2>&1; rc=$$?; \
	ran=no; [ -f "$$status" ] && case " $(SIM_STATUS_RAN) " in \
		*" $$(awk 'NR==1{print $$1}' "$$status") "*) ran=yes;; esac; \
	if [ "$$rc" = 124 ]; then result=timeout; \
	elif [ "$$ran" != yes ]; then result=norun; \
	elif [ "$$rc" = 0 ] && grep -q '^$(PASS_LINE)' "$$log"; then result=pass; \
	else result=fail; fi; \
	echo "$$result" > $@; echo "$$result: $* on the $(GATE_BUILD) netlist ($$log)"

clean:
	rm -rf $(BUILD_DIR)

FORCE:

include mutants/mutants.mk
include dv/coverage.mk
include formal/formal.mk
