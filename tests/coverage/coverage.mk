# make coverage: the counts of every unit test and of the three top-level builds, as `make test`
# wrote them (the build-once rule in the Makefile's header), merged and checked against the
# requirements' figures; expressions have no target there, so their figure is measured and
# printed only. A run whose data is missing or older than its binary is run here first.
COV_LINE_MIN := 90
COV_BRANCH_MIN := 90
COV_UNIT_TESTS := $(filter-out $(patsubst test-%,%,$(KNOWN_ISSUE_TARGETS)),$(UNIT_TESTS))
# The top-level builds of the harness fragment (TOP_BUILDS, TOP_VFLAGS_<build>); a build without
# its flags fails the target rather than drop out of the figures.
COV_TOP_BUILDS := $(TOP_BUILDS)
COV_TOP_UNKNOWN := $(filter-out $(patsubst TOP_VFLAGS_%,%,$(filter TOP_VFLAGS_%,$(.VARIABLES))),\
	$(COV_TOP_BUILDS))
COV_RUNS := $(COV_TOP_BUILDS) $(COV_UNIT_TESTS)

.PHONY: coverage cov-build cov-data

# The binaries of `make test`; make rebuilds only what is out of date. Top builds first: they
# are the longest.
cov-build: $(foreach build,$(COV_TOP_BUILDS),$(BUILD)/$(build)/Vtop) \
	$(foreach unit,$(COV_UNIT_TESTS),$(BUILD)/unit/$(unit)/V$(unit))

cov-data: $(foreach run,$(COV_RUNS),$(COV_DIR)/data/$(run).done)

# Builds run $(JOBS) at a time with one compile job each, so the machine sees at most $(JOBS);
# the runs that need it go one after another, each $(JOBS) tests at a time.
coverage:
	@if [ -n "$(strip $(COV_TOP_UNKNOWN))" ]; then \
		echo "coverage: FAIL: no Verilator flags known for top build $(COV_TOP_UNKNOWN)"; exit 1; fi
	@command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage not found"; exit 1; }
	@command -v python3 > /dev/null || { echo "coverage: python3 not found"; exit 1; }
	$(MAKE) --no-print-directory -j $(JOBS) JOBS=1 cov-build
	$(MAKE) --no-print-directory cov-data
	@if [ -n "$(TOP_KNOWN_ISSUES)$(KNOWN_ISSUE_TARGETS)" ]; then \
		echo "coverage: known-issue tests not counted: $(TOP_KNOWN_ISSUES) $(KNOWN_ISSUE_TARGETS)"; fi
	@for run in $(COV_RUNS); do \
		ls $(COV_DIR)/data/$$run/*.dat > /dev/null 2>&1 || { echo "coverage: FAIL: no data of $$run"; exit 1; }; \
	done
	verilator_coverage --write $(COV_DIR)/coverage.dat \
		$$(for run in $(COV_RUNS); do ls $(COV_DIR)/data/$$run/*.dat; done | sort)
	verilator_coverage --write-info $(COV_DIR)/coverage.info $(COV_DIR)/coverage.dat
	@rm -rf $(COV_DIR)/annotate
	verilator_coverage --annotate $(COV_DIR)/annotate --annotate-min 1 $(COV_DIR)/coverage.dat > /dev/null
	python3 tests/coverage/cov_report.py --data $(COV_DIR)/coverage.dat \
		--info $(COV_DIR)/coverage.info --rtl $(RTL_SRCS) --exclude tests/coverage/exclusions.txt \
		--plan doc/testplan.rst --cover rtl/sva/kg_cover.sv \
		--runs $(foreach build,$(COV_TOP_BUILDS),$(COV_DIR)/data/$(build)) \
		--line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN)
