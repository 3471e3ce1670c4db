# kg_regs unit test at the default parameters and at a variant parameter set.

UNIT_TESTS += kg_regs kg_regs_variant

kg_regs_SVA ?= rtl/sva/kg_regs_sva.sv
kg_regs_SRCS = rtl/kg_regs.v $(kg_regs_SVA)
kg_regs_CPP = tests/unit/kg_regs/tb_kg_regs.cpp
kg_regs_ARGS = --addr-w 30 --ram-bytes-log2 13 --timeout 256 --trace-depth 32 --protect-top 0 --seed 61 \
	+verilator+rand+reset+2 +verilator+seed+61

kg_regs_variant_SVA ?= $(kg_regs_SVA)
kg_regs_variant_TOP = kg_regs
kg_regs_variant_SRCS = $(filter-out $(kg_regs_SVA),$(kg_regs_SRCS)) $(kg_regs_variant_SVA)
kg_regs_variant_CPP = $(kg_regs_CPP)
kg_regs_variant_VFLAGS = -GADDR_W=20 -GRAM_BYTES_LOG2=10 -GTIMEOUT=37 -GTRACE_DEPTH=4 -GPROTECT_TOP=17
kg_regs_variant_ARGS = --addr-w 20 --ram-bytes-log2 10 --timeout 37 --trace-depth 4 --protect-top 17 --seed 67 \
	+verilator+rand+reset+2 +verilator+seed+67
