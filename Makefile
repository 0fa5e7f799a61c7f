SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DELETE_ON_ERROR:
.DEFAULT_GOAL := ci

# SOURCES
TOP := pmr_top
BUILD := build
NPROC := $(shell nproc)
RTL_F := rtl/pmr_rtl.f
SIM_F := dv/pmr_sim.f
LINT_VLT := rtl/lint.vlt
list_files = $(shell sed -e 's|//.*||' -e '/^[[:space:]]*[-+]/d' $(1))
RTL_FILES := $(call list_files,$(RTL_F))
SIM_FILES := $(call list_files,$(SIM_F))
INCLUDES := $(wildcard rtl/include/*.vh)

# SRAM MACRO
PDK_ROOT ?= /opt/pdk
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
MACRO := RM_IHPSG13_1P_1024x32_c2_bm_bist
MACRO_STUB := $(BUILD)/macro/$(MACRO).v

# SIMULATION BUILD
# Warnings are judged by the lint target alone, so a warning in testbench code
# never stops a regression run.
VERILATOR ?= verilator
SIM_FLAGS := --cc --exe --build -j $(NPROC) -O2 --assert \
	--x-assign unique --x-initial unique -Wno-fatal \
	-CFLAGS "-O2 -std=c++17" -MAKEFLAGS OPT_FAST=-O2
TB_INCLUDES := $(foreach d,dv/tb dv/models dv/ref sw,-CFLAGS -I$(abspath $(d)))
TOP_CPP := $(wildcard dv/tb/*.cpp dv/models/*.cpp dv/ref/*.cpp)
TOP_SV := $(filter-out $(SIM_FILES),$(wildcard dv/sva/*.sv dv/tb/*.sv))
TOP_HEADERS := $(wildcard dv/tb/*.h dv/models/*.h dv/ref/*.h)
TOP_TB := $(BUILD)/top/pmr_tb

# COVERAGE BUILD
COV := $(BUILD)/coverage
COV_FLAGS := --coverage-line --coverage-user
COV_TB := $(COV)/top/pmr_tb

# UNIT TESTBENCHES
# Paths in a unit.mk may count from the repository or from the unit folder.
# A unit testbench runs all its tests in one call with UNIT_ARGS and exits
# with 0 only when every one passed.
unit_paths = $(foreach f,$(2),$(if $(filter -% +%,$(f)),$(f),$(if $(wildcard $(f)),$(f),$(1)$(f))))

define load_unit
undefine UNIT_NAME
undefine UNIT_TOP
undefine UNIT_VFILES
undefine UNIT_CPP
undefine UNIT_ARGS
include $(1)unit.mk
UNITS += $$(UNIT_NAME)
$$(UNIT_NAME).DIR := $(1)
$$(UNIT_NAME).TOP := $$(UNIT_TOP)
$$(UNIT_NAME).V := $$(call unit_paths,$(1),$$(UNIT_VFILES))
$$(UNIT_NAME).CPP := $$(call unit_paths,$(1),$$(UNIT_CPP))
$$(UNIT_NAME).ARGS := $$(UNIT_ARGS)
endef

define unit_rule
$(BUILD)/unit/$(1)/$(1)_tb: $$($(1).V) $$($(1).CPP) $$(wildcard $$($(1).DIR)*.h) $(INCLUDES) $(TOP_HEADERS)
	@mkdir -p $(BUILD)/unit/$(1)
	$(VERILATOR) $(SIM_FLAGS) --top-module $$($(1).TOP) +incdir+rtl/include \
		$(TB_INCLUDES) -CFLAGS -I$$(abspath $$($(1).DIR)) \
		--Mdir $(BUILD)/unit/$(1)/obj -o $$(abspath $$@) \
		$$($(1).V) $$($(1).CPP) > $(BUILD)/unit/$(1)/build.log 2>&1 \
		|| { tail -n 40 $(BUILD)/unit/$(1)/build.log; exit 1; }
	echo '$$($(1).ARGS)' > $(BUILD)/unit/$(1)/args
endef

# Coverage builds of the unit testbenches, apart from the plain ones. Each
# takes the cover points bound to the design units it holds.
define unit_cov_rule
$(1).COVER := $$(wildcard $$(patsubst %.v,dv/sva/%_cover.sv,$$(notdir $$(filter %.v,$$($(1).V)))))
$(COV)/unit/$(1)/$(1)_tb: $$($(1).V) $$($(1).COVER) $$($(1).CPP) $$(wildcard $$($(1).DIR)*.h) $(INCLUDES) $(TOP_HEADERS)
	@mkdir -p $(COV)/unit/$(1)
	$(VERILATOR) $(SIM_FLAGS) $(COV_FLAGS) --top-module $$($(1).TOP) +incdir+rtl/include \
		$(TB_INCLUDES) -CFLAGS -I$$(abspath $$($(1).DIR)) \
		--Mdir $(COV)/unit/$(1)/obj -o $$(abspath $$@) \
		$$($(1).V) $$($(1).COVER) $$($(1).CPP) > $(COV)/unit/$(1)/build.log 2>&1 \
		|| { tail -n 40 $(COV)/unit/$(1)/build.log; exit 1; }
endef

UNITS :=
$(foreach d,$(sort $(dir $(wildcard dv/unit/*/unit.mk))),$(eval $(call load_unit,$(d))))
$(foreach u,$(UNITS),$(eval $(call unit_rule,$(u))))
UNIT_TBS := $(foreach u,$(UNITS),$(BUILD)/unit/$(u)/$(u)_tb)
$(foreach u,$(UNITS),$(eval $(call unit_cov_rule,$(u))))
COV_UNIT_TBS := $(foreach u,$(UNITS),$(COV)/unit/$(u)/$(u)_tb)

