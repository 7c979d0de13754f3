# Synthesis of both builds onto IHP SG13G2 at the slow corner, and the resource count.
include tools/tools.mk

BUILD ?= build
SYN_DIR = $(BUILD)/syn
IHP = $(PDK_ROOT)/ihp-sg13g2/libs.ref
STD_LIB = $(IHP)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
TECH_LEF = $(IHP)/sg13g2_stdcell/lef/sg13g2_tech.lef
SRAM_SHAPES = 4096x16_c3 4096x8_c3 1024x16_c2 1024x8_c2 512x16_c2 512x8_c3 256x16_c2 256x8_c3
SRAM_LIBS = $(foreach s,$(SRAM_SHAPES),--lib $(IHP)/sg13g2_sram/lib/RM_IHPSG13_1P_$(s)_bm_bist_slow_1p08V_125C.lib)

.PHONY: all count large small
all: count large small

count:
	python3 syn/count_resources.py

large small:
	mkdir -p $(SYN_DIR)/$@
	gatesyn --top dln_top --lib $(STD_LIB) $(SRAM_LIBS) --lef $(TECH_LEF) --threads 8 \
	  --sdc syn/dln_top.sdc --same-polarity -D DLN_SRAM_MACROS \
	  -o $(SYN_DIR)/$@/dln_top.v -f rtl/dln_$@.f rtl/common/dln_ram_tiles.v rtl/common/dln_sram_macro.v > $(SYN_DIR)/$@/synth.log 2>&1
	grep -i -E "slack|wns|area" $(SYN_DIR)/$@/synth.log | tail -20
