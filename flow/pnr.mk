# Layout sign-off, a release step outside CI: the OpenROAD flow to a routed block,
# then route, DRC, per-corner timing and port-delay checks and the gate-level tests.
# The companion blocks' pnr-<block> (blocks.mk) reuse PNR_CELL_MODELS, GATE_CELL_FLAGS,
# GATE_VL_FLAGS and flow/signoff_sta.tcl.
PNR_DIR := $(BUILD)/pnr
PNR_RESULTS := $(PNR_DIR)/results/sky130hd/kite_guard/base
PNR_REPORTS := $(PNR_DIR)/reports/sky130hd/kite_guard/base
PNR_LOGS := $(PNR_DIR)/logs/sky130hd/kite_guard/base
PNR_LIB_DIR = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib
PNR_CELL_MODELS = $(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/verilog
PNR_NETLIST := $(PNR_RESULTS)/6_final.v
GATE_DIR := $(BUILD)/gate
# One top-level harness test on the netlist: the GCD routine with bring-up traffic
# and random grant latency exercises both masters, the checker and the arbiter.
GATE_TOP_TEST := gcd_dbg_latrand
# The kit's cell models in their zero-delay functional form.
GATE_CELL_FLAGS := -DFUNCTIONAL -DUNIT_DELAY=
# Verilator turns the kit's sequential primitives into blocking updates; once it
# inlines the cells into one clocked block they race (an enable flop takes its
# neighbour's new value at the same edge, so a shift chain skips stages and trace
# timestamps come out one cycle late). Kept as separate modules they do not, but
# Verilator's gate optimization can still let a flop read the new output of the
# flop that feeds it at the same edge (a two-flop synchronizer of dfxtp, dfrtp or
# dfstp cells then moves both stages at once), so it is off too.
GATE_VL_FLAGS := --timing -fno-inline -fno-gate -Wno-lint -Wno-style -Wno-UNOPTFLAT -Wno-TIMESCALEMOD

.PHONY: pnr pnr-flow pnr-check pnr-gate-top pnr-gate-x
pnr:
	@start=$$(date +%s); $(MAKE) --no-print-directory pnr-flow || exit 1; status=0; \
	$(MAKE) --no-print-directory pnr-check || status=1; \
	$(MAKE) --no-print-directory pnr-gate-top || status=1; \
	$(MAKE) --no-print-directory pnr-gate-x || status=1; \
	echo "pnr: $$([ $$status = 0 ] && echo PASS || echo FAIL), $$(( $$(date +%s) - start )) s"; \
	exit $$status

pnr-flow:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$(PDK_ROOT)" || { echo "pnr: PDK_ROOT is not set"; exit 1; }
	mkdir -p $(PNR_DIR)
	TMPDIR=/tmp $(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/config.mk \
		KG_ROOT=$(CURDIR) WORK_HOME=$(CURDIR)/$(PNR_DIR) NUM_CORES=$(JOBS) finish

# The flow's own figures: it reports timing merged over corners, so the corner
# figures and the port-delay check come from sta on the final database.
pnr-check:
	@for file in $(PNR_RESULTS)/6_final.odb $(PNR_RESULTS)/6_final.sdc $(PNR_RESULTS)/6_final.spef \
		$(PNR_LOGS)/5_2_route.json $(PNR_REPORTS)/synth_stat.txt; do \
		test -s $$file || { echo "pnr-check: FAIL, missing $$file"; exit 1; }; done
	KG_GUARD_FIGURES=1 KG_ODB=$(PNR_RESULTS)/6_final.odb KG_SDC=$(PNR_RESULTS)/6_final.sdc \
		KG_SPEF=$(PNR_RESULTS)/6_final.spef KG_SLOW_LIB=$(PNR_LIB_DIR)/sky130_fd_sc_hd__ss_100C_1v60.lib \
		KG_FAST_LIB=$(PNR_LIB_DIR)/sky130_fd_sc_hd__ff_n40C_1v95.lib \
		openroad -exit -no_init -no_splash flow/signoff_sta.tcl > $(PNR_DIR)/signoff.log 2>&1 \
		|| { tail -n 20 $(PNR_DIR)/signoff.log; echo "pnr-check: FAIL, sign-off sta did not finish"; exit 1; }
	@drc=$$(sed -n 's/.*"detailedroute__route__drc_errors": *\([0-9][0-9]*\).*/\1/p' $(PNR_LOGS)/5_2_route.json | tail -n 1); \
	cells=$$(sed -n 's/^ *\([0-9][0-9]*\) *[0-9.E+]* *cells$$/\1/p' $(PNR_REPORTS)/synth_stat.txt); \
	flops=$$(awk '/sky130_fd_sc_hd__(e|s|se)?df[a-z]*_/ {sum += $$1} END {print sum + 0}' \
		$(PNR_REPORTS)/synth_stat.txt); \
	test -n "$$drc" || { echo "pnr-check: FAIL, no router DRC count in 5_2_route.json"; exit 1; }; \
	test -n "$$cells" || { echo "pnr-check: FAIL, no cell count in synth_stat.txt"; exit 1; }; \
	echo "FIGURE synthesized cells $$cells (specification: well under 15000)"; \
	echo "FIGURE synthesized flops $$flops (specification: about 3300)"; \
	echo "FIGURE router DRC violations $$drc (target 0)"; \
	grep '^FIGURE\|^FAIL\|^PATH' $(PNR_DIR)/signoff.log; \
	status=0; [ "$$drc" = 0 ] || status=1; \
	grep -q '^FAIL' $(PNR_DIR)/signoff.log && status=1; \
	grep -q '^SIGNOFF DONE' $(PNR_DIR)/signoff.log || { echo "pnr-check: FAIL, sign-off log incomplete"; status=1; }; \
	[ $$status = 0 ] && echo "pnr-check: PASS" || echo "pnr-check: FAIL (log: $(PNR_DIR)/signoff.log)"; \
	exit $$status

# The routed netlist in the top-level harness, without the bound checkers (they
# bind to RTL internals that synthesis removes); random initial state as in make test.
$(GATE_DIR)/top/Vtop: $(PNR_NETLIST) $(TOP_CPP) $(wildcard tests/top/*.h) tests/model/kg_model.h
	@test -s $(PNR_CELL_MODELS)/sky130_fd_sc_hd.v || { echo "pnr-gate-top: no cell models in $(PNR_CELL_MODELS)"; exit 1; }
	@mkdir -p $(GATE_DIR)/top
	$(VERILATOR) $(VL_SIM_FLAGS) $(GATE_DIR)/top --top-module kite_guard -o Vtop \
		$(GATE_VL_FLAGS) $(GATE_CELL_FLAGS) \
		$(PNR_CELL_MODELS)/primitives.v $(PNR_CELL_MODELS)/sky130_fd_sc_hd.v $(PNR_NETLIST) \
		$(TOP_CPP) $(TOP_CFLAGS)

pnr-gate-top: $(GATE_DIR)/top/Vtop
	$(GATE_DIR)/top/Vtop --list | grep -qxF $(GATE_TOP_TEST) || { echo "pnr-gate-top: no test $(GATE_TOP_TEST)"; exit 1; }
	$(GATE_DIR)/top/Vtop $(GATE_TOP_TEST) $(TOP_RUN_ARGS) > $(GATE_DIR)/top/$(GATE_TOP_TEST).log 2>&1 \
		|| { tail -n 20 $(GATE_DIR)/top/$(GATE_TOP_TEST).log; echo "pnr-gate-top: FAIL"; exit 1; }
	grep -E '^(FIGURE|PASS)' $(GATE_DIR)/top/$(GATE_TOP_TEST).log

# The netlist from X in Icarus: every control output known once reset has acted.
pnr-gate-x: $(PNR_NETLIST)
	@test -s $(PNR_CELL_MODELS)/primitives.v || { echo "pnr-gate-x: no cell models in $(PNR_CELL_MODELS)"; exit 1; }
	@mkdir -p $(GATE_DIR)/x
	iverilog -g2005 -DFUNCTIONAL -DUNIT_DELAY='#1' -o $(GATE_DIR)/x/tb_reset_from_x \
		-s tb_reset_from_x tests/gate/tb_reset_from_x.v \
		$(PNR_CELL_MODELS)/primitives.v $(PNR_CELL_MODELS)/sky130_fd_sc_hd.v $(PNR_NETLIST)
	vvp -n $(GATE_DIR)/x/tb_reset_from_x > $(GATE_DIR)/x/tb_reset_from_x.log 2>&1; status=$$?; \
	cat $(GATE_DIR)/x/tb_reset_from_x.log; \
	[ $$status = 0 ] && grep -q '^PASS' $(GATE_DIR)/x/tb_reset_from_x.log \
		&& ! grep -q '^FAIL' $(GATE_DIR)/x/tb_reset_from_x.log
