# kg_dbg_port unit test: full-size ports with protection, and a narrow variant whose
# whole RAM is protected.

UNIT_TESTS += kg_dbg_port kg_dbg_port_narrow

kg_dbg_port_SVA ?= rtl/sva/kg_dbg_port_sva.sv
kg_dbg_port_SRCS = rtl/kg_dbg_port.v rtl/kg_req_classify.v $(kg_dbg_port_SVA)
kg_dbg_port_CPP = tests/unit/kg_dbg_port/tb_kg_dbg_port.cpp
kg_dbg_port_VFLAGS = -GPROTECT_TOP=256
kg_dbg_port_ARGS = --addr-w 30 --ram-bytes-log2 13 --protect-top 256 --seed 31 \
	+verilator+rand+reset+2 +verilator+seed+31

kg_dbg_port_narrow_SVA ?= $(kg_dbg_port_SVA)
kg_dbg_port_narrow_TOP = kg_dbg_port
kg_dbg_port_narrow_SRCS = $(filter-out $(kg_dbg_port_SVA),$(kg_dbg_port_SRCS)) $(kg_dbg_port_narrow_SVA)
kg_dbg_port_narrow_CPP = $(kg_dbg_port_CPP)
kg_dbg_port_narrow_VFLAGS = -GADDR_W=16 -GRAM_BYTES_LOG2=6 -GPROTECT_TOP=16
kg_dbg_port_narrow_ARGS = --addr-w 16 --ram-bytes-log2 6 --protect-top 16 --seed 47 \
	+verilator+rand+reset+2 +verilator+seed+47
