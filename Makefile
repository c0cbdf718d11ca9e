include tools/tools.mk

BUILD ?= build
SEED ?= 1
RANDOM_INIT ?= 0
JOBS ?= $(shell nproc 2>/dev/null || echo 2)
MAKEFLAGS += -j$(JOBS)

BUILDS := hvf hvf_narrow hvf_wide
LINT_TOPS ?= hvf_top
ELAB_DEFINES := +define+HVF_ASAP7_MACROS
MACRO_MODELS := $(wildcard rtl/common/macros/*.v)

VERILATOR ?= verilator
SLANG ?= slang
RUMUR ?= rumur
CC := cc
MODEL_CFLAGS := -O2 -mcx16
MODEL_TIMEOUT := 300

# test warnings are printed in the log but do not stop a build, because make
# lint already holds the RTL to -Wall
VERILATOR_TEST_FLAGS := --binary --timing --assert --timescale 1ns/1ps --build-jobs 1 -Wno-fatal
VERILATOR_LINT_FLAGS := --lint-only -Wall rtl/lint_waivers.vlt
VERILATOR_RANDOM_BUILD := --x-initial unique --x-assign unique
VERILATOR_RANDOM_RUN := +verilator+rand+reset+2

RUN_TAG := $(if $(filter 1,$(RANDOM_INIT)),-random-init)
SIM_DIR := $(BUILD)/sim$(RUN_TAG)
VERILATOR_DIR := $(BUILD)/verilator$(RUN_TAG)

# tests: every dv/unit/<unit>/<name>.f and dv/top/<name>.f
TEST_LISTS := $(sort $(wildcard dv/unit/*/*.f dv/top/*.f))
TESTS := $(notdir $(basename $(TEST_LISTS)))
ifneq ($(words $(TESTS)),$(words $(sort $(TESTS))))
$(error two test lists share a name: $(sort $(TESTS)))
endif

test_list = $(filter %/$(1).f,$(TEST_LISTS))
test_top = $(firstword $(subst __, ,$(1)))
test_dut = $(patsubst tb_%,%,$(call test_top,$(1)))

SIM_STATUS := $(foreach t,$(TESTS),$(SIM_DIR)/$(t)/status)
VERILATOR_STATUS := $(foreach t,$(TESTS),$(VERILATOR_DIR)/$(t)/status)
LINT_STATUS := $(foreach b,$(BUILDS),$(foreach t,$(LINT_TOPS), \
  $(BUILD)/lint/$(b)/verilator-$(t)/status $(BUILD)/lint/$(b)/slang-$(t)/status))
ELAB_STATUS := $(foreach b,$(BUILDS),$(foreach t,$(LINT_TOPS),$(BUILD)/elab/$(b)/$(t)/status))

RUN_CHECK := scripts/run_check.sh
SUMMARY := scripts/summary.sh

# top-level tests
include dv/top/top.mk
include syn/synth.mk tools/synth.mk tools/pnr.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk
include dv/coverage/coverage.mk
include tools/equiv.mk tools/gate.mk
.DEFAULT_GOAL := help

.PHONY: help lint test test-verilator elab model ci clean FORCE

help:
	@echo "make lint              Verilator -Wall and slang on every build (LINT_TOPS=$(LINT_TOPS))"
	@echo "make test              all unit and top tests in the simulator"
	@echo "make test-NAME         one test in the simulator"
	@echo "make test-verilator    all tests in Verilator"
	@echo "make test-verilator-NAME"
	@echo "make elab              synthesis lint of every build"
	@echo "make model             protocol models in dv/protocol"
	@echo "make ci                lint, test, elab, formal, mutants and coverage"
	@echo "make coverage          line and branch coverage of the RTL in Verilator"
	@echo "make top-NAME          one top-level test (TOP_SIM=verilator for Verilator)"
	@echo "make top-long          the long top-level runs (survey throughput and accuracy, long traffic seeds)"
	@echo "make formal            formal proofs and their assertions in the simulator"
	@echo "make mutants           the planted faults marked for CI (mutants-all: every row)"
	@echo "make equiv-TOP         equivalence of one unit netlist and its RTL (EQ_FROM=synth or routed)"
	@echo "make equiv             the same for every unit"
	@echo "make gate-test         one top-level test on the synthesized netlist (GATE_TEST=basic)"
	@echo "make gate-reset        reset from unknown values on the netlist and the RTL"
	@echo "make synth             synthesis of the whole design at the slow corner"
	@echo "make pnr               layouts of every unit at WC and BC, routed equivalence, gate-level runs"
	@echo "make pnr-TOP           layout of one unit"
	@echo "make pnr-whole         layout of the whole top at WC and BC, every path between units timed"
	@echo "SEED=N RANDOM_INIT=1 JOBS=N BUILD=DIR change a run"

# simulator
$(SIM_DIR)/%/status: FORCE
	@$(RUN_CHECK) $* $(@D) '$(call sim_command,$(call test_list,$*),$(call test_top,$*),$(call test_dut,$*))' test

# verilator
$(VERILATOR_DIR)/%/status: FORCE
	@$(RUN_CHECK) $* $(@D) 'rm -rf $(@D)/obj && \
	  $(VERILATOR) $(VERILATOR_TEST_FLAGS) $(if $(RUN_TAG),$(VERILATOR_RANDOM_BUILD)) \
	  -f $(call test_list,$*) --top-module $(call test_top,$*) -Mdir $(@D)/obj -o sim \
	  >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }; \
	  $(@D)/obj/sim +verilator+seed+$(SEED) $(if $(RUN_TAG),$(VERILATOR_RANDOM_RUN))' test

# lint and elab, one check per build and top
define build_checks
$(BUILD)/lint/$(1)/verilator-$(2)/status: FORCE
	@$(RUN_CHECK) lint-verilator-$(1)-$(2) $$(@D) '$(VERILATOR) $(VERILATOR_LINT_FLAGS) -f rtl/$(1).f --top-module $(2)'

$(BUILD)/lint/$(1)/slang-$(2)/status: FORCE
	@$(RUN_CHECK) lint-slang-$(1)-$(2) $$(@D) '$(SLANG) -q -f rtl/$(1).f --top $(2)'

$(BUILD)/elab/$(1)/$(2)/status: FORCE
	@$(RUN_CHECK) elab-$(1)-$(2) $$(@D) '$$(call elab_command,rtl/$(1).f,$(2))'
endef
$(foreach b,$(BUILDS),$(foreach t,$(LINT_TOPS),$(eval $(call build_checks,$(b),$(t)))))

test: $(SIM_STATUS) $(TOP_STATUS)
	@$(SUMMARY) $(BUILD)/figures.txt $^

test-verilator: $(VERILATOR_STATUS)
	@$(SUMMARY) $(BUILD)/figures.txt $^

test-verilator-%: $(VERILATOR_DIR)/%/status
	@$(SUMMARY) $(VERILATOR_DIR)/$*/figures.txt $<

test-%: $(SIM_DIR)/%/status
	@$(SUMMARY) $(SIM_DIR)/$*/figures.txt $<

lint: $(LINT_STATUS)
	@$(SUMMARY) $(BUILD)/lint/figures.txt $^

elab: $(ELAB_STATUS)
	@$(SUMMARY) $(BUILD)/elab/figures.txt $^

# the mutant rows of make ci, judged as one check
MUTANT_CHECK := $(BUILD)/mutants/check/status
$(MUTANT_CHECK): $(foreach row,$(MUTANT_CI_ROWS),$(MUTANT_DIR)/$(call mutant_id,$(row))/status)
	@$(RUN_CHECK) mutants $(@D) '$(PYTHON) $(MUTANT_SCRIPT) summary $^'

ci: $(LINT_STATUS) $(SIM_STATUS) $(TOP_STATUS) $(ELAB_STATUS) $(FORMAL_STATUS) $(MUTANT_CHECK) \
  $(COV_MODEL_STATUS) $(COV_TESTS_STATUS) $(COV_DIR)/report/status
	@$(SUMMARY) $(BUILD)/figures.txt $^

# protocol models, outside ci
PROTOCOL_MODELS := $(wildcard dv/protocol/*.m)
MODEL_STATUS := $(patsubst dv/protocol/%.m,$(BUILD)/model/%/status,$(PROTOCOL_MODELS))

$(BUILD)/model/%/status: dv/protocol/%.m FORCE
	@$(RUN_CHECK) model-$* $(@D) '$(RUMUR) --output $(@D)/$*.c $< && \
	  $(CC) $(MODEL_CFLAGS) -o $(@D)/$* $(@D)/$*.c -lpthread && timeout $(MODEL_TIMEOUT) $(@D)/$*'

model: $(MODEL_STATUS)
	@command -v $(RUMUR) >/dev/null || { echo "model: $(RUMUR) not found (Debian package rumur)"; exit 1; }
	@test -n "$(PROTOCOL_MODELS)" || { echo "model: no dv/protocol/*.m to run"; exit 1; }
	@$(SUMMARY) $(BUILD)/model/figures.txt $^

clean:
	rm -rf $(BUILD)

FORCE:
