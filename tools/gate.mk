# Gate-level simulation of the layout build's synthesized lbs_top with Poppy, starting from X

# make gate runs every test of GATE_TESTS. regs is the register testbench of dv/gate; any other
# name is a test of the single-node testbench, run through its gate-level wrapper.
GATE_TESTS ?= power_on regs
GATE_SEED ?= 101
GATE_NETLIST ?= $(PNR_DIR)/lbs_top/synth/lbs_top.v
GATE_CELLS := $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
  $(ASAP7_DIR)/verilog/stdcell/empty.v
GATE_COMMON := rtl/lbs_pkg.sv rtl/lbs_reg_pkg.sv $(MACRO_MODELS) $(GATE_CELLS)
GATE_TB_IFS := +incdir+dv/top dv/top/lbs_tb_apb_if.sv dv/top/lbs_tb_axis_if.sv dv/top/lbs_tb_top_pkg.sv

gate_top = $(if $(filter regs,$(1)),tb_lbs_gate_regs,tb_lbs_gate)
gate_bench = $(if $(filter regs,$(1)),dv/gate/tb_lbs_gate_regs.sv,dv/top/tb_lbs_top.sv dv/gate/tb_lbs_gate.sv)
gate_args = $(if $(filter regs,$(1)),,+test=$(1))

.PHONY: gate-top
gate-top: $(addprefix gate-,$(GATE_TESTS))

# The testbenches set CFG on lbs_top, which the netlist no longer has, so the parameter is put
# back. It is read by nothing.
gate-%: force
	@test -s $(GATE_NETLIST) || { echo "FAIL  gate: no netlist $(GATE_NETLIST) (make pnr-synth-lbs_top)"; exit 1; }
	@rm -rf $(BUILD)/gate/$*
	@mkdir -p $(BUILD)/gate/$*
	@sed '0,/^module lbs_top\b/s//module lbs_top #(parameter lbs_pkg::lbs_cfg_t CFG = lbs_pkg::LBS_CFG_PNR)/' \
	  $(GATE_NETLIST) > $(BUILD)/gate/$*/lbs_top.v
	@printf '%s\n' $(GATE_COMMON) $(BUILD)/gate/$*/lbs_top.v $(GATE_TB_IFS) $(call gate_bench,$*) \
	  > $(BUILD)/gate/$*/files.f
	@date +%s > $(BUILD)/gate/$*/start
	@$(PNR_NICE) $(POPPY) sim -f $(BUILD)/gate/$*/files.f --top $(call gate_top,$*) --seed $(GATE_SEED) \
	  -nospecify -DLBS_TB_CFG=LBS_CFG_PNR $(call gate_args,$*) > $(BUILD)/gate/$*/sim.log 2>&1; \
	  status=$$?; date +%s > $(BUILD)/gate/$*/end; \
	  if [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(BUILD)/gate/$*/sim.log; then \
	    echo "PASS  gate $*"; grep '^gate-level check' $(BUILD)/gate/$*/sim.log; \
	  else echo "FAIL  gate $*: exit $$status ($(BUILD)/gate/$*/sim.log)"; tail -n 20 $(BUILD)/gate/$*/sim.log; exit 1; fi
