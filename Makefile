# kite-guard build: lint, elaboration and simulation tests.
# Test fragments (tests/unit/*/test.mk, tests/top/test.mk) add their builds and runs.
#
# Build once: every simulation model of the guard's unit and top-level tests is built a single
# time, with Verilator's line, expression and cover-property coverage compiled in (VL_COV), and
# `make test` and `make coverage` share those binaries. Each run writes its counts under
# $(BUILD)/coverage/data/<unit or build>/ and, once it has passed, leaves
# $(BUILD)/coverage/data/<unit or build>.done. `make coverage` merges the data of every run whose
# .done is newer than its binary; a run with no such data (never run, failed, or its binary
# rebuilt since) is run again there, so a missing figure is never a pass. Companion blocks join
# the rule through blocks.mk.

SHELL := /bin/bash
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
JOBS ?= $(shell nproc)
BUILD ?= build

RTL_SRCS := $(shell cat rtl/kite_guard.f)
SVA_SRCS := $(shell cat rtl/sva/kg_sva.f)
HDL_FORMATTED := rtl/kg_defs.vh rtl/sva/kg_sva_rules.svh rtl/sva/kg_twins_1_1.svh $(RTL_SRCS) $(SVA_SRCS)

# Simulation builds: checkers on, random initial state wherever the test asks
# for it at run time (+verilator+rand+reset+2).
# VL_SIM_COV is empty except on the block binaries that blocks.mk instruments (a target-specific
# value, so a rule made by $(call) must expand $$(VL_SIM_FLAGS) in its recipe); the output
# folder follows --Mdir, so it stays the last flag.
VL_SIM_COV :=
VL_SIM_FLAGS = --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Irtl -CFLAGS "-O1 -std=c++17" $(VL_SIM_COV) --Mdir

# Coverage of a simulation model: $(1) its top module, where the hook that writes the counts at
# final() binds. Each run names its data folder in KG_COV_DIR.
COV_DIR = $(BUILD)/coverage
COV_VFLAGS := --coverage-line --coverage-user --coverage-expr
COV_HOOK := tests/coverage/kg_cov_save.sv tests/coverage/kg_cov_save.cpp
VL_COV = $(COV_VFLAGS) +define+KG_COV_TOP=$(1) $(COV_HOOK)

UNIT_TESTS :=
EXTRA_TESTS :=
# Targets of tests that fail and are listed in KNOWN_ISSUES.md: run and
# reported by `make test`, never failing it.
KNOWN_ISSUE_TARGETS :=

.PHONY: all lint lint-verilator lint-slang lint-format elab elab-guard test test-unit test-top test-known clean
all: lint test elab

# $(1) test name; uses $(1)_SRCS, $(1)_CPP, and optionally $(1)_TOP (top module,
# default the test name, so one unit can have several parameter variants),
# $(1)_VFLAGS (e.g. -G overrides) and $(1)_ARGS from the unit's fragment.
# Each run starts from an empty data folder; .done marks a run that passed and wrote counts.
define UNIT_RUN
	@rm -rf $(COV_DIR)/data/$(1) $(COV_DIR)/data/$(1).done && mkdir -p $(COV_DIR)/data/$(1)
	KG_COV_DIR=$(abspath $(COV_DIR)/data/$(1)) $(BUILD)/unit/$(1)/V$(1) $$($(1)_ARGS)
	@ls $(COV_DIR)/data/$(1)/*.dat > /dev/null 2>&1 || { echo "test-$(1): FAIL, no coverage data"; exit 1; }
	@touch $(COV_DIR)/data/$(1).done
endef

define UNIT_RULES
$(BUILD)/unit/$(1)/V$(1): $$($(1)_SRCS) $$($(1)_CPP) rtl/kg_defs.vh tests/unit/tb_unit.h \
		rtl/sva/kg_sva_rules.svh $(COV_HOOK)
	@mkdir -p $(BUILD)/unit
	$(VERILATOR) $(VL_SIM_FLAGS) $(BUILD)/unit/$(1) --top-module $$(or $$($(1)_TOP),$(1)) -o V$(1) \
		$$(call VL_COV,$$(or $$($(1)_TOP),$(1))) $$($(1)_VFLAGS) $$($(1)_SRCS) $$($(1)_CPP)
.PHONY: test-$(1)
test-$(1): $(BUILD)/unit/$(1)/V$(1)
$(call UNIT_RUN,$(1))
# make coverage: the run again only when its data is missing or older than the binary.
$(COV_DIR)/data/$(1).done: $(BUILD)/unit/$(1)/V$(1)
	@echo "coverage: no current data of $(1), running it"
$(call UNIT_RUN,$(1))
endef

# The routed netlist of each companion block's pnr-<block> (blocks.mk), set before the test
# fragments so that a block's gate-level test can name $(PNR_NETLIST_<block>) as a prerequisite.
$(foreach block,$(sort $(BLOCKS_PENDING) $(patsubst tests/%/test.mk,%,$(wildcard tests/kite_*/test.mk))),\
	$(eval PNR_NETLIST_$(block) = $$(BUILD)/pnr-$(block)/results/sky130hd/$(block)/base/6_final.v))

include $(wildcard tests/unit/*/test.mk)
# Companion blocks: their tests; BLOCKS (blocks.mk, below) lists the blocks that are built.
include $(wildcard tests/kite_*/test.mk)
# A block's unit tests where they have a fragment of their own.
include $(wildcard tests/kite_*/units.mk)
include $(wildcard tests/model/test.mk)
include $(wildcard tests/top/test.mk)
# Release and sign-off fragments: coverage, formal proofs, mutants, layout.
include $(wildcard tests/coverage/coverage.mk)
include $(wildcard formal/formal.mk)
include $(wildcard tests/mutants/mutants.mk)
include $(wildcard flow/pnr.mk)
include blocks.mk

$(foreach unit,$(UNIT_TESTS),$(eval $(call UNIT_RULES,$(unit))))

test-unit: $(addprefix test-,$(UNIT_TESTS))
# cov-test-<block> runs test-<block> and marks its coverage data current (blocks.mk).
test: test-unit $(EXTRA_TESTS) test-top test-known test-top-known $(addprefix cov-test-,$(BLOCKS))

test-known:
	@for target in $(KNOWN_ISSUE_TARGETS); do \
		if $(MAKE) --no-print-directory $$target; then \
			echo "known issue $$target: passes now"; \
		else \
			echo "known issue $$target: still fails (KNOWN_ISSUES.md)"; \
		fi; \
	done

lint: lint-verilator lint-slang lint-format $(addprefix lint-,$(BLOCKS))

lint-verilator:
	$(VERILATOR) --lint-only -Wall -Irtl --top-module kite_guard $(RTL_SRCS)
	$(VERILATOR) --lint-only -Wall --assert -Irtl --top-module kite_guard $(RTL_SRCS) $(SVA_SRCS)

lint-slang:
	$(SLANG) -q -Irtl --top kite_guard $(RTL_SRCS)
	$(SLANG) -q -Irtl --top kite_guard $(RTL_SRCS) $(SVA_SRCS)

# Verible checks one file per call in --verify mode.
lint-format:
	@status=0; for file in $(HDL_FORMATTED); do \
		$(VERIBLE_FORMAT) --verify $$file || { echo "lint-format: $$file needs formatting"; status=1; }; \
	done; exit $$status

elab: elab-guard $(addprefix elab-,$(BLOCKS))

elab-guard:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c scripts/elab.tcl

clean:
	rm -rf $(BUILD)
