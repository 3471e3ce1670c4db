# kg_watch: default address width, and a narrow one for the address compare's top bits, with
# the unit's bound checker.
KG_WATCH_CPP := tests/unit/kg_watch/tb_kg_watch.cpp
# Random initial state: the hit flags must not be relied on before the first reset.
KG_WATCH_ARGS := +verilator+rand+reset+2 +verilator+seed+13
kg_watch_SVA ?= rtl/sva/kg_watch_sva.sv

UNIT_TESTS += kg_watch
kg_watch_SRCS = rtl/kg_watch.v $(kg_watch_SVA)
kg_watch_CPP = $(KG_WATCH_CPP)
kg_watch_ARGS = $(KG_WATCH_ARGS)

UNIT_TESTS += kg_watch_aw16
kg_watch_aw16_SVA ?= $(kg_watch_SVA)
kg_watch_aw16_TOP = kg_watch
kg_watch_aw16_SRCS = rtl/kg_watch.v $(kg_watch_aw16_SVA)
kg_watch_aw16_CPP = $(KG_WATCH_CPP)
kg_watch_aw16_ARGS = $(KG_WATCH_ARGS)
kg_watch_aw16_VFLAGS = -GADDR_W=16 -CFLAGS -DTB_ADDR_W=16
