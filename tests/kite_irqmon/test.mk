# kite_irqmon block tests: the design with its bound checkers against the reference model,
# in four builds: the defaults, eight lines (the largest) with wide counters, a small build
# whose 4-bit counters saturate, and one line (the smallest); the model and harness get the
# same parameter values.
KI_RTL_LIST := rtl/kite_irqmon/kite_irqmon.f
KI_SVA_LIST := rtl/kite_irqmon/sva/kite_irqmon_sva.f
KI_RTL := $(shell cat $(KI_RTL_LIST) 2>/dev/null)
KI_SVA := $(shell cat $(KI_SVA_LIST) 2>/dev/null)
# Test probe, bound into the design: hands the line monitors' events to the system runs.
KI_PROBE := tests/kite_irqmon/ki_probe.sv
KI_CPP := tests/kite_irqmon/ki_model.cpp tests/kite_irqmon/ki_system.cpp tests/kite_irqmon/ki_tests.cpp \
	tests/top/mips_iss.cpp
KI_HDRS := $(wildcard tests/kite_irqmon/*.h) tests/top/mips_iss.h
KI_CASES := tests/cases/gcd.lst tests/cases/gcd_pairs.txt tests/cases/irq_handler.lst tests/cases/irq_vector_load.lst
KI_CFLAGS := -CFLAGS -I$(CURDIR)/tests/kite_irqmon -CFLAGS -I$(CURDIR)/tests/top \
	-CFLAGS -DKI_CASES_DIR=\\\"$(CURDIR)/tests/cases\\\"
# Random initial state of every flop, on a fixed seed.
KI_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+7
# Tests that fail because the design disagrees with the specification; each has a
# line in the known-issues list. They run and report, and do not fail test-kite_irqmon.
KI_KNOWN_ISSUES :=

KI_BUILDS := default full small one
# Parameter range checks: each illegal setting (overrides joined by commas) must stop
# elaboration naming its missing module; each legal bound must elaborate.
KI_BAD_PARAMS := IRQ_W=0/IRQ_W IRQ_W=9/IRQ_W CNT_W=3/CNT_W CNT_W=25/CNT_W ADDR_W=3/ADDR_W ADDR_W=31/ADDR_W \
	ADDR_W=4,VECTOR_ADDR=16/VECTOR_ADDR
KI_GOOD_PARAMS := IRQ_W=1 IRQ_W=8 CNT_W=4 CNT_W=24 ADDR_W=4,VECTOR_ADDR=15
KI_PARAMS_default :=
KI_PARAMS_full := IRQ_W=8 CNT_W=20
KI_PARAMS_small := IRQ_W=3 CNT_W=4 ADDR_W=12 VECTOR_ADDR=5
KI_PARAMS_one := IRQ_W=1

define KI_BUILD_RULE
$(BUILD)/kite_irqmon/$(1)/Vkite_irqmon: $(KI_RTL_LIST) $(KI_SVA_LIST) $(KI_RTL) $(KI_SVA) rtl/kite_irqmon/ki_defs.vh \
		$(KI_PROBE) $(KI_CPP) $(KI_HDRS)
	@mkdir -p $(BUILD)/kite_irqmon/$(1)
	$(VERILATOR) $$(VL_SIM_FLAGS) $(BUILD)/kite_irqmon/$(1) --top-module kite_irqmon -o Vkite_irqmon \
		-Irtl/kite_irqmon -Irtl/common $(addprefix -G,$(KI_PARAMS_$(1))) \
		$(addprefix -CFLAGS -DKI_,$(KI_PARAMS_$(1))) $(KI_CFLAGS) $(KI_RTL) $(KI_SVA) $(KI_PROBE) $(KI_CPP)
endef
$(foreach build,$(KI_BUILDS),$(eval $(call KI_BUILD_RULE,$(build))))

KI_BINS := $(foreach build,$(KI_BUILDS),$(BUILD)/kite_irqmon/$(build)/Vkite_irqmon)

# Harness and model alone, a second model standing in for the design.
$(BUILD)/kite_irqmon/model/Vkite_irqmon: $(KI_CPP) $(KI_HDRS)
	@mkdir -p $(dir $@)
	g++ -std=c++17 -O1 -DKI_MODEL_ONLY -DKI_CASES_DIR=\"$(CURDIR)/tests/cases\" \
		-Itests/kite_irqmon -Itests/top -o $@ $(KI_CPP)

# Runs the tests a binary lists, $(JOBS) at a time, skipping those in $(2); one log each.
define KI_RUN
	@bin=$(1); dir=$$(dirname $$bin); \
	tests=$$($$bin --list | grep -vxF -f <(printf '%s\n' $(2) _none_)); \
	[ -n "$$tests" ] || { echo "FAIL $$bin lists no tests"; exit 1; }; \
	printf '%s\n' $$tests | xargs -P $(JOBS) -I{} sh -c \
		'if timeout 300 '"$$bin"' {} $(KI_RUN_ARGS) > '"$$dir"'/{}.log 2>&1; then grep -E "^(FIGURE|PASS)" '"$$dir"'/{}.log; \
		else echo "FAIL {} (log: '"$$dir"'/{}.log)"; tail -n 20 '"$$dir"'/{}.log; exit 1; fi'
endef

.PHONY: test-kite_irqmon test-kite_irqmon-known test-kite_irqmon-model test-kite_irqmon-params
test-kite_irqmon: $(KI_BINS) $(KI_CASES)
	@test -s $(KI_RTL_LIST) || { echo "test-kite_irqmon: FAIL, no $(KI_RTL_LIST)"; exit 1; }
	@test -s $(KI_SVA_LIST) || { echo "test-kite_irqmon: FAIL, no $(KI_SVA_LIST)"; exit 1; }
	@$(MAKE) --no-print-directory test-kite_irqmon-params
	$(call KI_RUN,$(BUILD)/kite_irqmon/default/Vkite_irqmon,$(KI_KNOWN_ISSUES))
	$(call KI_RUN,$(BUILD)/kite_irqmon/full/Vkite_irqmon,$(KI_KNOWN_ISSUES))
	$(call KI_RUN,$(BUILD)/kite_irqmon/small/Vkite_irqmon,$(KI_KNOWN_ISSUES))
	$(call KI_RUN,$(BUILD)/kite_irqmon/one/Vkite_irqmon,$(KI_KNOWN_ISSUES))
	@$(MAKE) --no-print-directory test-kite_irqmon-known

test-kite_irqmon-model: $(BUILD)/kite_irqmon/model/Vkite_irqmon
	$(call KI_RUN,$(BUILD)/kite_irqmon/model/Vkite_irqmon,)

# Known issues: each run and its verdict printed; never fails the build.
test-kite_irqmon-known: $(KI_BINS)
	@for test in $(KI_KNOWN_ISSUES); do \
		for bin in $(KI_BINS); do \
			$$bin --list | grep -qxF $$test || continue; \
			if timeout 300 $$bin $$test $(KI_RUN_ARGS) > $$(dirname $$bin)/$$test.log 2>&1; then \
				echo "known issue $$test ($$bin): passes now"; \
			else \
				echo "known issue $$test ($$bin): still fails"; tail -n 3 $$(dirname $$bin)/$$test.log; \
			fi; \
		done; \
	done

test-kite_irqmon-params:
	@test -s $(KI_RTL_LIST) || { echo "test-kite_irqmon-params: FAIL, no $(KI_RTL_LIST)"; exit 1; }
	@mkdir -p $(BUILD)/kite_irqmon
	@status=0; checked=0; \
	for setting in $(KI_BAD_PARAMS); do \
		flags=$$(echo $${setting%/*} | tr ',' ' ' | sed 's/\([^ ]*\)/-G\1/g'); \
		module=kite_irqmon_$${setting#*/}_out_of_range; \
		if $(VERILATOR) --lint-only -Wno-fatal -Irtl/kite_irqmon -Irtl/common --top-module kite_irqmon \
			$$flags $(KI_RTL) > $(BUILD)/kite_irqmon/params.log 2>&1; then \
			echo "FAIL irq_param_checks: $$flags elaborates"; status=1; \
		elif ! grep -q $$module $(BUILD)/kite_irqmon/params.log; then \
			echo "FAIL irq_param_checks: $$flags stops without naming $$module"; status=1; \
		fi; checked=$$((checked + 1)); \
	done; \
	for setting in $(KI_GOOD_PARAMS); do \
		flags=$$(echo $$setting | tr ',' ' ' | sed 's/\([^ ]*\)/-G\1/g'); \
		$(VERILATOR) --lint-only -Wno-fatal -Irtl/kite_irqmon -Irtl/common --top-module kite_irqmon \
			$$flags $(KI_RTL) > $(BUILD)/kite_irqmon/params.log 2>&1 || \
			{ echo "FAIL irq_param_checks: legal $$flags does not elaborate"; status=1; }; \
		checked=$$((checked + 1)); \
	done; \
	echo "FIGURE parameter settings checked at elaboration $$checked"; \
	[ $$status -eq 0 ] && echo "PASS irq_param_checks"; exit $$status

