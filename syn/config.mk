SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
PMR_ROOT := $(abspath $(SYN_DIR)/..)
PDK_ROOT ?= /opt/pdk
SRAM_LIB_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM := RM_IHPSG13_1P_1024x32_c2_bm_bist
include $(SYN_DIR)/units.mk
UNIT ?= top

# DESIGN
export DESIGN_NAME = pmr_$(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export PLATFORM = ihp-sg13g2
export VERILOG_FILES = $(addprefix $(PMR_ROOT)/,$(shell sed -e 's|//.*||' -e '/^[[:space:]]*[-+]/d' $(PMR_ROOT)/rtl/pmr_rtl.f))
export VERILOG_INCLUDE_DIRS = $(PMR_ROOT)/rtl/include
export SDC_FILE = $(SYN_DIR)/pmr_top.sdc

# CORNERS
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2

# SRAM MACRO
ifneq ($(filter $(UNIT),$(SRAM_UNITS)),)
export ADDITIONAL_LEFS = $(SRAM_LIB_DIR)/lef/$(SRAM).lef
export ADDITIONAL_LIBS = $(SRAM_LIB_DIR)/lib/$(SRAM)_typ_1p20V_25C.lib
export ADDITIONAL_SLOW_LIBS = $(SRAM_LIB_DIR)/lib/$(SRAM)_slow_1p08V_125C.lib
export ADDITIONAL_FAST_LIBS = $(SRAM_LIB_DIR)/lib/$(SRAM)_fast_1p32V_m55C.lib
export ADDITIONAL_TYP_LIBS = $(ADDITIONAL_LIBS)
export ADDITIONAL_GDS = $(SRAM_LIB_DIR)/gds/$(SRAM).gds
export MACRO_PLACE_HALO = 20 20
endif

# FLOORPLAN
export CORE_UTILIZATION = $(call unit_utilization,$(UNIT))
export PDN_TCL = $(SYN_DIR)/pdn.tcl
export PLACE_DENSITY = 0.55
# Some units have close to a thousand pins, so pins may take every track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export TNS_END_PERCENT = 100

# FILL
# Decap cells break rule M1.b, so only plain fill cells are placed.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export USE_FILL = 1
