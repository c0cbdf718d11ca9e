# line and branch coverage of rtl/ in Verilator: make coverage
# COVERAGE_ALL=1 adds the narrow, wide, other-size and random-init tests,
# traffic seeds included

COVERAGE_ALL ?= 0
COV_DIR := $(BUILD)/coverage
COV_FLAGS := --coverage-line --coverage-user
# unit models spend their time in the compiler, not in the run
COV_UNIT_FLAGS := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
COV_REPORT := $(PYTHON) dv/coverage/report.py
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_PLAN := dv/coverage/plan.txt
COV_PLAN_POINTS := $(filter-out %_bind.sv,$(sort $(wildcard dv/coverage/hvf_cov_plan_*.sv))) \
  dv/coverage/hvf_cov_plan_bind.sv
VERILATOR_COVERAGE ?= verilator_coverage

# default build: unit lists that set no build size, top cases of build hvf
# without random initial state
COV_SIZE_LISTS := $(shell grep -l -E 'HVF_(CHANNELS|SUBBANDS|MAX_WINDOW)=' $(wildcard dv/unit/*/*.f))
COV_UNIT_LISTS := $(sort $(wildcard dv/unit/*/*.f))
COV_UNIT_LISTS := $(if $(filter 1,$(COVERAGE_ALL)),$(COV_UNIT_LISTS),$(filter-out $(COV_SIZE_LISTS),$(COV_UNIT_LISTS)))
COV_UNIT_TESTS := $(notdir $(basename $(COV_UNIT_LISTS)))
cov_model = $(call top_build,$(1))$(call top_tag,$(1))
cov_default = $(if $(filter 1,$(COVERAGE_ALL)),$(1),$(foreach t,$(1),$(if $(filter hvf,$(call cov_model,$(t))),$(t))))
COV_TOP_TESTS := $(call cov_default,$(TOP_TESTS))
COV_TRAFFIC_TESTS := $(call cov_default,$(TOP_TRAFFIC_TESTS))

COV_UNIT_STATUS := $(foreach t,$(COV_UNIT_TESTS),$(COV_DIR)/unit/$(t)/status)
# the traffic cases are the longest runs, so they are listed first to start first
COV_TOP_STATUS := $(foreach t,$(COV_TRAFFIC_TESTS) $(COV_TOP_TESTS),$(COV_DIR)/top/$(t)/status)
COV_MODEL_STATUS := $(sort $(foreach t,$(COV_TOP_TESTS),$(COV_DIR)/model/$(call cov_model,$(t))/status) \
  $(foreach t,$(COV_TRAFFIC_TESTS),$(COV_DIR)/model/traffic-$(call cov_model,$(t))/status))

# objects are removed once the model is built, to keep the folder small
cov_build = $(VERILATOR) $(VERILATOR_TEST_FLAGS) $(COV_FLAGS) $(1) -Mdir $(2)/obj -o ../sim \
  >$(2)/build.log 2>&1 || { tail -n 40 $(2)/build.log; exit 1; }; rm -rf $(2)/obj

# unit tests
$(COV_DIR)/unit/%/status: FORCE
	@rm -rf $(@D)/obj $(@D)/sim $(@D)/coverage.dat
	@$(RUN_CHECK) $* $(@D) 'mkdir -p $(@D) && \
	  $(call cov_build,$(COV_UNIT_FLAGS) -f $(call test_list,$*) --top-module $(call test_top,$*),$(@D)) && \
	  $(@D)/sim +verilator+seed+$(SEED) +verilator+coverage+file+$(@D)/coverage.dat' test
	@rm -f $(@D)/sim

# one top-level model per build and testbench (traffic-BUILD for the traffic
# testbench), with the test plan cover points; every top test waits for it,
# so its compiler runs on every job slot, and its time limit allows for a
# loaded machine
COV_MODEL_TIMEOUT ?= 2400
cov_model_build = $(patsubst traffic-%,%,$(patsubst %-random-init,%,$(1)))
cov_model_top = $(if $(filter traffic-%,$(1)),tb_hvf_traffic,tb_hvf_top)

