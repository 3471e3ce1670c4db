# kite_subsys unit tests: kss_reset and kss_apb_bridge alone as Verilator tops, each compared in
# every cycle with a model of its unit written from the specification, with the unit's bound
# checker compiled in, from random initial state, on fixed seeds; test-kite_subsys runs them.
# test-kite_subsys-units-model runs the same harnesses with the model in the design's place.
KSS_UNIT_TB := tests/kite_subsys
KSS_UNIT_NAMES := reset bridge
KSS_UNIT_TOP_reset := kss_reset
KSS_UNIT_TOP_bridge := kss_apb_bridge
KSS_UNIT_HDRS := $(KSS_UNIT_TB)/unit_common.h tests/unit/tb_unit.h
KSS_UNIT_RUN_ARGS := +verilator+rand+reset+2
KSS_UNIT_SEEDS := 1 2 3
KSS_UNIT_BIN = $(BUILD)/kite_subsys/unit_$(1)/V$(KSS_UNIT_TOP_$(1))
KSS_UNIT_SVA = rtl/kite_subsys/sva/$(KSS_UNIT_TOP_$(1))_sva.sv
KSS_UNIT_BINS := $(foreach name,$(KSS_UNIT_NAMES),$(call KSS_UNIT_BIN,$(name)))

# A missing RTL, checker or harness file is a failed build, never a skipped test. Verilator runs
# on every call; it skips the work when its sources and options are unchanged.
.PHONY: kss-unit-always
define KSS_UNIT_RULE
$(call KSS_UNIT_BIN,$(1)): $(KSS_UNIT_TB)/unit_$(1).cpp $(KSS_UNIT_HDRS) rtl/kite_subsys/$(KSS_UNIT_TOP_$(1)).v \
		rtl/kite_subsys/kss_defs.vh $(call KSS_UNIT_SVA,$(1)) kss-unit-always
	@mkdir -p $$(dir $$@)
	$(VERILATOR) $$(VL_SIM_FLAGS) $$(dir $$@) -Irtl/kite_subsys --top-module $(KSS_UNIT_TOP_$(1)) \
		-o V$(KSS_UNIT_TOP_$(1)) -CFLAGS -I$(CURDIR)/$(KSS_UNIT_TB) rtl/kite_subsys/$(KSS_UNIT_TOP_$(1)).v \
		$(call KSS_UNIT_SVA,$(1)) $(KSS_UNIT_TB)/unit_$(1).cpp
endef
$(foreach name,$(KSS_UNIT_NAMES),$(eval $(call KSS_UNIT_RULE,$(name))))

# Runs each binary of $(1) on each seed, one log each; a run passes only with its PASS line and
# exit status 0 (a mismatch, a case not reached, a failed assertion or a missing binary fails it).
define KSS_UNIT_RUN_ALL
	@status=0; for bin in $(1); do for seed in $(KSS_UNIT_SEEDS); do \
		log=$$bin.$$seed.log; name=$$(basename $$bin); \
		if [ ! -x $$bin ]; then echo "FAIL $$bin missing"; status=1; continue; fi; \
		if timeout 600 $$bin $(KSS_UNIT_RUN_ARGS) +verilator+seed+$$seed > $$log 2>&1 && grep -q "^PASS" $$log; then \
			grep -E "^(FIGURE|PASS)" $$log | sed "s/^/[$$name seed $$seed] /"; \
		else \
			grep -E "FAIL|MISMATCH|%Error|Assertion" $$log | head -n 30 | sed "s/^/[$$name seed $$seed] /"; \
			echo "FAIL $$name seed $$seed (log: $$log)"; status=1; \
		fi; \
	done; done; exit $$status
endef

.PHONY: test-kite_subsys-units test-kite_subsys-units-model
test-kite_subsys: test-kite_subsys-units
test-kite_subsys-units:
	@$(MAKE) --no-print-directory -j$(JOBS) $(KSS_UNIT_BINS)
	$(call KSS_UNIT_RUN_ALL,$(KSS_UNIT_BINS))
	@echo "test-kite_subsys-units: PASS"

# The harnesses with the model standing in for the design (no RTL): the directed expectations
# and the cases against the model alone.
KSS_UNIT_MODEL_BIN = $(BUILD)/kite_subsys/unit_$(1)/M$(KSS_UNIT_TOP_$(1))
$(foreach name,$(KSS_UNIT_NAMES),$(eval $(call KSS_UNIT_MODEL_BIN,$(name)): $(KSS_UNIT_TB)/unit_$(name).cpp \
	$(KSS_UNIT_HDRS) ; @mkdir -p $$(dir $$@) && g++ -std=c++17 -O1 -Wall -Wextra -DKSS_UNIT_MODEL_DUT -o $$@ $$<))

KSS_UNIT_MODEL_BINS := $(foreach name,$(KSS_UNIT_NAMES),$(call KSS_UNIT_MODEL_BIN,$(name)))
test-kite_subsys-units-model: $(KSS_UNIT_MODEL_BINS)
	$(call KSS_UNIT_RUN_ALL,$(KSS_UNIT_MODEL_BINS))
	@echo "test-kite_subsys-units-model: PASS"
