# kg_counters: the five event counters. VPI loads a counter near its top so that saturation
# is reached in a few cycles; the unit's bound checker is compiled in.
kg_counters_SVA ?= rtl/sva/kg_counters_sva.sv

UNIT_TESTS += kg_counters
kg_counters_SRCS = rtl/kg_counters.v $(kg_counters_SVA)
kg_counters_CPP = tests/unit/kg_counters/tb_kg_counters.cpp
kg_counters_VFLAGS = --vpi --public-flat-rw
# Random initial state: the counters must not be relied on before the first reset.
kg_counters_ARGS = +verilator+rand+reset+2 +verilator+seed+17
