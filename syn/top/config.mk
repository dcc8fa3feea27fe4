# =============================================================================
# config.mk : OpenROAD flow synthesis of the whole design
# =============================================================================

VZ_ROOT  := $(abspath $(dir $(DESIGN_CONFIG))/../..)
VZ_FILES := $(shell cd $(VZ_ROOT) && awk '/^-f/ { while ((getline f < $$2) > 0) print f; next } \
              { print }' rtl/vz.f)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM           = asap7
export DESIGN_NAME        = vz_top
export VERILOG_FILES      = $(addprefix $(VZ_ROOT)/,$(VZ_FILES))
export SDC_FILE           = $(VZ_ROOT)/syn/constraint.sdc

# The RAM wrapper has no ASAP7 macro of the scratchpad's size, so every
# instance is left as a black box and timed at its ports only.
export SYNTH_BLACKBOXES   = vz_ram_1r1w

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =
export SYNTH_HIERARCHICAL = 1

# Every module keeps its hierarchy, because the size threshold needs a cost
# for each module and a black box has none.
export SYNTH_MINIMUM_KEEP_SIZE =

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
