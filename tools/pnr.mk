# Layout under the stock OpenROAD flow with laypnr, its equivalence check with eqcheck, and gate-level runs in poppy
include tools/tools.mk

BUILD ?= build
PNR_BUILD = $(abspath $(BUILD))/pnr
IHP = $(PDK_ROOT)/ihp-sg13g2/libs.ref
STD_SLOW_LIB = $(IHP)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
TECH_LEF = $(IHP)/sg13g2_stdcell/lef/sg13g2_tech.lef
SRAM_SHAPES = 4096x16_c3 4096x8_c3 1024x16_c2 1024x8_c2 512x16_c2 512x8_c3 256x16_c2 256x8_c3
SRAM_LIBS = $(foreach s,$(SRAM_SHAPES),--lib $(IHP)/sg13g2_sram/lib/RM_IHPSG13_1P_$(s)_bm_bist_slow_1p08V_125C.lib)
FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/pnr/config.mk OPENROAD_EXE=$(shell command -v laypnr)

# RUN: small (dln_top of the small build) or a unit of the large build
RUN ?= small
TOP = $(if $(filter small,$(RUN)),dln_top,$(RUN))
FLIST = $(if $(filter small,$(RUN)),rtl/dln_small.f,rtl/dln_large.f)
RUN_DIR = $(PNR_BUILD)/$(RUN)
NETLIST = $(RUN_DIR)/syn/$(TOP).v
# a unit has none of the top's port names that syn/dln_top.sdc constrains
SYN_SDC = $(if $(filter small,$(RUN)),syn/dln_top.sdc,pnr/dln_top.sdc)

.PHONY: pnr syn layout summary
pnr: layout
	status=0; $(MAKE) -f tools/pnr.mk RUN=$(RUN) summary || status=1; \
	  $(MAKE) -f tools/pnr.mk RUN=$(RUN) eq || status=1; exit $$status

syn: $(NETLIST)

$(NETLIST):
	mkdir -p $(RUN_DIR)/syn
	gatesyn --top $(TOP) --lib $(STD_SLOW_LIB) $(SRAM_LIBS) --lef $(TECH_LEF) --threads 4 \
	  --sdc $(SYN_SDC) --same-polarity -D DLN_SRAM_MACROS --stages $(RUN_DIR)/syn/stages \
	  -o $@ -f $(FLIST) rtl/common/dln_ram_tiles.v rtl/common/dln_sram_macro.v > $(RUN_DIR)/syn/synth.log 2>&1

layout: $(NETLIST)
	cd $(RUN_DIR) && $(FLOW) DESIGN_NAME=$(TOP) DESIGN_NICKNAME=$(RUN) WORK_HOME=$(RUN_DIR) \
	  SYNTH_NETLIST_FILES=$(NETLIST) > $(RUN_DIR)/flow.log 2>&1 || { tail -20 $(RUN_DIR)/flow.log; exit 1; }

summary:
	python3 pnr/summary.py $(RUN_DIR) $(RUN)

# GATE-LEVEL RUNS of the small build's synthesis netlist
SMALL_NETLIST = $(PNR_BUILD)/small/syn/dln_top.v
GATE_DIR = $(PNR_BUILD)/gates
SRAM_MODELS = $(IHP)/sg13g2_sram/verilog/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
  $(foreach s,$(SRAM_SHAPES),$(IHP)/sg13g2_sram/verilog/RM_IHPSG13_1P_$(s)_bm_bist.v)
GATE_MODELS = $(IHP)/sg13g2_stdcell/verilog/sg13g2_udp.v $(IHP)/sg13g2_stdcell/verilog/sg13g2_stdcell.v $(SRAM_MODELS)

.PHONY: gates gates-e2e gates-reset
gates:
	status=0; $(MAKE) -f tools/pnr.mk gates-reset || status=1; \
	  $(MAKE) -f tools/pnr.mk gates-e2e || status=1; exit $$status

gates-e2e:
	$(MAKE) -f tools/pnr.mk RUN=small syn
	mkdir -p $(GATE_DIR)
	poppy sim -f dv/top/tb_gates.f $(SMALL_NETLIST) $(GATE_MODELS) -nospecify --top tb --seed 1 \
	  +TEST=e2e_1k +SEED=1 > $(GATE_DIR)/e2e_1k.log 2>&1 || { tail -20 $(GATE_DIR)/e2e_1k.log; exit 1; }
	grep -q "TEST PASSED" $(GATE_DIR)/e2e_1k.log
	tail -3 $(GATE_DIR)/e2e_1k.log

gates-reset:
	$(MAKE) -f tools/pnr.mk RUN=small syn
	mkdir -p $(GATE_DIR)
	poppy sim dv/gates/tb_reset_x.sv $(SMALL_NETLIST) $(GATE_MODELS) -nospecify --top tb_reset_x --seed 1 \
	  > $(GATE_DIR)/reset_x.log 2>&1 || { grep -m 10 ERROR $(GATE_DIR)/reset_x.log; tail -3 $(GATE_DIR)/reset_x.log; exit 1; }
	grep -q "TEST PASSED" $(GATE_DIR)/reset_x.log
	tail -1 $(GATE_DIR)/reset_x.log

# EQUIVALENCE of the routed netlist with its RTL, macros compared at their pins
EQ_DIR = $(RUN_DIR)/eq
# EQ_RESET names the reset to hold low at the start; EQ_BUDGET overrides the wall budget in seconds
ROUTED = $(RUN_DIR)/results/ihp-sg13g2/$(RUN)/base/6_final.v
EQ_LIBS = $(STD_SLOW_LIB) $(foreach s,$(SRAM_SHAPES),$(IHP)/sg13g2_sram/lib/RM_IHPSG13_1P_$(s)_bm_bist_slow_1p08V_125C.lib)

.PHONY: eq
eq:
	rm -rf $(EQ_DIR)
	mkdir -p $(EQ_DIR)/in
	gatesyn ref --top $(TOP) --lib $(STD_SLOW_LIB) $(SRAM_LIBS) -D DLN_SRAM_MACROS \
	  --findings $(EQ_DIR)/in/findings.txt -o $(EQ_DIR)/in/ref.v \
	  -f $(FLIST) rtl/common/dln_ram_tiles.v rtl/common/dln_sram_macro.v > $(EQ_DIR)/ref.log 2>&1
	cp $(ROUTED) $(EQ_DIR)/in/net.v
	cp -r $(RUN_DIR)/syn/stages $(EQ_DIR)/in/stages
	cp $(EQ_LIBS) $(EQ_DIR)/in/
	sed -e 's/@TOP@/$(TOP)/g' -e "s|@LIBS@|$(foreach l,$(notdir $(EQ_LIBS)),'in/$(l)',)|" -e "s|,]|]|" \
	  tools/eq_job.yaml > $(EQ_DIR)/job.yaml
	$(if $(EQ_RESET),printf 'reset: {$(EQ_RESET): 0}\nreset_cycles: 4\n' >> $(EQ_DIR)/job.yaml)
	$(if $(EQ_BUDGET),sed -i 's/^budget_wall_s: .*/budget_wall_s: $(EQ_BUDGET)/' $(EQ_DIR)/job.yaml)
	cd $(EQ_DIR) && eqcheck --config job.yaml > run.log 2>&1 || { tail -5 run.log; exit 1; }
	tail -2 $(EQ_DIR)/run.log
