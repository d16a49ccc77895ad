# Synthesis and timing at the slow corner with gatesyn

FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR := $(ASAP7_DIR)/lib/NLDM

# RVT cells at the slow corner, as the flow's WC corner lists them, and the RAM macros
SYNTH_LIBS := $(addprefix $(SYNTH_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACROS := $(sort $(basename $(notdir $(wildcard dv/models/fake*.sv))))
SYNTH_MACRO_LIBS := $(addprefix $(SYNTH_LIB_DIR)/,$(addsuffix .lib,$(SYNTH_MACROS)))
SYNTH_LEFS := $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(addprefix $(ASAP7_DIR)/lef/,$(addsuffix .lef,$(SYNTH_MACROS)))
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_SDC ?= syn/lbs_synth.sdc
SYNTH_FILES ?= rtl/lbs.f
SYNTH_THREADS ?= $(JOBS)
SYNTH_SEED ?= 0
SYNTH_UNITS := lbs_pack lbs_voq lbs_sched_tbl lbs_bvn_sel lbs_slot_sel lbs_fab_tx lbs_fab_rx lbs_mid \
  lbs_slot_timer lbs_reasm lbs_egress lbs_csr lbs_cioq_sched

SYNTH_ENV = SYNTH_LIBS='$(SYNTH_LIBS)' SYNTH_MACRO_LIBS='$(SYNTH_MACRO_LIBS)' \
  SYNTH_LEFS='$(SYNTH_LEFS)' SYNTH_DONT_USE='$(SYNTH_DONT_USE)' SYNTH_THREADS=$(SYNTH_THREADS) \
  SYNTH_SEED=$(SYNTH_SEED)

# One module: its report, log and netlist in build/synth/<module>/, and its summary line. The
# summary fails the target if the run failed or a report section is missing.
synth-%: force
	@rm -rf $(BUILD)/synth/$*
	@mkdir -p $(BUILD)/synth/$*
	@$(SYNTH_ENV) $(GATESYN) tools/synth.tcl top $* files $(SYNTH_FILES) sdc $(SYNTH_SDC) \
	  out $(BUILD)/synth/$* > $(BUILD)/synth/$*/report.txt 2> $(BUILD)/synth/$*/synth.log; \
	  echo $$? > $(BUILD)/synth/$*/status
	@$(PYTHON) tools/synth_summary.py --module $* --dir $(BUILD)/synth/$*

# Worst path between named registers of a netlist written above, for example
# make synth-paths-lbs_pack FROM='u_ctl.g_queues.op_fill*/CLK' TO='u_ctl.work_live*/D'
synth-paths-%: force
	@test -s $(BUILD)/synth/$*/$*.v || { echo "FAIL  synth-paths: run make synth-$* first"; exit 1; }
	@$(SYNTH_ENV) $(GATESYN) tools/synth_paths.tcl top $* netlist $(BUILD)/synth/$*/$*.v \
	  sdc $(SYNTH_SDC) from '$(or $(FROM),all)' to '$(or $(TO),all)' \
	  > $(BUILD)/synth/$*/paths.txt 2> $(BUILD)/synth/$*/paths.log \
	  || { echo "FAIL  synth-paths: see $(BUILD)/synth/$*/paths.log"; exit 1; }
	@sed -n '/^== paths/,/^== end/p' $(BUILD)/synth/$*/paths.txt

.PHONY: synth-top synth-units
synth-top: synth-lbs_top

synth-units: $(addprefix synth-,$(SYNTH_UNITS))
	@$(PYTHON) tools/synth_summary.py --table $(addprefix $(BUILD)/synth/,$(SYNTH_UNITS))
