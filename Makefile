# kite-guard build: lint, elaboration and simulation tests.
# Test fragments (tests/unit/*/test.mk, tests/top/test.mk) add their builds and runs.

SHELL := /bin/bash
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
JOBS ?= $(shell nproc)
BUILD ?= build

RTL_SRCS := $(shell cat rtl/kite_guard.f)
SVA_SRCS := $(shell cat rtl/sva/kg_sva.f)
HDL_FORMATTED := rtl/kg_defs.vh rtl/sva/kg_sva_rules.svh $(RTL_SRCS) $(SVA_SRCS)

# Simulation builds: checkers on, random initial state wherever the test asks
# for it at run time (+verilator+rand+reset+2).
VL_SIM_FLAGS := --cc --exe --build -j $(JOBS) --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Irtl -CFLAGS "-O1 -std=c++17" --Mdir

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
define UNIT_RULES
$(BUILD)/unit/$(1)/V$(1): $$($(1)_SRCS) $$($(1)_CPP) rtl/kg_defs.vh tests/unit/tb_unit.h \
		rtl/sva/kg_sva_rules.svh
	@mkdir -p $(BUILD)/unit
	$(VERILATOR) $(VL_SIM_FLAGS) $(BUILD)/unit/$(1) --top-module $$(or $$($(1)_TOP),$(1)) -o V$(1) \
		$$($(1)_VFLAGS) $$($(1)_SRCS) $$($(1)_CPP)
.PHONY: test-$(1)
test-$(1): $(BUILD)/unit/$(1)/V$(1)
	$(BUILD)/unit/$(1)/V$(1) $$($(1)_ARGS)
endef

include $(wildcard tests/unit/*/test.mk)
# Companion blocks: each is listed in BLOCKS by its own fragment, blocks.mk below.
include $(wildcard tests/kite_*/test.mk)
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
test: test-unit $(EXTRA_TESTS) test-top test-known test-top-known $(addprefix test-,$(BLOCKS))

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
