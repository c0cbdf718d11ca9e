PYTHON ?= python3
MUTANT_SCRIPT := dv/mutants/mutants.py
MUTANT_DIR := $(BUILD)/mutants
MUTANT_TIMEOUT ?= 300
MUTANT_PROOF_TIMEOUT ?= 1800
EQY ?= eqy

MUTANT_ROWS := $(shell $(PYTHON) $(MUTANT_SCRIPT) rows)
MUTANT_CI_ROWS := $(shell $(PYTHON) $(MUTANT_SCRIPT) rows --ci)
mutant_id = $(firstword $(subst :, ,$(1)))
mutant_test = $(lastword $(subst :, ,$(1)))

.PHONY: mutants mutants-all

# one rule per row; the test first runs on the unchanged RTL
define mutant_rule
$(MUTANT_DIR)/$(1)/status: $(SIM_DIR)/$(2)/status FORCE
	@MUTANT_DIR=$(MUTANT_DIR) $(PYTHON) $(MUTANT_SCRIPT) run --timeout $(MUTANT_TIMEOUT) --proof-timeout $(MUTANT_PROOF_TIMEOUT) --eqy $(EQY) $(1) $(SIM_DIR)/$(2)/status \
	  '$(SLANG) -q -f mutant.f --top $(call test_dut,$(2))' \
	  '$(call sim_command,$(call test_list,$(2)),$(call test_top,$(2)),$(call test_dut,$(2)))'

mutant-$(1): $(MUTANT_DIR)/$(1)/status
	@$(PYTHON) $(MUTANT_SCRIPT) summary $$<
endef
$(foreach row,$(MUTANT_ROWS),$(eval $(call mutant_rule,$(call mutant_id,$(row)),$(call mutant_test,$(row)))))

mutants: $(foreach row,$(MUTANT_CI_ROWS),$(MUTANT_DIR)/$(call mutant_id,$(row))/status)
	@$(PYTHON) $(MUTANT_SCRIPT) summary $^

mutants-all: $(foreach row,$(MUTANT_ROWS),$(MUTANT_DIR)/$(call mutant_id,$(row))/status)
	@$(PYTHON) $(MUTANT_SCRIPT) summary $^