.PHONY: ci lint test coverage elab formal mutants mutants-ci synth pnr clean units track-loop

ci: lint test elab coverage formal mutants-ci

# LINT
$(MACRO_STUB): $(SRAM_DIR)/verilog/$(MACRO).v
	@mkdir -p $(@D)
	awk '/^module /{p=1} p && /^`ifdef/{print "endmodule"; exit} p' $< > $@
	@grep -q '^endmodule' $@ || { echo "no port list found in $<"; exit 1; }

lint: $(MACRO_STUB)
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) $(LINT_VLT) -f $(RTL_F) $(MACRO_STUB)
	slang --quiet --top $(TOP) -Wextra -Werror -f $(RTL_F) $(MACRO_STUB)
	@echo "lint passed"

# TESTS
$(TOP_TB): $(RTL_FILES) $(SIM_FILES) $(TOP_SV) $(TOP_CPP) $(TOP_HEADERS) $(INCLUDES) $(RTL_F) $(SIM_F)
	@mkdir -p $(BUILD)/top
	$(VERILATOR) $(SIM_FLAGS) --top-module $(TOP) $(TB_INCLUDES) \
		--Mdir $(BUILD)/top/obj -o $(abspath $@) \
		-f $(RTL_F) -f $(SIM_F) $(TOP_SV) $(TOP_CPP) > $(BUILD)/top/build.log 2>&1 \
		|| { tail -n 40 $(BUILD)/top/build.log; exit 1; }

$(BUILD)/unit/units.txt: $(UNIT_TBS)
	@mkdir -p $(@D)
	@printf '%s\n' $(foreach u,$(UNITS),"$(u) $(BUILD)/unit/$(u)/$(u)_tb $($(u).ARGS)") > $@

units: $(BUILD)/unit/units.txt

