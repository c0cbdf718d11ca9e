# synthesis of the default build with the asap7 macros, at the slow corner
SYNTH_DIR ?= $(BUILD)/synth
SYNTH_TOP ?= hvf_top
SYNTH_UNITS := hvf_cfg hvf_ingest hvf_cand hvf_delay hvf_fetch hvf_integ hvf_mask hvf_log hvf_fit hvf_out
SYNTH_LIST ?= rtl/hvf.f
SYNTH_DEFINES := +define+HVF_ASAP7_MACROS
SYNTH_SDC ?= syn/hvf_synth.sdc
SYNTH_THREADS ?= $(JOBS)
SYNTH_TIMEOUT ?= 3600

# libraries: standard cells first, as the first sets the time unit, then
# every macro that has a simulation model
SYNTH_PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR := $(SYNTH_PLATFORM_DIR)/lib/NLDM
SYNTH_CELL_LIBS := \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_MACROS := $(sort $(basename $(notdir $(wildcard rtl/common/macros/fake*.v))))
SYNTH_LIBS := $(addprefix $(SYNTH_LIB_DIR)/,$(SYNTH_CELL_LIBS)) \
  $(foreach macro,$(SYNTH_MACROS),$(SYNTH_LIB_DIR)/$(macro).lib)

# the platform's own list of cells that the layout does not take
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
