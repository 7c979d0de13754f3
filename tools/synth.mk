# Synthesis of both builds onto IHP SG13G2 at the slow corner, and the resource count.
include tools/tools.mk

BUILD ?= build
SYN_DIR = $(BUILD)/syn
IHP = $(PDK_ROOT)/ihp-sg13g2/libs.ref
STD_LIB = $(IHP)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
TECH_LEF = $(IHP)/sg13g2_stdcell/lef/sg13g2_tech.lef
SRAM_SHAPES = 4096x16_c3 4096x8_c3 1024x16_c2 1024x8_c2 512x16_c2 512x8_c3 256x16_c2 256x8_c3
SRAM_LIBS = $(foreach s,$(SRAM_SHAPES),$(IHP)/sg13g2_sram/lib/RM_IHPSG13_1P_$(s)_bm_bist_slow_1p08V_125C.lib)

# Synthesis builds for 80 % of the period and leaves the rest to layout. At the full period
# it trades all spare time for area, and its slack would not show the long paths. FLOW-040
# still gives the slack against the full period, so a path over 80 % shows as a slack under
# a fifth of the period.
AIM = 0.8

.PHONY: all count large small
all: count large small

count:
	python3 syn/count_resources.py

# The log ends with the latest paths of the layout estimate (report_estimate).
large small:
	mkdir -p $(SYN_DIR)/$@
	gatesyn tools/synth.tcl $(SYN_DIR)/$@/dln_top.v dln_top syn/dln_top.sdc rtl/dln_$@.f \
	  -aim $(AIM) -lef $(TECH_LEF) -lib $(STD_LIB) $(SRAM_LIBS) \
	  -src rtl/common/dln_ram_tiles.v rtl/common/dln_sram_macro.v > $(SYN_DIR)/$@/synth.log 2>&1
	grep -E "FLOW-040|FLOW-046|^Endpoint .*, from " $(SYN_DIR)/$@/synth.log
