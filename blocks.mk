# Companion blocks: lint, elaboration, tests and sign-off of each block on its own.
# A block joins BLOCKS once its RTL lands; BLOCKS_PENDING gets a block's rules before that.
#
# What a block <b> provides:
#   rtl/<b>/<b>.f                  its RTL, one path a line (shared cells of rtl/common/ included)
#   rtl/<b>/sva/<b>_sva.f          its bound checkers, one path a line
#   <b>_EXTRA_INCLUDES             optional: include folders beyond rtl/<b> and rtl/common, for a
#                                  block whose file list takes other blocks' RTL (lint, elab, flow)
#   tests/<b>/test.mk              defines test-<b>, and:
#     <b>_COV_BINS                 the Verilator binaries of its tests, each named V<top module>;
#                                  they are built once, with coverage compiled in (a rule made by
#                                  $(call) writes $$(VL_SIM_FLAGS) so that it takes the flags),
#                                  test-<b> writes their counts, and mutants-<b> builds them before
#                                  it runs a test
#     <b>_COV_KNOWN                optional: the known-issue tests (run names, the runs' first
#                                  argument) whose counts are left out
#     <b>_COV_COVER                optional: cover files beyond the checker file list
#     <b>_GATE_TEST                a make target that builds its block harness against
#                                  $(PNR_NETLIST_<b>) with the kit's cell models ($(GATE_CELL_SRCS),
#                                  $(GATE_CELL_FLAGS), $(GATE_VL_FLAGS)) and runs one test on it
#   tests/<b>/coverage_exclusions.txt  coverage exclusions, the guard's format (file, point kind:
#                                  line, branch arm, or file for a file without any point; quoted
#                                  source; reason), each with its reason; may hold none
#   tests/<b>/mutants.tsv          the mutant table, the guard's columns and rules (10 control and
#                                  10 data rows, BLOCK_MUTANTS_PER_CLASS; at most two waivers);
#                                  unit_test names make targets of the block; its header has a line "# Draw seed: <word>"
#   formal/<b>/*.sby               its proofs; every task of every file is run from the repository
#                                  root (paths in the files are relative to it)
#   flow/<b>/config.mk, flow/<b>/constraint.sdc   the flow's settings; config.mk adds
#                                  $(KG_EXTRA_INCLUDES) to VERILOG_INCLUDE_DIRS where it has extras
#
# Targets of a block <b>:
#   lint-<b>, elab-<b>       Verilator -Wall and slang on RTL and checkers, Verible format; Yosys
#   test-<b>                 the block's tests (its fragment); counts under $(BUILD)/coverage/<b>/;
#                            `make test` runs it as cov-test-<b>, which marks the counts current
#   synth-<b>                the stock flow through floorplan and per-corner floorplan timing
#   formal-<b>               every task of formal/<b>/*.sby with sby, a PASS/FAIL line each; any
#                            other result, or no formal/<b>/*.sby, fails
#   coverage-<b>             lines and branches of the files of rtl/<b>/ in the block's RTL list,
#                            each at least COV_BLOCK_LINE_MIN and COV_BLOCK_BRANCH_MIN percent, from
#                            the counts of test-<b> (run again only where they are missing or older
#                            than a binary); every missed point printed with file and line; every
#                            cover property labelled c_* in the block's checkers (files of
#                            rtl/<b>/ in its checker list) and <b>_COV_COVER hit at least once
#   mutants-<b>              the guard's runner on tests/<b>/mutants.tsv: each mutant on its own
#                            copy, its unit_test targets, then test-<b> whole; the block's binaries
#                            are built before any test runs, so a build failure or a time-out is
#                            never a kill and fails the target
#   mutants-draw-<b>         the block's candidate lines (the guard's grep on rtl/<b>/*.v), shuffled
#                            on the seed of the table's header, numbered by rank
#   pnr-<b>                  the stock flow to finish with flow/<b>/config.mk, then pnr-check-<b>
#                            and $(<b>_GATE_TEST)
#   pnr-check-<b>            on an existing layout: every net routed, router DRC 0, setup and hold
#                            slack >= 0 at slow and fast, feed-through <= 8 ns at both corners
#                            where the block has one, every port but a clock with a maximum and a minimum delay
# The routed netlist's variable PNR_NETLIST_<b> is set in the Makefile for every tests/<b>/test.mk.
BLOCKS ?= kite_jtag kite_irqmon kite_lockstep kite_scrub kite_subsys
BLOCKS_PENDING ?=
# A companion block's mutant table holds this many mutants of each class (control, data).
BLOCK_MUTANTS_PER_CLASS := 10
# The blocks whose test binaries get coverage compiled in. Coverage slows a long simulation
# several times over, so CI names only the blocks whose coverage-<b> it runs; a binary built
# without it makes coverage-<b> fail, never pass.
COV_BLOCKS ?= $(BLOCKS) $(BLOCKS_PENDING)
kite_subsys_EXTRA_INCLUDES := rtl rtl/kite_scrub rtl/kite_jtag rtl/kite_lockstep rtl/kite_irqmon
# The stack's core-to-RAM path (guard, decode, scrubber in series) against the 8 ns port budget,
# reported by synth-kite_subsys beside the worst feed-through (<b>_NAMED_PATH: name|from|to|ns).
kite_subsys_NAMED_PATH := core to RAM|s_core_*|m_ram_*|8

