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

# RUN: small (dln_top of the small build), small_units (the same with every unit kept as a module
# through synthesis and layout, proved unit by unit) or a unit of the large build
RUN ?= small
SMALL_RUNS = small small_units
UNITS = dln_fe dln_pre dln_sig dln_gi dln_sync dln_fft dln_pmap dln_chest dln_trk dln_fdi dln_csr
TOP = $(if $(filter $(SMALL_RUNS),$(RUN)),dln_top,$(RUN))
FLIST = $(if $(filter $(SMALL_RUNS),$(RUN)),rtl/dln_small.f,rtl/dln_large.f)
RUN_DIR = $(PNR_BUILD)/$(RUN)
NETLIST = $(RUN_DIR)/syn/$(TOP).v
# a unit has none of the top's port names that syn/dln_top.sdc constrains
SYN_SDC = $(if $(filter $(SMALL_RUNS),$(RUN)),syn/dln_top.sdc,pnr/dln_top.sdc)
# small_units: each unit synthesized alone with the ports of its text, the top with every unit a box,
# and the modules laid out with their ports kept; the stock flow reads no variable for that, so a
# floorplan hook of this folder sets it
FLOW_KEEP = $(if $(filter small_units,$(RUN)),OPENROAD_HIERARCHICAL=1 \
  PRE_FLOORPLAN_TCL=$(CURDIR)/tools/floorplan_keep_modules.tcl)

.PHONY: pnr syn layout summary
pnr: layout
	status=0; $(MAKE) -f tools/pnr.mk RUN=$(RUN) summary || status=1; \
	  $(MAKE) -f tools/pnr.mk RUN=$(RUN) $(if $(filter small_units,$(RUN)),eq-units,eq) || status=1; exit $$status

syn: $(NETLIST)

SYN_OPTS = --lib $(STD_SLOW_LIB) $(SRAM_LIBS) --lef $(TECH_LEF) --threads 4 --same-polarity -D DLN_SRAM_MACROS
SYN_SRC = -f $(FLIST) rtl/common/dln_ram_tiles.v rtl/common/dln_sram_macro.v
SMALL_LOG2 = $(shell sed -n 's/^+define+DLN_FFT_MAX_LOG2=//p' rtl/dln_small.f)

ifeq ($(RUN),small_units)
# each unit alone, at the small build's size, with its own stages for its proof; then the top's own logic
$(NETLIST):
	mkdir -p $(RUN_DIR)/syn
	for unit in $(UNITS); do mkdir -p $(RUN_DIR)/syn/units/$$unit && \
	  gatesyn --top $$unit $$(case $$unit in dln_fe|dln_pre) ;; *) echo -G FFT_MAX_LOG2=$(SMALL_LOG2);; esac) \
	  $(SYN_OPTS) --sdc pnr/dln_top.sdc --stages $(RUN_DIR)/syn/units/$$unit/stages \
	  -o $(RUN_DIR)/syn/units/$$unit/$$unit.v $(SYN_SRC) > $(RUN_DIR)/syn/units/$$unit/synth.log 2>&1 || exit 1; done
	gatesyn --top dln_top $(SYN_OPTS) --sdc syn/dln_top.sdc $(foreach u,$(UNITS),--blackbox $(u)) \
	  --stages $(RUN_DIR)/syn/stages -o $(RUN_DIR)/syn/top.v $(SYN_SRC) > $(RUN_DIR)/syn/synth.log 2>&1
	# the units are built at the small build's values, so the top's parameter overrides are dropped
	sed -E 's/^(  dln_[a-z]+) #\(\.FFT_MAX_LOG2\(32.sh0+$(shell printf %x $(SMALL_LOG2))\)\) /\1 /' $(RUN_DIR)/syn/top.v \
	  > $(RUN_DIR)/syn/top_units.v
	! grep -q '^  dln_[a-z]* #' $(RUN_DIR)/syn/top_units.v
	cat $(foreach u,$(UNITS),$(RUN_DIR)/syn/units/$(u)/$(u).v) $(RUN_DIR)/syn/top_units.v > $@
else
$(NETLIST):
	mkdir -p $(RUN_DIR)/syn
	gatesyn --top $(TOP) $(SYN_OPTS) --sdc $(SYN_SDC) --stages $(RUN_DIR)/syn/stages \
	  -o $@ $(SYN_SRC) > $(RUN_DIR)/syn/synth.log 2>&1
endif

layout: $(NETLIST)
	cd $(RUN_DIR) && $(FLOW) DESIGN_NAME=$(TOP) DESIGN_NICKNAME=$(RUN) WORK_HOME=$(RUN_DIR) $(FLOW_KEEP) \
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

