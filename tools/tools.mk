GATESYN ?= gatesyn
LAYPNR ?= $(shell command -v laypnr)
EQCHECK ?= eqcheck
POPPY ?= poppy
FLOW_HOME ?= /opt/orfs/flow

# LIBRARIES
IHP_REF := $(PDK_ROOT)/ihp-sg13g2/libs.ref
STD_SLOW_LIB := $(IHP_REF)/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
MACRO_SLOW_LIB := $(SRAM_DIR)/lib/$(MACRO)_slow_1p08V_125C.lib
TECH_LEF := $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_tech.lef
STD_LEF := $(IHP_REF)/sg13g2_stdcell/lef/sg13g2_stdcell.lef
MACRO_LEF := $(SRAM_DIR)/lef/$(MACRO).lef
STD_VERILOG := $(IHP_REF)/sg13g2_stdcell/verilog

ELAB_DIR := $(BUILD)/elab
SYNTH_DIR := $(BUILD)/synth
SYNTH_NETLIST := $(SYNTH_DIR)/pmr_top.v
SYNTH_LIBS := $(STD_SLOW_LIB) $(MACRO_SLOW_LIB) -- $(TECH_LEF) $(STD_LEF) $(MACRO_LEF)

# LAYOUT UNITS
include syn/units.mk
UNIT ?=
LAYOUT_CORES ?= 4
UNIT_TOP := pmr_$(UNIT)
UNIT_DIR := $(BUILD)/pnr/$(UNIT)
UNIT_NETLIST := $(UNIT_DIR)/synth/$(UNIT_TOP).v
UNIT_RESULTS := $(abspath $(UNIT_DIR))/results/ihp-sg13g2/$(UNIT)/base
EQ_DIR := $(UNIT_DIR)/eq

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
	$(GATESYN) tools/synth.tcl $(SYNTH_DIR) $(TOP) $(RTL_F) syn/pmr_top.sdc $(SYNTH_LIBS) \
		2>&1 | tee $(SYNTH_DIR)/synth.log
	@test -s $@

synth: $(SYNTH_NETLIST)
	@sed -n '/^cells /,/^peak memory/p' $(SYNTH_DIR)/synth.log

ifneq ($(UNIT),)
$(UNIT_NETLIST): $(RTL_FILES) $(INCLUDES) $(RTL_F) syn/pmr_top.sdc tools/synth.tcl
	@mkdir -p $(@D)
	$(GATESYN) tools/synth.tcl $(@D) $(UNIT_TOP) $(RTL_F) syn/pmr_top.sdc $(SYNTH_LIBS) \
		> $(@D)/synth.log 2>&1 || { tail -n 20 $(@D)/synth.log; exit 1; }
	@test -s $@
endif

# PLACE AND ROUTE
# The flow takes the synthesized netlist as it stands. Make is told that the
# netlist and constraints it copies are old, so the flow does not synthesize
# again. Every call starts the unit's flow afresh, because the flow does not
# see a change of the netlist or of the settings.
ORFS_ARGS = -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) \
	UNIT=$(UNIT) \
	WORK_HOME=$(abspath $(UNIT_DIR)) \
	OPENROAD_EXE=$(LAYPNR) \
	SYNTH_NETLIST_FILES=$(abspath $(UNIT_NETLIST)) \
	NUM_CORES=$(LAYOUT_CORES) \
	-o $(UNIT_RESULTS)/1_2_yosys.v -o $(UNIT_RESULTS)/1_2_yosys.sdc

# Without UNIT every unit is laid out in turn, one at a time, and the run
# fails if any of them does.
ifeq ($(UNIT),)
pnr:
	@status=0; for unit in $(LAYOUT_UNITS); do \
		$(MAKE) --no-print-directory pnr UNIT=$$unit || status=1; \
	done; \
	python3 syn/layout_check.py $(foreach unit,$(LAYOUT_UNITS),$(BUILD)/pnr/$(unit)) || status=1; \
	exit $$status

eqcheck:
	@status=0; for unit in $(LAYOUT_UNITS); do \
		$(MAKE) --no-print-directory eqcheck UNIT=$$unit || status=1; \
	done; exit $$status
else
pnr: $(UNIT_NETLIST)
	@test -n "$(LAYPNR)" || { echo "the router is not on PATH"; exit 1; }
	rm -rf $(addprefix $(UNIT_DIR)/,logs objects reports results)
	@mkdir -p $(UNIT_RESULTS)
	cp -p $(UNIT_NETLIST) $(UNIT_RESULTS)/1_2_yosys.v
	cp -p syn/pmr_top.sdc $(UNIT_RESULTS)/1_2_yosys.sdc
	cd $(UNIT_DIR) && env -u MAKEFLAGS -u MAKELEVEL $(MAKE) $(ORFS_ARGS) finish > flow.log 2>&1 \
		|| { tail -n 30 $(abspath $(UNIT_DIR))/flow.log; exit 1; }
	cd $(UNIT_DIR) && env -u MAKEFLAGS -u MAKELEVEL $(MAKE) $(ORFS_ARGS) run \
		RUN_SCRIPT=$(abspath syn/layout_report.tcl) RUN_LOG_NAME_STEM=layout_report > report.log 2>&1 \
		|| { tail -n 10 $(abspath $(UNIT_DIR))/report.log; exit 1; }
	python3 syn/layout_check.py $(UNIT_DIR)
	$(MAKE) --no-print-directory eqcheck UNIT=$(UNIT)

