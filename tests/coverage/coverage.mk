# make coverage: every unit test and the top-level harness rebuilt with Verilator line,
# expression and cover-property coverage, run, merged, and checked against the requirements'
# figures; expressions have no target there, so their figure is measured and printed only.
COV_DIR := $(BUILD)/coverage
COV_VFLAGS := --coverage-line --coverage-user --coverage-expr
# Writes each model's counts at its final(); bound to the build's top module.
COV_HOOK := tests/coverage/kg_cov_save.sv tests/coverage/kg_cov_save.cpp
# The test plan's cover points, added here unless the checker file list already has them.
COV_COVER_SRCS := $(filter-out $(SVA_SRCS),rtl/sva/kg_cover.sv)
COV_LINE_MIN := 90
COV_BRANCH_MIN := 90
COV_UNIT_TESTS := $(filter-out $(patsubst test-%,%,$(KNOWN_ISSUE_TARGETS)),$(UNIT_TESTS))

.PHONY: coverage cov-build cov-run-unit cov-run-top

# $(1) unit test name: the unit's own sources, top, flags and arguments, plus coverage.
define COV_UNIT_RULES
$(COV_DIR)/unit/$(1)/V$(1): $$($(1)_SRCS) $$($(1)_CPP) rtl/kg_defs.vh $(COV_HOOK) \
		tests/unit/tb_unit.h rtl/sva/kg_sva_rules.svh
	@mkdir -p $(COV_DIR)/unit
	$(VERILATOR) $(VL_SIM_FLAGS) $(COV_DIR)/unit/$(1) $(COV_VFLAGS) \
		--top-module $$(or $$($(1)_TOP),$(1)) +define+KG_COV_TOP=$$(or $$($(1)_TOP),$(1)) \
		-o V$(1) $$($(1)_VFLAGS) $$($(1)_SRCS) $(COV_HOOK) $$($(1)_CPP)
endef
$(foreach unit,$(COV_UNIT_TESTS),$(eval $(call COV_UNIT_RULES,$(unit))))

# The top-level builds of the harness fragment (TOP_BUILDS, TOP_VFLAGS_<build>), with the cover
# points and coverage added; a build without its flags fails the target rather than drop out of
# the figures.
COV_TOP_BUILDS := $(TOP_BUILDS)
COV_TOP_UNKNOWN := $(filter-out $(patsubst TOP_VFLAGS_%,%,$(filter TOP_VFLAGS_%,$(.VARIABLES))),\
	$(COV_TOP_BUILDS))

define COV_TOP_RULES
$(COV_DIR)/$(1)/Vtop: $(TOP_DEPS) $(COV_COVER_SRCS) $(COV_HOOK)
	@mkdir -p $(COV_DIR)/$(1)
	$(VERILATOR) $(VL_SIM_FLAGS) $(COV_DIR)/$(1) $(COV_VFLAGS) --top-module kite_guard \
		+define+KG_COV_TOP=kite_guard -o Vtop $$(TOP_VFLAGS_$(1)) $(RTL_SRCS) $(SVA_SRCS) \
		$(COV_COVER_SRCS) $(COV_HOOK) $(TOP_CPP) $(TOP_CFLAGS)
endef
$(foreach build,$(COV_TOP_BUILDS),$(eval $(call COV_TOP_RULES,$(build))))

# Top builds first: they are the longest.
cov-build: $(foreach build,$(COV_TOP_BUILDS),$(COV_DIR)/$(build)/Vtop) \
	$(foreach unit,$(COV_UNIT_TESTS),$(COV_DIR)/unit/$(unit)/V$(unit))

