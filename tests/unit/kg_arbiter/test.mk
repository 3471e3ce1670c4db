# kg_arbiter: default address width, and a narrow one for the record's zero extension.
KG_ARBITER_CPP := tests/unit/kg_arbiter/tb_kg_arbiter.cpp
# Random initial state: lock, owner and data-phase flags must not be relied on before reset.
KG_ARBITER_ARGS := +verilator+rand+reset+2 +verilator+seed+5
kg_arbiter_SVA ?= rtl/sva/kg_arbiter_sva.sv

UNIT_TESTS += kg_arbiter
kg_arbiter_SRCS = rtl/kg_arbiter.v $(kg_arbiter_SVA)
kg_arbiter_CPP = $(KG_ARBITER_CPP)
kg_arbiter_ARGS = $(KG_ARBITER_ARGS)

UNIT_TESTS += kg_arbiter_aw16
kg_arbiter_aw16_SVA ?= $(kg_arbiter_SVA)
kg_arbiter_aw16_TOP = kg_arbiter
kg_arbiter_aw16_SRCS = rtl/kg_arbiter.v $(kg_arbiter_aw16_SVA)
kg_arbiter_aw16_CPP = $(KG_ARBITER_CPP)
kg_arbiter_aw16_ARGS = $(KG_ARBITER_ARGS)
kg_arbiter_aw16_VFLAGS = -GADDR_W=16 -CFLAGS -DTB_ADDR_W=16
