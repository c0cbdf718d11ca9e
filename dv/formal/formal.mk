# formal proofs, the same properties as concurrent assertions in the simulator,
# and the planted faults that show each property can fail
SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_PROOFS := $(notdir $(basename $(wildcard dv/formal/*.sby)))
FORMAL_SIMS := $(notdir $(basename $(wildcard dv/formal/*.f)))
FORMAL_STATUS := $(foreach p,$(FORMAL_PROOFS),$(FORMAL_DIR)/proof/$(p)/status) \
  $(foreach t,$(FORMAL_SIMS),$(FORMAL_DIR)/sim/$(t)/status)

# abc can hang under a long temporary folder name
FORMAL_ENV := TMPDIR=/tmp

.PHONY: formal formal-faults

$(FORMAL_DIR)/proof/%/status: dv/formal/%.sby FORCE
	@$(RUN_CHECK) formal-$* $(@D) '$(FORMAL_ENV) $(SBY) -f -d $(@D)/run $< && \
	  read -r verdict rest <$(@D)/run/status && test "$$verdict" = PASS'

$(FORMAL_DIR)/sim/%/status: dv/formal/%.f FORCE
	@$(RUN_CHECK) $* $(@D) '$(call sim_command,$<,$(call test_top,$*),$(call test_dut,$*))' test

formal: $(FORMAL_STATUS)
	@$(SUMMARY) $(FORMAL_DIR)/figures.txt $^

formal-faults:
	@$(FORMAL_ENV) dv/formal/faults.sh dv/formal/faults.txt $(SBY) $(FORMAL_DIR)/faults
