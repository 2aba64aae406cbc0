# OpenROAD flow settings for the unit-by-unit ASAP7 synthesis of Rialto-NPU.
# One config for every unit: RI_UNIT names the unit (mac bsch awin wsd cp dma vpp acc),
# RI_CONFIG the shipped configuration (0 Vision-inference, 1 Sensor-hub). The top is the
# unit's wrapper syn/wrap/ri_syn_$(RI_UNIT).sv; syn/ri_unit.sdc constrains every unit.
# Used by syn/run_synth.sh through make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=...
RI_ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
RI_UNIT   ?= mac
RI_CONFIG ?= 1
RI_TAG    := $(if $(filter 1,$(RI_CONFIG)),sensor,vision)

export PLATFORM        = asap7
export DESIGN_NAME     = ri_syn_$(RI_UNIT)
export DESIGN_NICKNAME = $(RI_UNIT)_$(RI_TAG)

# Sources: every file of rtl/ri_npu.f (its nested lists hold paths only), then the wrapper.
RI_FILELISTS := $(addprefix $(RI_ROOT)/,$(shell sed -n 's/^-f //p' $(RI_ROOT)/rtl/ri_npu.f))
export VERILOG_FILES = $(addprefix $(RI_ROOT)/,$(shell cat $(RI_FILELISTS))) \
                       $(RI_ROOT)/syn/wrap/ri_syn_$(RI_UNIT).sv
export VERILOG_TOP_PARAMS = CONFIG $(RI_CONFIG)
export SDC_FILE           = $(RI_ROOT)/syn/ri_unit.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =
export ABC_CLOCK_PERIOD_IN_PS = 2500

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2

# The RAM wrappers' macro branch has no fakeram mapping, and the flow refuses an
# array over SYNTH_MEMORY_MAX_BITS (4,096). Units whose ri_ram_1r1w instances are all
# above that size keep the wrapper as a black box: paths to and from it are not timed.
RI_BLACKBOX_acc = ri_ram_1r1w
RI_BLACKBOX_dma = ri_ram_1r1w
export SYNTH_BLACKBOXES = $(RI_BLACKBOX_$(RI_UNIT))

# ri_bsch_pack's tile queue is a register file by design: TD entries of one encoded tile
# each, written TPC and read H entries at a time, so no one- or two-port macro can hold
# it. Yosys still collects it as a memory before mapping it to flops; at Vision-inference
# sizes (16 x 343 bits) that exceeds the flow's 4,096-bit guard, which is meant for arrays
# that belong in a macro. The guard is raised for this unit only.
RI_MEM_MAX_BITS_bsch = 8192
export SYNTH_MEMORY_MAX_BITS = $(or $(RI_MEM_MAX_BITS_$(RI_UNIT)),4096)
