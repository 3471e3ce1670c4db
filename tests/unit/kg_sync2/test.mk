# kg_sync2: the boot_done synchronizer. The checker file list has no checker for it, so none
# is bound unless one is named here.
kg_sync2_SVA ?=

UNIT_TESTS += kg_sync2
kg_sync2_SRCS = rtl/kg_sync2.v $(kg_sync2_SVA)
kg_sync2_CPP = tests/unit/kg_sync2/tb_kg_sync2.cpp
# Random initial state: the flops must not be relied on before the first reset.
kg_sync2_ARGS = +verilator+rand+reset+2 +verilator+seed+3