# EQUIVALENCE of the routed netlist with its RTL, macros compared at their pins, in two proofs that
# must both pass: the RTL against the synthesis netlist (eq_job.yaml), guided by the synthesis stages,
# and the synthesis netlist against the routed one register by register (eq_route_job.yaml)
EQ_DIR = $(RUN_DIR)/eq
# EQ_RESET names the reset held low for 4 cycles at the start of the first proof (none if empty);
# synthesis takes rst_n to be on at the start (FLOW-051). EQ_BUDGET overrides its wall budget in seconds.
EQ_RESET ?= rst_n
ROUTED = $(RUN_DIR)/results/ihp-sg13g2/$(RUN)/base/6_final.v
EQ_LIBS = $(STD_SLOW_LIB) $(foreach s,$(SRAM_SHAPES),$(IHP)/sg13g2_sram/lib/RM_IHPSG13_1P_$(s)_bm_bist_slow_1p08V_125C.lib)
EQ_LIB_LIST = $(foreach l,$(notdir $(EQ_LIBS)),'in/$(l)',)
# EQ_STEPS=rtl_syn runs the first proof alone, which needs no layout
EQ_STEPS ?= syn_route rtl_syn

# $(call eq_pair,FOLDER,TOP[,STEPS]): runs both proofs (or STEPS) in FOLDER/rtl_syn and
# FOLDER/syn_route, whose in/ folders hold ref.v with ref.v.boxes and stages, and syn.v with net.v
define eq_pair
	cp $(EQ_LIBS) $(1)/rtl_syn/in/
	cp $(EQ_LIBS) $(1)/rtl_syn/in/ref.v.boxes $(1)/syn_route/in/
	sed -e 's/@TOP@/$(2)/g' -e "s|@LIBS@|$(EQ_LIB_LIST)|" -e "s|,]|]|" -e "s|'in/net.v'|'in/syn.v'|" \
	  $$(test -d $(1)/rtl_syn/in/stages || echo "-e /^hints:/d") tools/eq_job.yaml > $(1)/rtl_syn/job.yaml
	$(if $(EQ_RESET),printf 'reset: {$(EQ_RESET): 0}\nreset_cycles: 4\n' >> $(1)/rtl_syn/job.yaml)
	$(if $(EQ_BUDGET),sed -i 's/^budget_wall_s: .*/budget_wall_s: $(EQ_BUDGET)/' $(1)/rtl_syn/job.yaml)
	sed -e 's/@TOP@/$(2)/g' -e "s|@LIBS@|$(EQ_LIB_LIST)|" -e "s|,]|]|" tools/eq_route_job.yaml > $(1)/syn_route/job.yaml
	status=0; for step in $(or $(3),$(EQ_STEPS)); do \
	  (cd $(1)/$$step && eqcheck --config job.yaml > run.log 2>&1) || { status=1; tail -3 $(1)/$$step/run.log; }; \
	  echo "$(2) $$step: $$(grep -o 'Verdict.*' $(1)/$$step/run.log | cut -c1-100)"; done; exit $$status
endef

.PHONY: eq
eq:
	rm -rf $(EQ_DIR)
	mkdir -p $(EQ_DIR)/rtl_syn/in $(EQ_DIR)/syn_route/in
	gatesyn ref --top $(TOP) --lib $(STD_SLOW_LIB) $(SRAM_LIBS) -D DLN_SRAM_MACROS \
	  --findings $(EQ_DIR)/rtl_syn/in/findings.txt -o $(EQ_DIR)/rtl_syn/in/ref.v \
	  -f $(FLIST) rtl/common/dln_ram_tiles.v rtl/common/dln_sram_macro.v > $(EQ_DIR)/ref.log 2>&1
	cp -r $(RUN_DIR)/syn/stages $(EQ_DIR)/rtl_syn/in/stages
	cp $(NETLIST) $(EQ_DIR)/rtl_syn/in/syn.v
	cp $(NETLIST) $(EQ_DIR)/syn_route/in/syn.v
	cp $(ROUTED) $(EQ_DIR)/syn_route/in/net.v
	$(call eq_pair,$(EQ_DIR),$(TOP))

# UNIT BY UNIT EQUIVALENCE of the small build (RUN=small_units): each unit's module of the synthesis
# and routed netlists against the unit's RTL at the small build's FFT_MAX_LOG2, and the top's own
# logic with every unit a box. eq-unit proves the unit that UNIT names, eq-top the top's own logic.
UNIT ?= dln_chest
UNIT_PARAMS = $(if $(filter dln_fe dln_pre,$(UNIT)),,-G FFT_MAX_LOG2=$(SMALL_LOG2))
UNIT_EQ_DIR = $(PNR_BUILD)/small_units/eq_units/$(UNIT)
TOP_EQ_DIR = $(PNR_BUILD)/small_units/eq_units/dln_top
SMALL_UNITS_NETLIST = $(PNR_BUILD)/small_units/syn/dln_top.v
SMALL_UNITS_ROUTED = $(PNR_BUILD)/small_units/results/ihp-sg13g2/small_units/base/6_final.v
# a module alone is proved against its RTL only, unless EQ_STEPS is given
UNIT_STEPS = $(if $(filter command line,$(origin EQ_STEPS)),$(EQ_STEPS),rtl_syn)

