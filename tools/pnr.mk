# layout: make pnr (every unit in turn), make pnr-TOP (one unit) and make
# pnr-whole (the whole top in one run); floorplan settings in syn/config.mk
PNR_DIR ?= $(BUILD)/pnr
PNR_UNITS := hvf_out hvf_delay hvf_integ hvf_log hvf_cfg hvf_fetch hvf_fit hvf_ingest hvf_mask hvf_cand
PNR_CONFIG := $(abspath syn/config.mk)
PNR_EXE ?= $(shell command -v laypnr)
PNR_THREADS ?= $(JOBS)
PNR_TIMEOUT ?= 1800
PNR_WHOLE_TIMEOUT ?= 7200
PNR_CHECK := tools/pnr_check.sh

.PHONY: pnr pnr-whole
.PRECIOUS: $(PNR_DIR)/%/status

# $(call pnr_synth,DIR,TOP): the synthesis of make synth-TOP, keeping the
# inner stages for the equivalence check; the whole top copies registers with
# more than PNR_COPY_FANOUT_hvf_top readers, as its layout spreads a unit's
# readers of one select far apart
PNR_COPY_FANOUT_hvf_top ?= 128
pnr_synth = { SYNTH_STAGES=$(1)/synth/stages SYNTH_COPY_FANOUT=$(PNR_COPY_FANOUT_$(2)) $(SYN) $(SYNTH_SCRIPT) $(2) $(1)/synth/files.f $(SYNTH_SDC) \
  $(1)/synth $(SYNTH_THREADS) "$(SYNTH_DONT_USE)" $(SYNTH_LIBS) >$(1)/synth/log 2>&1 || \
  { tail -n 20 $(1)/synth/log; false; }; }

# $(call pnr_flow,DIR,TOP): the stock flow in the unit's folder, with laypnr in
# place of openroad; the flow's make must not see this make's flags
pnr_flow = { start=$$(date +%s); \
  ( cd $(1) && env -u MAKEFLAGS -u MAKELEVEL -u MFLAGS timeout $(PNR_TIMEOUT) \
  make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(2) \
  SYNTH_NETLIST_FILES=$(abspath $(1))/synth/$(2).v OPENROAD_EXE=$(PNR_EXE) \
  NUM_CORES=$(PNR_THREADS) finish >flow.log 2>&1 ); \
  echo $$? >$(1)/flow_status; echo $$(( $$(date +%s) - start )) >$(1)/flow_seconds; \
  cp -p $(1)/results/asap7/$(2)/base/6_final.v $(1)/6_final.v 2>/dev/null; true; }

$(PNR_DIR)/%/status: FORCE
	@rm -rf $(@D)/synth $(@D)/flow.log $(@D)/results $(@D)/logs $(@D)/reports $(@D)/objects \
	  $(@D)/6_final.v $(@D)/flow_status $(@D)/flow_seconds $(@D)/figures.txt
	@mkdir -p $(@D)/synth
	@printf '%s\n' $(SYNTH_DEFINES) '-f $(SYNTH_LIST)' >$(@D)/synth/files.f
	@CHECK_TIMEOUT=$$(($(PNR_TIMEOUT) + $(SYNTH_TIMEOUT))) $(RUN_CHECK) pnr-$* $(@D) \
	  '$(call pnr_synth,$(@D),$*) && $(call pnr_flow,$(@D),$*); \
	  $(PNR_CHECK) $(@D) $* $(PNR_TIMEOUT) $(PNR_DIR)/summary.txt'

# one unit at a time, as one layout takes most of the memory; then each routed
# netlist against its RTL, and the synthesized top through one top-level test
# and the reset from unknown values
PNR_EQ_STATUS = $(foreach top,$(PNR_UNITS),$(EQ_ROOT)/routed/$(top)/status)
PNR_GATE_STATUS = $(SYNTH_DIR)/$(SYNTH_TOP)/status $(GATE_DIR)/test-$(GATE_TEST)/status \
  $(GATE_DIR)/reset-netlist/status $(GATE_DIR)/reset-rtl/status $(GATE_DIR)/reset-rtl-fault/status

pnr:
	@for top in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory $(PNR_DIR)/$$top/status; done
	@for top in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory EQ_FROM=routed $(EQ_ROOT)/routed/$$top/status; done
	@for status in $(PNR_GATE_STATUS); do \
	  $(MAKE) --no-print-directory $$status; done
	@$(SUMMARY) $(PNR_DIR)/figures.txt $(foreach top,$(PNR_UNITS),$(PNR_DIR)/$(top)/status) \
	  $(PNR_EQ_STATUS) $(PNR_GATE_STATUS)

pnr-%: $(PNR_DIR)/%/status
	@$(SUMMARY) $(PNR_DIR)/$*/figures-run.txt $<

# the whole top, so that the paths between units are timed after layout; the
# unit layouts time them only against the port budgets of the constraints
pnr-whole:
	@$(MAKE) --no-print-directory PNR_TIMEOUT=$(PNR_WHOLE_TIMEOUT) $(PNR_DIR)/$(SYNTH_TOP)/status
	@$(SUMMARY) $(PNR_DIR)/figures-whole.txt $(PNR_DIR)/$(SYNTH_TOP)/status