# Sign-off: the builds whose runs count for coverage-<block>, and the known-issue runs left out.
kite_irqmon_COV_BINS = $(KI_BINS)
kite_irqmon_COV_KNOWN = $(KI_KNOWN_ISSUES)

# Gate-level test: the routed netlist of pnr-kite_irqmon in the block harness at the default
# parameters (the flow's), with the kit's cell models. The bound checkers and the test probe
# bind to line-monitor signals that synthesis removes, so both stay out; KI_NO_PROBE builds the
# harness without the probe's events and without the system runs, which need them. One test:
# random levels on every line, random port traffic and vector fetches, random register traffic
# and resets in operation, every output compared with the model in every cycle. Random initial
# state as in the block tests.
kite_irqmon_GATE_TEST := test-kite_irqmon-gate
KI_GATE_CASE := irq_random_1
KI_GATE_DIR = $(BUILD)/kite_irqmon/gate
# Time limit of the one run on the netlist, in seconds; reaching it fails the test.
KI_GATE_TIMEOUT := 3600
# The netlist's path, rewritten only when it changes, so that another netlist rebuilds the binary.
.PHONY: ki-gate-netlist-path
$(KI_GATE_DIR)/netlist.path: ki-gate-netlist-path
	@mkdir -p $(KI_GATE_DIR)
	@echo "$(abspath $(PNR_NETLIST_kite_irqmon))" | cmp -s - $@ || echo "$(abspath $(PNR_NETLIST_kite_irqmon))" > $@