test: $(TOP_TB) $(BUILD)/unit/units.txt
	python3 dv/run_tests.py --jobs $(NPROC) --top $(TOP_TB) \
		--units $(BUILD)/unit/units.txt --logs $(BUILD)/tests \
		--known dv/tests/known_issues.list $(filter-out %/known_issues.list,$(wildcard dv/tests/*.list))

# CLOSED-LOOP TRACKING
# The tracking reference on the models, without the design, on the seeds of
# LOOP_SEEDS and with the settings of LOOP_SET, KEY=VALUE words that the
# test track_loop lists (for example LOOP_SET="hyst=64 acc=6"). Prints the
# result lines of each seed and fails when a seed fails.
LOOP_SEEDS ?= 1 2 3
LOOP_SET ?=

track-loop: $(TOP_TB)
	@status=0; for seed in $(LOOP_SEEDS); do \
		out=$$($(TOP_TB) --test track_loop --seed $$seed $(addprefix --set ,$(LOOP_SET))) || status=1; \
		echo "$$out" | grep -E 'settings:|RESULT|^ERROR|^PASS|^FAIL' | sed -e 's/^INFO  @0 ns: //'; \
	done; exit $$status

# COVERAGE
# Every test of the lists runs once, in its shorter form where it has one and
# on the first seed it is listed with, and every unit testbench runs its own
# cases once.
$(COV_TB): $(RTL_FILES) $(SIM_FILES) $(TOP_SV) $(TOP_CPP) $(TOP_HEADERS) $(INCLUDES) $(RTL_F) $(SIM_F)
	@mkdir -p $(COV)/top
	$(VERILATOR) $(SIM_FLAGS) $(COV_FLAGS) --top-module $(TOP) $(TB_INCLUDES) \
		--Mdir $(COV)/top/obj -o $(abspath $@) \
		-f $(RTL_F) -f $(SIM_F) $(TOP_SV) $(TOP_CPP) > $(COV)/top/build.log 2>&1 \
		|| { tail -n 40 $(COV)/top/build.log; exit 1; }

$(COV)/units.txt: $(COV_UNIT_TBS)
	@printf '%s\n' $(foreach u,$(UNITS),"$(u) $(COV)/unit/$(u)/$(u)_tb $($(u).ARGS)") > $@

coverage: $(COV_TB) $(COV)/units.txt
	rm -rf $(COV)/data $(COV)/tests && mkdir -p $(COV)/data
	PMR_COVERAGE_DIR=$(abspath $(COV)/data) python3 dv/run_tests.py --once --quick \
		--jobs $(NPROC) --top $(COV_TB) --units $(COV)/units.txt --logs $(COV)/tests \
		--known dv/tests/known_issues.list $(filter-out %/known_issues.list,$(wildcard dv/tests/*.list))
	python3 dv/coverage/report.py --data $(COV)/data --merged $(COV)/merged.dat \
		--exclusions dv/coverage/exclusions.txt --covers dv/coverage/covers.txt \
		--uncovered $(COV)/uncovered.txt --lines 90 --branches 90

# MUTANTS
# Each row runs in a copy of the tree under build/mutants, built from the
# objects of one unmutated copy there. CI runs every row of the table, one
# row per core, each built with two jobs.
MUTANT_JOBS ?= $(NPROC)
MUTANT_NPROC ?= 2

mutants mutants-ci:
	MUTANT_JOBS=$(MUTANT_JOBS) NPROC=$(MUTANT_NPROC) bash dv/mutants/run.sh --all

# FORMAL
# One proof per .sby file in dv/formal. A proof passes only when the solver
# reports PASS, so a failed, undecided or timed-out proof fails the target.
# The harnesses then run in the simulator (formal-sim, in tools/tools.mk).
SBY ?= sby
FORMAL_JOBS ?= 3
FORMAL_PROOFS := $(basename $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_DONE := $(foreach p,$(FORMAL_PROOFS),$(BUILD)/formal/$(p).pass)

$(BUILD)/formal/%.pass: dv/formal/%.sby $(wildcard dv/formal/*.sv) $(RTL_FILES) $(INCLUDES)
	@mkdir -p $(@D)
	@rm -f $@
	$(SBY) -f -d $(BUILD)/formal/$* $< > $(BUILD)/formal/$*.log 2>&1 \
		|| { tail -n 20 $(BUILD)/formal/$*.log; echo "proof $* did not pass"; exit 1; }
	@test -e $(BUILD)/formal/$*/PASS || { echo "proof $* left no PASS status"; exit 1; }
	@grep -h 'summary: \(successful\|engine_[0-9]* (.*) returned\)' $(BUILD)/formal/$*.log | sed 's/^.*summary: /$*: /' | tee $@

formal:
	@test -n "$(FORMAL_PROOFS)" || { echo "no proofs found in dv/formal"; exit 1; }
	@command -v $(SBY) >/dev/null || { echo "$(SBY) is not on PATH"; exit 1; }
	$(MAKE) --no-print-directory -j $(FORMAL_JOBS) $(FORMAL_DONE)
	$(MAKE) --no-print-directory formal-sim
	@echo "formal passed: $(FORMAL_PROOFS)"

# ELABORATION, SYNTHESIS AND LAYOUT
include tools/tools.mk

# GATE-LEVEL TEST
# The synthesized netlist runs in the top-level harness, its cells modelled
# from their Liberty functions. The bound checkers and the probe need nets of
# the RTL, so a stub stands in for the probe and the test uses ports only.
# Another netlist of the whole block, such as the routed one, is given by
# GATE_NETLIST.
GATE_NETLIST ?= $(SYNTH_NETLIST)
GATE_DIR := $(BUILD)/gate/$(notdir $(basename $(GATE_NETLIST)))
GATE_TEST ?= track_smoke
GATE_CELLS := $(GATE_DIR)/pmr_top_cells.v
STD_LIB_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib

$(GATE_CELLS): $(GATE_NETLIST)
	@mkdir -p $(@D)
	TMPDIR=/tmp yosys -q -p "read_liberty -ignore_miss_func $(STD_LIB_DIR)/sg13g2_stdcell_slow_1p08V_125C.lib; \
		read_liberty -lib $(SRAM_DIR)/lib/$(MACRO)_slow_1p08V_125C.lib; read_verilog $<; \
		hierarchy -top $(TOP); flatten; opt_clean; write_verilog -noattr $@"

$(GATE_DIR)/pmr_tb: $(GATE_CELLS) $(SIM_FILES) dv/gate/pmr_gate_probe.sv $(TOP_CPP) $(TOP_HEADERS)
	$(VERILATOR) $(SIM_FLAGS) --top-module $(TOP) $(TB_INCLUDES) \
		--Mdir $(GATE_DIR)/obj -o $(abspath $@) \
		$(GATE_CELLS) $(SIM_FILES) dv/gate/pmr_gate_probe.sv $(TOP_CPP) > $(GATE_DIR)/build.log 2>&1 \
		|| { tail -n 40 $(GATE_DIR)/build.log; exit 1; }

gatesim: $(GATE_DIR)/pmr_tb
	$(GATE_DIR)/pmr_tb --test $(GATE_TEST) --seed 1 --quick 2>&1 | tee $(GATE_DIR)/test.log

.PHONY: gatesim

clean:
	rm -rf $(BUILD)
