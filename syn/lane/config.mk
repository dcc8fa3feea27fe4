# =============================================================================
# config.mk : OpenROAD flow configuration of one multiplier lane
# =============================================================================

VZ_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/../..)

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

export PLATFORM           = asap7
export DESIGN_NAME        = vz_modmul
export DESIGN_NICKNAME    = vz_modmul_lane
export VERILOG_FILES      = $(VZ_ROOT)/rtl/pkg/vz_pkg.sv \
                            $(VZ_ROOT)/rtl/common/vz_modmul_mul16.sv \
                            $(VZ_ROOT)/rtl/common/vz_modmul.sv
export VERILOG_TOP_PARAMS = Stages 7
export SDC_FILE           = $(VZ_ROOT)/syn/constraint.sdc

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

export CORE_UTILIZATION   = 50
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY      = 0.60
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*