$(KI_GATE_DIR)/Vkite_irqmon: $(KI_GATE_DIR)/netlist.path $(PNR_NETLIST_kite_irqmon) $(KI_CPP) $(KI_HDRS)
	@test -s $(PNR_CELL_MODELS)/sky130_fd_sc_hd.v || { echo "test-kite_irqmon-gate: FAIL, no cell models in $(PNR_CELL_MODELS)"; exit 1; }
	@mkdir -p $(KI_GATE_DIR)
	$(VERILATOR) $(VL_SIM_FLAGS) $(KI_GATE_DIR) --top-module kite_irqmon -o Vkite_irqmon \
		$(GATE_VL_FLAGS) $(GATE_CELL_FLAGS) $(GATE_CELL_SRCS) $(PNR_NETLIST_kite_irqmon) $(KI_CPP) \
		$(KI_CFLAGS) -CFLAGS -DKI_NO_PROBE

.PHONY: test-kite_irqmon-gate
test-kite_irqmon-gate: $(KI_CASES)
	@test -s "$(PNR_NETLIST_kite_irqmon)" || { echo "test-kite_irqmon-gate: FAIL, no netlist $(PNR_NETLIST_kite_irqmon)"; exit 1; }
	@$(MAKE) --no-print-directory $(KI_GATE_DIR)/Vkite_irqmon BUILD=$(BUILD) JOBS=$(JOBS) \
		|| { echo "test-kite_irqmon-gate: FAIL, the netlist's build failed"; exit 1; }
	@$(KI_GATE_DIR)/Vkite_irqmon --list | grep -qxF $(KI_GATE_CASE) || { echo "test-kite_irqmon-gate: FAIL, no test $(KI_GATE_CASE)"; exit 1; }
	@echo "test-kite_irqmon-gate: $(KI_GATE_CASE) on $(PNR_NETLIST_kite_irqmon)"
	@timeout $(KI_GATE_TIMEOUT) $(KI_GATE_DIR)/Vkite_irqmon $(KI_GATE_CASE) $(KI_RUN_ARGS) > $(KI_GATE_DIR)/$(KI_GATE_CASE).log 2>&1; status=$$?; \
	grep -E "^(FIGURE|PASS|FAIL)" $(KI_GATE_DIR)/$(KI_GATE_CASE).log; \
	[ $$status = 124 ] && echo "test-kite_irqmon-gate: FAIL, time-out after $(KI_GATE_TIMEOUT) s"; \
	[ $$status = 0 ] && grep -qxE "PASS $(KI_GATE_CASE) \(.*\)" $(KI_GATE_DIR)/$(KI_GATE_CASE).log \
		&& ! grep -q "^FIGURE.* FAIL$$" $(KI_GATE_DIR)/$(KI_GATE_CASE).log \
		|| { tail -n 20 $(KI_GATE_DIR)/$(KI_GATE_CASE).log; echo "test-kite_irqmon-gate: FAIL (log: $(KI_GATE_DIR)/$(KI_GATE_CASE).log)"; exit 1; }; \
	echo "test-kite_irqmon-gate: PASS"
