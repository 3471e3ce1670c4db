# Mutation testing: the one-line RTL faults of mutants.tsv, each applied to its own copy of
# rtl/, tests/ and the make files under $(BUILD)/mutants and run against its unit test and
# against every test of the default top-level build.
MUTANTS_TABLE := tests/mutants/mutants.tsv
# Per build or unit-test step of one mutant, and per top-level test; a time-out is never a kill.
MUTANTS_TIMEOUT ?= 600
MUTANTS_TEST_TIMEOUT ?= 120
# Candidate lines: the statement lines of the guard's own RTL (assignments, conditions, case
# selectors and case items), less declarations and parameter-only generate conditions.
MUTANTS_CANDIDATES := grep -nE '^\s*(assign |if \(|end else if \(|case \(|[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])?\s*(<=|=)[^=]|[A-Za-z_0-9]+: [A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])? = )' rtl/*.v \
	| grep -vE ':\s*(localparam|parameter|wire|reg|input|output|integer)\b' \
	| grep -vE ':\s*if \([A-Z][A-Z0-9_]* '
# The draw the table was taken from (see its header); run on the commit it names.
MUTANTS_DRAW := $(MUTANTS_CANDIDATES) | shuf --random-source=<(yes kite-guard-release-1.0) | nl

.PHONY: mutants mutants-draw
mutants:
	python3 tests/mutants/run_mutants.py --table $(MUTANTS_TABLE) --work $(BUILD)/mutants \
		--jobs $(JOBS) --timeout $(MUTANTS_TIMEOUT) --test-timeout $(MUTANTS_TEST_TIMEOUT)

mutants-draw:
	@$(MUTANTS_DRAW)

# The runner reads the top-level run's skip list and arguments from the copy's own make files.
mutants-print-%:
	@echo $($*)
