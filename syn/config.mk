# OpenROAD flow settings for the ASAP7 synthesis of Rialto-NPU, the whole block or one unit.
# RI_UNIT names the unit (mac bsch awin wsd cp dma vpp acc spm ras) or top for the whole
# block, RI_CONFIG the shipped configuration (0 Vision-inference, 1 Sensor-hub). A unit's
# top is its wrapper syn/wrap/ri_syn_$(RI_UNIT).sv, constrained by syn/ri_unit.sdc; the
# whole block's top is ri_npu_top, constrained by syn/ri_npu.sdc.
# Used by syn/run_synth.sh through make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=...
RI_ROOT   := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
RI_UNIT   ?= mac
RI_CONFIG ?= 1
RI_TAG    := $(if $(filter 1,$(RI_CONFIG)),sensor,vision)

export PLATFORM        = asap7
export DESIGN_NAME     = $(if $(filter top,$(RI_UNIT)),ri_npu_top,ri_syn_$(RI_UNIT))
export DESIGN_NICKNAME = $(RI_UNIT)_$(RI_TAG)

# Sources: every file of rtl/ri_npu.f (its nested lists hold paths only), then a unit's
# wrapper. The lists include the simulation models of the memory macros
# (rtl/common/macros); the flow black-boxes every cell of ADDITIONAL_LIBS, so it takes the
# macros' Liberty and LEF views and ignores the models' logic.
RI_FILELISTS := $(addprefix $(RI_ROOT)/,$(shell sed -n 's/^-f //p' $(RI_ROOT)/rtl/ri_npu.f))
export VERILOG_FILES = $(addprefix $(RI_ROOT)/,$(shell cat $(RI_FILELISTS))) \
                       $(if $(filter top,$(RI_UNIT)),,$(RI_ROOT)/syn/wrap/ri_syn_$(RI_UNIT).sv)
export VERILOG_TOP_PARAMS = CONFIG $(RI_CONFIG)
export SDC_FILE = $(RI_ROOT)/syn/$(if $(filter top,$(RI_UNIT)),ri_npu.sdc,ri_unit.sdc)

# Memory macros the RAM wrappers may instantiate (their candidate lists, all of them, so
# that a RAM size change that picks another macro still synthesizes).
RI_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_256x34 \
            fakeram7_256x32 fakeram7_128x64 fakeregfile_128x64 fakeregfile_64x64 \
            fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(RI_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(RI_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export SYNTH_HDL_FRONTEND = slang
# Technology branch of the common cells: ri_clk_gate instantiates the platform's
# integrated clock-gating cell (SYNTHESIS alone does not select it: other Yosys reads of
# the RTL, such as the elaboration check, define it without the library).
export VERILOG_DEFINES    = -D RI_ASAP7_CELLS
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =
export ABC_CLOCK_PERIOD_IN_PS = 2500

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2

# A unit run has no black boxes other than the macros: every array over 4,096 bits is a
# macro tiling. The whole block is synthesized hierarchically: ri_npu_top with every unit a
# black box (the glue logic and the reset synchronizers only), linked for timing with the
# unit netlists of the same configuration (syn/run_synth.sh); a flat synthesis of
# Vision-inference does not fit the machine's memory in technology mapping.
RI_UNIT_TOPS = ri_ras_top ri_cp_top ri_dma_top ri_spm_top ri_wsd_top ri_bsch_top \
               ri_awin_top ri_mac_top ri_acc_top ri_vpp_top
export SYNTH_BLACKBOXES = $(if $(filter top,$(RI_UNIT)),$(RI_UNIT_TOPS),)

# The bitmap scheduler keeps the flow's 4,096-bit guard: its tile queue (a register file by
# design, written WSD_TPC and read H entries at a time) is a packed array, which Yosys
# does not collect as a memory; its only collected memory is the group queue
# (ri_fifo, 4 entries, 3,408 bits at Vision-inference).
# The DMA engine's first-word fall-through FIFOs are flip-flops by design (read in the
# cycle they are written): at Vision-inference sizes the store W buffer holds 32 x 297 =
# 9,504 bits and the descriptor-fetch return buffer 16 x 268 = 4,288 bits. The guard is
# raised to the largest of them for the DMA engine.
RI_MEM_MAX_BITS_dma  = 9504
# The weight decoder keeps the flow's guard. Its metadata buffers (ri_wsd_meta mb_hdr_r,
# mb_col_r: 4 x 768 and 4 x 512 bits at Vision-inference) and value slots (ri_wsd_val,
# at most 8 x 512 bits) are flip-flops by design, below the guard: the tile decoder and
# the window stage read every word of the head entry in one cycle, and the words land one
# at a time from up to three read ports in one cycle, which no one-write-port wrapper
# without a write mask serves. The tile queue (ri_wsd_tq, 8 / 4 tiles of 299 bits) stays
# flip-flops too: up to WSD_TPC tiles are written and read per cycle (one per bank, two
# rows per bank) and a pushed tile is offered the next cycle, so a one-cycle-read RAM
# would need a bypass register per row. Its two cursor tables (base and working cursors)
# and its scale-record queue (ri_wsd_scq), each written and read once per cycle, are RAM
# wrappers with FORCE_MACRO (below the wrapper threshold at Sensor-hub): macros in both
# configurations.
export SYNTH_MEMORY_MAX_BITS = $(or $(RI_MEM_MAX_BITS_$(RI_UNIT)),4096)
