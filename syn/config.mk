SACQ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SACQ_BUILD ?= sacq_small

export PLATFORM = asap7
export DESIGN_NAME = $(SACQ_BUILD)
export DESIGN_NICKNAME = $(SACQ_BUILD)

# sources and constraints
sacq_list = $(shell sed -e 's://.*$$::' -e 's:#.*$$::' $(1))
export VERILOG_FILES = $(addprefix $(SACQ_ROOT)/,$(call sacq_list,$(SACQ_ROOT)/rtl/$(SACQ_BUILD).f))
export VERILOG_INCLUDE_DIRS = $(SACQ_ROOT)/rtl/include
export SDC_FILE = $(SACQ_ROOT)/syn/constraints.sdc

# memory macros, one for each model of rtl/models
SACQ_MODELS := $(addprefix $(SACQ_ROOT)/,$(call sacq_list,$(SACQ_ROOT)/rtl/models/models.f))
SACQ_MACROS := $(shell sed -n 's/^[[:space:]]*module[[:space:]]\{1,\}\([A-Za-z_][A-Za-z0-9_]*\).*/\1/p' $(SACQ_MODELS))
export ADDITIONAL_LEFS = $(foreach macro,$(SACQ_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SACQ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# the slow corner, as in synthesis
export CORNER = WC

# floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 5 5
