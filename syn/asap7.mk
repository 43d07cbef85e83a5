# ASAP7 settings shared by the OpenROAD flow configurations of the block (syn/config.mk, make
# synth) and of its layout unit by unit (syn/pnr.mk, make pnr). Included after GYS_ROOT is set.
# Nothing of the flow or the platform is copied here; both are referenced through FLOW_HOME.
export PLATFORM = asap7

# Sources: the block's file list, expanded. GYS_ASAP7_MACROS maps the RAM wrappers' arrays
# over 4,096 bits onto the platform's fake RAMs (rtl/common/gys_ram_sp.sv, gys_ram_1r1w.sv).
export VERILOG_FILES := $(shell $(GYS_ROOT)/syn/filelist.sh $(GYS_ROOT) rtl/gys_c2c.f)
export VERILOG_DEFINES = -D GYS_ASAP7_MACROS

# Front end and synthesis (tool notes: slang front end, Yosys's own synth without abc inside
# it; the flow's abc mapping still runs afterwards). No adder map: the Kogge-Stone map of the
# flow is left to the default mapping.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Flop arrays: the flow refuses an inferred memory over SYNTH_MEMORY_MAX_BITS (4,096 by
# default). The RAM wrappers map everything over 4,096 bits to macros; the two clock-crossing
# FIFOs (gys_async_fifo) keep flop storage by design, because their first-word fall-through read
# is combinational across the crossing: lane-to-core 16 x 540 = 8,640 bits (slots, tags and
# the 4-bit entry control), core-to-lane 8 x 513 = 4,104 bits. The limit is raised to the
# larger of the two, for those only.
export SYNTH_MEMORY_MAX_BITS = 8640

# RAM macros used by the wrappers (one-port fake RAMs and 1R1W fake register files).
GYS_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram_256x128 \
             fakeram_256x64 fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64 \
             fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(GYS_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(GYS_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)

# Corners: setup at the slow corner (WC), hold at both; the macros' Liberty at each.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
