GATESYN ?= gatesyn
LAYPNR ?= $(shell command -v laypnr)
EQCHECK ?= eqcheck
FLOW_HOME ?= /opt/orfs/flow

# LIBRARIES
IHP_REF := $(PDK_ROOT)/ihp-sg13g2/libs.ref
STD_SLOW_LIB := $(IHP_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
MACRO_SLOW_LIB := $(SRAM_DIR)/lib/$(MACRO)_slow_1p08V_125C.lib
TECH_LEF := $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef
STD_LEF := $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_stdcell.lef
MACRO_LEF := $(SRAM_DIR)/lef/$(MACRO).lef

ELAB_DIR := $(BUILD)/elab
SYNTH_DIR := $(BUILD)/synth
PNR_DIR := $(BUILD)/pnr
EQ_DIR := $(PNR_DIR)/eq
PNR_RESULTS := $(abspath $(PNR_DIR))/results/ihp-sg13g2/pmr_top/base
SYNTH_NETLIST := $(SYNTH_DIR)/pmr_top.v

# ELABORATION
# The macro enters as its port list alone, read as a trusted file. Empty
# modules are not taken as black boxes, so an unfinished unit still fails here.
elab: $(MACRO_STUB)
	@mkdir -p $(ELAB_DIR)
	$(GATESYN) lint --top $(TOP) --rules chip --no-latches \
		--ours $(MACRO_STUB) --blackbox $(MACRO) \
		--lists $(ELAB_DIR)/ -f $(RTL_F) 2>&1 | tee $(ELAB_DIR)/lint.log
	@! grep -q . $(ELAB_DIR)/latch.txt 2>/dev/null || { echo "latches found, see $(ELAB_DIR)/latch.txt"; exit 1; }
	@echo "elab passed"

# SYNTHESIS
$(SYNTH_NETLIST): $(RTL_FILES) $(INCLUDES) $(RTL_F) syn/pmr_top.sdc tools/synth.tcl
	@mkdir -p $(SYNTH_DIR)
	$(GATESYN) tools/synth.tcl $(SYNTH_DIR) $(RTL_F) syn/pmr_top.sdc \
		$(STD_SLOW_LIB) $(MACRO_SLOW_LIB) -- $(TECH_LEF) $(STD_LEF) $(MACRO_LEF) \
		2>&1 | tee $(SYNTH_DIR)/synth.log
	@test -s $@

synth: $(SYNTH_NETLIST)
	@sed -n '/^cells /,/^peak memory/p' $(SYNTH_DIR)/synth.log

# PLACE AND ROUTE
# The flow takes the synthesized netlist as it stands. Make is told that the
# netlist and constraints it copies are old, so later calls do not redo them.
ORFS_ARGS := -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) \
	WORK_HOME=$(abspath $(PNR_DIR)) \
	OPENROAD_EXE=$(LAYPNR) \
	SYNTH_NETLIST_FILES=$(abspath $(SYNTH_NETLIST)) \
	NUM_CORES=$(NPROC) \
	-o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

pnr: $(SYNTH_NETLIST)
	@test -n "$(LAYPNR)" || { echo "the router is not on PATH"; exit 1; }
	@mkdir -p $(PNR_RESULTS)
	cp -p $(SYNTH_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp -p syn/pmr_top.sdc $(PNR_RESULTS)/1_2_yosys.sdc
	cd $(PNR_DIR) && env -u MAKEFLAGS -u MAKELEVEL $(MAKE) $(ORFS_ARGS) finish 2>&1 | tee flow.log
	$(MAKE) eqcheck

# EQUIVALENCE OF THE ROUTED NETLIST
# The checker refuses inputs in its working folder, so they go one folder below.
eqcheck:
	@test -s $(PNR_RESULTS)/6_final.v || { echo "no routed netlist, run make pnr"; exit 1; }
	rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in
	cp -r $(SYNTH_DIR)/stages $(EQ_DIR)/in/stages
	cp $(PNR_RESULTS)/6_final.v $(EQ_DIR)/in/net.v
	cp $(STD_SLOW_LIB) $(EQ_DIR)/in/std.lib
	cp $(MACRO_SLOW_LIB) $(EQ_DIR)/in/sram.lib
	cp tools/eqcheck.yaml $(EQ_DIR)/job.yaml
	$(GATESYN) ref --top $(TOP) --lib $(STD_SLOW_LIB) --lib $(MACRO_SLOW_LIB) \
		--findings $(EQ_DIR)/in/findings.txt -o $(EQ_DIR)/in/ref.v -f $(RTL_F)
	cd $(EQ_DIR) && $(EQCHECK) --config job.yaml 2>&1 | tee eqcheck.log

.PHONY: elab synth pnr eqcheck

# EQUIVALENCE OF A MUTANT
# A surviving mutant row is proved equivalent to the unit it changes, from
# the reset, with make mutant-eq ID=Mnn.
mutant-eq:
	@test -n "$(ID)" || { echo "usage: make mutant-eq ID=Mnn"; exit 2; }
	bash tools/mutant_eq.sh $(ID)

.PHONY: mutant-eq

# TOOL CHECK
check-tools:
	@command -v $(GATESYN) >/dev/null || { echo "gatesyn is not on PATH"; exit 1; }
	@$(GATESYN) --version

.PHONY: check-tools

# FORMAL HARNESSES IN SIMULATION
# Each proof harness runs with random stimulus and the bound checkers under
# the simulator, from registers at zero, on a few seeds. A run passes when
# it exits 0, reports no error and prints its closing line.
POPPY ?= poppy
FORMAL_SIM_SEEDS ?= 1 2 3
FORMAL_SIM_NAMES := $(basename $(notdir $(wildcard dv/formal/sim/*.f)))
FORMAL_SIM_DIR := $(BUILD)/formal/sim

formal-sim:
	@command -v $(POPPY) >/dev/null || { echo "$(POPPY) is not on PATH"; exit 1; }
	@test -n "$(FORMAL_SIM_NAMES)" || { echo "no harness lists in dv/formal/sim"; exit 1; }
	@mkdir -p $(FORMAL_SIM_DIR)
	@fail=0; \
	for name in $(FORMAL_SIM_NAMES); do \
	  for seed in $(FORMAL_SIM_SEEDS); do \
	    log=$(FORMAL_SIM_DIR)/$$name.$$seed.log; \
	    if $(POPPY) sim --x-initial 0 -I rtl/include -f dv/formal/sim/$$name.f \
	        --top pmr_formal_$${name}_tb --seed $$seed > $$log 2>&1 \
	        && ! grep -q '^ERROR' $$log && grep -q "^$$name: " $$log; then \
	      echo "$$name seed $$seed: $$(grep "^$$name: " $$log | sed "s/^$$name: //")"; \
	    else \
	      echo "$$name seed $$seed: failed, see $$log"; fail=1; \
	    fi; \
	  done; \
	done; \
	exit $$fail

.PHONY: formal-sim
