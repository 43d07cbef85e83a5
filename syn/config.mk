# OpenROAD flow configuration of the Geyser-C2C block on ASAP7 (SOCKET, the default parameters).
# Used by `make synth` from the project root:
#   make -C $FLOW_HOME DESIGN_CONFIG=<root>/syn/config.mk WORK_HOME=<root>/build/orfs synth
GYS_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)

include $(GYS_ROOT)/syn/asap7.mk

export DESIGN_NAME = gys_c2c
export DESIGN_NICKNAME = gys_c2c
export SDC_FILE = $(GYS_ROOT)/syn/gys_c2c.sdc

# abc's delay target: the core period, the fastest clock of the block.
export ABC_CLOCK_PERIOD_IN_PS = 2000

# Floorplan settings for a later layout run (not used by the synthesis step).
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
