# MUTANTS
# Every row of the table is applied to its own copy of rtl/ and run against its
# test with the test's first seed, or the seed that ID.seed names, by the same
# rules as make test. A run stops at its first error, since one error already
# kills the mutant.
MUTANT_DIR := $(BUILD_DIR)/mutants
MUTANT_TABLE := mutants/table.tsv
MUTANT_MAKEFILE := $(firstword $(MAKEFILE_LIST))
MUTANT_ROWS := $(shell awk -F'\t' '$$1 ~ /^m[0-9]+$$/ {print $$1 "@" $$7}' $(MUTANT_TABLE))
MUTANT_IDS := $(foreach r,$(MUTANT_ROWS),$(firstword $(subst @, ,$(r))))
MUTANT_PROOFS := $(shell awk -F'\t' '$$1 ~ /^m[0-9]+$$/ {print $$1}' mutants/proofs.tsv)
EQY ?= eqy

mutant_seed = $(or $($(1).seed),$(firstword $($(2).seeds)))

.PHONY: mutants mutant-runs

ifneq ($(filter mutants,$(MAKECMDGOALS)),)
$(foreach r,$(MUTANT_ROWS),$(if $($(lastword $(subst @, ,$(r))).seeds),,\
	$(error mutant $(r): its test is not declared)))
endif

mutants:
	@$(MAKE) --no-print-directory -f $(MUTANT_MAKEFILE) -k -j$(JOBS) mutant-runs || true
	@mutants/run report $(MUTANT_DIR)

mutant-runs: $(addprefix $(MUTANT_DIR)/,$(addsuffix /done,$(MUTANT_IDS)))

# Mutant $(1) against test $(2). The test log stays in the mutant's folder.
define mutant_rules
$(MUTANT_DIR)/$(1)/done: FORCE
	@if mutants/run apply $(1) $(MUTANT_DIR)/$(1); then \
		$(MAKE) --no-print-directory -f $(MUTANT_MAKEFILE) BUILD=$($(2).build) SEEDS=all SIM_ERROR_LIMIT=1 \
			RTL_ROOT=$(MUTANT_DIR)/$(1)/rtl TEST_DIR=$(MUTANT_DIR)/$(1)/test \
			$(MUTANT_DIR)/$(1)/test/$(2)_$(call mutant_seed,$(1),$(2)).result \
			> $(MUTANT_DIR)/$(1)/test.log 2>&1; \
		$(if $(filter $(1),$(MUTANT_PROOFS)),\
		if grep -qx pass $(MUTANT_DIR)/$(1)/test/$(2)_$(call mutant_seed,$(1),$(2)).result \
			&& mutants/run prove $(1) $(MUTANT_DIR)/$(1) \
			&& (cd $(MUTANT_DIR)/$(1) && timeout 900 $(EQY) -f equiv.eqy > equiv.log 2>&1); then \
			touch $(MUTANT_DIR)/$(1)/proved; fi;) \
	fi; touch $$@
endef

$(foreach r,$(MUTANT_ROWS),$(eval $(call mutant_rules,$(firstword $(subst @, ,$(r))),$(lastword $(subst @, ,$(r))))))
