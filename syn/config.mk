# Layout of one unit of lbs_top in the layout build (LBS_CFG_PNR)

LBS_UNIT ?= lbs_top
LBS_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)

export PLATFORM = asap7
export DESIGN_NAME = $(LBS_UNIT)
export DESIGN_NICKNAME = $(LBS_UNIT)

# Synthesis gives the netlist. The sources are named here for the record only.
export VERILOG_FILES = $(LBS_ROOT)/rtl/$(LBS_UNIT).sv
export SDC_FILE = $(LBS_ROOT)/syn/lbs_top.sdc

# Every macro the RAM wrappers can pick. They have one Liberty corner, which serves both.
LBS_MACROS = $(basename $(notdir $(wildcard $(LBS_ROOT)/dv/models/fake*.sv)))
export ADDITIONAL_LEFS = $(foreach macro,$(LBS_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LBS_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for setup, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan. The units have thousands of ports, which need a die edge long enough for them at one
# pin per track, so the utilization of the widest ones is lowered.
LBS_UTILIZATION_lbs_fab_rx = 20
LBS_UTILIZATION_lbs_fab_tx = 25
export CORE_UTILIZATION = $(or $(LBS_UTILIZATION_$(LBS_UNIT)),40)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY = 0.6

# Routing took 1.5 ps of hold from macro write-data pins of lbs_egress, so its repair keeps 10 ps
LBS_HOLD_MARGIN_lbs_egress = 10
export HOLD_SLACK_MARGIN = $(or $(LBS_HOLD_MARGIN_$(LBS_UNIT)),0)
