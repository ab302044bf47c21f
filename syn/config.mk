# OpenROAD flow on ASAP7, one unit or the whole top per run (DESIGN_NAME)
export PLATFORM = asap7
export DESIGN_NAME ?= nsy_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(shell $(NSY_ROOT)/syn/expand_f.py $(NSY_ROOT)/rtl/nsy_top_asap7.f)
export VERILOG_DEFINES = -DNSY_ASAP7_MACROS
export SDC_FILE = $(NSY_ROOT)/syn/constraint.sdc

# adders stay as parallel prefix structures
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# constant tables of 257 entries are inferred as 512-row read-only memories and
# map to logic; every RAM over 4,096 bits is a macro behind the nsy_ram wrappers
export SYNTH_MEMORY_MAX_BITS = 8192

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55

# setup and hold repair aim beyond zero slack, because detailed routing moves the
# slack of a path after the last repair and the flow repairs nothing after it. The
# hold margin is wide for the register-file write ports: their 50 ps hold time is
# the same at both corners, and on nsy_sup detailed routing took 16 ps off the fast
# corner hold of those paths, which had passed global routing with a 10 ps margin.
export SETUP_SLACK_MARGIN ?= 5
export HOLD_SLACK_MARGIN ?= 30

# the routability passes of global placement did not converge on nsy_csr (overflow
# held near 0.6 through every pass and the run did not finish), so it is placed
# for wire length and timing only
# the nine capture tiles are 92 % of its area, and at 40 % utilization the die is
# 289 um square with the cells spread thin, which left 300 ps of clock skew and hold
# repair stopped at the buffer limit, so the die is drawn tighter (at 65 % the power
# grid found no room in the channel between the tiles and the core edge)
ifeq ($(DESIGN_NAME),nsy_csr)
export GPL_ROUTABILITY_DRIVEN ?= 0
export CORE_UTILIZATION = 55
endif
