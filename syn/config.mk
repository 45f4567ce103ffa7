# Dover-RX synthesis setup for the stock OpenROAD flow

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)
SRAM_DIR ?= $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

export PLATFORM = ihp-sg13g2

# Top and parameters come from the caller, dvr_rx large build by default
export DESIGN_NAME ?= dvr_rx
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export VERILOG_TOP_PARAMS ?= NUM_CHAINS 4 NUM_STREAMS 4

export VERILOG_FILES = $(addprefix $(RTL_DIR)/,$(shell grep -v '^-' $(RTL_DIR)/dvr_files.f))
export VERILOG_DEFINES = -D DVR_SRAM_MACROS
export SDC_FILE = $(SYN_DIR)/dvr_rx.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Booth multipliers with a carry-save tree instead of the default shift-and-add
# array of Kogge-Stone adders, which takes about a quarter less area per product
export SYNTH_OPERATIONS_ARGS = -booth
# Every module keeps its hierarchy, so resource sharing and ABC run one
# module at a time. Flattened, ABC used 5 GB on a single QR step stage and
# resource sharing searched the whole large build at once.
export SYNTH_HIERARCHICAL = 1
# ABC's speed script takes several times longer on the large units, and the
# area script still buffers and sizes for the clock period
export ABC_AREA = 1
# We run the area script without its buffering and sizing steps. Timing removes
# every buffer and rebuffers anyway, and on dvr_chest_smooth both scripts gave
# the same timed netlist (29,087 cells, 5.46 ns), while the synthesized one
# came out 21 % smaller and ABC ran 16 % faster.
export DVR_SYN_ABC_SCRIPT = $(SYN_DIR)/abc_map.script
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports

# The flow counts pipeline arrays with fixed indices as memories, so its own
# limit is lifted. report.py fails on an addressed array of more than 4,096 bits
# left in flops, the size above which the RAM wrappers always use macros.
export SYNTH_MEMORY_MAX_BITS = 1048576

# SRAM macros used by dvr_ram_1p and dvr_ram_2p
SRAM_MACROS = \
  RM_IHPSG13_1P_256x16_c2_bm_bist \
  RM_IHPSG13_1P_256x32_c2_bm_bist \
  RM_IHPSG13_1P_512x16_c2_bm_bist \
  RM_IHPSG13_1P_512x32_c2_bm_bist \
  RM_IHPSG13_1P_1024x16_c2_bm_bist \
  RM_IHPSG13_1P_1024x32_c2_bm_bist \
  RM_IHPSG13_1P_1024x64_c2_bm_bist \
  RM_IHPSG13_1P_2048x64_c2_bm_bist \
  RM_IHPSG13_2P_256x8_c2_bm_bist \
  RM_IHPSG13_2P_256x16_c2_bm_bist \
  RM_IHPSG13_2P_256x32_c2_bm_bist \
  RM_IHPSG13_2P_512x8_c2_bm_bist \
  RM_IHPSG13_2P_512x16_c2_bm_bist \
  RM_IHPSG13_2P_512x32_c2_bm_bist \
  RM_IHPSG13_2P_1024x16_c2_bm_bist \
  RM_IHPSG13_2P_1024x32_c2_bm_bist \
  RM_IHPSG13_2P_64x32_c2

export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_LIBS = $(ADDITIONAL_TYP_LIBS)
