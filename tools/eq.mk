# Equivalence of each routed unit of the layout build with its RTL: gatesyn ref, then eqcheck

EQCHECK ?= eqcheck
EQ_WALL ?= 3600
EQ_THREADS ?= 4
EQ_NETLIST ?= routed

# The routed netlist, or the synthesized one with EQ_NETLIST=synth
eq_netlist = $(if $(filter synth,$(EQ_NETLIST)),$(PNR_DIR)/$(1)/synth/$(1).v,$(call pnr_results,$(1))/6_final.v)

# The checker refuses inputs in its own folder, so they go one folder below it
eq-%: force
	@test -s $(call eq_netlist,$*) || { echo "FAIL  eq $*: no netlist $(call eq_netlist,$*)"; exit 1; }
	@test -d $(PNR_DIR)/$*/synth/stages || { echo "FAIL  eq $*: no synthesis stages"; exit 1; }
	@rm -rf $(PNR_DIR)/$*/eq
	@mkdir -p $(PNR_DIR)/$*/eq/in
	@cp $(call eq_netlist,$*) $(PNR_DIR)/$*/eq/in/net.v
	@cp -r $(PNR_DIR)/$*/synth/stages $(PNR_DIR)/$*/eq/in/stages
	@$(PNR_NICE) $(GATESYN) ref --top $* -G '$(PNR_PARAM)' -D LBS_RAM_MACROS=1 \
	  $(addprefix --lib ,$(SYNTH_MACRO_LIBS)) -o $(PNR_DIR)/$*/eq/in/ref.v \
	  --findings $(PNR_DIR)/$*/eq/findings.txt -f $(SYNTH_FILES) > $(PNR_DIR)/$*/eq/ref.log 2>&1 \
	  || { echo "FAIL  eq $*: reference not written ($(PNR_DIR)/$*/eq/ref.log)"; exit 1; }
	@printf '%s\n' \
	  "input_paths:" \
	  "  - ['in/ref.v', 'in/ref.v.boxes']" \
	  "  - ['in/net.v', 'in/ref.v.boxes']" \
	  "verilog_design1_top: '$*'" \
	  "verilog_design2_top: '$*'" \
	  "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(EQ_LIBS),'$(lib)'))]" \
	  "mode: replace" \
	  "golden_x: free" \
	  "coarse_cells: true" \
	  "clock: ['clk']" \
	  "hints: ['in/stages']" \
	  "threads: $(EQ_THREADS)" \
	  "budget_wall_s: $(EQ_WALL)" \
	  "report_json: report.json" \
	  > $(PNR_DIR)/$*/eq/job.yaml
	@cd $(PNR_DIR)/$*/eq && $(PNR_NICE) $(EQCHECK) --config job.yaml > eq.log 2>&1; \
	  status=$$?; echo $$status > status; \
	  if [ $$status -eq 0 ]; then echo "PASS  eq $* ($(EQ_NETLIST) netlist)"; \
	  else echo "FAIL  eq $*: exit $$status ($(PNR_DIR)/$*/eq/eq.log)"; tail -n 20 eq.log; exit 1; fi

# Every unit of make pnr; one that was not routed fails
.PHONY: eq-all
eq-all: $(addprefix eq-,$(PNR_UNITS))

comma := ,
EQ_LIBS = $(abspath $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS))
