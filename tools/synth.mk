# SYNTHESIS
# gatesyn runs tools/synth.tcl on build $(1). Reports go to synth.rpt and
# messages to synth.log, and the run record tells how the run ended.
SYNTH_SCRIPT := tools/synth.tcl

define synthesize
	@mkdir -p $(SYNTH_DIR)/$(1)
	@rm -f $(SYNTH_DIR)/$(1)/summary.rpt $(SYNTH_DIR)/$(1)/run.json $(SYNTH_DIR)/$(1)/$(TOP).v
	gatesyn --run-record $(SYNTH_DIR)/$(1)/run.json $(SYNTH_SCRIPT) $(TOP) $(FILELIST_$(1)) \
		$(SYNTH_SDC) $(SYNTH_DIR)/$(1) $(SYNTH_THREADS) $(ASAP7_DEFINE) \
		> $(SYNTH_DIR)/$(1)/synth.rpt 2> $(SYNTH_DIR)/$(1)/synth.log \
		|| { tail -n 20 $(SYNTH_DIR)/$(1)/synth.log; echo "synthesis of $(1) failed, see $(SYNTH_DIR)/$(1)/synth.log"; exit 1; }
endef
