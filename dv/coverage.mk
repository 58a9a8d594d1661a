# COVERAGE
# Line, branch and cover-point coverage of the RTL, measured in Verilator on a few
# rich tests of dv/tests.mk. Each bench and build of the top-level tests, and
# each unit test, is built once with coverage, and its runs below share that
# build. The runs of each build are merged and read on their own by
# dv/cover/coverage_report.py, so that every build has its own figures.
# The run fails when a build, a run or the report cannot produce the figures. A
# missed target fails it too, unless COVERAGE_KNOWN_<build> is set while the miss
# stands in the known issues of doc/verification.rst.
COV_DIR := $(BUILD_DIR)/coverage
# CI measures the small build alone. The large build's top bench takes about 50
# minutes of processor time to build with coverage, more than CI's share on a
# machine of two cores, so its figures come from make coverage outside CI.
COVERAGE_BUILDS_ALL := small large
COVERAGE_BUILDS_CI := small
COVERAGE_BUILDS ?= $(if $(filter ci,$(SEEDS)),$(COVERAGE_BUILDS_CI),$(COVERAGE_BUILDS_ALL))
COVERAGE_RUNS_small ?= tb_top_random_noncaching_small@1 tb_top_random_io_small@1 \
	tb_top_exit_snoops_small@1 tb_top_wb_race_small@1 unit_regs_small@1 unit_sf_smoke_small@1
COVERAGE_RUNS_large ?= cov_random_large@1 cov_random_io_large@1 tb_top_exit@1 \
	tb_top_exit_snoops@1 unit_regs@1 unit_sf_smoke@1 unit_sf@1 unit_iobridge@1
