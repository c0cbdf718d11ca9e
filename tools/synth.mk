# synthesis: make synth (the whole design) and make synth-TOP (one unit);
# settings in syn/synth.mk
SYNTH_SCRIPT := tools/synth.tcl
SYNTH_CHECK := tools/synth_check.sh

.PHONY: synth synth-units

$(SYNTH_DIR)/%/status: FORCE
	@mkdir -p $(@D)
	@printf '%s\n' $(SYNTH_DEFINES) '-f $(SYNTH_LIST)' >$(@D)/files.f
	@rm -rf $(@D)/stages
	@CHECK_TIMEOUT=$(SYNTH_TIMEOUT) $(RUN_CHECK) synth-$* $(@D) \
	  'SYNTH_STAGES=$(@D)/stages $(SYN) $(SYNTH_SCRIPT) $* $(@D)/files.f $(SYNTH_SDC) $(@D) $(SYNTH_THREADS) \
	  "$(SYNTH_DONT_USE)" $(SYNTH_LIBS) && $(SYNTH_CHECK) $(@D)/$*.rpt'

synth: $(SYNTH_DIR)/$(SYNTH_TOP)/status
	@$(SUMMARY) $(SYNTH_DIR)/figures.txt $^

synth-units: $(foreach top,$(SYNTH_UNITS),$(SYNTH_DIR)/$(top)/status)
	@$(SUMMARY) $(SYNTH_DIR)/figures-units.txt $^

synth-%: $(SYNTH_DIR)/%/status
	@$(SUMMARY) $(SYNTH_DIR)/$*/figures.txt $<
