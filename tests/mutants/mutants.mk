# Mutation testing: the one-line RTL faults of mutants.tsv, each applied to its own copy of
# rtl/, tests/ and the Makefile under $(BUILD)/mutants and run against the test named for it.
MUTANTS_TABLE := tests/mutants/mutants.tsv
# Per build or test step of one mutant; a time-out is never a kill.
MUTANTS_TIMEOUT ?= 600
# The draw the table was taken from (see its header); run on the RTL it names.
MUTANTS_DRAW := grep -nE '^\s*(assign |if \(|end else if \(|case \(|[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])?\s*(<=|=)[^=]|[A-Za-z_0-9]+: [a-z_]+ = )' rtl/*.v \
	| grep -vE ':\s*(localparam|parameter|wire|reg|input|output|integer)\b' \
	| grep -vE ':\s*if \([A-Z][A-Z0-9_]* ' | shuf --random-source=<(yes kite-guard-mutants) | nl

.PHONY: mutants mutants-draw
mutants:
	python3 tests/mutants/run_mutants.py --table $(MUTANTS_TABLE) --work $(BUILD)/mutants \
		--jobs $(JOBS) --timeout $(MUTANTS_TIMEOUT)

mutants-draw:
	@$(MUTANTS_DRAW)
