# =============================================================================
# syn.mk : lane layout, fault simulation and unit-by-unit synthesis
# =============================================================================

.PHONY: synth-lane pnr-lane faultsim synth synth-unit synth-cells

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
# figures. SYN_JOBS runs go side by side, each with its own log. A run that
# passes the memory or time cap fails, and the others still run. The time
# cap is wall time, and on a busy machine the elaboration of vz_top alone
# has taken 50 minutes for 6 minutes of processor time.
SYN_UNITS   = $(shell awk '!/^\#/ && NF && $$3 != "-" { print $$1 }' syn/units.tsv)
SYN_BLOCKS  = $(shell awk '!/^\#/ && NF && $$3 == "-" { print $$2 "=" $$1 }' syn/units.tsv)
SYN_JOBS   ?= 3
SYN_MEM_KB  = 14000000
SYN_TIME    = 120m
UNIT_DIR    = $(SYN_DIR)/$(UNIT)
UNIT_OUT    = $(UNIT_DIR)/results/asap7/$(UNIT)/base
UNIT_FLOW   = $(ORFS) DESIGN_CONFIG=$(abspath syn/unit/config.mk) WORK_HOME=$(UNIT_DIR) \
              VZ_UNIT=$(UNIT) NUM_CORES=2
BANK_LIB    = $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile_128x64.lib
SYN_RUN     = xargs -P $(SYN_JOBS) -I{} sh -c '$(MAKE) --no-print-directory synth-unit UNIT={} \
              > $(SYN_DIR)/{}.log 2>&1 && echo "synth: {} done" || echo {} >> $(SYN_DIR)/failed.txt'

synth:
	@mkdir -p $(SYN_DIR)
	@rm -f $(SYN_DIR)/failed.txt; start=$$(date +%s); \
	printf '%s\n' $(foreach b,$(SYN_BLOCKS),$(lastword $(subst =, ,$(b)))) | $(SYN_RUN); \
	printf '%s\n' $(SYN_UNITS) | $(SYN_RUN); \
	echo "synth: $$(( $$(date +%s) - start )) s, $(SYN_JOBS) runs at a time" | tee $(SYN_DIR)/time.txt; \
	test ! -s $(SYN_DIR)/failed.txt || { echo "synth: failed: $$(cat $(SYN_DIR)/failed.txt)"; exit 1; }
	$(PYTHON) syn/summary.py --units syn/units.tsv --dir $(SYN_DIR) | tee $(SYN_DIR)/summary.txt

synth-unit:
	@mkdir -p $(UNIT_DIR)/models
	$(UNIT_FLOW) clean_synth
	ulimit -v $(SYN_MEM_KB); timeout $(SYN_TIME) $(UNIT_FLOW) $(UNIT_OUT)/1_2_yosys.v
	$(PYTHON) syn/bbox_lib.py --stub $(UNIT_OUT)/1_1_blackboxes.v --sdc syn/constraint.sdc \
	  $(foreach b,$(SYN_BLOCKS),--block $(subst =,=$(SYN_DIR)/,$(b))/sta.txt) \
	  --macro vz_ram_1r1w=$(BANK_LIB) --out $(UNIT_DIR)/models
	set -o pipefail; $(UNIT_FLOW) run \
	  RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=sta \
	  VZ_STA_OUT=$(UNIT_DIR)/sta.txt VZ_MODEL_DIR=$(UNIT_DIR)/models > /dev/null
	@cat $(UNIT_DIR)/sta.txt

# =============================================================================
# Generic gate count of one unit by module, for reading
# =============================================================================

CELLS_FILES = $(shell awk '/^-f/ { while ((getline f < $$2) > 0) print f; next } { print }' $(RTL_F)) \
              $(wildcard dv/macros/*.sv)
CELLS_BOXES = $(foreach m,$(notdir $(basename $(wildcard dv/macros/*.sv))),--blackboxed-module $(m))

synth-cells:
	@test -n "$(MODULE)" || { echo "synth-cells: give MODULE=<unit module>"; exit 1; }
	@mkdir -p $(SYN_DIR)/cells
	$(YOSYS) -q -l $(SYN_DIR)/cells/$(MODULE).log -p "read_slang -D SYNTHESIS --keep-hierarchy \
	  --ignore-assertions --top $(MODULE) $(CELLS_BOXES) $(CELLS_FILES); \
	  hierarchy -top $(MODULE); synth -top $(MODULE) -noabc; \
	  tee -q -o $(SYN_DIR)/cells/$(MODULE).stat stat"
	$(PYTHON) syn/cells.py $(SYN_DIR)/cells/$(MODULE).stat | tee $(SYN_DIR)/cells/$(MODULE).txt
