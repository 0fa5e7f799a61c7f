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

UNITS :=
$(foreach d,$(sort $(dir $(wildcard dv/unit/*/unit.mk))),$(eval $(call load_unit,$(d))))
$(foreach u,$(UNITS),$(eval $(call unit_rule,$(u))))
UNIT_TBS := $(foreach u,$(UNITS),$(BUILD)/unit/$(u)/$(u)_tb)

.PHONY: ci lint test elab mutants mutants-ci synth pnr clean units formal

ci: lint test elab mutants-ci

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

clean:
	rm -rf $(BUILD)
