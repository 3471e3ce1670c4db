# kite_subsys system harness: the subsystem with every block's bound checkers and its own,
# two instruction-set cores, RAM banks, system peripheral, APB completer and JTAG host,
# against the blocks' reference models composed; one test per process.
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
KSS_CASES := tests/cases/gcd.lst tests/cases/gcd_pairs.txt tests/cases/seeds.txt $(KSS_TB)/kss_handler.lst
KSS_CFLAGS := $(foreach dir,$(KSS_TB) tests/model tests/kite_scrub tests/kite_lockstep tests/kite_irqmon \
	tests/kite_jtag tests/top,-CFLAGS -I$(CURDIR)/$(dir)) \
	-CFLAGS -DKSS_CASES_DIR=\\\"$(CURDIR)/tests/cases\\\" -CFLAGS -DKSS_TEST_DIR=\\\"$(CURDIR)/$(KSS_TB)\\\"
KSS_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+5
KSS_BIN := $(BUILD)/kite_subsys/default/Vkite_subsys
# Tests that fail because the design disagrees with the specification; each is run and
# reported by test-kite_subsys-known and does not fail test-kite_subsys.
KSS_KNOWN_ISSUES :=

# The file lists must exist: a missing list is a failed check, not an empty build.
KSS_LISTS_CHECK = @for list in $(KSS_RTL_LIST) $(KSS_SVA_LISTS); do \
	test -s $$list || { echo "FAIL no $$list"; exit 1; }; done

$(KSS_BIN): $(KSS_RTL_LIST) $(KSS_SVA_LISTS) $(KSS_RTL) $(KSS_SVA) $(KSS_CPP) $(KSS_HDRS) \
		$(wildcard rtl/*.vh rtl/kite_*/*.vh rtl/sva/*.svh rtl/kite_*/sva/*.svh)
	$(KSS_LISTS_CHECK)
	@mkdir -p $(dir $@)
	$(VERILATOR) $(VL_SIM_FLAGS) $(dir $@) $(KSS_INCLUDES) --top-module kite_subsys -o Vkite_subsys \
		$(KSS_RTL) $(KSS_SVA) $(KSS_CPP) $(KSS_CFLAGS)

# Runs the tests the binary lists, $(JOBS) at a time, skipping those in $(2); one log each.
define KSS_RUN
	@bin=$(1); dir=$$(dirname $$bin); \
	tests=$$($$bin --list | grep -vxF -f <(printf '%s\n' $(2) _none_)); \
	[ -n "$$tests" ] || { echo "FAIL $$bin lists no tests"; exit 1; }; \
	printf '%s\n' $$tests | xargs -P $(JOBS) -I{} sh -c \
		'if timeout 900 '"$$bin"' {} $(KSS_RUN_ARGS) > '"$$dir"'/{}.log 2>&1; then grep -E "^(FIGURE|PASS)" '"$$dir"'/{}.log; \
		else echo "FAIL {} (log: '"$$dir"'/{}.log)"; tail -n 20 '"$$dir"'/{}.log; exit 1; fi'
endef

.PHONY: test-kite_subsys test-kite_subsys-known
test-kite_subsys: $(KSS_BIN) $(KSS_CASES)
	$(KSS_LISTS_CHECK)
	$(call KSS_RUN,$(KSS_BIN),$(KSS_KNOWN_ISSUES))
	@$(MAKE) --no-print-directory test-kite_subsys-known BUILD=$(BUILD) JOBS=$(JOBS)

# Known issues: each run and its verdict printed; never fails the build.
test-kite_subsys-known: $(KSS_BIN)
	@for test in $(KSS_KNOWN_ISSUES); do \
		if timeout 900 $(KSS_BIN) $$test $(KSS_RUN_ARGS) > $(dir $(KSS_BIN))/$$test.log 2>&1; then \
			echo "known issue $$test: passes now"; \
		else \
			echo "known issue $$test: still fails"; tail -n 3 $(dir $(KSS_BIN))/$$test.log; \
		fi; \
	done
