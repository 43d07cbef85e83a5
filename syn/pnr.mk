# OpenROAD flow configuration of the TESTCHIP layout on ASAP7, one unit per run.
# GYS_UNIT names the top of the run: gys_c2c (the whole block at TESTCHIP, synthesis only, for
# its cell count) or one of the units below at the parameters the TESTCHIP top gives it.
# Used by syn/pnr.sh:
#   make -C $FLOW_HOME DESIGN_CONFIG=<root>/syn/pnr.mk GYS_UNIT=<unit> \
#     WORK_HOME=<root>/build/pnr FLOW_VARIANT=<unit> <step>
GYS_ROOT := $(abspath $(dir $(DESIGN_CONFIG))..)
GYS_UNIT ?= gys_c2c

include $(GYS_ROOT)/syn/asap7.mk

export DESIGN_NAME = $(GYS_UNIT)
export DESIGN_NICKNAME = gys_c2c

# The whole block takes the block's SDC; a unit takes the unit SDC (its clocks by unit).
ifeq ($(GYS_UNIT),gys_c2c)
export SDC_FILE = $(GYS_ROOT)/syn/gys_c2c.sdc
else
export SDC_FILE = $(GYS_ROOT)/syn/pnr_unit.sdc
endif
# abc's delay target: the fastest clock of the run (core 2,000 ps, lane 2,560 ps).
GYS_LANE_UNITS = gys_replay gys_fec gys_rx_check gys_mlane gys_train gys_pcs
export ABC_CLOCK_PERIOD_IN_PS = $(if $(filter $(GYS_UNIT),$(GYS_LANE_UNITS)),2560,2000)

# TESTCHIP parameters of the whole block (the Makefile's CFG_TESTCHIP).
VERILOG_TOP_PARAMS_gys_c2c = NUM_LANES 2 NUM_VCS 2 REPLAY_DEPTH 8 RXBUF_BYTES 2048 \
  TRACE_DEPTH 64 NUM_COUNTERS 8 DESKEW_DEPTH 4
# Each unit at the values the TESTCHIP top gives it (rtl/top): ROW_W = 64 x NUM_LANES and
# CFG_ID = {NUM_VCS - 1, NUM_LANES - 1} = 8'h11 = 17; gys_pcs has no parameters.
VERILOG_TOP_PARAMS_gys_tx_qos = NUM_VCS 2 ROW_W 128
VERILOG_TOP_PARAMS_gys_flit_pack = ROW_W 128 NUM_VCS 2
VERILOG_TOP_PARAMS_gys_replay = ROW_W 128 NUM_VCS 2 REPLAY_DEPTH 8 CFG_ID 17
VERILOG_TOP_PARAMS_gys_fec = ROW_W 128
VERILOG_TOP_PARAMS_gys_credit = NUM_VCS 2 ROW_W 128 RXBUF_BYTES 2048
VERILOG_TOP_PARAMS_gys_rx_check = ROW_W 128 NUM_VCS 2 REPLAY_DEPTH 8 CFG_ID 17
VERILOG_TOP_PARAMS_gys_rx_buf = NUM_VCS 2 ROW_W 128 RXBUF_BYTES 2048
VERILOG_TOP_PARAMS_gys_mlane = NUM_LANES 2 DESKEW_DEPTH 4 CFG_ID 17
VERILOG_TOP_PARAMS_gys_pcs =
VERILOG_TOP_PARAMS_gys_train = NUM_LANES 2 CFG_ID 17
VERILOG_TOP_PARAMS_gys_sb = NUM_LANES 2 CFG_ID 17
VERILOG_TOP_PARAMS_gys_dbg = NUM_LANES 2 NUM_VCS 2 TRACE_DEPTH 64 NUM_COUNTERS 8 AXI_ADDR_W 48 \
  AXI_ID_W 4
VERILOG_TOP_PARAMS_gys_regs = NUM_LANES 2 NUM_VCS 2 REPLAY_DEPTH 8 RXBUF_BYTES 2048 \
  TRACE_DEPTH 64 NUM_COUNTERS 8 DESKEW_DEPTH 4
GYS_UNITS = gys_tx_qos gys_flit_pack gys_replay gys_fec gys_credit gys_rx_check gys_rx_buf \
            gys_mlane \
            gys_pcs gys_train gys_sb gys_dbg gys_regs
ifeq ($(filter $(GYS_UNIT),gys_c2c $(GYS_UNITS)),)
$(error pnr.mk: GYS_UNIT $(GYS_UNIT) is not a unit of the layout)
endif
export VERILOG_TOP_PARAMS = $(VERILOG_TOP_PARAMS_$(GYS_UNIT))

# Hold repair aims 10 ps past zero: the flow repairs against its own parasitic estimates, the
# sign-off timing (syn/pnr_sta.tcl) uses the parasitics extracted from the routing. The units'
# row registers, FIFO arrays and pipelines are thousands of flop-to-flop paths with no logic
# between them, whose hold slack after the clock tree lies between about -3 ps and 20 ps: at a
# 20 ps margin the clock-tree step of gys_replay, gys_rx_check and gys_dbg stops at the repair's
# buffer cap (a fifth of the cells: 6,911, 5,364 and 11,159 buffers for 5,611, 4,805 and 7,525
# endpoints), at 10 ps gys_replay inserts 4,389. gys_pcs gets 30 ps: at 20 ps its fast-corner
# hold after routing was -0.9 ps, 21 ps below the flow's own estimate. gys_sb gets 20 ps: at
# 10 ps its sideband data output (a register straight to the block's pin, against the pin's
# minimum output delay) was -1.7 ps at the fast corner after routing, and at 30 ps its
# clock-tree step stops at the buffer cap.
# gys_rx_buf gets 20 ps: at 10 ps the write data pin of one RAM macro (50 ps library hold
# time) was -0.5 ps at the fast corner after routing.
GYS_HOLD_MARGIN_gys_pcs = 30
GYS_HOLD_MARGIN_gys_sb = 20
GYS_HOLD_MARGIN_gys_rx_buf = 20
GYS_HOLD_MARGIN = $(or $(GYS_HOLD_MARGIN_$(GYS_UNIT)),10)
export HOLD_SLACK_MARGIN = $(GYS_HOLD_MARGIN)
# The repair's buffer cap (syn/pnr_repair.tcl), in the clock-tree and global-route steps.
export PRE_CTS_TCL = $(GYS_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(GYS_ROOT)/syn/pnr_repair.tcl
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
