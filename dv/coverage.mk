# COVERAGE
# Line, branch and cover-point coverage of the RTL, measured in Verilator on a few
# rich tests of dv/tests.mk. Each test is built once with coverage and run for its
# seeds below, and the runs' data are merged and read by dv/cover/coverage_report.py.
# The run fails when a build, a run or the report cannot produce the figures. A
# missed target fails it too, unless COVERAGE_KNOWN is set while the miss stands in
# the known issues of doc/verification.rst.
COV_DIR := $(BUILD_DIR)/coverage
COVERAGE_RUNS ?= cov_random_noncaching_small@1 cov_random_io_small@1 tb_top_exit_snoops_small@1 \
	unit_regs_small@1 unit_sf_smoke_small@1
# The I/O and non-caching variants of the random test, run on its own build with
# the plusargs that stand for their defines
cov_random_io_small.test := tb_top_random_small
cov_random_io_small.plusargs := +random_io
cov_random_noncaching_small.test := tb_top_random_small
cov_random_noncaching_small.plusargs := +random_noncaching
COVERAGE_TARGET := 90
COVERAGE_TIMEOUT ?= 1800
COVERAGE_KNOWN :=
COVERAGE_FILES := $(sort $(wildcard dv/cover/*.sv))
COVERAGE_EXCLUSIONS := dv/cover/exclusions.txt
COVERAGE_POINTS := dv/cover/cover_points.txt
VERILATOR_COVERAGE ?= verilator_coverage
VERILATOR_COV_FLAGS := --coverage-line --coverage-user --build-jobs 1 \
	-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

cov_test = $(or $($(1).test),$(1))
COVERAGE_TESTS := $(sort $(foreach r,$(COVERAGE_RUNS),$(call cov_test,$(firstword $(subst @, ,$(r))))))
COVERAGE_DATA := $(foreach r,$(COVERAGE_RUNS),$(COV_DIR)/$(subst @,_,$(r)).dat)

.PHONY: coverage coverage-runs

# Build test $(1) with coverage
define coverage_build_rule
$(COV_DIR)/build/$(1)/V$($(1).top): FORCE
	@mkdir -p $(COV_DIR)/build/$(1)
	@start=$$$$(date +%s); \
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(VERILATOR_COV_FLAGS) $(addprefix -D,$($(1).defines)) \
		$(call test_sources,$(1),-f) $(COVERAGE_FILES) --top-module $($(1).top) \
		-Mdir $(COV_DIR)/build/$(1) > $(COV_DIR)/build/$(1).log 2>&1 \
		|| { echo "coverage: Verilator build of $(1) failed, see $(COV_DIR)/build/$(1).log"; \
		     rm -f $$@; exit 1; }; \
	echo "coverage: built $(1) in $$$$(( $$$$(date +%s) - start )) s"
endef

# Run $(1) with seed $(2). A run must pass and leave its coverage data.
define coverage_run_rule
$(COV_DIR)/$(1)_$(2).dat: $(COV_DIR)/build/$(call cov_test,$(1))/V$($(call cov_test,$(1)).top)
	@rm -f $$@; log=$(COV_DIR)/$(1)_$(2).log; start=$$$$(date +%s); \
	timeout $(COVERAGE_TIMEOUT) $$< +verilator+seed+$(2) +verilator+rand+reset+2 $($(1).plusargs) \
		+verilator+coverage+file+$$@.tmp > $$$$log 2>&1; rc=$$$$?; \
	took=$$$$(( $$$$(date +%s) - start )); \
	if [ $$$$rc = 124 ]; then echo "coverage: $(1) seed $(2) timed out, see $$$$log"; exit 1; fi; \
	if [ $$$$rc != 0 ] || ! grep -q '^$(PASS_LINE)' $$$$log; then \
		echo "coverage: $(1) seed $(2) failed (exit $$$$rc) after $$$$took s, see $$$$log"; exit 1; fi; \
	if [ ! -s $$@.tmp ]; then echo "coverage: $(1) seed $(2) left no coverage data"; exit 1; fi; \
	mv $$@.tmp $$@; echo "coverage: ran $(1) seed $(2) in $$$$took s"
endef

$(foreach t,$(COVERAGE_TESTS),$(eval $(call coverage_build_rule,$(t))))
$(foreach r,$(COVERAGE_RUNS),$(eval $(call coverage_run_rule,$(firstword $(subst @, ,$(r))),$(lastword $(subst @, ,$(r))))))

coverage-runs: $(COVERAGE_DATA)

coverage:
	@command -v $(VERILATOR_COVERAGE) > /dev/null || { echo "coverage: error: $(VERILATOR_COVERAGE) is not installed"; exit 1; }
	@mkdir -p $(COV_DIR)
	@rm -f $(COVERAGE_DATA) $(COV_DIR)/merged.dat
	@$(MAKE) --no-print-directory -j$(JOBS) coverage-runs
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged.dat $(COVERAGE_DATA)
	@rc=0; python3 dv/cover/coverage_report.py $(COV_DIR)/merged.dat --rtl $(RTL_ROOT)/ \
		--exclusions $(COVERAGE_EXCLUSIONS) --covers $(COVERAGE_POINTS) \
		--target $(COVERAGE_TARGET) --missed $(COV_DIR)/missed.txt \
		> $(COV_DIR)/report.txt || rc=$$?; cat $(COV_DIR)/report.txt; \
	if [ $$rc = 1 ] && [ -n "$(COVERAGE_KNOWN)" ]; then \
		echo "coverage: the missed target is a known issue (doc/verification.rst)"; rc=0; \
	elif [ $$rc = 0 ] && [ -n "$(COVERAGE_KNOWN)" ]; then \
		echo "coverage: known issue now passes, clear COVERAGE_KNOWN"; fi; \
	exit $$rc