# Layout removes the drivers of unit outputs that the top leaves open, so a routed module alone is
# refused (undriven outputs); the routed netlist is proved whole against the synthesis netlist instead.
.PHONY: eq-units eq-unit eq-top eq-small-route
eq-units:
	status=0; for unit in $(UNITS); do \
	  $(MAKE) -f tools/pnr.mk RUN=small_units UNIT=$$unit eq-unit || status=1; done; \
	  $(MAKE) -f tools/pnr.mk RUN=small_units eq-top || status=1; \
	  $(MAKE) -f tools/pnr.mk RUN=small_units eq-small-route || status=1; exit $$status

SMALL_ROUTE_DIR = $(PNR_BUILD)/small_units/eq_route
eq-small-route:
	test -f $(SMALL_UNITS_ROUTED)
	rm -rf $(SMALL_ROUTE_DIR)
	mkdir -p $(SMALL_ROUTE_DIR)/rtl_syn/in $(SMALL_ROUTE_DIR)/syn_route/in
	gatesyn ref --top dln_top --lib $(STD_SLOW_LIB) $(SRAM_LIBS) -D DLN_SRAM_MACROS \
	  -o $(SMALL_ROUTE_DIR)/rtl_syn/in/ref.v -f rtl/dln_small.f rtl/common/dln_ram_tiles.v \
	  rtl/common/dln_sram_macro.v > $(SMALL_ROUTE_DIR)/ref.log 2>&1
	cp $(SMALL_UNITS_NETLIST) $(SMALL_ROUTE_DIR)/syn_route/in/syn.v
	cp $(SMALL_UNITS_ROUTED) $(SMALL_ROUTE_DIR)/syn_route/in/net.v
	$(call eq_pair,$(SMALL_ROUTE_DIR),dln_top,syn_route)

# Each unit's module comes from a synthesis run of its own, whose stages guide the first proof; the
# checker takes nothing in them on trust.
eq-unit:
	$(if $(filter syn_route,$(UNIT_STEPS)),test -f $(SMALL_UNITS_ROUTED))
	rm -rf $(addprefix $(UNIT_EQ_DIR)/,$(UNIT_STEPS))
	mkdir -p $(UNIT_EQ_DIR)/rtl_syn/in $(UNIT_EQ_DIR)/syn_route/in
	gatesyn ref --top $(UNIT) $(UNIT_PARAMS) --lib $(STD_SLOW_LIB) $(SRAM_LIBS) -D DLN_SRAM_MACROS \
	  --findings $(UNIT_EQ_DIR)/rtl_syn/in/findings.txt -o $(UNIT_EQ_DIR)/rtl_syn/in/ref.v \
	  -f rtl/dln_small.f rtl/common/dln_ram_tiles.v rtl/common/dln_sram_macro.v > $(UNIT_EQ_DIR)/ref.log 2>&1
	cp -r $(PNR_BUILD)/small_units/syn/units/$(UNIT)/stages $(UNIT_EQ_DIR)/rtl_syn/in/stages
	python3 pnr/pick_modules.py $(SMALL_UNITS_NETLIST) $(UNIT) > $(UNIT_EQ_DIR)/rtl_syn/in/syn.v
	cp $(UNIT_EQ_DIR)/rtl_syn/in/syn.v $(UNIT_EQ_DIR)/syn_route/in/syn.v
	$(if $(filter syn_route,$(UNIT_STEPS)),python3 pnr/pick_modules.py $(SMALL_UNITS_ROUTED) $(UNIT) > $(UNIT_EQ_DIR)/syn_route/in/net.v)
	$(call eq_pair,$(UNIT_EQ_DIR),$(UNIT),$(UNIT_STEPS))

eq-top:
	$(if $(filter syn_route,$(UNIT_STEPS)),test -f $(SMALL_UNITS_ROUTED))
	rm -rf $(addprefix $(TOP_EQ_DIR)/,$(UNIT_STEPS))
	mkdir -p $(TOP_EQ_DIR)/rtl_syn/in $(TOP_EQ_DIR)/syn_route/in
	gatesyn ref --top dln_top --lib $(STD_SLOW_LIB) $(SRAM_LIBS) -D DLN_SRAM_MACROS \
	  $(foreach u,$(UNITS),--blackbox $(u)) --findings $(TOP_EQ_DIR)/rtl_syn/in/findings.txt \
	  -o $(TOP_EQ_DIR)/rtl_syn/in/ref.v -f rtl/dln_small.f rtl/common/dln_ram_tiles.v \
	  rtl/common/dln_sram_macro.v > $(TOP_EQ_DIR)/ref.log 2>&1
	cp -r $(PNR_BUILD)/small_units/syn/stages $(TOP_EQ_DIR)/rtl_syn/in/stages
	python3 pnr/pick_modules.py $(SMALL_UNITS_NETLIST) dln_top > $(TOP_EQ_DIR)/rtl_syn/in/syn.v
	cp $(TOP_EQ_DIR)/rtl_syn/in/syn.v $(TOP_EQ_DIR)/syn_route/in/syn.v
	$(if $(filter syn_route,$(UNIT_STEPS)),python3 pnr/pick_modules.py $(SMALL_UNITS_ROUTED) dln_top > $(TOP_EQ_DIR)/syn_route/in/net.v)
	$(call eq_pair,$(TOP_EQ_DIR),dln_top,$(UNIT_STEPS))
