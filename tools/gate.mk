# Gate-level simulation of the layout build's synthesized lbs_top with Poppy, starting from X

GATE_TEST ?= power_on
GATE_SEED ?= 101
GATE_NETLIST ?= $(PNR_DIR)/lbs_top/synth/lbs_top.v
GATE_DIR = $(BUILD)/gate/$(GATE_TEST)
GATE_CELLS := $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)) \
  $(ASAP7_DIR)/verilog/stdcell/empty.v

# The testbench sets CFG on lbs_top, which the netlist no longer has, so the parameter is put back.
# It is read by nothing.
gate-top: force
	@test -s $(GATE_NETLIST) || { echo "FAIL  gate: no netlist $(GATE_NETLIST) (make pnr-synth-lbs_top)"; exit 1; }
	@rm -rf $(GATE_DIR)
	@mkdir -p $(GATE_DIR)
	@sed '0,/^module lbs_top\b/s//module lbs_top #(parameter lbs_pkg::lbs_cfg_t CFG = lbs_pkg::LBS_CFG_PNR)/' \
	  $(GATE_NETLIST) > $(GATE_DIR)/lbs_top.v
	@printf '%s\n' rtl/lbs_pkg.sv rtl/lbs_reg_pkg.sv $(MACRO_MODELS) $(GATE_CELLS) $(GATE_DIR)/lbs_top.v \
	  +incdir+dv/top dv/top/lbs_tb_apb_if.sv dv/top/lbs_tb_axis_if.sv dv/top/lbs_tb_top_pkg.sv \
	  dv/top/tb_lbs_top.sv dv/gate/tb_lbs_gate.sv > $(GATE_DIR)/files.f
	@date +%s > $(GATE_DIR)/start
	@$(PNR_NICE) $(POPPY) sim -f $(GATE_DIR)/files.f --top tb_lbs_gate --seed $(GATE_SEED) -nospecify \
	  -DLBS_TB_CFG=LBS_CFG_PNR +test=$(GATE_TEST) > $(GATE_DIR)/sim.log 2>&1; \
	  status=$$?; date +%s > $(GATE_DIR)/end; \
	  if [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(GATE_DIR)/sim.log; then \
	    echo "PASS  gate $(GATE_TEST)"; grep '^gate-level check' $(GATE_DIR)/sim.log; \
	  else echo "FAIL  gate $(GATE_TEST): exit $$status ($(GATE_DIR)/sim.log)"; tail -n 20 $(GATE_DIR)/sim.log; exit 1; fi
