# Layout of the layout build, unit by unit: gatesyn, then laypnr under OpenROAD-flow-scripts

LAYPNR ?= $(shell command -v laypnr)
PNR_CONFIG := syn/config.mk
PNR_PARAM := CFG=lbs_pkg::LBS_CFG_PNR
PNR_DIR = $(BUILD)/pnr
PNR_TARGET ?= finish
PNR_CORES ?= 4
PNR_NICE ?= nice -n 10

# Smallest first, by the cell counts of make pnr-synth-units
PNR_UNITS ?= lbs_slot_sel lbs_sched_tbl lbs_slot_timer lbs_csr lbs_cioq_sched lbs_bvn_sel lbs_mid \
  lbs_fab_rx lbs_fab_tx lbs_voq lbs_pack lbs_egress lbs_reasm

pnr_results = $(PNR_DIR)/$(1)/results/asap7/$(1)/base
pnr_flow = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) LBS_UNIT=$(1) \
  WORK_HOME=$(abspath $(PNR_DIR)/$(1)) OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
  POST_FINAL_REPORT_TCL=$(abspath tools/pnr_signoff.tcl)

# Synthesis of one unit in the layout build, keeping the stages for the equivalence check
pnr-synth-%: force
	@rm -rf $(PNR_DIR)/$*/synth
	@mkdir -p $(PNR_DIR)/$*/synth
	@git log -1 --format=%h -- rtl > $(PNR_DIR)/$*/synth/rtl_commit
	@git diff --quiet HEAD -- rtl || echo "with local changes" >> $(PNR_DIR)/$*/synth/rtl_commit
	@$(SYNTH_ENV) $(PNR_NICE) $(GATESYN) tools/synth.tcl top $* files $(SYNTH_FILES) \
	  sdc $(SYNTH_SDC) out $(PNR_DIR)/$*/synth stages $(PNR_DIR)/$*/synth/stages param '$(PNR_PARAM)' \
	  > $(PNR_DIR)/$*/synth/report.txt 2> $(PNR_DIR)/$*/synth/synth.log; \
	  echo $$? > $(PNR_DIR)/$*/synth/status
	@$(PYTHON) tools/synth_summary.py --module $* --dir $(PNR_DIR)/$*/synth

.PHONY: pnr-synth-units
pnr-synth-units: $(addprefix pnr-synth-,$(PNR_UNITS))
	@$(PYTHON) tools/synth_summary.py --table $(addprefix $(PNR_DIR)/,$(addsuffix /synth,$(PNR_UNITS)))

# The flow starts from the netlist and the layout's constraints. Its own synthesis steps are
# marked as done with -o, or each call would redo them, and so every earlier result is removed
# first, or a new netlist would not be laid out.
pnr-layout-%: force
	@test -n "$(LAYPNR)" || { echo "FAIL  pnr: laypnr not found"; exit 1; }
	@test -s $(PNR_DIR)/$*/synth/$*.v || { echo "FAIL  pnr: run make pnr-synth-$* first"; exit 1; }
	@rm -rf $(addprefix $(PNR_DIR)/$*/,results logs reports objects status start end flow.log)
	@mkdir -p $(call pnr_results,$*)
	@cp $(PNR_DIR)/$*/synth/$*.v $(call pnr_results,$*)/1_2_yosys.v
	@cp syn/lbs_top.sdc $(call pnr_results,$*)/1_2_yosys.sdc
	@date +%s > $(PNR_DIR)/$*/start
	@$(PNR_NICE) $(MAKE) -C $(PNR_DIR)/$* $(call pnr_flow,$*) \
	  -o $(abspath $(call pnr_results,$*))/1_2_yosys.v -o $(abspath $(call pnr_results,$*))/1_2_yosys.sdc \
	  $(PNR_TARGET) > $(PNR_DIR)/$*/flow.log 2>&1; echo $$? > $(PNR_DIR)/$*/status
	@date +%s > $(PNR_DIR)/$*/end
	@echo "pnr $*: flow exited with $$(cat $(PNR_DIR)/$*/status), log $(PNR_DIR)/$*/flow.log"

# The final report alone, again, for a unit routed earlier
pnr-report-%: force
	@$(PNR_NICE) $(MAKE) -C $(PNR_DIR)/$* $(call pnr_flow,$*) do-6_report > $(PNR_DIR)/$*/report.log 2>&1

# Pass or fail of one unit from the flow's reports
pnr-check-%: force
	@$(PYTHON) syn/pnr_report.py --unit $* --dir $(PNR_DIR)/$*

# Each unit in turn. A unit that fails does not stop the others, and the table at the end
# fails the target.
.PHONY: pnr-all
pnr-all:
	@for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-synth-$$unit && \
	  $(MAKE) --no-print-directory pnr-layout-$$unit; \
	done; \
	$(PYTHON) syn/pnr_report.py --table $(addprefix $(PNR_DIR)/,$(PNR_UNITS))
