# simulator
SIM ?= poppy
SIM_FLAGS ?= --timescale 1ns/1ps

# $(call sim_command,LIST,TOP,DUT)
sim_command = $(SIM) sim $(SIM_FLAGS) -f $(1) --top $(2) --seed $(SEED) \
  $(if $(filter 1,$(RANDOM_INIT)),--two-state=random:$(SEED) --two-state-module $(3))

# synthesis lint: no latch, combinational loop, undriven or multiply driven net
SYN ?= gatesyn
ELAB_FLAGS ?= --rules chip --no-latches

# $(call elab_command,LIST,TOP); macro models are read as trusted cells
elab_command = $(SYN) lint --top $(2) $(ELAB_FLAGS) $(addprefix --ours ,$(MACRO_MODELS)) \
  $(ELAB_DEFINES) -f $(1)
