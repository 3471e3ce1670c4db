# kite_scrub: unit tests of the SECDED encoder and decoder, the block-level harness (four
# parameter builds) and the test with the guard above the scrubber. Every RTL build has the
# block's bound checkers compiled in; the gate-level test at the end runs without them.
KS_RTL_LIST := rtl/kite_scrub/kite_scrub.f
KS_SVA_LIST := rtl/kite_scrub/sva/kite_scrub_sva.f
KS_RTL = $(shell cat $(KS_RTL_LIST))
KS_SVA = $(shell cat $(KS_SVA_LIST))
KS_INCLUDES := -Irtl/kite_scrub -Irtl/common
KS_DIR = $(BUILD)/kite_scrub
KS_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+7
KS_CASES := -CFLAGS -DHARNESS_CASES_DIR=\\\"$(CURDIR)/tests/cases\\\"
KS_CPP := tests/kite_scrub/tb_kite_scrub.cpp tests/kite_scrub/ks_bench.cpp tests/kite_scrub/ks_model.cpp \
	tests/kite_scrub/ks_ram.cpp tests/top/mips_iss.cpp
KS_HDRS := $(wildcard tests/kite_scrub/*.h) tests/top/mips_iss.h
KS_CFLAGS := -CFLAGS -I$(CURDIR)/tests/kite_scrub -CFLAGS -I$(CURDIR)/tests/top $(KS_CASES)
KS_SMALL_PARAMS := RAM_BYTES_LOG2=6 INIT_ON_RESET=0
# The two ends of the specification's RAM_BYTES_LOG2 range (4 words and 65,536 words).
KS_MIN_PARAMS := RAM_BYTES_LOG2=4 INIT_ON_RESET=1
KS_MAX_PARAMS := RAM_BYTES_LOG2=18 INIT_ON_RESET=1
# Tests left out of the builds at the ends of the RAM_BYTES_LOG2 range, each for its reason.
# At 4 words (RAM_BYTES_LOG2 4):
#   regs_identity: init of 4 words ends before the reset value of STATUS.INIT_BUSY is read;
#   init_timing: the full-load master's write granted in the cycle init_done rises lands in
#     the words it counts (a race of the test's check, seen at 4 words);
#   wb_master_write ce_read_while_pending init_while_scrub_ungranted init_vs_writeback
#   init_vs_locked_writeback threshold_jump reset_with_writeback wb_dropped_two
#   errors_and_records: directed accesses at word addresses from 9 up to 300 (with a spare
#     word apart from the words under test), which alias at 4 words;
#   gcd_iss: the routine, its data and its stack need more than 4 words.
KS_MIN_LEFT_OUT := regs_identity init_timing wb_master_write ce_read_while_pending init_while_scrub_ungranted \
	init_vs_writeback init_vs_locked_writeback threshold_jump reset_with_writeback wb_dropped_two \
	errors_and_records gcd_iss
# At 65,536 words (RAM_BYTES_LOG2 18):
#   pass_bound_default first_pass_after_init: a full pass at the defaults is T_pass = 16,777,216
#     cycles and each test runs two to three (one_pass_time measures the defaults there on a
#     range of 2,048 words through word N-1, and the whole RAM at FORCE_AFTER 3);
#   pass_bound_settings runs one pass of the settings with S at most 4 there.
KS_MAX_LEFT_OUT := pass_bound_default first_pass_after_init
# Block-level tests that fail because the design disagrees with the specification; each is run
# and reported by test-kite_scrub-known, and does not fail test-kite_scrub.
KS_KNOWN_ISSUES :=

# The file lists must exist: a missing list is a failed check, not an empty build.
KS_LISTS_CHECK = @test -s $(KS_RTL_LIST) || { echo "FAIL no $(KS_RTL_LIST)"; exit 1; }; \
	test -s $(KS_SVA_LIST) || { echo "FAIL no $(KS_SVA_LIST)"; exit 1; }

# Unit tests: the encoder and the decoder alone, with whatever checkers bind to them.
define KS_UNIT_RULE
$(KS_DIR)/$(1)/V$(1): tests/kite_scrub/tb_$(1).cpp tests/kite_scrub/ks_code_ref.h $$(KS_RTL) $$(KS_SVA) \
		rtl/kite_scrub/ks_defs.vh
	$$(KS_LISTS_CHECK)
	@mkdir -p $(KS_DIR)/$(1)
	$(VERILATOR) $$(VL_SIM_FLAGS) $(KS_DIR)/$(1) $(KS_INCLUDES) --top-module $(1) -o V$(1) \
		$$(filter %/$(1).v,$$(KS_RTL)) $$(filter %/$(1)_sva.sv,$$(KS_SVA)) \
		tests/kite_scrub/tb_$(1).cpp -CFLAGS -I$(CURDIR)/tests/kite_scrub
endef
$(eval $(call KS_UNIT_RULE,ks_secded_enc))
$(eval $(call KS_UNIT_RULE,ks_secded_dec))

# Block-level builds: default parameters, and a small RAM without init on reset.
$(KS_DIR)/block/Vkite_scrub: $(KS_CPP) $(KS_HDRS) $(KS_RTL) $(KS_SVA) rtl/kite_scrub/ks_defs.vh
	$(KS_LISTS_CHECK)
	@mkdir -p $(KS_DIR)/block
	$(VERILATOR) $(VL_SIM_FLAGS) $(KS_DIR)/block $(KS_INCLUDES) --top-module kite_scrub -o Vkite_scrub \
		$(KS_RTL) $(KS_SVA) $(KS_CPP) $(KS_CFLAGS)

# A parameter build of the block harness: folder, parameter settings.
define KS_PARAM_BUILD
$(KS_DIR)/$(1)/Vkite_scrub: $(KS_CPP) $(KS_HDRS) $$(KS_RTL) $$(KS_SVA) rtl/kite_scrub/ks_defs.vh
	$$(KS_LISTS_CHECK)
	@mkdir -p $(KS_DIR)/$(1)
	$(VERILATOR) $$(VL_SIM_FLAGS) $(KS_DIR)/$(1) $(KS_INCLUDES) --top-module kite_scrub -o Vkite_scrub \
		$(addprefix -G,$(2)) $(addprefix -CFLAGS -DHARNESS_,$(2)) \
		$$(KS_RTL) $$(KS_SVA) $(KS_CPP) $(KS_CFLAGS)
endef
$(eval $(call KS_PARAM_BUILD,block_small,$(KS_SMALL_PARAMS)))
$(eval $(call KS_PARAM_BUILD,block_min,$(KS_MIN_PARAMS)))
$(eval $(call KS_PARAM_BUILD,block_max,$(KS_MAX_PARAMS)))

# The guard above the scrubber, joined by the wrapper of this folder, with both blocks' checkers.
KS_GUARD_CPP := tests/kite_scrub/tb_ks_guard.cpp tests/kite_scrub/ks_model.cpp tests/kite_scrub/ks_ram.cpp tests/top/mips_iss.cpp \
	tests/top/drivers.cpp tests/model/kg_model.cpp
$(KS_DIR)/guard/Vks_guard_top: $(KS_GUARD_CPP) $(KS_HDRS) tests/kite_scrub/ks_guard_top.v $(KS_RTL) $(KS_SVA) \
		rtl/kite_scrub/ks_defs.vh $(RTL_SRCS) $(SVA_SRCS) rtl/kg_defs.vh
	$(KS_LISTS_CHECK)
	@mkdir -p $(KS_DIR)/guard
	$(VERILATOR) $(VL_SIM_FLAGS) $(KS_DIR)/guard $(KS_INCLUDES) --top-module ks_guard_top -o Vks_guard_top \
		$(RTL_SRCS) $(SVA_SRCS) $(KS_RTL) $(KS_SVA) tests/kite_scrub/ks_guard_top.v $(KS_GUARD_CPP) \
		$(KS_CFLAGS) -CFLAGS -I$(CURDIR)/tests/model

# The harness with the model standing in for the design: the harness's own checks and the
# model's figures, before and besides the RTL.
$(KS_DIR)/model/tb_model: $(KS_CPP) $(KS_HDRS)
	@mkdir -p $(KS_DIR)/model
	g++ -std=c++17 -O1 -DHARNESS_MODEL_ONLY -DHARNESS_CASES_DIR=\"$(CURDIR)/tests/cases\" \
		-Itests/kite_scrub -Itests/top -o $@ $(KS_CPP)

# Runs the tests a binary lists, $(JOBS) at a time, skipping those in $(2); one log each.
define KS_RUN
	@bin=$(1); dir=$$(dirname $$bin); \
	tests=$$($$bin --list | grep -vxF -f <(printf '%s\n' $(2) _none_)); \
	[ -n "$$tests" ] || { echo "FAIL $$bin lists no tests"; exit 1; }; \
	printf '%s\n' $$tests | xargs -P $(JOBS) -I{} sh -c \
		'if '"$$bin"' {} $(KS_RUN_ARGS) > '"$$dir"'/{}.log 2>&1; then grep -E "^(FIGURE|PASS)" '"$$dir"'/{}.log; \
		else echo "FAIL {} (log: '"$$dir"'/{}.log)"; tail -n 20 '"$$dir"'/{}.log; exit 1; fi'
endef

define KS_UNIT_RUN
	@$(1) $(KS_RUN_ARGS) > $$(dirname $(1))/run.log 2>&1; status=$$?; grep -E "^(FIGURE|PASS|FAIL)" $$(dirname $(1))/run.log; \
	grep -q "^PASS" $$(dirname $(1))/run.log && [ $$status -eq 0 ] || { echo "FAIL $(1)"; tail -n 20 $$(dirname $(1))/run.log; exit 1; }
endef

KS_BINS = $(KS_DIR)/ks_secded_enc/Vks_secded_enc $(KS_DIR)/ks_secded_dec/Vks_secded_dec \
	$(KS_DIR)/block/Vkite_scrub $(KS_DIR)/block_small/Vkite_scrub $(KS_DIR)/block_min/Vkite_scrub \
	$(KS_DIR)/block_max/Vkite_scrub $(KS_DIR)/guard/Vks_guard_top

# Parameter range check of the specification: an illegal value stops elaboration with the
# rule's name; both range limits elaborate.
KS_PARAM_BAD := RAM_BYTES_LOG2=3:RAM_BYTES_LOG2 RAM_BYTES_LOG2=19:RAM_BYTES_LOG2 INIT_ON_RESET=2:INIT_ON_RESET
KS_PARAM_GOOD := RAM_BYTES_LOG2=4 RAM_BYTES_LOG2=18 INIT_ON_RESET=0
.PHONY: test-kite_scrub-params
test-kite_scrub-params:
	$(KS_LISTS_CHECK)
	@status=0; for case in $(KS_PARAM_BAD); do \
		setting=$${case%%:*}; rule=kite_scrub_$${case##*:}_out_of_range; \
		if $(VERILATOR) --lint-only $(KS_INCLUDES) --top-module kite_scrub -G$$setting $(KS_RTL) 2>&1 | grep -q $$rule; \
		then echo "PASS parameter $$setting stops elaboration ($$rule)"; \
		else echo "FAIL parameter $$setting does not stop elaboration with $$rule"; status=1; fi; \
	done; \
	for setting in $(KS_PARAM_GOOD); do \
		if $(VERILATOR) --lint-only -Wall $(KS_INCLUDES) --top-module kite_scrub -G$$setting $(KS_RTL) > /dev/null 2>&1; \
		then echo "PASS parameter $$setting elaborates"; \
		else echo "FAIL parameter $$setting does not elaborate"; status=1; fi; \
	done; exit $$status

.PHONY: test-kite_scrub test-kite_scrub-build test-kite_scrub-known test-kite_scrub-model
# The builds are independent: they run $(JOBS) at a time.
test-kite_scrub-build:
	@$(MAKE) --no-print-directory -j$(JOBS) $(KS_BINS) BUILD=$(BUILD) JOBS=$(JOBS)

test-kite_scrub: test-kite_scrub-build test-kite_scrub-params
	$(call KS_UNIT_RUN,$(KS_DIR)/ks_secded_enc/Vks_secded_enc)
	$(call KS_UNIT_RUN,$(KS_DIR)/ks_secded_dec/Vks_secded_dec)
	$(call KS_RUN,$(KS_DIR)/block/Vkite_scrub,$(KS_KNOWN_ISSUES))
	$(call KS_RUN,$(KS_DIR)/block_small/Vkite_scrub,$(KS_KNOWN_ISSUES))
	$(call KS_RUN,$(KS_DIR)/block_min/Vkite_scrub,$(KS_KNOWN_ISSUES) $(KS_MIN_LEFT_OUT))
	$(call KS_RUN,$(KS_DIR)/block_max/Vkite_scrub,$(KS_KNOWN_ISSUES) $(KS_MAX_LEFT_OUT))
	$(call KS_RUN,$(KS_DIR)/guard/Vks_guard_top,$(KS_KNOWN_ISSUES))
	@$(MAKE) --no-print-directory test-kite_scrub-known BUILD=$(BUILD) JOBS=$(JOBS)

# Known issues: each run and its verdict printed; never fails the build.
test-kite_scrub-known: test-kite_scrub-build
	@for test in $(KS_KNOWN_ISSUES); do \
		for bin in $(KS_DIR)/block/Vkite_scrub $(KS_DIR)/block_small/Vkite_scrub $(KS_DIR)/block_min/Vkite_scrub \
			$(KS_DIR)/block_max/Vkite_scrub $(KS_DIR)/guard/Vks_guard_top; do \
			$$bin --list | grep -qxF $$test || continue; \
			if $$bin $$test $(KS_RUN_ARGS) > $$(dirname $$bin)/$$test.log 2>&1; then \
				echo "known issue $$test ($$bin): passes now"; \
			else \
				echo "known issue $$test ($$bin): still fails"; tail -n 3 $$(dirname $$bin)/$$test.log; \
			fi; \
		done; \
	done

test-kite_scrub-model: $(KS_DIR)/model/tb_model
	$(call KS_RUN,$(KS_DIR)/model/tb_model,)

# Sign-off: the builds whose runs count for coverage-<block>, and the known-issue runs left out.
kite_scrub_COV_BINS = $(KS_BINS)
kite_scrub_COV_KNOWN = $(KS_KNOWN_ISSUES)

# Sign-off: the builds whose runs count for coverage-kite_scrub, and the known-issue runs left out.
# The test with the guard is built without coverage: Verilator 5.052 stops with an internal
# error (V3Localize) on the guard's checker kg_programmed_sva.sv under --coverage-expr.
kite_scrub_COV_BINS = $(filter-out $(KS_DIR)/guard/Vks_guard_top,$(KS_BINS))
kite_scrub_COV_KNOWN = $(KS_KNOWN_ISSUES)

# Gate-level test: the routed netlist of pnr-kite_scrub in the block harness at the default
# parameters (the flow's), with the kit's cell models and without the bound checkers (they bind
# to RTL internals that synthesis removes); the harness drives and reads the ports only. One
# test: random master traffic, register writes over APB, error injection, RAM flips, stuck
# grants and resets in operation, compared with the model in every cycle. Random initial state
# as in the block tests.
kite_scrub_GATE_TEST := test-kite_scrub-gate
KS_GATE_CASE := random_seeds
KS_GATE_DIR = $(KS_DIR)/gate
# The netlist's path, rewritten only when it changes, so that another netlist rebuilds the binary.
.PHONY: ks-gate-netlist-path
$(KS_GATE_DIR)/netlist.path: ks-gate-netlist-path
	@mkdir -p $(KS_GATE_DIR)
	@echo "$(abspath $(PNR_NETLIST_kite_scrub))" | cmp -s - $@ || echo "$(abspath $(PNR_NETLIST_kite_scrub))" > $@

$(KS_GATE_DIR)/Vkite_scrub: $(KS_GATE_DIR)/netlist.path $(PNR_NETLIST_kite_scrub) $(KS_CPP) $(KS_HDRS)
	@test -s $(PNR_CELL_MODELS)/sky130_fd_sc_hd.v || { echo "test-kite_scrub-gate: FAIL, no cell models in $(PNR_CELL_MODELS)"; exit 1; }
	@mkdir -p $(KS_GATE_DIR)
	$(VERILATOR) $(VL_SIM_FLAGS) $(KS_GATE_DIR) --top-module kite_scrub -o Vkite_scrub \
		$(GATE_VL_FLAGS) $(GATE_CELL_FLAGS) $(GATE_CELL_SRCS) $(PNR_NETLIST_kite_scrub) $(KS_CPP) $(KS_CFLAGS)

.PHONY: test-kite_scrub-gate
test-kite_scrub-gate:
	@test -s "$(PNR_NETLIST_kite_scrub)" || { echo "test-kite_scrub-gate: FAIL, no netlist $(PNR_NETLIST_kite_scrub)"; exit 1; }
	@$(MAKE) --no-print-directory $(KS_GATE_DIR)/Vkite_scrub BUILD=$(BUILD) JOBS=$(JOBS) \
		|| { echo "test-kite_scrub-gate: FAIL, the netlist's build failed"; exit 1; }
	@$(KS_GATE_DIR)/Vkite_scrub --list | grep -qxF $(KS_GATE_CASE) || { echo "test-kite_scrub-gate: FAIL, no test $(KS_GATE_CASE)"; exit 1; }
	@echo "test-kite_scrub-gate: $(KS_GATE_CASE) on $(PNR_NETLIST_kite_scrub)"
	@$(KS_GATE_DIR)/Vkite_scrub $(KS_GATE_CASE) $(KS_RUN_ARGS) > $(KS_GATE_DIR)/$(KS_GATE_CASE).log 2>&1; status=$$?; \
	grep -E "^(FIGURE|PASS)" $(KS_GATE_DIR)/$(KS_GATE_CASE).log; \
	[ $$status = 0 ] && grep -qxE "PASS $(KS_GATE_CASE) \(.*\)" $(KS_GATE_DIR)/$(KS_GATE_CASE).log \
		|| { tail -n 20 $(KS_GATE_DIR)/$(KS_GATE_CASE).log; echo "test-kite_scrub-gate: FAIL (log: $(KS_GATE_DIR)/$(KS_GATE_CASE).log)"; exit 1; }; \
	echo "test-kite_scrub-gate: PASS"
