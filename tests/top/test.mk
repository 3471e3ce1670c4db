# Top-level Verilator harness: kite_guard with its bound checkers against the reference model.
# Three builds: the default parameters, PROTECT_TOP set for the protection tests, and
# every parameter away from its default (the model and harness get the same values).
TOP_PROTECT_TOP := 64
TOP_SMALL_PARAMS := ADDR_W=16 RAM_BYTES_LOG2=10 TIMEOUT=17 TRACE_DEPTH=4 PROTECT_TOP=32
TOP_CPP := $(wildcard tests/top/*.cpp) tests/model/kg_model.cpp
# The test plan's cover points, added unless the checker file list already has them.
TOP_COVER_SRCS := $(filter-out $(SVA_SRCS),rtl/sva/kg_cover.sv)
TOP_DEPS := $(TOP_CPP) $(wildcard tests/top/*.h) tests/model/kg_model.h $(RTL_SRCS) $(SVA_SRCS) rtl/kg_defs.vh \
	rtl/sva/kg_sva_rules.svh $(TOP_COVER_SRCS) $(COV_HOOK)
TOP_CFLAGS := -CFLAGS -I$(CURDIR)/tests/model -CFLAGS -DHARNESS_CASES_DIR=\\\"$(CURDIR)/tests/cases\\\"
# Random initial state of every flop, on a seed per run.
TOP_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+5
# Tests that fail because the design disagrees with the specification; each has a
# line in the known-issues list.
TOP_KNOWN_ISSUES :=

# Top-level builds and their Verilator flags; each is built once, with coverage, and its
# test run's counts are what the coverage target merges.
TOP_BUILDS := top top_protect top_small
TOP_VFLAGS_top :=
TOP_VFLAGS_top_protect := -GPROTECT_TOP=$(TOP_PROTECT_TOP) -CFLAGS -DHARNESS_PROTECT_TOP=$(TOP_PROTECT_TOP)
TOP_VFLAGS_top_small := $(addprefix -G,$(TOP_SMALL_PARAMS)) $(addprefix -CFLAGS -DHARNESS_,$(TOP_SMALL_PARAMS))

define TOP_BUILD_RULE
$(BUILD)/$(1)/Vtop: $(TOP_DEPS)
	@mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(VL_SIM_FLAGS) $(BUILD)/$(1) --top-module kite_guard -o Vtop $(call VL_COV,kite_guard) \
		$$(TOP_VFLAGS_$(1)) $(RTL_SRCS) $(SVA_SRCS) $(TOP_COVER_SRCS) $(TOP_CPP) $(TOP_CFLAGS)

# make coverage: the build's runs again only when their data is missing or older than the binary.
$(COV_DIR)/data/$(1).done: $(BUILD)/$(1)/Vtop
	@echo "coverage: no current data of $(1), running it"
	$$(call TOP_RUN,$(BUILD)/$(1)/Vtop,$(TOP_KNOWN_ISSUES),$(COV_DIR)/data/$(1))
endef
$(foreach build,$(TOP_BUILDS),$(eval $(call TOP_BUILD_RULE,$(build))))

TOP_BINS := $(foreach build,$(TOP_BUILDS),$(BUILD)/$(build)/Vtop)

# Harness and model alone, the model standing in for the design.
$(BUILD)/top_model/Vtop: $(TOP_CPP) $(wildcard tests/top/*.h) tests/model/kg_model.h
	@mkdir -p $(dir $@)
	g++ -std=c++17 -O1 -DHARNESS_MODEL_ONLY -DHARNESS_CASES_DIR=\"$(CURDIR)/tests/cases\" \
		-Itests/model -Itests/top -o $@ $(TOP_CPP)

# Runs the tests a binary lists, $(JOBS) at a time, skipping those in $(2); one log each.
# With $(3), a coverage data folder: emptied first, every test must write its counts there,
# and $(3).done marks a run that passed.
define TOP_RUN
	@bin=$(1); dir=$$(dirname $$bin); covdir=$(if $(3),$(abspath $(3))); \
	tests=$$($$bin --list | grep -vxF -f <(printf '%s\n' $(2) _none_)); \
	[ -n "$$tests" ] || { echo "FAIL $$bin lists no tests"; exit 1; }; \
	if [ -n "$$covdir" ]; then rm -rf $$covdir $$covdir.done && mkdir -p $$covdir; export KG_COV_DIR=$$covdir; fi; \
	printf '%s\n' $$tests | xargs -P $(JOBS) -I{} sh -c \
		'if '"$$bin"' {} $(TOP_RUN_ARGS) > '"$$dir"'/{}.log 2>&1; then grep -E "^(FIGURE|PASS)" '"$$dir"'/{}.log; \
		else echo "FAIL {} (log: '"$$dir"'/{}.log)"; tail -n 20 '"$$dir"'/{}.log; exit 1; fi' || exit 1; \
	if [ -n "$$covdir" ]; then \
		for test in $$tests; do ls $$covdir/$${test}_[0-9]*.dat > /dev/null 2>&1 || \
			{ echo "FAIL $$test wrote no coverage data"; exit 1; }; done; \
		touch $$covdir.done; \
	fi
endef

.PHONY: test-top test-top-known test-top-model
test-top: $(TOP_BINS)
	$(call TOP_RUN,$(BUILD)/top/Vtop,$(TOP_KNOWN_ISSUES),$(COV_DIR)/data/top)
	$(call TOP_RUN,$(BUILD)/top_protect/Vtop,$(TOP_KNOWN_ISSUES),$(COV_DIR)/data/top_protect)
	$(call TOP_RUN,$(BUILD)/top_small/Vtop,$(TOP_KNOWN_ISSUES),$(COV_DIR)/data/top_small)

test-top-model: $(BUILD)/top_model/Vtop
	$(call TOP_RUN,$(BUILD)/top_model/Vtop,)

# Known issues: each run and its verdict printed; never fails the build. Their counts go to a
# folder of their own, outside the coverage figures.
test-top-known: export KG_COV_DIR = $(abspath $(COV_DIR)/known)
test-top-known: $(TOP_BINS)
	@mkdir -p $(COV_DIR)/known
	@for test in $(TOP_KNOWN_ISSUES); do \
		for bin in $(TOP_BINS); do \
			$$bin --list | grep -qxF $$test || continue; \
			if $$bin $$test $(TOP_RUN_ARGS) > $$(dirname $$bin)/$$test.log 2>&1; then \
				echo "known issue $$test: passes now"; \
			else \
				echo "known issue $$test: still fails"; tail -n 3 $$(dirname $$bin)/$$test.log; \
			fi; \
		done; \
	done
