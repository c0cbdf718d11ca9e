# equivalence of a unit netlist and its RTL: make equiv-TOP, make equiv
# EQ_FROM picks the netlist (synth or routed); % in a path stands for the top
EQ_FROM ?= synth
EQ_ROOT ?= $(BUILD)/equiv
EQ_DIR ?= $(EQ_ROOT)/$(EQ_FROM)
EQ_BUDGET ?= 1800
EQ_SCRIPT := tools/eqcheck.sh
PNR_DIR ?= $(BUILD)/pnr

EQ_NETLIST_synth := $(SYNTH_DIR)/%/%.v
EQ_STAGES_synth := $(SYNTH_DIR)/%/stages
EQ_NETLIST_routed := $(PNR_DIR)/%/6_final.v
EQ_STAGES_routed := $(PNR_DIR)/%/synth/stages
EQ_NETLIST ?= $(EQ_NETLIST_$(EQ_FROM))
EQ_STAGES ?= $(EQ_STAGES_$(EQ_FROM))

.PHONY: equiv

$(EQ_DIR)/%/status: FORCE
	@mkdir -p $(@D)
	@printf '%s\n' $(SYNTH_DEFINES) '-f $(SYNTH_LIST)' >$(@D)/files.f
	@CHECK_TIMEOUT=$$(($(EQ_BUDGET) + 600)) $(RUN_CHECK) equiv-$(EQ_FROM)-$* $(@D) \
	  '$(EQ_SCRIPT) $* $(subst %,$*,$(EQ_NETLIST)) $(subst %,$*,$(EQ_STAGES)) $(@D) \
	  $(@D)/files.f $(EQ_BUDGET) $(SYNTH_LIBS)'

equiv: $(foreach top,$(SYNTH_UNITS),$(EQ_DIR)/$(top)/status)
	@$(SUMMARY) $(EQ_DIR)/figures.txt $^

equiv-%: $(EQ_DIR)/%/status
	@$(SUMMARY) $(EQ_DIR)/$*/figures.txt $<
