# kite_lockstep tests: the bench, cores and reference model compiled once into a library,
# linked into one Verilator build per DELAY from 0 to 3; the DELAY 1 build also has every other
# parameter away from its default, with a 3-bit count for saturation. Unit tests build
# kl_compare, kl_delay_line (every DEPTH, two widths) and kl_regs (two parameter sets) alone as
# Verilator tops. Every test of every build runs from random initial state; the reset test on
# several seeds.
# test-kite_lockstep-gate runs one of the block tests on the routed netlist (pnr-kite_lockstep).
KL_TB_DIR := tests/kite_lockstep
KL_RTL := $(shell cat rtl/kite_lockstep/kite_lockstep.f 2>/dev/null)
KL_SVA := $(shell cat rtl/kite_lockstep/sva/kite_lockstep_sva.f 2>/dev/null)
KL_LIB_SRCS := $(KL_TB_DIR)/kl_model.cpp $(KL_TB_DIR)/program_gen.cpp $(KL_TB_DIR)/lockstep_bench.cpp \
	$(KL_TB_DIR)/lockstep_tests.cpp tests/top/mips_iss.cpp
KL_HEADERS := $(wildcard $(KL_TB_DIR)/*.h) tests/top/mips_iss.h
KL_CXXFLAGS := -std=c++17 -O1 -Wall -Wextra -I$(KL_TB_DIR) -Itests/top \
	-DHARNESS_CASES_DIR=\"$(CURDIR)/tests/cases\"
KL_LIB := $(BUILD)/kite_lockstep/lib/libkl_tb.a
KL_RUN_ARGS := +verilator+rand+reset+2
KL_SEED := 11
KL_IDLE_SEEDS := 1 2 3 4 5 6 7 8
# Tests that fail because the design disagrees with the specification, as <build>:<test>,
# each with its line in the known-issues list; they run and report but do not fail the target.
KL_KNOWN_ISSUES :=

# Parameter range checks: each value outside the specification's range must stop
# elaboration with the rule's module name; each range end must elaborate.
KL_BAD_PARAMS := DELAY=-1 DELAY=4 IN_W=34 IN_W=65 ADDR_W=11 ADDR_W=31 AUX_W=0 AUX_W=33 COUNT_W=1 COUNT_W=33
KL_EDGE_PARAMS := DELAY=0 DELAY=3 IN_W=35 IN_W=64 ADDR_W=12 ADDR_W=30 AUX_W=1 AUX_W=32 COUNT_W=2 COUNT_W=32

KL_BUILDS := d0 d1 d2 d3
KL_PARAMS_d0 := DELAY=0
KL_PARAMS_d1 := DELAY=1 IN_W=40 ADDR_W=16 AUX_W=32 COUNT_W=3
KL_PARAMS_d2 := DELAY=2
KL_PARAMS_d3 := DELAY=3

$(BUILD)/kite_lockstep/lib/%.o: $(KL_TB_DIR)/%.cpp $(KL_HEADERS)
	@mkdir -p $(dir $@)
	g++ $(KL_CXXFLAGS) -c $< -o $@

$(BUILD)/kite_lockstep/lib/mips_iss.o: tests/top/mips_iss.cpp tests/top/mips_iss.h
	@mkdir -p $(dir $@)
	g++ $(KL_CXXFLAGS) -c $< -o $@

$(KL_LIB): $(patsubst %.cpp,$(BUILD)/kite_lockstep/lib/%.o,$(notdir $(KL_LIB_SRCS)))
	rm -f $@
	ar rcs $@ $^

define KL_BUILD_RULE
$(BUILD)/kite_lockstep/$(1)/Vkite_lockstep: $(KL_LIB) $(KL_TB_DIR)/dut_verilator.cpp $(KL_HEADERS) \
		$(KL_RTL) $(KL_SVA) rtl/kite_lockstep/kl_defs.vh
	@test -s rtl/kite_lockstep/kite_lockstep.f || { echo "FAIL no rtl/kite_lockstep/kite_lockstep.f"; exit 1; }
	@test -s rtl/kite_lockstep/sva/kite_lockstep_sva.f || { echo "FAIL no rtl/kite_lockstep/sva/kite_lockstep_sva.f"; exit 1; }
	@mkdir -p $(BUILD)/kite_lockstep/$(1)
	@# Verilator's own makefile does not see the library change: relink every time.
	rm -f $$@
	$(VERILATOR) $$(VL_SIM_FLAGS) $(BUILD)/kite_lockstep/$(1) -Irtl/kite_lockstep -Irtl/common \
		--top-module kite_lockstep -o Vkite_lockstep $(addprefix -G,$(KL_PARAMS_$(1))) \
		-CFLAGS -I$(CURDIR)/$(KL_TB_DIR) -CFLAGS -I$(CURDIR)/tests/top \
		$(addprefix -CFLAGS -DHARNESS_,$(KL_PARAMS_$(1))) \
		$(KL_RTL) $(KL_SVA) $(KL_TB_DIR)/dut_verilator.cpp $(CURDIR)/$(KL_LIB)
endef
$(foreach build,$(KL_BUILDS),$(eval $(call KL_BUILD_RULE,$(build))))

KL_BINS := $(foreach build,$(KL_BUILDS),$(BUILD)/kite_lockstep/$(build)/Vkite_lockstep)

# Unit test of the compare: kl_compare alone, against the model's rules; a checker bound to
# kl_compare alone would come in through the filter (the checker list has none today).
KL_UNIT_COMPARE := $(BUILD)/kite_lockstep/unit_compare/Vkl_compare
$(KL_UNIT_COMPARE): $(KL_TB_DIR)/unit_compare.cpp $(KL_TB_DIR)/kl_model.cpp $(KL_TB_DIR)/kl_model.h \
		$(KL_RTL) $(KL_SVA) rtl/kite_lockstep/kl_defs.vh
	@test -s rtl/kite_lockstep/kite_lockstep.f || { echo "FAIL no rtl/kite_lockstep/kite_lockstep.f"; exit 1; }
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_SIM_FLAGS) $(dir $@) -Irtl/kite_lockstep -Irtl/common --top-module kl_compare \
		-o Vkl_compare -CFLAGS -I$(CURDIR)/$(KL_TB_DIR) $(filter %kl_compare.v,$(KL_RTL)) \
		$(filter %kl_compare_sva.sv,$(KL_SVA)) $(KL_TB_DIR)/unit_compare.cpp $(KL_TB_DIR)/kl_model.cpp

# Unit tests of kl_delay_line alone as a Verilator top: every DEPTH from 0 to 3 at two widths
# (the input line's IN_W default and the output line's CMP_W default), RESET_VALUE with the
# core-reset bit and bit 0 set, with its bound checker.
KL_DL_WIDTHS := 35 75
KL_DL_DEPTHS := 0 1 2 3
define KL_DL_RULE
$(BUILD)/kite_lockstep/unit_dl_$(1)_$(2)/Vkl_delay_line: $(KL_TB_DIR)/unit_delay_line.cpp \
		rtl/kite_lockstep/kl_delay_line.v $(KL_SVA) rtl/kite_lockstep/kl_defs.vh
	@mkdir -p $$(dir $$@)
	$(VERILATOR) $$(VL_SIM_FLAGS) $$(dir $$@) -Irtl/kite_lockstep -Irtl/common --top-module kl_delay_line \
		-o Vkl_delay_line -GWIDTH=$(1) -GDEPTH=$(2) "-GRESET_VALUE=$(1)'h400000001" \
		-CFLAGS -DUNIT_WIDTH=$(1) -CFLAGS -DUNIT_DEPTH=$(2) rtl/kite_lockstep/kl_delay_line.v \
		$(filter %kl_delay_line_sva.sv,$(KL_SVA)) $(KL_TB_DIR)/unit_delay_line.cpp
endef
$(foreach width,$(KL_DL_WIDTHS),$(foreach depth,$(KL_DL_DEPTHS),$(eval $(call KL_DL_RULE,$(width),$(depth)))))
KL_DL_BINS := $(foreach width,$(KL_DL_WIDTHS),$(foreach depth,$(KL_DL_DEPTHS),\
	$(BUILD)/kite_lockstep/unit_dl_$(width)_$(depth)/Vkl_delay_line))

# Unit tests of kl_regs alone as a Verilator top, its compare inputs from a model of the two
# units (results that disagree included), with its bound checker: default parameters, and
# DELAY 0 with the other parameters away from their defaults and a 3-bit count.
KL_REGS_BUILDS := r2 r0
KL_REGS_PARAMS_r2 := DELAY=2
KL_REGS_PARAMS_r0 := DELAY=0 ADDR_W=16 AUX_W=32 COUNT_W=3
define KL_REGS_RULE
$(BUILD)/kite_lockstep/unit_regs_$(1)/Vkl_regs: $(KL_TB_DIR)/unit_regs.cpp $(KL_TB_DIR)/kl_model.cpp \
		$(KL_TB_DIR)/kl_model.h rtl/kite_lockstep/kl_regs.v $(KL_SVA) rtl/kite_lockstep/kl_defs.vh
	@mkdir -p $$(dir $$@)
	$(VERILATOR) $$(VL_SIM_FLAGS) $$(dir $$@) -Irtl/kite_lockstep -Irtl/common --top-module kl_regs \
		-o Vkl_regs $$(addprefix -G,$(KL_REGS_PARAMS_$(1))) -CFLAGS -I$(CURDIR)/$(KL_TB_DIR) \
		$$(addprefix -CFLAGS -DHARNESS_,$(KL_REGS_PARAMS_$(1))) rtl/kite_lockstep/kl_regs.v \
		$(filter %kl_regs_sva.sv,$(KL_SVA)) $(KL_TB_DIR)/unit_regs.cpp $(KL_TB_DIR)/kl_model.cpp
endef
$(foreach build,$(KL_REGS_BUILDS),$(eval $(call KL_REGS_RULE,$(build))))
KL_REGS_BINS := $(foreach build,$(KL_REGS_BUILDS),$(BUILD)/kite_lockstep/unit_regs_$(build)/Vkl_regs)
KL_UNIT_BINS := $(KL_DL_BINS) $(KL_REGS_BINS)

# Coverage (blocks.mk): every Verilator binary of the tests, each named V<top module>.
kite_lockstep_COV_BINS = $(KL_BINS) $(KL_UNIT_COMPARE) $(KL_UNIT_BINS)
kite_lockstep_COV_KNOWN = $(KL_KNOWN_ISSUES)

# Builds the binaries $(JOBS) at a time, then runs every test of every build, $(JOBS) at a
# time and the longest first, one log each; a known issue reports its verdict without
# failing. The reset test runs once per seed of KL_IDLE_SEEDS.
.PHONY: test-kite_lockstep test-kite_lockstep-model test-kite_lockstep-params
test-kite_lockstep: test-kite_lockstep-params
	@$(MAKE) --no-print-directory -j$(JOBS) $(KL_BINS) $(KL_UNIT_COMPARE) $(KL_UNIT_BINS)
	@for bin in $(KL_UNIT_BINS); do \
		$$bin $$(basename $$(dirname $$bin)) $(KL_RUN_ARGS) +verilator+seed+$(KL_SEED) > $$(dirname $$bin)/run.log 2>&1 \
			&& grep -E "^(FIGURE|PASS)" $$(dirname $$bin)/run.log \
			|| { grep -E "^(FIGURE|FAIL)" $$(dirname $$bin)/run.log | head -n 20; echo "FAIL $$bin"; exit 1; }; \
	done
	@$(KL_UNIT_COMPARE) unit_compare $(KL_RUN_ARGS) +verilator+seed+$(KL_SEED) > $(dir $(KL_UNIT_COMPARE))run.log 2>&1 \
		&& grep -E "^(FIGURE|PASS)" $(dir $(KL_UNIT_COMPARE))run.log \
		|| { grep -E "^(FIGURE|FAIL)" $(dir $(KL_UNIT_COMPARE))run.log | head -n 20; echo "FAIL kl_compare unit"; exit 1; }
	@set -o pipefail; for build in $(KL_BUILDS); do \
		bin=$(BUILD)/kite_lockstep/$$build/Vkite_lockstep; \
		tests=$$($$bin --list) || { echo "FAIL $$bin --list"; exit 1; }; \
		[ -n "$$tests" ] || { echo "FAIL $$bin lists no tests"; exit 1; }; \
		for test in $$tests; do \
			if [ $$test = lockstep_reset_idle ]; then seeds="$(KL_IDLE_SEEDS)"; else seeds=$(KL_SEED); fi; \
			for seed in $$seeds; do echo "$$build $$test $$seed"; done; \
		done; \
	done | awk '{ print ($$2 == "lockstep_false_alarm" ? 0 : 1), $$0 }' | sort -s -k1,1n | cut -d' ' -f2- | \
	xargs -P $(JOBS) -L 1 sh -c \
		'bin=$(BUILD)/kite_lockstep/$$0/Vkite_lockstep; log=$(BUILD)/kite_lockstep/$$0/$$1.$$2.log; \
		known=no; for issue in $(KL_KNOWN_ISSUES); do [ "$$issue" = "$$0:$$1" ] && known=yes; done; \
		if timeout 300 $$bin $$1 $(KL_RUN_ARGS) +verilator+seed+$$2 > $$log 2>&1 && grep -q "^PASS" $$log; then \
			grep -E "^(FIGURE|PASS)" $$log | sed "s/^/$$0: /"; \
			[ $$known = yes ] && echo "known issue $$0:$$1: passes now"; exit 0; \
		else \
			grep -E "^(FIGURE|FAIL)" $$log | head -n 20 | sed "s/^/$$0: /"; \
			if [ $$known = yes ]; then echo "known issue $$0:$$1: still fails (log: $$log)"; exit 0; fi; \
			echo "FAIL $$0 $$1 seed $$2 (log: $$log)"; exit 1; \
		fi'
	@echo "test-kite_lockstep: PASS"

# The unit tests alone (kl_compare, kl_delay_line, kl_regs): the mutant table's unit target.
.PHONY: test-kite_lockstep-units
test-kite_lockstep-units:
	@$(MAKE) --no-print-directory -j$(JOBS) $(KL_UNIT_COMPARE) $(KL_UNIT_BINS)
	@for bin in $(KL_UNIT_COMPARE) $(KL_UNIT_BINS); do \
		$$bin $$(basename $$(dirname $$bin)) $(KL_RUN_ARGS) +verilator+seed+$(KL_SEED) > $$(dirname $$bin)/run.log 2>&1 \
			&& grep -E "^PASS" $$(dirname $$bin)/run.log \
			|| { grep -E "^(FIGURE|FAIL)" $$(dirname $$bin)/run.log | head -n 20; echo "FAIL $$bin"; exit 1; }; \
	done
	@echo "test-kite_lockstep-units: PASS"

# The bench and tests with a second reference model standing in for the design.
$(BUILD)/kite_lockstep/model/Vlockstep: $(KL_LIB) $(KL_TB_DIR)/dut_model.cpp $(KL_HEADERS)
	@mkdir -p $(dir $@)
	g++ $(KL_CXXFLAGS) -o $@ $(KL_TB_DIR)/dut_model.cpp $(KL_LIB)

test-kite_lockstep-model: $(BUILD)/kite_lockstep/model/Vlockstep
	@for test in $$($< --list); do \
		$< $$test +verilator+seed+$(KL_SEED) > $(dir $<)$$test.log 2>&1 \
			&& grep -E "^(FIGURE|PASS)" $(dir $<)$$test.log \
			|| { grep -E "^(FIGURE|FAIL)" $(dir $<)$$test.log; echo "FAIL $$test"; exit 1; }; \
	done

test-kite_lockstep-params:
	@mkdir -p $(BUILD)/kite_lockstep; refused=0; built=0; status=0; \
	for param in $(KL_BAD_PARAMS); do \
		name=kite_lockstep_$${param%%=*}_out_of_range; \
		if $(VERILATOR) --lint-only -Irtl/kite_lockstep -Irtl/common --top-module kite_lockstep -G$$param \
			$(KL_RTL) > $(BUILD)/kite_lockstep/param.log 2>&1; then \
			echo "FAIL $$param elaborates"; status=1; \
		elif grep -q "'$$name'" $(BUILD)/kite_lockstep/param.log; then refused=$$((refused + 1)); \
		else echo "FAIL $$param refused without $$name"; status=1; fi; \
	done; \
	for param in $(KL_EDGE_PARAMS); do \
		if $(VERILATOR) --lint-only -Wno-fatal -Irtl/kite_lockstep -Irtl/common --top-module kite_lockstep \
			-G$$param $(KL_RTL) > $(BUILD)/kite_lockstep/param.log 2>&1; then built=$$((built + 1)); \
		else echo "FAIL $$param (a range end) does not elaborate"; status=1; fi; \
	done; \
	echo "FIGURE parameter values outside their range refused by name   $$refused of $(words $(KL_BAD_PARAMS))"; \
	echo "FIGURE parameter range ends elaborated                        $$built of $(words $(KL_EDGE_PARAMS))"; \
	[ $$status = 0 ] && echo "PASS test-kite_lockstep-params" || { echo "FAIL test-kite_lockstep-params"; exit 1; }

# Gate-level test (pnr-kite_lockstep): the routed netlist in the block harness with the kit's
# cell models, without the bound checkers (they bind to RTL internals that synthesis removes);
# the harness drives and reads the block through its ports alone. lockstep_flip runs random
# programs with flipped shadow bits in all five fields, reads back and clears the first-mismatch
# record, COUNT and STATUS, and checks the two-rail pair in every cycle, from random initial
# state. The netlist carries no parameters: the harness takes the flow's DELAY (KL_SYNTH_DELAY
# of flow/kite_lockstep/config.mk, 2 unless the run set it) and every other default.
kite_lockstep_GATE_TEST := test-kite_lockstep-gate
KL_GATE_TEST := lockstep_flip
KL_GATE_DELAY = $(or $(KL_SYNTH_DELAY),2)
KL_GATE_DIR = $(BUILD)/kite_lockstep/gate
KL_GATE_BIN = $(KL_GATE_DIR)/Vkite_lockstep
KL_GATE_TIMEOUT := 3600

$(KL_GATE_BIN): $(KL_LIB) $(KL_TB_DIR)/dut_verilator.cpp $(KL_HEADERS) $(PNR_NETLIST_kite_lockstep)
	@test -s $(PNR_CELL_MODELS)/sky130_fd_sc_hd.v || { echo "FAIL no cell models in $(PNR_CELL_MODELS)"; exit 1; }
	@mkdir -p $(KL_GATE_DIR)
	@# Verilator's own makefile does not see the library change: relink every time.
	rm -f $@
	$(VERILATOR) $(VL_SIM_FLAGS) $(KL_GATE_DIR) --top-module kite_lockstep -o Vkite_lockstep \
		$(GATE_VL_FLAGS) $(GATE_CELL_FLAGS) -CFLAGS -I$(CURDIR)/$(KL_TB_DIR) -CFLAGS -I$(CURDIR)/tests/top \
		-CFLAGS -DHARNESS_DELAY=$(KL_GATE_DELAY) $(GATE_CELL_SRCS) $(PNR_NETLIST_kite_lockstep) \
		$(KL_TB_DIR)/dut_verilator.cpp $(CURDIR)/$(KL_LIB)

.PHONY: test-kite_lockstep-gate
test-kite_lockstep-gate:
	@test -s $(PNR_NETLIST_kite_lockstep) || { echo "test-kite_lockstep-gate: FAIL, no netlist $(PNR_NETLIST_kite_lockstep)"; exit 1; }
	@$(MAKE) --no-print-directory $(KL_GATE_BIN) || { echo "test-kite_lockstep-gate: FAIL, build"; exit 1; }
	@$(KL_GATE_BIN) --list | grep -qxF $(KL_GATE_TEST) || { echo "test-kite_lockstep-gate: FAIL, no test $(KL_GATE_TEST)"; exit 1; }
	@log=$(KL_GATE_DIR)/$(KL_GATE_TEST).log; \
	if timeout $(KL_GATE_TIMEOUT) $(KL_GATE_BIN) $(KL_GATE_TEST) $(KL_RUN_ARGS) +verilator+seed+$(KL_SEED) > $$log 2>&1 \
		&& grep -q "^PASS" $$log; then \
		grep -E "^(FIGURE|PASS)" $$log; echo "test-kite_lockstep-gate: PASS ($(PNR_NETLIST_kite_lockstep))"; \
	else \
		grep -E "^(FIGURE|FAIL)" $$log | head -n 20; \
		echo "test-kite_lockstep-gate: FAIL (log: $$log)"; exit 1; \
	fi
