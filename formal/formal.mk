# Formal proofs: SymbiYosys proves the key control properties unbounded (abc pdr);
# one PASS/FAIL line per proof, and any result other than PASS fails the target.
#
# Each property, its proof (sby file, task: assertion labels) and its concurrent twin in
# the bound checkers, which run in every Verilator simulation under --assert. The tasks
# named *_default run at the shipping PROTECT_TOP = 0, where the protected-write rule is
# constant; latency and cost run under the bring-up environment (a memory that grants every
# request in its cycle, a host that holds its request until s_dbg_grant and issues the next
# no earlier than the previous response), whose twins instead skip any window with an
# un-granted memory-port cycle:
#
#   no illegal enable pattern on m_mem_we
#       kite_guard safe, safe_default, safe_small: safe_we_legal
#                                                           kite_guard_sva a_top_mem_we_legal
#   no write on an aliased RAM address
#       kite_guard safe, safe_default, safe_small: safe_no_alias_write
#                                                           kite_guard_sva a_top_no_alias_write
#   no write into the protected region unless checked before protection armed
#       kite_guard safe, safe_default, safe_small: safe_no_protected_write
#                                                           kite_guard_sva a_top_no_protected_write
#   m_mem_we zero whenever m_mem_req is low
#       kite_guard safe, safe_default, safe_small: safe_we_zero_without_req
#                                                           kite_guard_sva a_top_mem_we_zero_without_req
#       kg_units arbiter: arbiter_we_zero_without_req       kg_arbiter_sva a_arbiter_we_zero_without_req
#   m_mem_req low in the abort cycle
#       kite_guard abort, abort_small: abort_no_req         kite_guard_sva a_top_abort_at_timeout
#       kg_units arbiter: arbiter_no_req_in_abort           kg_arbiter_sva a_arbiter_no_req_in_abort
#   s_core_pause == s_core_req & ~s_core_grant
#       kite_guard pause: pause_rule                        kite_guard_sva a_top_pause
#   abort exactly after TIMEOUT consecutive un-granted cycles (TIMEOUT 256; 2 in *_min, *_small)
#       kite_guard abort, abort_small: abort_exact, abort_wait_bound
#                                                           kite_guard_sva a_top_abort_at_timeout
#       kg_units watchdog, watchdog_min: watchdog_abort_exact, watchdog_count
#                                                           kg_watchdog_sva a_watchdog_abort_after_timeout,
#                                                           a_watchdog_no_early_abort,
#                                                           a_watchdog_abort_at_timeout, a_watchdog_count
#   memory-port request stable while un-granted, except abort and hold-break cycles (hold
#   break modelled from the core port: address, enables or a write's data changed, or the
#   request dropped), and a hold break forwarded with enables zero
#       kite_guard stable, stable_small: stable_port        kg_formal_twins_sva
#                                                           a_twin_port_stable_hold_break_read;
#                                                           without the enables-zero part:
#                                                           kite_guard_sva a_top_port_stable,
#                                                           kg_arbiter_sva a_arbiter_port_stable
#   a paused write whose data changed goes out with enables zero in that cycle (core owner)
#       kite_guard hold, hold_small: hold_data_break        kg_formal_twins_sva a_twin_hold_data_break
#                                                           (also kite_guard_sva a_top_data_break_no_write)
#   PROTOCOL charged once: a core record carries PROTOCOL exactly when its request began with
#   a hold break (a write's data change included; a paused read's data change is none) or a
#   pending drop
#       kite_guard hold, hold_small: hold_protocol_once     kg_formal_twins_sva a_twin_hold_protocol_once
#                                                           (also kite_guard_sva a_top_protocol_charged_once)
#   idle in every cycle from a reset edge until the first request with rst low
#       kite_guard idle: idle_until_request                 kg_formal_twins_sva a_twin_idle_until_request
#   idle at most 4 cycles after the first edge at which rst is sampled high
#       kite_guard idle: idle_within_bound                  kg_formal_twins_sva a_twin_idle_within_bound
#                                                           (kite_guard_sva a_top_idle_after_reset counts
#                                                           from the last reset edge instead)
#   bring-up RAM request of code NONE answered at most 3 cycles after its first s_dbg_req cycle
#       kite_guard latency: latency_bound                   kg_formal_twins_sva a_twin_dbg_latency
#   core paused only for an outstanding bring-up RAM request of code NONE, once per request
#       kite_guard cost: cost_in_access, cost_once          kg_formal_twins_sva a_twin_core_cost_in_access,
#                                                           a_twin_core_cost_once
#                                                           (kite_guard_sva a_top_core_cost,
#                                                           a_top_core_cost_once state it per dbg_done)
#   ownership never changes while un-granted
#       kg_units arbiter: arbiter_owner_locked, arbiter_locked_port
#                                                           kg_arbiter_sva a_arbiter_owner_locked
#   one bring-up response per accepted request; s_dbg_grant only with nothing outstanding
#       kg_units dbg_port: dbg_response_per_request, dbg_one_outstanding
#                                                           kg_dbg_port_sva a_dbg_port_response_per_request
#       kg_units dbg_port: dbg_grant_when_idle              kg_dbg_port_sva a_dbg_port_grant_when_idle
#   trace count never above TRACE_DEPTH; no trace write while frozen, from the second frozen
#   cycle (the first may copy the landing entry of the record kept at the freezing edge)
#   (TRACE_DEPTH 32 and 2); the frozen trace's read-out held (TRACE_DEPTH 2)
#       kg_units trace, trace_min: trace_count_bound        kg_trace_sva a_trace_count_bound
#       kg_units trace, trace_min: trace_no_write_frozen, trace_frozen_held
#                                                           kg_trace_sva a_trace_no_write_frozen,
#                                                           a_trace_frozen
#       kg_units trace_min: trace_readout_held              kg_trace_sva a_trace_no_write_frozen
#   fault (and fault_code) sticky until write-one-to-clear or reset
#       kg_units regs: regs_fault_sticky                    kg_regs_sva a_regs_fault_sticky,
#                                                           a_regs_fault_model
#   release 1.1: no write into a write-protect window, as the window stood when the request
#   was first checked (core first cycle, bring-up accept cycle), reaches m_mem_we
#       kite_guard window, window_small: window_no_write    kg_programmed_sva a_prog_no_window_write
#                                                           (owner-based form); the same form:
#                                                           kg_formal_twins_sva (kg_twins_1_1.svh)
#                                                           a_twin_window_no_write
#   release 1.1: the run-time timeout limit takes exactly the legal TIMEOUT_LIMIT writes (of the
#   register access; of the bring-up port itself in abort_port_small, TIMEOUT 4), the abort
#   comes when the count reaches the limit in force (a change while waiting included),
#   exactly at the programmed count when held through the wait, with no request in it
#       kite_guard abort, abort_small, abort_port_small: abort_limit_value, abort_exact,
#                                      abort_at_held_limit, abort_no_req
#                                                           kg_programmed_sva a_prog_limit,
#                                                           a_prog_abort_at_limit,
#                                                           a_prog_abort_exact, a_prog_abort_no_req;
#                                                           from the port: kg_formal_twins_sva
#                                                           (kg_twins_1_1.svh) a_twin_limit_value,
#                                                           a_twin_abort_at_limit,
#                                                           a_twin_abort_at_held_limit
#       kg_units watchdog_limit, watchdog_limit_small: limit_value, limit_count,
#                                      limit_abort_at_limit, limit_abort_exact, limit_in_range
#                                                           kg_programmed_sva a_prog_limit,
#                                                           a_prog_abort_at_limit, a_prog_abort_exact
#   release 1.1: the watch registers never change the access (two copies of the guard whose
#   watch register writes differ: memory port, core and bring-up handshakes equal)
#   (ADDR_W 16, RAM_BYTES_LOG2 10, TIMEOUT 17, TRACE_DEPTH 4, PROTECT_TOP 32 in watch_mid; the
#   smallest widths in watch_small)
#       kite_guard watch_mid, watch_small: watch_port_equal, watch_core_equal, watch_dbg_equal
#                                                           kg_formal_twins_sva (kg_twins_1_1.svh)
#                                                           a_twin_watch_port_unchanged, weaker:
#                                                           one copy, the port as the arbiter's
#                                                           function of the checked request
#
# kite_guard cover_small (bounded cover, smtbmc) reaches the abort with a grant in the same
# cycle, a bring-up TIMEOUT response, a blocked protected write, a protected write by a
# request checked before arming, a forwarded hold break, a paused write's data change
# forwarded with enables zero, a paused read's data change on the port, and the three
# cover_bu_* points;
# cover_bringup reaches those three under the bring-up environment at the proofs' parameters
# (a bring-up RAM access answered at the bound with the core requesting, a core pause for it,
# and the end of the idle window with rst low and no request since reset).
# kite_guard cover_1_1 (bounded cover, smtbmc, TIMEOUT 4) reaches a core and a bring-up write
# blocked by a window, a window enabled over a paused write that still goes out, an abort at a
# programmed limit below TIMEOUT and one after a change while waiting, and a watch hit;
# watch_cover reaches two copies whose watch hits differ.

SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_TOP_TASKS := safe safe_default pause abort stable hold idle latency cost safe_small abort_small \
	stable_small hold_small cover_small cover_bringup abort_port_small window window_small \
	watch_mid watch_small \
	cover_1_1 watch_cover
FORMAL_UNIT_TASKS := watchdog watchdog_min watchdog_limit watchdog_limit_small arbiter dbg_port \
	trace trace_min regs
FORMAL_PROOFS := $(addprefix kite_guard_,$(FORMAL_TOP_TASKS)) $(addprefix kg_units_,$(FORMAL_UNIT_TASKS))
FORMAL_SRCS := $(RTL_SRCS) rtl/kg_defs.vh $(wildcard formal/*.sv formal/*.sby)

.PHONY: formal formal-proofs
formal:
	@for tool in $(SBY) $(YOSYS) yosys-abc yices-smt2; do \
		command -v $$tool >/dev/null || { echo "formal: FAIL: $$tool not found"; exit 1; }; \
	done
	@rm -rf $(FORMAL_DIR) && mkdir -p $(FORMAL_DIR)
	@$(MAKE) --no-print-directory -j $(JOBS) formal-proofs
	@status=0; for proof in $(FORMAL_PROOFS); do \
		result=$$(cut -d' ' -f1 $(FORMAL_DIR)/$$proof/status 2>/dev/null); \
		seconds=$$(cut -d' ' -f3 $(FORMAL_DIR)/$$proof/status 2>/dev/null); \
		if [ "$$result" = PASS ]; then \
			echo "formal: PASS $$proof ($${seconds}s)"; \
		else \
			echo "formal: FAIL $$proof ($${result:-no result}, log $(FORMAL_DIR)/$$proof.log)"; \
			status=1; \
		fi; \
	done; exit $$status

formal-proofs: $(addprefix $(FORMAL_DIR)/,$(addsuffix /status,$(FORMAL_PROOFS)))

# A proof that fails or cannot run leaves a status other than PASS (or none), which the
# summary above reports as FAIL; the recipe itself goes on so every proof gets its line.
$(FORMAL_DIR)/kite_guard_%/status: $(FORMAL_SRCS)
	@echo "formal: proving kite_guard $*"
	@$(SBY) -f -d $(FORMAL_DIR)/kite_guard_$* formal/kite_guard.sby $* > $(FORMAL_DIR)/kite_guard_$*.log 2>&1 || true

$(FORMAL_DIR)/kg_units_%/status: $(FORMAL_SRCS)
	@echo "formal: proving kg_units $*"
	@$(SBY) -f -d $(FORMAL_DIR)/kg_units_$* formal/kg_units.sby $* > $(FORMAL_DIR)/kg_units_$*.log 2>&1 || true
