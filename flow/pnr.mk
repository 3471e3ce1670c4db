# Layout with the OpenROAD flow; a release step, not part of CI.
.PHONY: pnr
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	mkdir -p $(BUILD)/pnr
	$(MAKE) -C $(BUILD)/pnr -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/flow/config.mk \
		KG_ROOT=$(CURDIR) WORK_HOME=$(CURDIR)/$(BUILD)/pnr NUM_CORES=$(JOBS)

