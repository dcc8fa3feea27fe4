# =============================================================================
# config.mk : OpenROAD flow layout of one block or unit
# =============================================================================

VZ_ROOT   := $(abspath $(dir $(DESIGN_CONFIG))/../..)
VZ_ROW    := $(shell awk -v b=$(VZ_BLOCK) '$$1 == b' $(VZ_ROOT)/syn/pnr/blocks.tsv)
VZ_FILES  := $(shell cd $(VZ_ROOT) && awk '/^-f/ { while ((getline f < $$2) > 0) print f; next } \
               { print }' rtl/vz.f)
VZ_MACROS := $(notdir $(basename $(wildcard $(VZ_ROOT)/dv/macros/*.sv)))

ifeq ($(VZ_ROW),)
  $(error block '$(VZ_BLOCK)' is not listed in syn/pnr/blocks.tsv)
endif

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM           = asap7
export DESIGN_NAME        = $(word 2,$(VZ_ROW))
export DESIGN_NICKNAME    = $(VZ_BLOCK)
export SDC_FILE           = $(VZ_ROOT)/syn/constraint.sdc
export VERILOG_TOP_PARAMS = $(subst =, ,$(filter-out -,$(word 4,$(VZ_ROW))))

# The macro models are read only to be replaced by their liberty views.
export VERILOG_FILES      = $(addprefix $(VZ_ROOT)/,$(VZ_FILES)) \
                            $(wildcard $(VZ_ROOT)/dv/macros/*.sv)

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

export ADDITIONAL_LEFS    = $(foreach m,$(VZ_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS    = $(foreach m,$(VZ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION   = $(word 5,$(VZ_ROW))
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY      = $(word 6,$(VZ_ROW))
export VZ_PORT_CLOCK      = $(word 7,$(VZ_ROW))
