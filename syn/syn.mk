# =============================================================================
# syn.mk : lane layout, fault simulation and unit-by-unit synthesis
# =============================================================================

.PHONY: synth-lane pnr-lane faultsim synth synth-unit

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
# Every block and unit of vz_top, one at a time
# =============================================================================

# Blocks run first, because each unit times its black boxes with their
# figures. A run that passes the memory or time cap fails, and the others
# still run.
SYN_UNITS   = $(shell awk '!/^\#/ && NF { print $$1 }' syn/units.tsv)
SYN_BLOCKS  = $(shell awk '!/^\#/ && NF && $$3 == "-" { print $$2 "=" $$1 }' syn/units.tsv)
SYN_MEM_KB  = 14000000
SYN_TIME    = 60m
UNIT_DIR    = $(SYN_DIR)/$(UNIT)
UNIT_OUT    = $(UNIT_DIR)/results/asap7/$(UNIT)/base
UNIT_FLOW   = $(ORFS) DESIGN_CONFIG=$(abspath syn/unit/config.mk) WORK_HOME=$(UNIT_DIR) \
              VZ_UNIT=$(UNIT) NUM_CORES=2
BANK_LIB    = $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib

synth:
	@mkdir -p $(SYN_DIR)
	@start=$$(date +%s); failed=""; \
	for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	echo "synth: $$(( $$(date +%s) - start )) s" | tee $(SYN_DIR)/time.txt; \
	test -z "$$failed" || { echo "synth: failed:$$failed"; exit 1; }
	$(PYTHON) syn/summary.py --units syn/units.tsv --dir $(SYN_DIR) | tee $(SYN_DIR)/summary.txt

synth-unit:
	@mkdir -p $(UNIT_DIR)/models
	$(UNIT_FLOW) clean_synth
	ulimit -v $(SYN_MEM_KB); timeout $(SYN_TIME) $(UNIT_FLOW) $(UNIT_OUT)/1_2_yosys.v
	$(PYTHON) syn/bbox_lib.py --stub $(UNIT_OUT)/1_1_blackboxes.v --sdc syn/constraint.sdc \
	  $(foreach b,$(SYN_BLOCKS),--block $(subst =,=$(SYN_DIR)/,$(b))/sta.txt) \
	  --macro vz_ram_1r1w=$(BANK_LIB) --out $(UNIT_DIR)/models
	set -o pipefail; $(UNIT_FLOW) run OPENROAD_EXE=$$(command -v sta) \
	  RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=sta \
	  VZ_STA_OUT=$(UNIT_DIR)/sta.txt VZ_MODEL_DIR=$(UNIT_DIR)/models > /dev/null
	@cat $(UNIT_DIR)/sta.txt
