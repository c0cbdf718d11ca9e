# gate-level runs of the synthesized hvf_top: make gate-test, make gate-reset
GATE_DIR ?= $(BUILD)/gate
GATE_NETLIST ?= $(SYNTH_DIR)/$(SYNTH_TOP)/$(SYNTH_TOP).v
GATE_TEST ?= basic
GATE_TIMEOUT ?= 5400
GATE_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELLS = $(sort $(wildcard $(GATE_CELL_DIR)/*RVT*.v)) $(GATE_CELL_DIR)/empty.v
GATE_SIM_FLAGS := $(SIM_FLAGS) -nospecify
GATE_DEFINES := $(shell sed -n 's/^\(+define+[^ ]*\).*/\1/p' rtl/hvf.f)

# the unit checkers are bound to RTL instances that a flat netlist lacks;
# the top checker names only ports, so it stays
GATE_CHECKERS := dv/checkers/hvf_hs_chk.sv dv/checkers/hvf_top_chk.sv dv/checkers/hvf_top_bind.sv
GATE_RESET_TB := dv/gate/tb_hvf_reset.sv

# $(call gate_netlist_files,FILE,TESTBENCH): the cell models come last, because
# their timescale would otherwise carry over to the testbench and round its clock
gate_netlist_files = printf '%s\n' +incdir+rtl/include +incdir+dv/tb $(GATE_DEFINES) $(MACRO_MODELS) \
  $(2) $(GATE_NETLIST) $(GATE_CELLS) >$(1)

# $(call gate_rtl_files,FILE): the same build in RTL
gate_rtl_files = printf '%s\n' +incdir+dv/tb $(SYNTH_DEFINES) '-f $(SYNTH_LIST)' $(MACRO_MODELS) >$(1)

gate_netlist_ready = test -s $(GATE_NETLIST) || { echo "ERROR: no netlist $(GATE_NETLIST)"; exit 1; }

# $(call gate_sim,LIST,TOP,PLUSARGS)
gate_sim = $(SIM) sim $(GATE_SIM_FLAGS) -f $(1) --top $(2) --seed $(SEED) $(3)

.PHONY: gate-test gate-reset

# one top-level test, compared as the RTL run is
$(GATE_DIR)/test-%/status: FORCE
	@mkdir -p $(@D)
	@rm -f $(@D)/records.txt $(@D)/done.txt
	@$(call gate_netlist_files,$(@D)/files.f,$(GATE_CHECKERS) '-f $(TOP_TB_LIST)')
	@CHECK_TIMEOUT=$(GATE_TIMEOUT) $(RUN_CHECK) gate-test-$* $(@D) '$(gate_netlist_ready) && \
	  { test $(call top_build,$*) = hvf || { echo "ERROR: case $* is not of the default build"; exit 1; }; } && \
	  $(call top_generate,$*,$(@D)) && { \
	  $(call gate_sim,$(@D)/files.f,tb_hvf_top,$$(cat $(@D)/plusargs.txt)); \
	  run=$$?; $(call top_compare,$*,$(@D)) && exit $$run; }' test

gate-test: $(GATE_DIR)/test-$(GATE_TEST)/status
	@$(SUMMARY) $(GATE_DIR)/test-$(GATE_TEST)/figures.txt $<

# reset from unknown values: the netlist and the RTL must pass, the RTL
# without reset must fail on an unknown output; the macro models report
# their unknown controls in every cycle of that run, so only the
# testbench lines of its log are kept
$(GATE_DIR)/reset-netlist/status: FORCE
	@mkdir -p $(@D)
	@$(call gate_netlist_files,$(@D)/files.f,$(GATE_RESET_TB))
	@CHECK_TIMEOUT=$(GATE_TIMEOUT) $(RUN_CHECK) gate-reset-netlist $(@D) \
	  '$(gate_netlist_ready) && $(call gate_sim,$(@D)/files.f,tb_hvf_reset)' test

$(GATE_DIR)/reset-rtl/status: FORCE
	@mkdir -p $(@D)
	@$(call gate_rtl_files,$(@D)/files.f)
	@echo $(GATE_RESET_TB) >>$(@D)/files.f
	@$(RUN_CHECK) gate-reset-rtl $(@D) '$(call gate_sim,$(@D)/files.f,tb_hvf_reset)' test

$(GATE_DIR)/reset-rtl-fault/status: FORCE
	@mkdir -p $(@D)
	@$(call gate_rtl_files,$(@D)/files.f)
	@echo $(GATE_RESET_TB) >>$(@D)/files.f
	@$(RUN_CHECK) gate-reset-rtl-fault $(@D) '$(call gate_sim,$(@D)/files.f,tb_hvf_reset,+skip_reset) \
	  >$(@D)/fault.log 2>&1; code=$$?; \
	  grep "tb_hvf_reset\.sv" $(@D)/fault.log | head -n 200 >$(@D)/fault_checks.log; rm -f $(@D)/fault.log; \
	  if [ $$code -ne 0 ] && grep -q " is unknown" $(@D)/fault_checks.log; then \
	  grep -m 3 " is unknown" $(@D)/fault_checks.log | sed "s/^.*cycle/caught: cycle/"; echo "TEST PASSED"; \
	  else echo "ERROR: a run without reset passed the check (exit $$code)"; fi' test

gate-reset: $(GATE_DIR)/reset-netlist/status $(GATE_DIR)/reset-rtl/status \
  $(GATE_DIR)/reset-rtl-fault/status
	@$(SUMMARY) $(GATE_DIR)/figures-reset.txt $^
