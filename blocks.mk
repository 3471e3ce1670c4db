# Companion blocks: lint, elaboration and floorplan timing of each block on its own.
# A block <b> has rtl/<b>/<b>.f (its RTL, shared cells of rtl/common/ included),
# rtl/<b>/sva/<b>_sva.f (its bound checkers), tests/<b>/test.mk (defines test-<b>)
# and flow/<b>/ (config.mk, constraint.sdc). A block joins BLOCKS once its RTL lands.
BLOCKS ?= kite_jtag kite_irqmon kite_lockstep kite_scrub

BLOCK_INCLUDES = -Irtl/$(1) $(if $(wildcard rtl/common),-Irtl/common)

define BLOCK_RULES
.PHONY: lint-$(1) elab-$(1) test-$(1) synth-$(1)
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
	TMPDIR=/tmp KG_ELAB_TOP=$(1) KG_ELAB_LIST=rtl/$(1)/$(1).f KG_ELAB_INCLUDES="rtl/$(1) $(wildcard rtl/common)" \
		$(YOSYS) -q -l $(BUILD)/elab/$(1).log -c scripts/elab.tcl

# The stock flow through floorplan, then per-corner timing of the floorplan
# database (data pins only: resets are not yet buffered there).
synth-$(1):
	@test -n "$(FLOW_HOME)" || { echo "synth-$(1): FLOW_HOME is not set"; exit 1; }
	@test -n "$(PDK_ROOT)" || { echo "synth-$(1): PDK_ROOT is not set"; exit 1; }
	mkdir -p $(BUILD)/flow/$(1)
	TMPDIR=/tmp $(MAKE) -C $(BUILD)/flow/$(1) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/$(1)/config.mk \
		KG_ROOT=$(CURDIR) WORK_HOME=$(CURDIR)/$(BUILD)/flow/$(1) NUM_CORES=$(JOBS) floorplan
	KG_ODB=$(BUILD)/flow/$(1)/results/sky130hd/$(1)/base/2_floorplan.odb \
		KG_SDC=$(BUILD)/flow/$(1)/results/sky130hd/$(1)/base/2_floorplan.sdc \
		KG_STAT=$(BUILD)/flow/$(1)/reports/sky130hd/$(1)/base/synth_stat.txt \
		KG_SLOW_LIB=$(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib/sky130_fd_sc_hd__ss_100C_1v60.lib \
		KG_FAST_LIB=$(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib/sky130_fd_sc_hd__ff_n40C_1v95.lib \
		openroad -exit -no_init -no_splash flow/floorplan_sta.tcl > $(BUILD)/flow/$(1)/floorplan_sta.log 2>&1 \
		|| { tail -n 20 $(BUILD)/flow/$(1)/floorplan_sta.log; echo "synth-$(1): FAIL, sta did not finish"; exit 1; }
	@grep '^FIGURE\|^FAIL\|^PATH' $(BUILD)/flow/$(1)/floorplan_sta.log; \
	grep -q '^STA DONE' $(BUILD)/flow/$(1)/floorplan_sta.log || { echo "synth-$(1): FAIL, log incomplete"; exit 1; }; \
	! grep -q '^FAIL' $(BUILD)/flow/$(1)/floorplan_sta.log && echo "synth-$(1): PASS" || { echo "synth-$(1): FAIL"; exit 1; }
endef
$(foreach block,$(BLOCKS) $(BLOCKS_PENDING),$(eval $(call BLOCK_RULES,$(block))))
