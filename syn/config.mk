# Paisley-VENC on ASAP7

SYN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Design and sources
UNIT ?= pv_top

export PLATFORM        = asap7
export DESIGN_NAME     = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

SYN_LIST := $(addprefix $(SYN_ROOT)/,$(shell grep -vE '^\s*(#|//|$$)' $(SYN_ROOT)/rtl/pv_top.f))

# A unit run also reads the RTL files that rtl/pv_top.f does not list yet,
# because units are synthesized before the shipped list has caught up, and the
# layout wrappers in syn/, which join a sub-module to logic of its parent.
ifeq ($(UNIT),pv_top)
SYN_FILES ?= $(SYN_LIST)
else
SYN_FILES ?= $(SYN_LIST) $(filter-out $(SYN_LIST),$(wildcard $(SYN_ROOT)/rtl/*.sv)) \
             $(wildcard $(SYN_ROOT)/syn/*.sv)
endif

export VERILOG_FILES = $(SYN_FILES)

# The flow makes 1_2_yosys.v and 1_2_yosys.sdc with one rule of two targets, so a make
# that runs with a job server starts the whole synthesis a second time for the .sdc,
# after the first run or beside it when a job slot is free. Wait for a run of the same
# unit to end, then skip this one when the netlist is newer than the elaborated design.
SYN_RESULTS := $(WORK_HOME)/results/asap7/$(UNIT)/base
SYN_LOG     := $(WORK_HOME)/logs/asap7/$(UNIT)/base/1_2_yosys.log
SYN_WAIT    := $(shell while pgrep -f '[s]ynth.sh .*synth.tcl $(SYN_LOG)' > /dev/null; do sleep 20; done)
ifeq ($(shell test $(SYN_RESULTS)/1_2_yosys.v -nt $(SYN_RESULTS)/1_1_yosys_canonicalize.rtlil && echo done),done)
export SYNTH_SCRIPT = $(SYN_ROOT)/syn/skip.tcl
endif

# Take the parameters that pv_top gives the unit
ifeq ($(UNIT),pv_mem)
export VERILOG_TOP_PARAMS = QUIET_CYCLES 1024
endif

# Reduced size for layout, later pairs override earlier ones
ifneq ($(strip $(PNR_PARAMS)),)
export VERILOG_TOP_PARAMS += $(PNR_PARAMS)
endif

# The top glue alone, for joining with the unit netlists
ifeq ($(SYN_GLUE),1)
export SYNTH_BLACKBOXES = pv_ctl pv_slot pv_mem pv_win pv_ime pv_fme pv_intra pv_xfm pv_syn pv_cabac pv_dbf
endif
export SDC_FILE      = $(SYN_ROOT)/syn/constraints.sdc

# Front end and synthesis options
export SYNTH_HDL_FRONTEND    = slang
export SYNTH_ARGS            = -noabc
export SYNTH_MEMORY_MAX_BITS = $(if $(SYN_MEMORY_MAX_BITS),$(SYN_MEMORY_MAX_BITS),4096)

# Trial settings only. Raising the limit builds large arrays from flops, and
# the mock cuts every array over the limit to one row. Both are for timing the
# logic around RAMs that the wrapper does not map to macros yet, never sign-off.
ifeq ($(SYN_MOCK_MEMORIES),1)
export SYNTH_MOCK_LARGE_MEMORIES = 1
endif

# Map with the lighter area script of the flow. A run of the whole block
# needs it to finish in reasonable time, at some cost in slack.
ifeq ($(SYN_ABC_AREA),1)
export ABC_AREA = 1
endif

# RAM macros
SYN_PDK    := $(FLOW_HOME)/platforms/asap7
SYN_MACROS := $(sort $(notdir $(basename $(wildcard $(SYN_PDK)/lef/fakeram*.lef $(SYN_PDK)/lef/fakeregfile*.lef))))

export ADDITIONAL_LEFS = $(foreach macro,$(SYN_MACROS),$(SYN_PDK)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SYN_MACROS),$(SYN_PDK)/lib/NLDM/$(macro).lib)

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Platform overrides
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Leave adders to the generic mapper. The platform adder cells are not used.
export ADDER_MAP_FILE :=

# Floorplan and placement
# A sub-module laid out alone can have more ports than the die edge of a 40 %
# floorplan holds, so such a run lowers the utilization with PNR_UTILIZATION.
export CORE_UTILIZATION = $(if $(PNR_UTILIZATION),$(PNR_UTILIZATION),40)
export PLACE_DENSITY    = 0.60

# Repair hold with 20 ps to spare. The flow repairs hold on global-route
# estimates, and the extracted wires of the final layout take a few ps of it.
export HOLD_SLACK_MARGIN = 20

# Allow more repair buffers after clock tree synthesis and global routing
export PRE_CTS_TCL          = $(SYN_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_ROOT)/syn/pnr_repair.tcl
