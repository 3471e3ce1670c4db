# kg_watchdog: default TIMEOUT, the largest (count reaches 511) and the smallest.
KG_WATCHDOG_CPP := tests/unit/kg_watchdog/tb_kg_watchdog.cpp
# Random initial state: the count must not be relied on before the first reset.
KG_WATCHDOG_ARGS := +verilator+rand+reset+2 +verilator+seed+11
kg_watchdog_SVA ?= rtl/sva/kg_watchdog_sva.sv

UNIT_TESTS += kg_watchdog
kg_watchdog_SRCS = rtl/kg_watchdog.v $(kg_watchdog_SVA)
kg_watchdog_CPP = $(KG_WATCHDOG_CPP)
kg_watchdog_ARGS = $(KG_WATCHDOG_ARGS)

UNIT_TESTS += kg_watchdog_t511
kg_watchdog_t511_SVA ?= $(kg_watchdog_SVA)
kg_watchdog_t511_TOP = kg_watchdog
kg_watchdog_t511_SRCS = rtl/kg_watchdog.v $(kg_watchdog_t511_SVA)
kg_watchdog_t511_CPP = $(KG_WATCHDOG_CPP)
kg_watchdog_t511_ARGS = $(KG_WATCHDOG_ARGS)
kg_watchdog_t511_VFLAGS = -GTIMEOUT=511 -CFLAGS -DTB_TIMEOUT=511

UNIT_TESTS += kg_watchdog_t2
kg_watchdog_t2_SVA ?= $(kg_watchdog_SVA)
kg_watchdog_t2_TOP = kg_watchdog
kg_watchdog_t2_SRCS = rtl/kg_watchdog.v $(kg_watchdog_t2_SVA)
kg_watchdog_t2_CPP = $(KG_WATCHDOG_CPP)
kg_watchdog_t2_ARGS = $(KG_WATCHDOG_ARGS)
kg_watchdog_t2_VFLAGS = -GTIMEOUT=2 -CFLAGS -DTB_TIMEOUT=2