$(COV_DIR)/model/%/status: FORCE
	@rm -rf $(@D)/obj $(@D)/sim
	@mkdir -p $(@D)
	@$(call $(if $(filter traffic-%,$*),traffic_files,top_files),$(call cov_model_build,$*),$(@D)/files.f)
	@printf '%s\n' $(COV_PLAN_POINTS) >>$(@D)/files.f
	@CHECK_TIMEOUT=$(COV_MODEL_TIMEOUT) $(RUN_CHECK) coverage-model-$* $(@D) '$(call cov_build,$(if $(filter %-random-init,$*),$(VERILATOR_RANDOM_BUILD)) \
	  --build-jobs $(JOBS) -f $(@D)/files.f --top-module $(call cov_model_top,$*),$(@D))'

# top-level tests
define cov_top_test
$(COV_DIR)/top/$(1)/status: RANDOM_INIT := $(call top_random,$(1))
$(COV_DIR)/top/$(1)/status: $(COV_DIR)/model/$(call cov_model,$(1))/status FORCE
	@rm -f $$(@D)/records.txt $$(@D)/done.txt $$(@D)/coverage.dat
	@CHECK_TIMEOUT=$(call top_timeout,$(1)) $(RUN_CHECK) top-$(1) $$(@D) '$(call top_generate,$(1),$$(@D)) && { \
	  $(COV_DIR)/model/$(call cov_model,$(1))/sim +verilator+seed+$(SEED) \
	  $(if $(call top_tag,$(1)),$(VERILATOR_RANDOM_RUN)) +verilator+coverage+file+$$(@D)/coverage.dat \
	  $$$$(cat $$(@D)/plusargs.txt); run=$$$$?; $(call top_compare,$(1),$$(@D)) && exit $$$$run; }' test
endef
$(foreach t,$(COV_TOP_TESTS),$(eval $(call cov_top_test,$(t))))

# traffic cases, run with the case seed as in the simulator
define cov_traffic_test
$(COV_DIR)/top/$(1)/status: SEED := $(call top_field,$(1),seed)
$(COV_DIR)/top/$(1)/status: $(COV_DIR)/model/traffic-$(call cov_model,$(1))/status FORCE
	@rm -f $$(@D)/coverage.dat
	@CHECK_TIMEOUT=$(call traffic_timeout,$(1)) $(RUN_CHECK) top-$(1) $$(@D) \
	  '$(PYTHON) dv/top/traffic_gen.py $(call top_case,$(1)) $$(@D) && { \
	  $(COV_DIR)/model/traffic-$(call cov_model,$(1))/sim +verilator+seed+$$(SEED) \
	  $(if $(call top_tag,$(1)),$(VERILATOR_RANDOM_RUN)) +verilator+coverage+file+$$(@D)/coverage.dat \
	  $$$$(cat $$(@D)/plusargs.txt); run=$$$$?; $(PYTHON) dv/top/traffic_check.py $$(@D) && exit $$$$run; }' test
endef
$(foreach t,$(COV_TRAFFIC_TESTS),$(eval $(call cov_traffic_test,$(t))))

# merge the passing tests and report
COV_TESTS_STATUS := $(COV_UNIT_STATUS) $(COV_TOP_STATUS)

$(COV_DIR)/report/status: $(COV_TESTS_STATUS) FORCE
	@mkdir -p $(@D)
	@for s in $(COV_TESTS_STATUS); do \
	  read -r result name rest <$$s 2>/dev/null || continue; \
	  case $$result in PASS|KNOWN-PASS) echo "$$name=$$(dirname $$s)/coverage.dat";; esac; \
	done >$(@D)/tests.txt
	@$(RUN_CHECK) coverage $(@D) 'rm -f $(@D)/merged.dat && \
	  test -s $(@D)/tests.txt && \
	  $(VERILATOR_COVERAGE) --write $(@D)/merged.dat $$(sed "s/^[^=]*=//" $(@D)/tests.txt) && \
	  rm -rf $(@D)/annotated && \
	  $(VERILATOR_COVERAGE) --annotate $(@D)/annotated --annotate-min 1 $(@D)/merged.dat && \
	  $(COV_REPORT) $(@D)/merged.dat $(COV_EXCLUSIONS) $(COV_PLAN) $(COV_DIR)/report.txt \
	    $$(cat $(@D)/tests.txt)'

.PHONY: coverage
coverage: $(COV_MODEL_STATUS) $(COV_TESTS_STATUS) $(COV_DIR)/report/status
	@$(SUMMARY) $(COV_DIR)/figures.txt $^
