HVF_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= hvf_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# sources
export VERILOG_FILES = $(filter-out $(HVF_ROOT)/rtl/common/macros/%, \
  $(sort $(wildcard $(HVF_ROOT)/rtl/*/*.v)))
export VERILOG_INCLUDE_DIRS = $(HVF_ROOT)/rtl/include
export VERILOG_DEFINES = -D HVF_ASAP7_MACROS
export SDC_FILE = $(HVF_ROOT)/syn/hvf.sdc

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# every macro that the RAM wrappers select in the three builds
HVF_MACROS = \
  fakeram7_256x256 \
  fakeram7_128x64 \
  fakeram7_256x32 \
  fakeram_256x128 \
  fakeram_512x8 \
  fakeregfile_64x64 \
  fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(HVF_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(HVF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# the macros have no GDS in the platform
export GDS_ALLOW_EMPTY = fake.*

# floorplan and placement; HVF_UTILIZATION_<unit> overrides the utilization
export CORE_UTILIZATION ?= $(or $(HVF_UTILIZATION_$(DESIGN_NAME)),40)
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = $(or $(HVF_HALO_$(DESIGN_NAME)),2 2)

# hvf_mask is spread out because at 40% the global router left thousands of
# gcell edges over capacity and detailed routing ran past 30 minutes, and at
# 25% once its pool words carried the centred moment
HVF_UTILIZATION_hvf_mask = 18

# the whole top holds many macro tiles, and at smaller halos a small change of
# the die leaves rows in channels between macros too narrow for the straps of
# the power grid
HVF_UTILIZATION_hvf_top = 30
HVF_HALO_hvf_top = 6 6

# hold repair aims above zero where register outputs feed the write pins of
# the pool macros, whose clock arrives later than that of the registers, and
# the fast corner left up to 16 ps of hold unmet after routing at zero; the
# whole top lost 36 ps of a 30 ps margin on such a pin in detailed routing
export HOLD_SLACK_MARGIN ?= $(or $(HVF_HOLD_MARGIN_$(DESIGN_NAME)),0)
HVF_HOLD_MARGIN_hvf_mask = 30
HVF_HOLD_MARGIN_hvf_top = 50

# a second hold repair after global route, for units whose flow pass stops at
# its buffer cap (20% of the cells); in hvf_mask the 4,000 port inputs, each
# padded by about 470 ps at WC, took that cap before the macro write data
export HVF_HOLD_BUFFERS = $(HVF_HOLD_BUFFERS_$(DESIGN_NAME))
export POST_GLOBAL_ROUTE_TCL = $(if $(HVF_HOLD_BUFFERS),$(HVF_ROOT)/syn/grt_hold.tcl)
HVF_HOLD_BUFFERS_hvf_mask = 40

# per-corner timing and open nets for the layout check
export POST_FINAL_REPORT_TCL = $(HVF_ROOT)/syn/final_corners.tcl
