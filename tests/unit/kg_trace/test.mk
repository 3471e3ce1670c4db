# kg_trace unit test (with kg_trace_store) at the default depth and at depths 2 and 4.

UNIT_TESTS += kg_trace kg_trace_d2 kg_trace_d4

kg_trace_SVA ?= rtl/sva/kg_trace_sva.sv
kg_trace_SRCS = rtl/kg_trace.v rtl/kg_trace_store.v $(kg_trace_SVA)
kg_trace_CPP = tests/unit/kg_trace/tb_kg_trace.cpp
kg_trace_ARGS = --depth 32 --seed 101 +verilator+rand+reset+2 +verilator+seed+101

kg_trace_d2_SVA ?= $(kg_trace_SVA)
kg_trace_d2_TOP = kg_trace
kg_trace_d2_SRCS = $(filter-out $(kg_trace_SVA),$(kg_trace_SRCS)) $(kg_trace_d2_SVA)
kg_trace_d2_CPP = $(kg_trace_CPP)
kg_trace_d2_VFLAGS = -GTRACE_DEPTH=2
kg_trace_d2_ARGS = --depth 2 --seed 202 +verilator+rand+reset+2 +verilator+seed+202

kg_trace_d4_SVA ?= $(kg_trace_SVA)
kg_trace_d4_TOP = kg_trace
kg_trace_d4_SRCS = $(filter-out $(kg_trace_SVA),$(kg_trace_SRCS)) $(kg_trace_d4_SVA)
kg_trace_d4_CPP = $(kg_trace_CPP)
kg_trace_d4_VFLAGS = -GTRACE_DEPTH=4
kg_trace_d4_ARGS = --depth 4 --seed 404 +verilator+rand+reset+2 +verilator+seed+404