COVERAGE_RUNS := $(foreach b,$(COVERAGE_BUILDS),$(COVERAGE_RUNS_$(b)))
# The large build's random tests with a quarter of their traffic per phase, the
# length that CI gives them
cov_random_large.base := tb_top_random
cov_random_large.plusargs := +random_phase_cycles=1500
cov_random_io_large.base := tb_top_random_io
cov_random_io_large.plusargs := +random_phase_cycles=1500
COVERAGE_TARGET := 90
COVERAGE_TIMEOUT ?= 1800
COVERAGE_KNOWN_small :=
COVERAGE_KNOWN_large :=
COVERAGE_FILES := $(sort $(wildcard dv/cover/*.sv))
# Only the RTL, the cover modules and the checker with cover points are instrumented
COVERAGE_CONFIG := dv/cover/coverage.vlt
COVERAGE_EXCLUSIONS := dv/cover/exclusions.txt
COVERAGE_POINTS := dv/cover/cover_points.txt
# The plan's cover points are counted over the runs of these builds
COVERAGE_POINTS_BUILDS := small
VERILATOR_COVERAGE ?= verilator_coverage
# The C++ of a build is split into files of about 20,000 statements, joined
# into eight groups, which its own make compiles COVERAGE_BUILD_JOBS at a time.
# On one core the large bench took more than half an hour. A group of the large
# bench takes 2 to 3.5 GB to compile when there are four of them, so the count
# of groups is fixed rather than taken from the jobs, which would make fewer and
# larger groups on two cores.
COVERAGE_BUILD_JOBS ?= $(if $(filter 1 2,$(JOBS)),$(JOBS),4)
VERILATOR_COV_FLAGS := --coverage-line --coverage-user --build-jobs $(COVERAGE_BUILD_JOBS) \
	--output-split 20000 --output-split-cfuncs 2000 --output-groups 8 \
	-MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

cov_test = $(or $($(1).base),$(1))
cov_key = $(call test_build_key,$(call cov_test,$(1)))
cov_binary = $(COV_DIR)/build/$(call cov_key,$(1))/V$(call test_top,$(call cov_test,$(1)))
cov_data = $(foreach r,$(1),$(COV_DIR)/$(subst @,_,$(r)).dat)
COVERAGE_TESTS := $(sort $(foreach r,$(COVERAGE_RUNS),$(call cov_test,$(firstword $(subst @, ,$(r))))))
COVERAGE_DATA := $(call cov_data,$(COVERAGE_RUNS))
# One test of each build folder names its build rule
COVERAGE_BUILD_TESTS := $(foreach k,$(sort $(foreach t,$(COVERAGE_TESTS),$(call test_build_key,$(t)))),\
	$(firstword $(foreach t,$(COVERAGE_TESTS),$(if $(filter $(k),$(call test_build_key,$(t))),$(t)))))

.PHONY: coverage coverage-runs

# Build test $(1) with coverage, a top-level test with its bench and build
define coverage_build_rule
$(call cov_binary,$(1)): FORCE $(if $($(1).bench),$(call bench_top_file,$($(1).bench),$($(1).build)))
	@mkdir -p $(COV_DIR)/build/$(call cov_key,$(1))
	@start=$$$$(date +%s); \
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(VERILATOR_COV_FLAGS) $(COVERAGE_CONFIG) \
		$(addprefix -D,$(call test_defines,$(1))) \
		$(call test_sources,$(1),-f) $(COVERAGE_FILES) --top-module $(call test_top,$(1)) \
		-Mdir $(COV_DIR)/build/$(call cov_key,$(1)) > $(COV_DIR)/build/$(call cov_key,$(1)).log 2>&1 \
		|| { echo "coverage: Verilator build of $(call cov_key,$(1)) failed, see $(COV_DIR)/build/$(call cov_key,$(1)).log"; \
		     rm -f $$@; exit 1; }; \
	echo "coverage: built $(call cov_key,$(1)) in $$$$(( $$$$(date +%s) - start )) s"
endef

# Run $(1) with seed $(2). A run must pass and leave its coverage data.
define coverage_run_rule
$(COV_DIR)/$(1)_$(2).dat: $(call cov_binary,$(1))
	@rm -f $$@; log=$(COV_DIR)/$(1)_$(2).log; start=$$$$(date +%s); \
	timeout $(COVERAGE_TIMEOUT) $$< +verilator+seed+$(2) +verilator+rand+reset+2 \
		$(call bench_plusargs,$(call cov_test,$(1))) $(if $($(1).base),$($(1).plusargs)) \
		+verilator+coverage+file+$$@.tmp > $$$$log 2>&1; rc=$$$$?; \
	took=$$$$(( $$$$(date +%s) - start )); \
	if [ $$$$rc = 124 ]; then echo "coverage: $(1) seed $(2) timed out, see $$$$log"; exit 1; fi; \
	if [ $$$$rc != 0 ] || ! grep -q '^$(PASS_LINE)' $$$$log; then \
		echo "coverage: $(1) seed $(2) failed (exit $$$$rc) after $$$$took s, see $$$$log"; exit 1; fi; \
	if [ ! -s $$@.tmp ]; then echo "coverage: $(1) seed $(2) left no coverage data"; exit 1; fi; \
	mv $$@.tmp $$@; echo "coverage: ran $(1) seed $(2) in $$$$took s"
endef

$(foreach t,$(COVERAGE_BUILD_TESTS),$(eval $(call coverage_build_rule,$(t))))
$(foreach r,$(COVERAGE_RUNS),$(eval $(call coverage_run_rule,$(firstword $(subst @, ,$(r))),$(lastword $(subst @, ,$(r))))))

coverage-runs: $(COVERAGE_DATA)

# Report of build $(1): its runs' data merged, then read against the targets.
# The result word (0 met, 1 missed, 2 unusable) is kept for the closing check.
define coverage_report
	$(VERILATOR_COVERAGE) --write $(COV_DIR)/merged_$(1).dat $(call cov_data,$(COVERAGE_RUNS_$(1)))
	@rc=0; python3 dv/cover/coverage_report.py $(COV_DIR)/merged_$(1).dat --rtl $(RTL_ROOT)/ \
		--exclusions $(COVERAGE_EXCLUSIONS) $(if $(filter $(1),$(COVERAGE_POINTS_BUILDS)),--covers $(COVERAGE_POINTS)) \
		--target $(COVERAGE_TARGET) --missed $(COV_DIR)/missed_$(1).txt \
		> $(COV_DIR)/report_$(1).txt || rc=$$?; \
	echo "coverage of the $(1) build:"; cat $(COV_DIR)/report_$(1).txt; \
	if [ $$rc = 1 ] && [ -n "$(COVERAGE_KNOWN_$(1))" ]; then \
		echo "coverage: the missed target of the $(1) build is a known issue (doc/verification.rst)"; rc=0; \
	elif [ $$rc = 0 ] && [ -n "$(COVERAGE_KNOWN_$(1))" ]; then \
		echo "coverage: known issue of the $(1) build now passes, clear COVERAGE_KNOWN_$(1)"; fi; \
	echo $$rc > $(COV_DIR)/status_$(1)

endef

# A Verilator build of a top-level test takes 3 to 4 GB and its C++ compile 2 to
# 3 GB, so at most three builds run at once, to stay within 24 GB of memory.
COVERAGE_JOBS ?= $(if $(filter 1 2,$(JOBS)),$(JOBS),3)

coverage:
	@command -v $(VERILATOR_COVERAGE) > /dev/null || { echo "coverage: error: $(VERILATOR_COVERAGE) is not installed"; exit 1; }
	@mkdir -p $(COV_DIR)
	@rm -f $(COVERAGE_DATA) $(COV_DIR)/merged_*.dat $(COV_DIR)/status_*
	@$(MAKE) --no-print-directory -j$(COVERAGE_JOBS) coverage-runs
	$(foreach b,$(COVERAGE_BUILDS),$(call coverage_report,$(b)))
	@rc=0; for build in $(COVERAGE_BUILDS); do \
		status=$$(cat $(COV_DIR)/status_$$build 2>/dev/null || echo 2); \
		[ "$$status" = 0 ] || rc=1; \
	done; exit $$rc
