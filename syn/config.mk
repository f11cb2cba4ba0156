# ============================================================================
# config.mk : OpenROAD flow settings for SG13G2
# ============================================================================

RBD_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME     ?= rbd_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export PLATFORM         = ihp-sg13g2

# ============================================================================
# Sources and constraints
# ============================================================================

RBD_FILELIST              ?= rtl/rbd.f

export VERILOG_FILES      := $(shell $(RBD_ROOT)/syn/filelist.sh $(RBD_ROOT) $(RBD_FILELIST))
export SDC_FILE            = $(RBD_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND  = slang
# SAT-based resource sharing ran for over an hour on the full design without
# finishing, so it is left out
export SYNTH_ARGS          = -noabc -noshare
export VERILOG_DEFINES    += -DRBD_SG13G2_MACROS -DSYNTHESIS
# Yosys turns the constant tables into read-only memories before the flow's
# memory check, the largest being the LDPC shift table of 32 x 1,576 bits, and
# maps them to logic. The flow's check counts them as RAMs, so its limit is
# raised here and syn/mem_check.py refuses any RAM above 4,096 bits instead:
# those must be SRAM macros behind the RAM wrappers.
export SYNTH_MEMORY_MAX_BITS = 65536

# ============================================================================
# Hierarchy of rbd_top
# ============================================================================

# rbd_top keeps every unit as a module of its own, and the decoder keeps its
# four lane groups, so that each is mapped on its own and reported by name.
# The flow's hierarchical mode is not used because its first coarse pass runs
# without SYNTH_ARGS, so with resource sharing. The names are those that slang
# gives each instance (module$path).
RBD_UNITS        = $(shell grep -v '^\#' $(RBD_ROOT)/syn/units.txt)
RBD_LANE_GROUPS  = 0 1 2 3

ifeq ($(DESIGN_NAME),rbd_top)
export SYNTH_KEEP_MODULES = \
  $(foreach unit,$(RBD_UNITS),$(unit)$$rbd_top.u_$(patsubst rbd_%,%,$(unit))) \
  $(foreach group,$(RBD_LANE_GROUPS),rbd_ldpc_group$$rbd_top.u_ldpc_decoder.g_group[$(group)].u_group)
endif

# ============================================================================
# SRAM macros
# ============================================================================

SRAM_DIR    = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = $(notdir $(basename $(wildcard $(SRAM_DIR)/lef/RM_IHPSG13_*.lef)))

export ADDITIONAL_LEFS      += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS  += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_GDS       += $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export PDN_TCL               = $(RBD_ROOT)/syn/pdn.tcl

# ============================================================================
# Corners and layout
# ============================================================================

export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.2

# Settings of the sample ring's second layout attempt, the only one whose
# global routing converged. The taller halo widens the channels along the
# macros' pin rows. That attempt was stopped in detailed routing with
# violations left, so no layout has yet routed to the end with these or any
# other settings.
export CORE_UTILIZATION ?= 25
export PLACE_DENSITY    ?= 0.50
export MACRO_PLACE_HALO ?= 40 100
