# Layout of the reduced build: gatesyn, then laypnr under OpenROAD-flow-scripts

LAYPNR ?= $(shell command -v laypnr)
PNR_CONFIG := syn/config.mk
PNR_PARAM := CFG=lbs_pkg::LBS_CFG_PNR
PNR_DIR = $(BUILD)/pnr
PNR_RESULTS = $(PNR_DIR)/results/asap7/lbs_top_pnr/base
PNR_TARGET ?= finish

# Synthesis of lbs_top with the reduced configuration, as make synth does for the full size
pnr-synth: force
	@rm -rf $(PNR_DIR)/synth
	@mkdir -p $(PNR_DIR)/synth
	@$(SYNTH_ENV) $(GATESYN) tools/synth.tcl top lbs_top files $(SYNTH_FILES) sdc $(SYNTH_SDC) \
	  out $(PNR_DIR)/synth param '$(PNR_PARAM)' > $(PNR_DIR)/synth/report.txt \
	  2> $(PNR_DIR)/synth/synth.log; echo $$? > $(PNR_DIR)/synth/status
	@$(PYTHON) tools/synth_summary.py --module lbs_top --dir $(PNR_DIR)/synth

# The flow starts from the netlist and the layout's constraints. Its own synthesis steps are
# marked as done with -o, or each call would redo them.
pnr-layout: force
	@test -n "$(LAYPNR)" || { echo "FAIL  pnr: laypnr not found"; exit 1; }
	@test -s $(PNR_DIR)/synth/lbs_top.v || { echo "FAIL  pnr: run make pnr-synth first"; exit 1; }
	@mkdir -p $(PNR_RESULTS)
	@cp $(PNR_DIR)/synth/lbs_top.v $(PNR_RESULTS)/1_2_yosys.v
	@cp syn/lbs_top.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	$(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
	  WORK_HOME=$(abspath $(PNR_DIR)) \
	  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(JOBS) \
	  -o $(abspath $(PNR_RESULTS))/1_2_yosys.v -o $(abspath $(PNR_RESULTS))/1_2_yosys.sdc \
	  $(PNR_TARGET)

.PHONY: pnr-all
pnr-all: pnr-synth
	@$(MAKE) --no-print-directory pnr-layout
