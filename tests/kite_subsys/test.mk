# kite_subsys system harness: the subsystem with every block's bound checkers and its own,
# two instruction-set cores, RAM banks, system peripheral, APB completer and JTAG host,
# against the blocks' reference models composed; one test per process.

# Checked in every cycle against the composed model (the guard's, kite_scrub's, kite_lockstep's,
# kite_irqmon's and kite_jtag's clk-side models, with the decode, bridge, registers, reset and
# monitor stage of the subsystem's specification): every output port, s_core_rdata except the
# read data of slots 0..2 (their models are of the blocks' release 0.1), tdo_oe, and tdo in
# ACCESS and STREAM scans; the two-rail pair also by its own rule. At transaction level:
# SYSCTL and STATUS captures, slots 0..2 register values, irqmon figures against the harness's
# event log, CE and UE counts against the bench's own count, GCD results against std::gcd.
KSS_RTL_LIST := rtl/kite_subsys/kite_subsys.f
KSS_SVA_LISTS := rtl/sva/kg_sva.f rtl/kite_scrub/sva/kite_scrub_sva.f rtl/kite_jtag/sva/kite_jtag_sva.f \
	rtl/kite_lockstep/sva/kite_lockstep_sva.f rtl/kite_irqmon/sva/kite_irqmon_sva.f \
	rtl/kite_subsys/sva/kite_subsys_sva.f
KSS_RTL = $(shell cat $(KSS_RTL_LIST) 2>/dev/null)
# The subsystem's list may already name the blocks' checkers: each file once.
KSS_SVA = $(shell cat $(KSS_SVA_LISTS) 2>/dev/null | awk '!seen[$$0]++')
KSS_INCLUDES := -Irtl -Irtl/kite_scrub -Irtl/kite_jtag -Irtl/kite_lockstep -Irtl/kite_irqmon -Irtl/kite_subsys \
	$(if $(wildcard rtl/common),-Irtl/common)
KSS_TB := tests/kite_subsys
KSS_CPP := $(KSS_TB)/kss_tests.cpp $(KSS_TB)/kss_bench.cpp $(KSS_TB)/kss_model.cpp \
	tests/model/kg_model.cpp tests/kite_scrub/ks_model.cpp tests/kite_scrub/ks_ram.cpp \
	tests/kite_lockstep/kl_model.cpp tests/kite_irqmon/ki_model.cpp \
	tests/kite_jtag/jtag_model.cpp tests/kite_jtag/host.cpp tests/top/mips_iss.cpp tests/top/drivers.cpp
