# top-level tests: dv/tests/cases/<name>.json describes test <name>, which
# runs as make top-<name> in the simulator or with TOP_SIM=verilator

TOP_SIM ?= sim
PYTHON ?= /usr/bin/python3
TOP_DIR := $(BUILD)/top
TOP_CASES := $(sort $(wildcard dv/tests/cases/*.json))
TOP_ALL_TESTS := $(notdir $(basename $(TOP_CASES)))
# longer runs, outside make test, with a time limit of their own; they run in
# Verilator unless TOP_LONG_SIM says otherwise, as the event simulator needs
# several hours for the survey runs
TOP_LONG_TESTS := throughput throughput-linear throughput-full throughput-tail accuracy accuracy-linear accuracy-tail accuracy-linear-tail accuracy-8x32
TOP_LONG_TIMEOUT ?= 7200
TOP_LONG_SIM ?= verilator
TOP_CHECKER_FILES := $(sort $(wildcard dv/checkers/*.sv))
TOP_TB_LIST := dv/tb/hvf_tb.f
TRAFFIC_TB_LIST := dv/tb/hvf_traffic.f
TOP_SOURCES := $(TOP_CHECKER_FILES) $(filter-out +%,$(shell cat $(TOP_TB_LIST))) $(wildcard dv/tb/*.svh) $(wildcard rtl/*/*.v rtl/include/*.vh)

top_case = dv/tests/cases/$(1).json
top_field = $(shell sed -n 's/.*"$(2)": *"\{0,1\}\([A-Za-z0-9_]*\).*/\1/p' $(call top_case,$(1)))
top_build = $(or $(call top_field,$(1),build),hvf)
top_random = $(if $(filter true,$(call top_field,$(1),random_init)),1,$(RANDOM_INIT))
top_tag = $(if $(filter 1,$(call top_random,$(1))),-random-init)
top_is_long = $(filter $(1),$(TOP_LONG_TESTS) $(TOP_TRAFFIC_LONG))
# a directed case may give a time limit of its own ("timeout", seconds)
top_timeout = $(if $(filter $(1),$(TOP_LONG_TESTS)),$(TOP_LONG_TIMEOUT),$(or $(call top_field,$(1),timeout),900))
top_dir = $(TOP_DIR)/$(1)/$(or $(2),$(if $(call top_is_long,$(1)),$(TOP_LONG_SIM),$(TOP_SIM)))$(call top_tag,$(1))
top_obj = $(TOP_DIR)/verilator-$(call top_build,$(1))$(call top_tag,$(1))

# random full-traffic cases ("kind": "traffic"), with the long ones ("long": true) in make top-long
TOP_TRAFFIC_ALL := $(foreach t,$(TOP_ALL_TESTS),$(if $(filter traffic,$(call top_field,$(t),kind)),$(t)))
TOP_TRAFFIC_LONG := $(foreach t,$(TOP_TRAFFIC_ALL),$(if $(filter true,$(call top_field,$(t),long)),$(t)))
TOP_TRAFFIC_TESTS := $(filter-out $(TOP_TRAFFIC_LONG),$(TOP_TRAFFIC_ALL))
TOP_TESTS := $(filter-out $(TOP_LONG_TESTS) $(TOP_TRAFFIC_ALL),$(TOP_ALL_TESTS))

# $(call top_files,BUILD,FILE): the file list of one build
top_files = printf "%s\n" "-f rtl/$(1).f" $(TOP_CHECKER_FILES) "-f $(TOP_TB_LIST)" >$(2)

top_generate = $(PYTHON) dv/top/gen.py $(call top_case,$(1)) $(2)
# a case may also write properties of its own (arrival_checks.json), checked first so
# that their figures reach the comparison's targets; the mark file keeps the
# recipe free of shell variables, so that it also serves the gate-level test
top_compare = rm -f $(2)/own_failed; \
  $(PYTHON) dv/top/scenarios_arrival.py $(2) || touch $(2)/own_failed; \
  $(PYTHON) dv/top/compare.py $(2) && test ! -e $(2)/own_failed

top_sim_run = $(call top_files,$(call top_build,$(1)),$(2)/files.f) && \
  $(call sim_command,$(2)/files.f,tb_hvf_top,hvf_top) $$(cat $(2)/plusargs.txt)

top_verilator_run = $(call top_obj,$(1))/sim +verilator+seed+$(SEED) \
  $(if $(call top_tag,$(1)),$(VERILATOR_RANDOM_RUN)) $$(cat $(2)/plusargs.txt)

# $(call top_test,TEST,SIM): the status rule of one test in one simulator
define top_test
$(call top_dir,$(1),$(2))/status: RANDOM_INIT := $(call top_random,$(1))
$(call top_dir,$(1),$(2))/status: $(if $(filter verilator,$(2)),$(call top_obj,$(1))/sim) FORCE
	@rm -f $$(@D)/records.txt $$(@D)/done.txt
	@CHECK_TIMEOUT=$(call top_timeout,$(1)) $(RUN_CHECK) top-$(1) $$(@D) '$(call top_generate,$(1),$$(@D)) && { \
	  $(if $(filter verilator,$(2)),$$(call top_verilator_run,$(1),$$(@D)),$$(call top_sim_run,$(1),$$(@D))); \
	  run=$$$$?; $(call top_compare,$(1),$$(@D)) && exit $$$$run; }' test
endef
TOP_DIRECTED := $(filter-out $(TOP_TRAFFIC_ALL),$(TOP_ALL_TESTS))
$(foreach t,$(TOP_DIRECTED),$(eval $(call top_test,$(t),sim)))
$(foreach t,$(TOP_DIRECTED),$(eval $(call top_test,$(t),verilator)))

# traffic cases: generator, testbench and scoreboard; the case seed is the
# simulator seed unless SEED is given, and long cases have TOP_LONG_TIMEOUT
traffic_files = printf "%s\n" "-f rtl/$(1).f" $(TOP_CHECKER_FILES) "-f $(TRAFFIC_TB_LIST)" >$(2)
traffic_timeout = $(if $(filter true,$(call top_field,$(1),long)),$(TOP_LONG_TIMEOUT),900)
traffic_obj = $(TOP_DIR)/verilator-traffic-$(call top_build,$(1))$(call top_tag,$(1))

traffic_sim_run = $(call traffic_files,$(call top_build,$(1)),$(2)/files.f) && \
  $(call sim_command,$(2)/files.f,tb_hvf_traffic,hvf_top) $$(cat $(2)/plusargs.txt)

traffic_verilator_run = $(call traffic_obj,$(1))/sim +verilator+seed+$(SEED) \
  $(if $(call top_tag,$(1)),$(VERILATOR_RANDOM_RUN)) $$(cat $(2)/plusargs.txt)

# $(call traffic_test,TEST,SIM): the status rule of one traffic case in one simulator
define traffic_test
$(call top_dir,$(1),$(2))/status: SEED := $(call top_field,$(1),seed)
$(call top_dir,$(1),$(2))/status: $(if $(filter verilator,$(2)),$(call traffic_obj,$(1))/sim) FORCE
	@CHECK_TIMEOUT=$(call traffic_timeout,$(1)) $(RUN_CHECK) top-$(1) $$(@D) \
	  '$(PYTHON) dv/top/traffic_gen.py $(call top_case,$(1)) $$(@D) && { \
	  $(if $(filter verilator,$(2)),$$(call traffic_verilator_run,$(1),$$(@D)),$$(call traffic_sim_run,$(1),$$(@D))); \
	  run=$$$$?; $(PYTHON) dv/top/traffic_check.py $$(@D) && exit $$$$run; }' test
endef
$(foreach t,$(TOP_TRAFFIC_ALL),$(eval $(call traffic_test,$(t),sim)))
$(foreach t,$(TOP_TRAFFIC_ALL),$(eval $(call traffic_test,$(t),verilator)))

define top_target
top-$(1): $(call top_dir,$(1),$(2))/status
	@$(SUMMARY) $(call top_dir,$(1),$(2))/figures.txt $$<
endef
$(foreach t,$(TOP_DIRECTED),$(eval $(call top_target,$(t))))
$(foreach t,$(TOP_TRAFFIC_ALL),$(eval $(call top_target,$(t))))

# one Verilator model per build, shared by the tests of that build
$(TOP_DIR)/verilator-%/sim: $(TOP_SOURCES)
	@mkdir -p $(@D)
	@$(call top_files,$(patsubst %-random-init,%,$*),$(@D)/files.f)
	@echo "verilator: building tb_hvf_top for $*"
	@$(VERILATOR) $(VERILATOR_TEST_FLAGS) $(if $(filter %-random-init,$*),$(VERILATOR_RANDOM_BUILD)) \
	  -f $(@D)/files.f --top-module tb_hvf_top -Mdir $(@D)/obj -o ../sim \
	  >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# one Verilator model of the traffic testbench per build; its stem is the
# shorter, so this rule wins over the one above
TRAFFIC_SOURCES := $(TOP_CHECKER_FILES) $(filter-out +%,$(shell cat $(TRAFFIC_TB_LIST))) $(wildcard dv/tb/*.svh) $(wildcard rtl/*/*.v rtl/include/*.vh)

$(TOP_DIR)/verilator-traffic-%/sim: $(TRAFFIC_SOURCES)
	@mkdir -p $(@D)
	@$(call traffic_files,$(patsubst %-random-init,%,$*),$(@D)/files.f)
	@echo "verilator: building tb_hvf_traffic for $*"
	@$(VERILATOR) $(VERILATOR_TEST_FLAGS) $(if $(filter %-random-init,$*),$(VERILATOR_RANDOM_BUILD)) \
	  -f $(@D)/files.f --top-module tb_hvf_traffic -Mdir $(@D)/obj -o ../sim \
	  >$(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

TOP_STATUS := $(foreach t,$(TOP_TESTS) $(TOP_TRAFFIC_TESTS),$(call top_dir,$(t),sim)/status)
TOP_VERILATOR_STATUS := $(foreach t,$(TOP_TESTS) $(TOP_TRAFFIC_TESTS),$(call top_dir,$(t),verilator)/status)

.PHONY: top top-long top-refmodel $(addprefix top-,$(TOP_ALL_TESTS))

top: $(foreach t,$(TOP_TESTS) $(TOP_TRAFFIC_TESTS),$(call top_dir,$(t))/status)
	@$(SUMMARY) $(TOP_DIR)/figures.txt $^

top-long: $(foreach t,$(TOP_LONG_TESTS) $(TOP_TRAFFIC_LONG),$(call top_dir,$(t))/status)
	@$(SUMMARY) $(TOP_DIR)/figures-long.txt $^

# checks of the reference model itself
$(TOP_DIR)/refmodel/status: FORCE
	@$(RUN_CHECK) top-refmodel $(@D) '$(PYTHON) dv/model/test_hvf_model.py' test

top-refmodel: $(TOP_DIR)/refmodel/status
	@$(SUMMARY) $(TOP_DIR)/refmodel/figures.txt $<

TOP_STATUS += $(TOP_DIR)/refmodel/status
TOP_VERILATOR_STATUS += $(TOP_DIR)/refmodel/status

# self-test of the traffic scoreboard on a run of its own, with faults planted
$(TOP_DIR)/traffic-scoreboard/status: FORCE
	@$(RUN_CHECK) top-traffic-scoreboard $(@D) '$(PYTHON) dv/top/test_traffic_check.py' test

top-traffic-scoreboard: $(TOP_DIR)/traffic-scoreboard/status
	@$(SUMMARY) $(TOP_DIR)/traffic-scoreboard/figures.txt $<

.PHONY: top-traffic-scoreboard
TOP_STATUS += $(TOP_DIR)/traffic-scoreboard/status
TOP_VERILATOR_STATUS += $(TOP_DIR)/traffic-scoreboard/status
