# =============================================================================
# syn.mk : lane synthesis, layout, fault simulation and whole-design synthesis
# =============================================================================

.PHONY: synth-lane pnr-lane faultsim synth

# The flow is a make of its own, so the caller's flags are not passed down.
ORFS        = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL TMPDIR=/tmp \
              make --no-print-directory -f $(FLOW_HOME)/Makefile
SYN_DIR     = $(abspath $(BUILD))/syn
LANE_FLOW   = $(ORFS) DESIGN_CONFIG=$(abspath syn/lane/config.mk) \
              WORK_HOME=$(SYN_DIR)/lane NUM_CORES=4
LANE_OUT    = $(SYN_DIR)/lane/results/asap7/vz_modmul_lane/base
LANE_NET    = $(LANE_OUT)/1_2_yosys.v
LANE_REPORT = $(LANE_FLOW) run RUN_SCRIPT=$(abspath syn/report.tcl)

# =============================================================================
# One multiplier lane
# =============================================================================

$(LANE_NET): syn/lane/config.mk syn/constraint.sdc rtl/common/vz_modmul.sv \
             rtl/common/vz_modmul_mul16.sv rtl/pkg/vz_pkg.sv
	@mkdir -p $(SYN_DIR)/lane
	$(LANE_FLOW) clean_synth
	$(LANE_FLOW) synth

synth-lane: $(LANE_NET)
	$(LANE_FLOW) floorplan
	set -o pipefail; $(LANE_REPORT) REPORT_STAGE=2_floorplan RUN_LOG_NAME_STEM=report_floorplan \
	  | grep '^report:' | tee $(SYN_DIR)/lane/floorplan.txt

pnr-lane: $(LANE_NET)
	$(LANE_FLOW) route
	set -o pipefail; $(LANE_REPORT) REPORT_STAGE=5_route RUN_LOG_NAME_STEM=report_route \
	  | grep '^report:' | tee $(SYN_DIR)/lane/route.txt
	@grep -h 'Number of violations\|violation count' \
	  $(SYN_DIR)/lane/logs/asap7/vz_modmul_lane/base/5_2_route.log | tail -n 1

# =============================================================================
# Stuck-at fault simulation of the lane netlist
# =============================================================================

faultsim: $(LANE_NET)
	$(PYTHON) -c 'import kyupy' 2> /dev/null || $(PYTHON) -m pip install -q kyupy numba
	$(PYTHON) syn/faultsim.py --netlist $(LANE_NET) --out $(SYN_DIR)/faultsim.txt

# =============================================================================
# Whole design, scratchpad RAM wrappers as black boxes
# =============================================================================

synth:
	@mkdir -p $(SYN_DIR)/top
	$(ORFS) DESIGN_CONFIG=$(abspath syn/top/config.mk) WORK_HOME=$(SYN_DIR)/top \
	  NUM_CORES=4 synth
