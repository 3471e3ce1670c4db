# kite_jtag tests: the TAP controller unit test, the block tests with the bring-up port
# model, and the tests with the guard; each binary runs one test per process.
# Verilator builds with the bound checkers, random initial state at run time.
JTAG_RTL = $(shell cat rtl/kite_jtag/kite_jtag.f)
JTAG_SVA = $(shell cat rtl/kite_jtag/sva/kite_jtag_sva.f)
JTAG_HDR := rtl/kite_jtag/kj_defs.vh $(wildcard rtl/kite_jtag/sva/*.svh) $(wildcard rtl/common/*.vh)
JTAG_TB := tests/kite_jtag
JTAG_COMMON_CPP := $(addprefix $(JTAG_TB)/,jtag_model.cpp port_model.cpp host.cpp bench.cpp main.cpp)
JTAG_BLOCK_CPP := $(JTAG_COMMON_CPP) $(JTAG_TB)/tests_block.cpp $(JTAG_TB)/dut_block.cpp
JTAG_GUARD_CPP := $(JTAG_COMMON_CPP) $(JTAG_TB)/tests_guard.cpp $(JTAG_TB)/dut_guard.cpp \
	tests/top/mem_model.cpp tests/top/mips_iss.cpp tests/top/drivers.cpp tests/model/kg_model.cpp
JTAG_DEPS = $(JTAG_RTL) $(JTAG_SVA) $(JTAG_HDR) $(wildcard $(JTAG_TB)/*.h)
# Block builds make the crossing's nets readable for the bench's response hold check.
JTAG_PROBE_VLT := $(JTAG_TB)/crossing_probe.vlt
JTAG_VFLAGS := -Irtl/kite_jtag -Irtl/common
JTAG_CFLAGS := -CFLAGS -I$(CURDIR)/$(JTAG_TB)
JTAG_GUARD_CFLAGS := $(JTAG_CFLAGS) -CFLAGS -I$(CURDIR)/tests/top -CFLAGS -I$(CURDIR)/tests/model \
	-CFLAGS -DHARNESS_CASES_DIR=\\\"$(CURDIR)/tests/cases\\\"
JTAG_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+3
# Tests that fail because the design disagrees with the specification; each is run and
# reported by test-kite_jtag-known, never failing test-kite_jtag (reason in KNOWN_ISSUES.md).
JTAG_KNOWN_ISSUES :=

JTAG_BIN_TAP := $(BUILD)/kite_jtag/tap/Vkj_tap_ctrl
JTAG_BIN_BLOCK := $(BUILD)/kite_jtag/block/Vkite_jtag
JTAG_BIN_GUARD := $(BUILD)/kite_jtag/guard/Vjtag_guard_top
JTAG_BIN_MODEL := $(BUILD)/kite_jtag/model/Vjtag_model
# Every parameter away from its default (the harness gets the same values), with the
# block tests that depend on them.
JTAG_BIN_SMALL := $(BUILD)/kite_jtag/block_small/Vkite_jtag
JTAG_SMALL_ADDR_W := 16
JTAG_SMALL_IDCODE := 12345679
JTAG_SMALL_SYS_STATUS_W := 1
JTAG_SMALL_TESTS := idcode_random_state access_basic_r4 stream_load_r5 stream_wrap random_ops_rand \
	rst_in_wait_r4 trst_mid_access_r4 dr_lengths sys_status_r4 sys_status_rand sysctl_set_clear_r4
# The widest system status (SYS_STATUS_W 8), with the tests that read it.
JTAG_BIN_WIDE := $(BUILD)/kite_jtag/block_wide/Vkite_jtag
JTAG_WIDE_SYS_STATUS_W := 8
JTAG_WIDE_TESTS := dr_lengths sys_status_r4 sys_status_rand sysctl_set_clear_rand random_ops_r4

$(JTAG_BIN_TAP): $(JTAG_DEPS) $(JTAG_TB)/tap_unit.cpp $(JTAG_TB)/main.cpp $(JTAG_TB)/jtag_model.cpp
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_SIM_FLAGS) $(dir $@) --top-module kj_tap_ctrl -o Vkj_tap_ctrl $(JTAG_VFLAGS) \
		$(JTAG_RTL) $(JTAG_SVA) $(JTAG_TB)/main.cpp $(JTAG_TB)/jtag_model.cpp $(JTAG_TB)/tap_unit.cpp $(JTAG_CFLAGS)

$(JTAG_BIN_BLOCK): $(JTAG_DEPS) $(JTAG_BLOCK_CPP) $(JTAG_PROBE_VLT)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_SIM_FLAGS) $(dir $@) --top-module kite_jtag -o Vkite_jtag $(JTAG_VFLAGS) \
		$(JTAG_PROBE_VLT) $(JTAG_RTL) $(JTAG_SVA) $(JTAG_BLOCK_CPP) $(JTAG_CFLAGS)

$(JTAG_BIN_GUARD): $(JTAG_DEPS) $(JTAG_GUARD_CPP) $(JTAG_TB)/jtag_guard_top.v $(RTL_SRCS) $(SVA_SRCS) \
		rtl/kg_defs.vh rtl/sva/kg_sva_rules.svh $(wildcard tests/top/*.h) tests/model/kg_model.h
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_SIM_FLAGS) $(dir $@) --top-module jtag_guard_top -o Vjtag_guard_top $(JTAG_VFLAGS) \
		$(RTL_SRCS) $(SVA_SRCS) $(JTAG_RTL) $(JTAG_SVA) $(JTAG_TB)/jtag_guard_top.v $(JTAG_GUARD_CPP) \
		$(JTAG_GUARD_CFLAGS)

$(JTAG_BIN_SMALL): $(JTAG_DEPS) $(JTAG_BLOCK_CPP) $(JTAG_PROBE_VLT)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_SIM_FLAGS) $(dir $@) --top-module kite_jtag -o Vkite_jtag $(JTAG_VFLAGS) \
		-GADDR_W=$(JTAG_SMALL_ADDR_W) -GIDCODE=32\'h$(JTAG_SMALL_IDCODE) -GSYS_STATUS_W=$(JTAG_SMALL_SYS_STATUS_W) \
		$(JTAG_PROBE_VLT) $(JTAG_RTL) $(JTAG_SVA) $(JTAG_BLOCK_CPP) $(JTAG_CFLAGS) \
		-CFLAGS -DJTAG_HARNESS_ADDR_W=$(JTAG_SMALL_ADDR_W) -CFLAGS -DJTAG_HARNESS_IDCODE=0x$(JTAG_SMALL_IDCODE)u \
		-CFLAGS -DJTAG_HARNESS_SYS_STATUS_W=$(JTAG_SMALL_SYS_STATUS_W)

$(JTAG_BIN_WIDE): $(JTAG_DEPS) $(JTAG_BLOCK_CPP) $(JTAG_PROBE_VLT)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_SIM_FLAGS) $(dir $@) --top-module kite_jtag -o Vkite_jtag $(JTAG_VFLAGS) \
		-GSYS_STATUS_W=$(JTAG_WIDE_SYS_STATUS_W) \
		$(JTAG_PROBE_VLT) $(JTAG_RTL) $(JTAG_SVA) $(JTAG_BLOCK_CPP) $(JTAG_CFLAGS) \
		-CFLAGS -DJTAG_HARNESS_SYS_STATUS_W=$(JTAG_WIDE_SYS_STATUS_W)

# Harness and model alone, a second model standing in for the design.
$(JTAG_BIN_MODEL): $(JTAG_COMMON_CPP) $(JTAG_TB)/tests_block.cpp $(JTAG_TB)/dut_model.cpp $(wildcard $(JTAG_TB)/*.h)
	@mkdir -p $(dir $@)
	g++ -std=c++17 -O1 -I$(JTAG_TB) -o $@ $(JTAG_COMMON_CPP) $(JTAG_TB)/tests_block.cpp $(JTAG_TB)/dut_model.cpp

# Runs every test a binary lists except those in $(2) (only those in $(3) if given),
# $(JOBS) at a time, one log each;
# prints the FIGURE and PASS lines, and the tail of the log of a failing test.
define JTAG_RUN
	@bin=$(1); dir=$$(dirname $$bin); \
	tests=$$($$bin --list | grep -vxF -f <(printf '%s\n' $(2) _none_) | \
		{ if [ -n "$(3)" ]; then grep -xF -f <(printf '%s\n' $(3)); else cat; fi; }); \
	[ -n "$$tests" ] || { echo "FAIL $$bin lists no tests"; exit 1; }; \
	printf '%s\n' $$tests | xargs -P $(JOBS) -I{} sh -c \
		'if timeout 300 '"$$bin"' {} $(JTAG_RUN_ARGS) > '"$$dir"'/{}.log 2>&1; then grep -E "^(FIGURE|PASS)" '"$$dir"'/{}.log; \
		else echo "FAIL {} (log: '"$$dir"'/{}.log)"; tail -n 15 '"$$dir"'/{}.log; exit 1; fi'
endef

# The parameter checks stop elaboration with the module named after the broken rule.
define JTAG_PARAM_CHECK
	@if $(VERILATOR) --lint-only $(JTAG_VFLAGS) --top-module kite_jtag $(1) $(JTAG_RTL) > $(BUILD)/kite_jtag/param_$(2).log 2>&1; then \
		echo "FAIL jtag_param_$(2): elaboration accepted $(1)"; exit 1; \
	elif grep -q $(2) $(BUILD)/kite_jtag/param_$(2).log; then echo "PASS jtag_param_$(2)"; \
	else echo "FAIL jtag_param_$(2): no $(2) in the message"; cat $(BUILD)/kite_jtag/param_$(2).log; exit 1; fi
endef

JTAG_BINS := $(JTAG_BIN_TAP) $(JTAG_BIN_BLOCK) $(JTAG_BIN_SMALL) $(JTAG_BIN_WIDE) $(JTAG_BIN_GUARD)

.PHONY: test-kite_jtag test-kite_jtag-bins test-kite_jtag-known test-kite_jtag-model test-kite_jtag-params
# The five builds are independent; they run side by side.
test-kite_jtag-bins:
	@$(MAKE) --no-print-directory -j$(JOBS) $(JTAG_BINS)

test-kite_jtag: test-kite_jtag-bins test-kite_jtag-params
	$(call JTAG_RUN,$(JTAG_BIN_TAP),$(JTAG_KNOWN_ISSUES))
	$(call JTAG_RUN,$(JTAG_BIN_BLOCK),$(JTAG_KNOWN_ISSUES))
	$(call JTAG_RUN,$(JTAG_BIN_SMALL),$(JTAG_KNOWN_ISSUES),$(JTAG_SMALL_TESTS))
	$(call JTAG_RUN,$(JTAG_BIN_WIDE),$(JTAG_KNOWN_ISSUES),$(JTAG_WIDE_TESTS))
	$(call JTAG_RUN,$(JTAG_BIN_GUARD),$(JTAG_KNOWN_ISSUES))
	@$(MAKE) --no-print-directory test-kite_jtag-known

test-kite_jtag-params:
	@mkdir -p $(BUILD)/kite_jtag
	$(call JTAG_PARAM_CHECK,-GIDCODE=32\'h04B4A000,kite_jtag_IDCODE_bit0_clear)
	$(call JTAG_PARAM_CHECK,-GADDR_W=11,kite_jtag_ADDR_W_out_of_range)
	$(call JTAG_PARAM_CHECK,-GADDR_W=31,kite_jtag_ADDR_W_out_of_range)
	$(call JTAG_PARAM_CHECK,-GSYS_STATUS_W=0,kite_jtag_SYS_STATUS_W_out_of_range)
	$(call JTAG_PARAM_CHECK,-GSYS_STATUS_W=9,kite_jtag_SYS_STATUS_W_out_of_range)

test-kite_jtag-model: $(JTAG_BIN_MODEL)
	$(call JTAG_RUN,$(JTAG_BIN_MODEL),$(JTAG_KNOWN_ISSUES))

# Known issues: each run and its verdict printed; never fails the build.
test-kite_jtag-known: test-kite_jtag-bins
	@for test in $(JTAG_KNOWN_ISSUES); do \
		for bin in $(JTAG_BIN_TAP) $(JTAG_BIN_BLOCK) $(JTAG_BIN_GUARD); do \
			$$bin --list | grep -qxF $$test || continue; \
			if timeout 300 $$bin $$test $(JTAG_RUN_ARGS) > $$(dirname $$bin)/$$test.log 2>&1; then \
				echo "known issue $$test: passes now"; \
			else \
				echo "known issue $$test: still fails"; tail -n 3 $$(dirname $$bin)/$$test.log; \
			fi; \
		done; \
	done

# Sign-off: the builds whose runs count for coverage-<block>, and the known-issue runs left out.
kite_jtag_COV_BINS = $(JTAG_BINS)
kite_jtag_COV_KNOWN = $(JTAG_KNOWN_ISSUES)

# Gate level: the routed netlist of pnr-kite_jtag in the block harness, with the kit's cell
# models, random initial state, and neither the bound checkers nor the crossing probe (both
# reach into RTL internals that synthesis removes; JTAG_HARNESS_NO_PROBE leaves the probe out).
# One random run: every register and instruction, overruns, LOST answers, random port latency,
# rst pulses, Test-Logic-Reset and TRST*, sys_status changes, at a random tck to clk ratio; the
# model checks TDO on every tck edge and the master port on every clk edge.
kite_jtag_GATE_TEST := test-kite_jtag-gate
JTAG_GATE_TEST := random_ops_rand
JTAG_GATE_TIMEOUT := 600
JTAG_GATE_DIR = $(BUILD)/kite_jtag/gate
JTAG_BIN_GATE = $(JTAG_GATE_DIR)/Vkite_jtag
# Verilator 5.052 evaluates the kit's flop primitives as blocking updates; even with
# $(GATE_VL_FLAGS) its gate optimization lets a flop read the new output of the flop that
# feeds it at the same edge, so a synchronizer's two stages move in one edge (seen on a chain
# of two dfxtp, dfrtp or dfstp cells on its own). Without that optimization each stage keeps
# its own input and the chain shifts one stage an edge.
JTAG_GATE_VFLAGS := -fno-gate
# The netlist's path, rewritten when it changes, so that another netlist rebuilds the binary.
JTAG_GATE_STAMP = $(JTAG_GATE_DIR)/netlist.txt

$(JTAG_BIN_GATE): $(JTAG_GATE_STAMP) $(PNR_NETLIST_kite_jtag) $(JTAG_BLOCK_CPP) $(wildcard $(JTAG_TB)/*.h) \
		$(JTAG_TB)/test.mk
	$(VERILATOR) $(VL_SIM_FLAGS) $(dir $@) --top-module kite_jtag -o Vkite_jtag $(GATE_VL_FLAGS) \
		$(JTAG_GATE_VFLAGS) $(GATE_CELL_FLAGS) $(GATE_CELL_SRCS) $(PNR_NETLIST_kite_jtag) $(JTAG_BLOCK_CPP) $(JTAG_CFLAGS) \
		-CFLAGS -DJTAG_HARNESS_NO_PROBE

.PHONY: test-kite_jtag-gate
test-kite_jtag-gate:
	@test -s $(PNR_NETLIST_kite_jtag) || { echo "test-kite_jtag-gate: FAIL, no netlist $(PNR_NETLIST_kite_jtag)"; exit 1; }
	@for file in $(GATE_CELL_SRCS); do \
		test -s $$file || { echo "test-kite_jtag-gate: FAIL, no cell models $$file"; exit 1; }; done
	@mkdir -p $(JTAG_GATE_DIR)
	@echo $(abspath $(PNR_NETLIST_kite_jtag)) | cmp -s - $(JTAG_GATE_STAMP) || \
		echo $(abspath $(PNR_NETLIST_kite_jtag)) > $(JTAG_GATE_STAMP)
	@$(MAKE) --no-print-directory $(JTAG_BIN_GATE) || { echo "test-kite_jtag-gate: FAIL, build"; exit 1; }
	@$(JTAG_BIN_GATE) --list | grep -qxF $(JTAG_GATE_TEST) || { echo "test-kite_jtag-gate: FAIL, no test $(JTAG_GATE_TEST)"; exit 1; }
	@echo "test-kite_jtag-gate: $(JTAG_GATE_TEST) on $(PNR_NETLIST_kite_jtag)"
	@start=$$(date +%s); \
	if timeout $(JTAG_GATE_TIMEOUT) $(JTAG_BIN_GATE) $(JTAG_GATE_TEST) $(JTAG_RUN_ARGS) > $(JTAG_GATE_DIR)/$(JTAG_GATE_TEST).log 2>&1 \
		&& grep -qxF "PASS $(JTAG_GATE_TEST)" $(JTAG_GATE_DIR)/$(JTAG_GATE_TEST).log; then \
		grep -E '^(FIGURE|PASS)|tck cycles' $(JTAG_GATE_DIR)/$(JTAG_GATE_TEST).log; \
		echo "test-kite_jtag-gate: PASS, $$(( $$(date +%s) - start )) s"; \
	else tail -n 15 $(JTAG_GATE_DIR)/$(JTAG_GATE_TEST).log; \
		echo "test-kite_jtag-gate: FAIL (log: $(JTAG_GATE_DIR)/$(JTAG_GATE_TEST).log)"; exit 1; fi
