SACQ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SACQ_BUILD ?= sacq_small

export PLATFORM = asap7
export DESIGN_NAME = $(SACQ_BUILD)
export DESIGN_NICKNAME = $(SACQ_BUILD)

# sources and constraints
sacq_list = $(shell sed -e 's://.*$$::' -e 's:#.*$$::' $(1))
export VERILOG_FILES = $(addprefix $(SACQ_ROOT)/,$(call sacq_list,$(SACQ_ROOT)/rtl/$(SACQ_BUILD).f))
export VERILOG_INCLUDE_DIRS = $(SACQ_ROOT)/rtl/include
sacq_sdc = $(if $(filter sacq_trk,$(SACQ_BUILD)),constraints_trk.sdc,constraints.sdc)
export SDC_FILE = $(SACQ_ROOT)/syn/$(sacq_sdc)

# The transform's twiddle table is a 7,680-bit constant table built from
# gates, not an array that belongs in a macro.
export SYNTH_MEMORY_MAX_BITS = 8192

# memory macros, one for each model of rtl/models
# The tracking block's one macro holds the loop engine's state RAM of 256
# words by 64 bits.
SACQ_MODELS := $(addprefix $(SACQ_ROOT)/,$(call sacq_list,$(SACQ_ROOT)/rtl/models/models.f))
SACQ_ALL_MACROS := $(shell sed -n 's/^[[:space:]]*module[[:space:]]\{1,\}\([A-Za-z_][A-Za-z0-9_]*\).*/\1/p' $(SACQ_MODELS))
SACQ_MACROS := $(if $(filter sacq_trk,$(SACQ_BUILD)),fakeram_256x64,$(SACQ_ALL_MACROS))
export ADDITIONAL_LEFS = $(foreach macro,$(SACQ_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SACQ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fakeram.*

# corners
# The fakeram macros come with one Liberty view only, so both corners time
# them with it. Synthesis and the single-corner steps use the slow corner.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# reports
export POST_FINAL_REPORT_TCL = $(SACQ_ROOT)/syn/report.tcl