# Each run writes its counts under data/; a failing test fails the target, since its counts
# would not show what the passing suite covers.
define COV_UNIT_RUN_RULES
.PHONY: cov-run-unit-$(1)
cov-run-unit-$(1): export KG_COV_DIR = $(abspath $(COV_DIR)/data/$(1))
cov-run-unit-$(1):
	@rm -rf $(COV_DIR)/data/$(1) && mkdir -p $(COV_DIR)/data/$(1)
	@if $(COV_DIR)/unit/$(1)/V$(1) $$($(1)_ARGS) > $(COV_DIR)/data/$(1).log 2>&1; then \
		echo "coverage run $(1): PASS"; \
	else \
		echo "coverage run $(1): FAIL (log: $(COV_DIR)/data/$(1).log)"; \
		tail -n 5 $(COV_DIR)/data/$(1).log; exit 1; \
	fi
	@ls $(COV_DIR)/data/$(1)/*.dat > /dev/null 2>&1 || { echo "coverage run $(1): no coverage data"; exit 1; }
endef
$(foreach unit,$(COV_UNIT_TESTS),$(eval $(call COV_UNIT_RUN_RULES,$(unit))))
cov-run-unit: $(addprefix cov-run-unit-,$(COV_UNIT_TESTS))

cov-run-top: $(foreach build,$(COV_TOP_BUILDS),cov-run-top-$(build))

define COV_TOP_RUN_RULES
.PHONY: cov-run-top-$(1)
cov-run-top-$(1): export KG_COV_DIR = $(abspath $(COV_DIR)/data/$(1))
cov-run-top-$(1):
	@rm -rf $(COV_DIR)/data/$(1) && mkdir -p $(COV_DIR)/data/$(1)
	$$(call TOP_RUN,$(COV_DIR)/$(1)/Vtop,$(TOP_KNOWN_ISSUES))
	@for test in $$$$($(COV_DIR)/$(1)/Vtop --list | grep -vxF -f <(printf '%s\n' $(TOP_KNOWN_ISSUES) _none_)); do \
		ls $(COV_DIR)/data/$(1)/$$$${test}_[0-9]*.dat > /dev/null 2>&1 || \
			{ echo "coverage run $(1): $$$$test wrote no coverage data"; exit 1; }; \
	done
endef
$(foreach build,$(COV_TOP_BUILDS),$(eval $(call COV_TOP_RUN_RULES,$(build))))

# Builds run $(JOBS) at a time with one compile job each, so the machine sees at most $(JOBS).
coverage:
	@if [ -n "$(strip $(COV_TOP_UNKNOWN))" ]; then \
		echo "coverage: FAIL: no Verilator flags known for top build $(COV_TOP_UNKNOWN)"; exit 1; fi
	@rm -rf $(COV_DIR)/data
	@command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage not found"; exit 1; }
	@command -v python3 > /dev/null || { echo "coverage: python3 not found"; exit 1; }
	$(MAKE) --no-print-directory -j $(JOBS) JOBS=1 cov-build
	$(MAKE) --no-print-directory cov-run-unit cov-run-top
	@if [ -n "$(TOP_KNOWN_ISSUES)$(KNOWN_ISSUE_TARGETS)" ]; then \
		echo "coverage: known-issue tests not run: $(TOP_KNOWN_ISSUES) $(KNOWN_ISSUE_TARGETS)"; fi
	verilator_coverage --write $(COV_DIR)/coverage.dat $$(find $(COV_DIR)/data -name '*.dat' | sort)
	verilator_coverage --write-info $(COV_DIR)/coverage.info $(COV_DIR)/coverage.dat
	@rm -rf $(COV_DIR)/annotate
	verilator_coverage --annotate $(COV_DIR)/annotate --annotate-min 1 $(COV_DIR)/coverage.dat > /dev/null
	python3 tests/coverage/cov_report.py --data $(COV_DIR)/coverage.dat \
		--info $(COV_DIR)/coverage.info --rtl $(RTL_SRCS) --exclude tests/coverage/exclusions.txt \
		--plan doc/testplan.rst --cover rtl/sva/kg_cover.sv \
		--runs $(foreach build,$(COV_TOP_BUILDS),$(COV_DIR)/data/$(build)) \
		--line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN)