KSS_HDRS := $(wildcard $(KSS_TB)/*.h) tests/model/kg_model.h tests/kite_scrub/ks_model.h tests/kite_scrub/ks_ram.h \
	tests/kite_scrub/ks_code.h tests/kite_lockstep/kl_model.h tests/kite_irqmon/ki_model.h \
	tests/kite_jtag/jtag_model.h tests/kite_jtag/host.h tests/top/mips_iss.h tests/top/drivers.h tests/top/tb_common.h
KSS_CASES := tests/cases/gcd.lst tests/cases/gcd_pairs.txt tests/cases/seeds.txt tests/cases/kss_handler.lst
KSS_CFLAGS := $(foreach dir,$(KSS_TB) tests/model tests/kite_scrub tests/kite_lockstep tests/kite_irqmon \
	tests/kite_jtag tests/top,-CFLAGS -I$(CURDIR)/$(dir)) \
	-CFLAGS -DKSS_CASES_DIR=\\\"$(CURDIR)/tests/cases\\\"
KSS_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+5
# Builds of the verification plan: the defaults; DELAY 0 with one external line; a small RAM
# with TIMEOUT 17 and eight external lines (the harness gets the same values). The GCD
# routine needs the default 8 KB, and the loader's access during the init needs RAM word 500
# and an init longer than its scan, so the small build runs the tests listed for it (the
# loader's write during the core's CTRL.INIT write takes word 600 folded into its RAM).
KSS_BUILDS := default delay0 small
KSS_PARAMS_default :=
KSS_PARAMS_delay0 := DELAY=0 EXT_IRQ_W=1
KSS_PARAMS_small := RAM_BYTES_LOG2=10 TIMEOUT=17 EXT_IRQ_W=8
KSS_TESTS_small := apb_errors sys_stuck apb_stuck directed_cases random_mixed reset_from_random \
	reset_init_paused_ram reset_init_paused_apb loader_reset_paused hold_break_after_setup \
	hold_break_new_request reset_core_requesting apb_pause_figures loader_init_write loader_init_write_moved
KSS_BIN = $(BUILD)/kite_subsys/$(1)/Vkite_subsys
KSS_BINS := $(foreach build,$(KSS_BUILDS),$(call KSS_BIN,$(build)))
# Tests that fail because the design disagrees with the specification; each is run and
# reported by test-kite_subsys-known and does not fail test-kite_subsys.
KSS_KNOWN_ISSUES :=

# The file lists must exist: a missing list is a failed check, not an empty build.
KSS_LISTS_CHECK = @for list in $(KSS_RTL_LIST) $(KSS_SVA_LISTS); do \
	test -s $$list || { echo "FAIL no $$list"; exit 1; }; done

define KSS_BUILD_RULE
$(call KSS_BIN,$(1)): $(KSS_RTL_LIST) $(KSS_SVA_LISTS) $$(KSS_RTL) $$(KSS_SVA) $(KSS_CPP) $(KSS_HDRS) \
		$(wildcard rtl/*.vh rtl/kite_*/*.vh rtl/sva/*.svh rtl/kite_*/sva/*.svh)
	$$(KSS_LISTS_CHECK)
	@mkdir -p $$(dir $$@)
	$(VERILATOR) $(VL_SIM_FLAGS) $$(dir $$@) $(KSS_INCLUDES) --top-module kite_subsys -o Vkite_subsys \
		$(addprefix -G,$(KSS_PARAMS_$(1))) $(addprefix -CFLAGS -DKSS_,$(KSS_PARAMS_$(1))) \
		$$(KSS_RTL) $$(KSS_SVA) $(KSS_CPP) $(KSS_CFLAGS)
endef
$(foreach build,$(KSS_BUILDS),$(eval $(call KSS_BUILD_RULE,$(build))))

# Runs the tests the binary lists (only those in $(3) if given), $(JOBS) at a time, skipping
# those in $(2); one log each.
define KSS_RUN
	@bin=$(1); dir=$$(dirname $$bin); \
	tests=$$($$bin --list | grep -vxF -f <(printf '%s\n' $(2) _none_) | \
		{ if [ -n "$(3)" ]; then grep -xF -f <(printf '%s\n' $(3)); else cat; fi; }); \
	[ -n "$$tests" ] || { echo "FAIL $$bin lists no tests"; exit 1; }; \
	printf '%s\n' $$tests | xargs -P $(JOBS) -I{} sh -c \
		'if timeout 900 '"$$bin"' {} $(KSS_RUN_ARGS) > '"$$dir"'/{}.log 2>&1; then grep -E "^(FIGURE|PASS)" '"$$dir"'/{}.log | sed "s|^|$(4) |"; \
		else echo "FAIL $(4) {} (log: '"$$dir"'/{}.log)"; tail -n 20 '"$$dir"'/{}.log; exit 1; fi'
endef

# Parameter ranges of the specification: each illegal setting stops elaboration naming the
# broken rule (the subsystem's own, or the refusing block's: alternatives joined by '|');
# both ends of every range elaborate.
KSS_PARAM_BAD := ADDR_W=29:kite_subsys_ADDR_W ADDR_W=31:kite_subsys_ADDR_W TIMEOUT=2:kite_subsys_TIMEOUT \
	TIMEOUT=512:'kite_subsys_TIMEOUT\|kite_guard_TIMEOUT' EXT_IRQ_W=0:kite_subsys_EXT_IRQ_W EXT_IRQ_W=9:kite_subsys_EXT_IRQ_W \
	DELAY=4:kite_lockstep_DELAY AUX_W=0:kite_lockstep_AUX_W AUX_W=33:kite_lockstep_AUX_W \
	RAM_BYTES_LOG2=3:'kite_scrub_RAM_BYTES_LOG2\|kite_guard_RAM_BYTES_LOG2' \
	RAM_BYTES_LOG2=19:'kite_scrub_RAM_BYTES_LOG2\|kite_guard_RAM_BYTES_LOG2'
KSS_PARAM_GOOD := TIMEOUT=3 TIMEOUT=511 EXT_IRQ_W=1 EXT_IRQ_W=8 DELAY=0 DELAY=3 AUX_W=1 AUX_W=32 \
	RAM_BYTES_LOG2=4 RAM_BYTES_LOG2=18
.PHONY: test-kite_subsys-params
test-kite_subsys-params:
	$(KSS_LISTS_CHECK)
	@mkdir -p $(BUILD)/kite_subsys
	@status=0; checked=0; for case in $(KSS_PARAM_BAD); do \
		setting=$${case%%:*}; rule=$${case#*:}_out_of_range; \
		if $(VERILATOR) --lint-only -Wno-fatal $(KSS_INCLUDES) --top-module kite_subsys -G$$setting $(KSS_RTL) \
			> $(BUILD)/kite_subsys/params.log 2>&1; then \
			echo "FAIL kite_subsys parameter $$setting elaborates"; status=1; \
		elif ! grep -q "$$rule" $(BUILD)/kite_subsys/params.log; then \
			echo "FAIL kite_subsys parameter $$setting stops without naming $$rule"; status=1; \
		else echo "PASS kite_subsys parameter $$setting stops elaboration"; fi; checked=$$((checked + 1)); \
	done; \
	for setting in $(KSS_PARAM_GOOD); do \
		if $(VERILATOR) --lint-only -Wno-fatal $(KSS_INCLUDES) --top-module kite_subsys -G$$setting $(KSS_RTL) \
			> $(BUILD)/kite_subsys/params.log 2>&1; \
		then echo "PASS kite_subsys parameter $$setting elaborates"; \
		else echo "FAIL kite_subsys parameter $$setting does not elaborate"; tail -n 3 $(BUILD)/kite_subsys/params.log; status=1; fi; \
		checked=$$((checked + 1)); \
	done; \
	echo "FIGURE kite_subsys parameter settings checked at elaboration $$checked"; exit $$status

.PHONY: test-kite_subsys test-kite_subsys-build test-kite_subsys-known
# The builds are independent: they run $(JOBS) at a time.
test-kite_subsys-build:
	@$(MAKE) --no-print-directory -j$(JOBS) $(KSS_BINS) BUILD=$(BUILD) JOBS=1

test-kite_subsys: test-kite_subsys-build test-kite_subsys-params $(KSS_CASES)
	$(KSS_LISTS_CHECK)
	$(call KSS_RUN,$(call KSS_BIN,default),$(KSS_KNOWN_ISSUES),,[default])
	$(call KSS_RUN,$(call KSS_BIN,delay0),$(KSS_KNOWN_ISSUES),,[delay0])
	$(call KSS_RUN,$(call KSS_BIN,small),$(KSS_KNOWN_ISSUES),$(KSS_TESTS_small),[small])
	@$(MAKE) --no-print-directory test-kite_subsys-known BUILD=$(BUILD) JOBS=$(JOBS)

# Known issues: each run and its verdict printed; never fails the build.
test-kite_subsys-known: test-kite_subsys-build
	@for test in $(KSS_KNOWN_ISSUES); do \
		for bin in $(KSS_BINS); do \
			$$bin --list | grep -qxF $$test || continue; \
			if timeout 900 $$bin $$test $(KSS_RUN_ARGS) > $$(dirname $$bin)/$$test.log 2>&1; then \
				echo "known issue $$test ($$bin): passes now"; \
			else \
				echo "known issue $$test ($$bin): still fails"; tail -n 3 $$(dirname $$bin)/$$test.log; \
			fi; \
		done; \
	done