BLOCK_INCLUDE_DIRS = rtl/$(1) $(wildcard rtl/common) $($(1)_EXTRA_INCLUDES)
BLOCK_INCLUDES = $(addprefix -I,$(call BLOCK_INCLUDE_DIRS,$(1)))
COV_BLOCK_LINE_MIN := 90
COV_BLOCK_BRANCH_MIN := 90
FLOW_LIB_DIR = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib
# The kit's cell models for a block's gate-level test.
GATE_CELL_SRCS = $(PNR_CELL_MODELS)/primitives.v $(PNR_CELL_MODELS)/sky130_fd_sc_hd.v
# The block's candidate lines for the mutant draw: the guard's grep on the block's own RTL.
BLOCK_MUTANTS_CANDIDATES = $(subst grep -nE,grep -HnE,$(subst rtl/*.v,rtl/$(1)/*.v,$(MUTANTS_CANDIDATES)))

define BLOCK_RULES
.PHONY: lint-$(1) elab-$(1) test-$(1) formal-$(1) coverage-$(1) mutants-$(1) mutants-draw-$(1) \
	pnr-$(1) pnr-flow-$(1) pnr-check-$(1) cov-clear-$(1) cov-test-$(1)
lint-$(1):
	@test -s rtl/$(1)/$(1).f || { echo "lint-$(1): FAIL, no rtl/$(1)/$(1).f"; exit 1; }
	@test -s rtl/$(1)/sva/$(1)_sva.f || { echo "lint-$(1): FAIL, no rtl/$(1)/sva/$(1)_sva.f"; exit 1; }
	$(VERILATOR) --lint-only -Wall $(call BLOCK_INCLUDES,$(1)) --top-module $(1) $$$$(cat rtl/$(1)/$(1).f)
	$(VERILATOR) --lint-only -Wall --assert $(call BLOCK_INCLUDES,$(1)) --top-module $(1) \
		$$$$(cat rtl/$(1)/$(1).f) $$$$(cat rtl/$(1)/sva/$(1)_sva.f)
	$(SLANG) -q $(call BLOCK_INCLUDES,$(1)) --top $(1) $$$$(cat rtl/$(1)/$(1).f)
	$(SLANG) -q $(call BLOCK_INCLUDES,$(1)) --top $(1) $$$$(cat rtl/$(1)/$(1).f) $$$$(cat rtl/$(1)/sva/$(1)_sva.f)
	@status=0; for file in $$$$(cat rtl/$(1)/$(1).f rtl/$(1)/sva/$(1)_sva.f) \
		$$(wildcard rtl/$(1)/*.vh rtl/$(1)/sva/*.svh rtl/common/*.vh); do \
		$(VERIBLE_FORMAT) --verify $$$$file || { echo "lint-$(1): $$$$file needs formatting"; status=1; }; \
	done; exit $$$$status

elab-$(1):
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp KG_ELAB_TOP=$(1) KG_ELAB_LIST=rtl/$(1)/$(1).f KG_ELAB_INCLUDES="$(call BLOCK_INCLUDE_DIRS,$(1))" \
		$(YOSYS) -q -l $(BUILD)/elab/$(1).log -c scripts/elab.tcl

# The files of the conventions above can be named elsewhere on the command line
# (<b>_COV_EXCLUSIONS, <b>_SBY_FILES, <b>_MUTANTS_TABLE), for development runs only.
# Build once: the block's test runs write their counts under $(COV_DIR)/$(1)/data; a run of
# test-$(1) empties it first, and cov-test-$(1) marks a run that passed.
test-$(1): export KG_COV_DIR = $(abspath $(COV_DIR)/$(1)/data)
test-$(1): cov-clear-$(1)
cov-clear-$(1):
	@rm -rf $(COV_DIR)/$(1)/data $(COV_DIR)/$(1)/data.done && mkdir -p $(COV_DIR)/$(1)/data
cov-test-$(1): test-$(1)
	@touch $(COV_DIR)/$(1)/data.done
$(COV_DIR)/$(1)/data.done: $$($(1)_COV_BINS)
	@echo "coverage-$(1): no current data of test-$(1), running it"
	@$(MAKE) --no-print-directory cov-test-$(1)

$(1)_COV_EXCLUSIONS ?= tests/$(1)/coverage_exclusions.txt
coverage-$(1):
	@test -n "$$(strip $$($(1)_COV_BINS))" || { echo "coverage-$(1): FAIL, tests/$(1)/test.mk sets no $(1)_COV_BINS"; exit 1; }
	@test -f $$($(1)_COV_EXCLUSIONS) || { echo "coverage-$(1): FAIL, no $$($(1)_COV_EXCLUSIONS)"; exit 1; }
	@test -s rtl/$(1)/$(1).f || { echo "coverage-$(1): FAIL, no rtl/$(1)/$(1).f"; exit 1; }
	@command -v verilator_coverage > /dev/null || { echo "coverage-$(1): FAIL, verilator_coverage not found"; exit 1; }
	@$(MAKE) --no-print-directory $(COV_DIR)/$(1)/data.done
	@for bin in $$($(1)_COV_BINS); do \
		grep -qs '^VM_COVERAGE = 1' $$$$(dirname $$$$bin)/*_classes.mk || \
			{ echo "coverage-$(1): FAIL, $$$$bin was built without coverage (remove it to rebuild)"; exit 1; }; \
	done
	@known="$$(foreach test,$$($(1)_COV_KNOWN),$$(lastword $$(subst :, ,$$(test))))"; \
	files=$$$$(find $(COV_DIR)/$(1)/data -name '*.dat' | sort | while read -r file; do \
		name=$$$$(basename $$$$file | sed -E 's/_[0-9]+_[0-9]+\.dat$$$$//'); \
		case " $$$$known " in *" $$$$name "*) ;; *) echo $$$$file;; esac; done); \
	[ -n "$$$$files" ] || { echo "coverage-$(1): FAIL, test-$(1) wrote no coverage data"; exit 1; }; \
	[ -z "$$$$known" ] || echo "coverage-$(1): known-issue tests not counted: $$$$known"; \
	echo "coverage-$(1): $$$$(echo $$$$files | wc -w) data files of test-$(1)"; \
	verilator_coverage --write $(COV_DIR)/$(1)/coverage.dat $$$$files
	verilator_coverage --write-info $(COV_DIR)/$(1)/coverage.info $(COV_DIR)/$(1)/coverage.dat
	@rm -rf $(COV_DIR)/$(1)/annotate
	verilator_coverage --annotate $(COV_DIR)/$(1)/annotate --annotate-min 1 $(COV_DIR)/$(1)/coverage.dat > /dev/null
	@rtl=$$$$(grep -E '^rtl/$(1)/' rtl/$(1)/$(1).f); \
	cover=$$$$(grep -E '^rtl/$(1)/' rtl/$(1)/sva/$(1)_sva.f; printf '%s\n' $$($(1)_COV_COVER)); \
	[ -n "$$$$rtl" ] || { echo "coverage-$(1): FAIL, no file of rtl/$(1)/ in rtl/$(1)/$(1).f"; exit 1; }; \
	[ -n "$$$$cover" ] || { echo "coverage-$(1): FAIL, no checker or cover file"; exit 1; }; \
	python3 tests/coverage/cov_report.py --data $(COV_DIR)/$(1)/coverage.dat --info $(COV_DIR)/$(1)/coverage.info \
		--rtl $$$$rtl --scope "rtl/$(1)/" --exclude $$($(1)_COV_EXCLUSIONS) \
		--cover-files $$$$cover --cover-prefix c_ \
		--line-min $(COV_BLOCK_LINE_MIN) --branch-min $(COV_BLOCK_BRANCH_MIN)

$(1)_SBY_FILES ?= $$(wildcard formal/$(1)/*.sby)
$(1)_MUTANTS_TABLE ?= tests/$(1)/mutants.tsv
formal-$(1):
	@for tool in $(SBY) $(YOSYS) yosys-abc yices-smt2 python3; do \
		command -v $$$$tool >/dev/null || { echo "formal-$(1): FAIL: $$$$tool not found"; exit 1; }; \
	done
	@test -n "$$(strip $$($(1)_SBY_FILES))" || { echo "formal-$(1): FAIL, no formal/$(1)/*.sby"; exit 1; }
	@rm -rf $(BUILD)/formal/$(1) && mkdir -p $(BUILD)/formal/$(1)
	@python3 scripts/sby_tasks.py $$($(1)_SBY_FILES) > $(BUILD)/formal/$(1)/tasks.txt \
		|| { echo "formal-$(1): FAIL, cannot read the task lists"; exit 1; }
	@xargs -P $(JOBS) -L 1 sh -c 'name=$$$$(basename $$$$0 .sby)$$$${1:+_$$$$1}; \
		echo "formal-$(1): proving $$$$name"; \
		$(SBY) -f -d $(BUILD)/formal/$(1)/$$$$name $$$$0 $$$$1 > $(BUILD)/formal/$(1)/$$$$name.log 2>&1; exit 0' \
		< $(BUILD)/formal/$(1)/tasks.txt
	@status=0; while read -r file task; do \
		name=$$$$(basename $$$$file .sby)$$$${task:+_$$$$task}; \
		result=$$$$(cut -d' ' -f1 $(BUILD)/formal/$(1)/$$$$name/status 2>/dev/null); \
		seconds=$$$$(cut -d' ' -f3 $(BUILD)/formal/$(1)/$$$$name/status 2>/dev/null); \
		if [ "$$$$result" = PASS ]; then echo "formal-$(1): PASS $$$$name ($$$${seconds}s)"; \
		else echo "formal-$(1): FAIL $$$$name ($$$${result:-no result}, log $(BUILD)/formal/$(1)/$$$$name.log)"; status=1; fi; \
	done < $(BUILD)/formal/$(1)/tasks.txt; exit $$$$status

mutants-$(1):
	@test -s $$($(1)_MUTANTS_TABLE) || { echo "mutants-$(1): FAIL, no $$($(1)_MUTANTS_TABLE)"; exit 1; }
	python3 tests/mutants/run_mutants.py --table $$($(1)_MUTANTS_TABLE) --work $(BUILD)/mutants-$(1) \
		--block $(1) --per-class $(BLOCK_MUTANTS_PER_CLASS) --jobs $(JOBS) --timeout $(MUTANTS_TIMEOUT) --test-timeout $(MUTANTS_TEST_TIMEOUT)

mutants-draw-$(1):
	@test -s $$($(1)_MUTANTS_TABLE) || { echo "mutants-draw-$(1): FAIL, no $$($(1)_MUTANTS_TABLE)"; exit 1; }
	@seed=$$$$(sed -n 's/^# Draw seed: *\([^ ]*\).*/\1/p' $$($(1)_MUTANTS_TABLE) | head -n 1); \
	[ -n "$$$$seed" ] || { echo "mutants-draw-$(1): FAIL, no '# Draw seed:' line in $$($(1)_MUTANTS_TABLE)"; exit 1; }; \
	$(call BLOCK_MUTANTS_CANDIDATES,$(1)) | shuf --random-source=<(yes $$$$seed) | nl

# The stock flow to a routed block, then its layout checks and its gate-level test.
PNR_DIR_$(1) = $(BUILD)/pnr-$(1)
PNR_RESULTS_$(1) = $$(PNR_DIR_$(1))/results/sky130hd/$(1)/base
PNR_REPORTS_$(1) = $$(PNR_DIR_$(1))/reports/sky130hd/$(1)/base
PNR_LOGS_$(1) = $$(PNR_DIR_$(1))/logs/sky130hd/$(1)/base
# PNR_NETLIST_$(1), $$(PNR_RESULTS_$(1))/6_final.v, is set in the Makefile, before the fragments.
pnr-$(1):
	@start=$$$$(date +%s); $(MAKE) --no-print-directory pnr-flow-$(1) || exit 1; status=0; \
	$(MAKE) --no-print-directory pnr-check-$(1) || status=1; \
	if [ -z "$$(strip $$($(1)_GATE_TEST))" ]; then echo "pnr-$(1): FAIL, tests/$(1)/test.mk sets no $(1)_GATE_TEST"; status=1; \
	else $(MAKE) --no-print-directory $$($(1)_GATE_TEST) || status=1; fi; \
	echo "pnr-$(1): $$$$([ $$$$status = 0 ] && echo PASS || echo FAIL), $$$$(( $$$$(date +%s) - start )) s"; \
	exit $$$$status

pnr-flow-$(1):
	@test -n "$(FLOW_HOME)" || { echo "pnr-$(1): FLOW_HOME is not set"; exit 1; }
	@test -n "$(PDK_ROOT)" || { echo "pnr-$(1): PDK_ROOT is not set"; exit 1; }
	@test -s flow/$(1)/config.mk || { echo "pnr-$(1): FAIL, no flow/$(1)/config.mk"; exit 1; }
	mkdir -p $$(PNR_DIR_$(1))
	TMPDIR=/tmp $(MAKE) -C $$(PNR_DIR_$(1)) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/$(1)/config.mk \
		KG_ROOT=$(CURDIR) KG_EXTRA_INCLUDES="$(addprefix $(CURDIR)/,$($(1)_EXTRA_INCLUDES))" \
		WORK_HOME=$(CURDIR)/$$(PNR_DIR_$(1)) NUM_CORES=$(JOBS) finish

pnr-check-$(1):
	@for file in $$(PNR_RESULTS_$(1))/6_final.odb $$(PNR_RESULTS_$(1))/6_final.sdc $$(PNR_RESULTS_$(1))/6_final.spef \
		$$(PNR_LOGS_$(1))/5_2_route.json $$(PNR_REPORTS_$(1))/synth_stat.txt; do \
		test -s $$$$file || { echo "pnr-check-$(1): FAIL, missing $$$$file"; exit 1; }; done
	KG_ODB=$$(PNR_RESULTS_$(1))/6_final.odb KG_SDC=$$(PNR_RESULTS_$(1))/6_final.sdc KG_SPEF=$$(PNR_RESULTS_$(1))/6_final.spef \
		KG_SLOW_LIB=$(FLOW_LIB_DIR)/sky130_fd_sc_hd__ss_100C_1v60.lib \
		KG_FAST_LIB=$(FLOW_LIB_DIR)/sky130_fd_sc_hd__ff_n40C_1v95.lib \
		openroad -exit -no_init -no_splash flow/signoff_sta.tcl > $$(PNR_DIR_$(1))/signoff.log 2>&1 \
		|| { tail -n 20 $$(PNR_DIR_$(1))/signoff.log; echo "pnr-check-$(1): FAIL, sign-off sta did not finish"; exit 1; }
	@# A hierarchical synthesis lists each kept module first and the whole design last.
	@drc=$$$$(sed -n 's/.*"detailedroute__route__drc_errors": *\([0-9][0-9]*\).*/\1/p' $$(PNR_LOGS_$(1))/5_2_route.json | tail -n 1); \
	cells=$$$$(sed -n 's/^ *\([0-9][0-9]*\) *[0-9.E+]* *cells$$$$/\1/p' $$(PNR_REPORTS_$(1))/synth_stat.txt | tail -n 1); \
	test -n "$$$$drc" || { echo "pnr-check-$(1): FAIL, no router DRC count in 5_2_route.json"; exit 1; }; \
	test -n "$$$$cells" || { echo "pnr-check-$(1): FAIL, no cell count in synth_stat.txt"; exit 1; }; \
	echo "FIGURE synthesized cells $$$$cells"; \
	echo "FIGURE router DRC violations $$$$drc (target 0)"; \
	grep '^FIGURE\|^FAIL\|^PATH\|^PORTS' $$(PNR_DIR_$(1))/signoff.log; \
	status=0; [ "$$$$drc" = 0 ] || status=1; \
	grep -q '^FAIL' $$(PNR_DIR_$(1))/signoff.log && status=1; \
	grep -q '^SIGNOFF DONE' $$(PNR_DIR_$(1))/signoff.log || { echo "pnr-check-$(1): FAIL, sign-off log incomplete"; status=1; }; \
	[ $$$$status = 0 ] && echo "pnr-check-$(1): PASS" || echo "pnr-check-$(1): FAIL (log: $$(PNR_DIR_$(1))/signoff.log)"; \
	exit $$$$status

endef

# Coverage compiled into a block's test binary: its top module from its name, V<top>.
define BLOCK_COV_BIN_RULE
$(1): VL_SIM_COV = $$(call VL_COV,$(patsubst V%,%,$(notdir $(1))))
$(1): $(COV_HOOK)
endef

$(foreach block,$(BLOCKS) $(BLOCKS_PENDING),$(eval $(call BLOCK_RULES,$(block))))
define SYNTH_RULES
.PHONY: synth-$(1)
# The stock flow through floorplan, then per-corner timing of the floorplan
# database (data pins only: resets are not yet buffered there).
synth-$(1):
	@test -n "$(FLOW_HOME)" || { echo "synth-$(1): FLOW_HOME is not set"; exit 1; }
	@test -n "$(PDK_ROOT)" || { echo "synth-$(1): PDK_ROOT is not set"; exit 1; }
	mkdir -p $(BUILD)/flow/$(1)
	TMPDIR=/tmp $(MAKE) -C $(BUILD)/flow/$(1) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/$(or $($(1)_FLOW_CONFIG),flow/$(1)/config.mk) \
		KG_ROOT=$(CURDIR) KG_EXTRA_INCLUDES="$(addprefix $(CURDIR)/,$($(1)_EXTRA_INCLUDES))" \
		WORK_HOME=$(CURDIR)/$(BUILD)/flow/$(1) NUM_CORES=$(JOBS) floorplan
	KG_ODB=$(BUILD)/flow/$(1)/results/sky130hd/$(1)/base/2_floorplan.odb \
		KG_SDC=$(BUILD)/flow/$(1)/results/sky130hd/$(1)/base/2_floorplan.sdc \
		KG_STAT=$(BUILD)/flow/$(1)/reports/sky130hd/$(1)/base/synth_stat.txt \
		KG_SLOW_LIB=$(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib/sky130_fd_sc_hd__ss_100C_1v60.lib \
		KG_FAST_LIB=$(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib/sky130_fd_sc_hd__ff_n40C_1v95.lib \
		KG_NAMED_PATH="$($(1)_NAMED_PATH)" \
		openroad -exit -no_init -no_splash flow/floorplan_sta.tcl > $(BUILD)/flow/$(1)/floorplan_sta.log 2>&1 \
		|| { tail -n 20 $(BUILD)/flow/$(1)/floorplan_sta.log; echo "synth-$(1): FAIL, sta did not finish"; exit 1; }
	@grep '^FIGURE\|^FAIL\|^PATH' $(BUILD)/flow/$(1)/floorplan_sta.log; \
	grep -q '^STA DONE' $(BUILD)/flow/$(1)/floorplan_sta.log || { echo "synth-$(1): FAIL, log incomplete"; exit 1; }; \
	! grep -q '^FAIL' $(BUILD)/flow/$(1)/floorplan_sta.log && echo "synth-$(1): PASS" || { echo "synth-$(1): FAIL"; exit 1; }
endef
# The guard takes the same floorplan timing, with its own flow settings; its named path is the
# core path to m_mem_we against the specification's floorplan target (Timing and implementation).
kite_guard_FLOW_CONFIG := flow/config.mk
kite_guard_NAMED_PATH := core to m_mem_we|s_core_*|m_mem_we*|5.5
$(foreach block,kite_guard $(BLOCKS) $(BLOCKS_PENDING),$(eval $(call SYNTH_RULES,$(block))))

$(foreach block,$(filter $(COV_BLOCKS),$(BLOCKS) $(BLOCKS_PENDING)),\
	$(foreach bin,$($(block)_COV_BINS),$(eval $(call BLOCK_COV_BIN_RULE,$(bin)))))