# EQUIVALENCE OF THE ROUTED NETLIST
# Two proofs chain the RTL to the routed netlist: the RTL against the
# netlist that the flow took, with the stages of its synthesis as hints, and
# that netlist against the routed one. One job from the RTL to the routed
# netlist of the whole block is far slower. A unit passes only when both
# jobs exit 0 and leave their log and report. The checker refuses inputs in
# its working folder, so they go one folder below. Only the clocks and
# resets that the unit has are listed, and a unit without a reset input is
# proved from any power-up. The synchronized resets inside follow from these
# inputs, since they are asserted at once.
eqcheck:
	@for netlist in $(UNIT_RESULTS)/1_2_yosys.v $(UNIT_RESULTS)/6_final.v; do \
		test -s $$netlist || { echo "no netlist $$netlist of $(UNIT), run make pnr UNIT=$(UNIT)"; exit 1; }; \
	done
	@test -d $(UNIT_DIR)/synth/stages || { echo "no synthesis stages of $(UNIT) in $(UNIT_DIR)/synth"; exit 1; }
	rm -rf $(EQ_DIR) && mkdir -p $(EQ_DIR)/in
	cp -r $(UNIT_DIR)/synth/stages $(EQ_DIR)/in/stages
	cp $(UNIT_RESULTS)/1_2_yosys.v $(EQ_DIR)/in/synth.v
	cp $(UNIT_RESULTS)/6_final.v $(EQ_DIR)/in/net.v
	cp $(STD_SLOW_LIB) $(EQ_DIR)/in/std.lib
	cp $(MACRO_SLOW_LIB) $(EQ_DIR)/in/sram.lib
	clocks=$$(for clock in clk tone_clk; do \
		grep -qE "^\s*input\s+$$clock\s*;" $(EQ_DIR)/in/net.v && printf "'%s', " $$clock; done); \
	resets=$$(for reset in rst_n por_n tone_rst_n; do \
		grep -qE "^\s*input\s+$$reset\s*;" $(EQ_DIR)/in/net.v && printf "%s: 0, " $$reset; done); \
	reset_edit="s/^reset: .*/reset: {$${resets%, }}/"; test -n "$$resets" || reset_edit="/^reset/d"; \
	for job in eqcheck eqcheck_route; do \
		sed -e "s/'pmr_top'/'$(UNIT_TOP)'/" -e "s/^clock: .*/clock: [$${clocks%, }]/" \
			-e "$$reset_edit" tools/$$job.yaml > $(EQ_DIR)/$$job.yaml || exit 1; \
	done
	$(GATESYN) ref --top $(UNIT_TOP) --lib $(STD_SLOW_LIB) --lib $(MACRO_SLOW_LIB) \
		--findings $(EQ_DIR)/in/findings.txt -o $(EQ_DIR)/in/ref.v -f $(RTL_F)
	@test -s $(EQ_DIR)/in/ref.v || { echo "no reference netlist of $(UNIT)"; exit 1; }
	@cd $(EQ_DIR) && for job in eqcheck:report.json eqcheck_route:report_route.json; do \
		name=$${job%%:*}; report=$${job#*:}; \
		rm -f $$name.log $$report; \
		$(EQCHECK) --config $$name.yaml > $$name.log 2>&1; status=$$?; \
		tail -n 5 $$name.log; \
		echo "eqcheck $(UNIT), $$name.yaml: exit $$status"; \
		test $$status -eq 0 || exit 1; \
		test -s $$name.log || { echo "eqcheck $(UNIT): no log of $$name.yaml"; exit 1; }; \
		test -s $$report || { echo "eqcheck $(UNIT): no report $$report of $$name.yaml"; exit 1; }; \
	done; \
	echo "eqcheck $(UNIT): RTL equivalent to the routed netlist"
endif

# X-START OF THE NETLIST
# The synthesized netlist starts from unknown values, with the kit's cell
# models and no timing, and must leave reset with every control output known.
XSTART_DIR := $(BUILD)/xstart

xstart: $(SYNTH_NETLIST)
	@mkdir -p $(XSTART_DIR)
	$(POPPY) sim -nospecify --build-threads 2 +incdir+rtl/include \
		$(STD_VERILOG)/sg13g2_stdcell.v $(STD_VERILOG)/sg13g2_udp.v $(SYNTH_NETLIST) \
		$(SIM_FILES) dv/gate/pmr_xstart_tb.sv --top pmr_xstart_tb --seed 1 \
		2>&1 | tee $(XSTART_DIR)/xstart.log
	@grep -q '^PASS xstart' $(XSTART_DIR)/xstart.log

.PHONY: elab synth pnr eqcheck xstart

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
	@command -v $(POPPY) >/dev/null || { echo "poppy is not on PATH"; exit 1; }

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
