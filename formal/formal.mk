# FORMAL PROOFS
# Each entry names a proof file of formal/ and one of its tasks. Proof and
# cover tasks pass only on PASS. A task listed as a known issue must end in
# FAIL and is reported as such. Any other ending (an error, a time-out, no
# status or one that is not understood) fails the target.
SBY ?= sby
FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_TIMEOUT ?= 600
FORMAL_JOBS ?= 2

FORMAL_TASKS := \
	ihn_fifo@depth2 ihn_fifo@depth3 ihn_fifo@depth4 ihn_fifo@cover \
	ihn_rr_arb@size2 ihn_rr_arb@size3 ihn_rr_arb@size4 ihn_rr_arb@cover \
	ihn_xbar@requests ihn_xbar@inbound ihn_xbar@outbound ihn_xbar@back_to_back \
	ihn_snoop@prove ihn_snoop@cover \
	ihn_cport_credit@prove ihn_cport_credit@cover \
	ihn_hazard@prove ihn_hazard@cover \
	ihn_arb@prove ihn_arb@credit ihn_arb@admit
FORMAL_KNOWN :=

FORMAL_RESULTS := $(foreach t,$(FORMAL_TASKS) $(FORMAL_KNOWN),$(FORMAL_DIR)/$(t).result)

.PHONY: formal formal-runs

formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) formal-runs || true
	@passed=0; failed=0; known=0; total=0; \
	{ for task in $(FORMAL_TASKS) $(FORMAL_KNOWN); do \
		result=$$(cat $(FORMAL_DIR)/$$task.result 2>/dev/null || echo "NORUN -"); \
		status=$${result%% *}; seconds=$${result##* }; \
		case " $(FORMAL_KNOWN) " in *" $$task "*) want=FAIL;; *) want=PASS;; esac; \
		if [ "$$status" = "$$want" ] && [ $$want = PASS ]; then passed=$$((passed + 1)); word=pass; \
		elif [ "$$status" = "$$want" ]; then known=$$((known + 1)); word="known issue"; \
		else failed=$$((failed + 1)); word=failed; fi; \
		[ "$$seconds" != - ] && total=$$((total + seconds)); \
		printf '%-32s %-8s %5s s  %s\n' "$$task" "$$status" "$$seconds" "$$word"; \
	done; \
	echo "$$known proofs of listed known issues failed (doc/verification.rst)"; \
	echo "$$passed passed, $$failed failed, $$total s of processor time"; \
	} > $(FORMAL_DIR)/summary.txt; \
	cat $(FORMAL_DIR)/summary.txt; \
	grep -q ' passed, 0 failed,' $(FORMAL_DIR)/summary.txt

formal-runs: $(FORMAL_RESULTS)

# Task $* is FILE@TASK. Its result line holds the first word of the status
# that sby writes, or TIMEOUT or NOSTATUS, and the processor seconds that sby
# reports. Each task names its own work folder with -d, so that tasks of one
# file that run side by side keep their status databases apart (with --prefix
# they share one, which a forced run may remove while another task writes it).
$(FORMAL_DIR)/%.result: FORCE
	@mkdir -p $(FORMAL_DIR)
	@file=$(word 1,$(subst @, ,$*)); task=$(word 2,$(subst @, ,$*)); \
	work=$(FORMAL_DIR)/$${file}_$${task}; rm -rf $$work; \
	timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $$work formal/$$file.sby $$task \
		> $(FORMAL_DIR)/$*.log 2>&1; rc=$$?; \
	status=$$(awk 'NR == 1 && NF == 3 {print $$1}' $$work/status 2>/dev/null); \
	case "$$status" in PASS|FAIL|UNKNOWN|ERROR) ;; *) status=NOSTATUS;; esac; \
	[ $$rc = 124 ] && status=TIMEOUT; \
	seconds=$$(sed -n 's/.*Elapsed process time.*(\([0-9][0-9]*\)).*/\1/p' $$work/logfile.txt 2>/dev/null | tail -n 1); \
	echo "$$status $${seconds:--}" > $@; \
	echo "$$status: $$file $$task ($(FORMAL_DIR)/$*.log)"
