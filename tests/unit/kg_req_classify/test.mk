# kg_req_classify: default parameters, a small RAM with protection, and the smallest legal build.
KG_REQ_CLASSIFY_CPP := tests/unit/kg_req_classify/tb_kg_req_classify.cpp
kg_req_classify_SVA ?= rtl/sva/kg_req_classify_sva.sv

UNIT_TESTS += kg_req_classify
kg_req_classify_SRCS = rtl/kg_req_classify.v $(kg_req_classify_SVA)
kg_req_classify_CPP = $(KG_REQ_CLASSIFY_CPP)

# Variant parameters go to Verilator (-G) and to the model (-D) from one list.
UNIT_TESTS += kg_req_classify_small
kg_req_classify_small_SVA ?= $(kg_req_classify_SVA)
kg_req_classify_small_PARAMS := ADDR_W=16 RAM_BYTES_LOG2=8 PROTECT_TOP=20
kg_req_classify_small_TOP = kg_req_classify
kg_req_classify_small_SRCS = rtl/kg_req_classify.v $(kg_req_classify_small_SVA)
kg_req_classify_small_CPP = $(KG_REQ_CLASSIFY_CPP)
kg_req_classify_small_VFLAGS = $(addprefix -G,$(kg_req_classify_small_PARAMS)) \
	$(addprefix -CFLAGS -DTB_,$(kg_req_classify_small_PARAMS))

# Smallest legal parameters, every RAM word protected.
UNIT_TESTS += kg_req_classify_min
kg_req_classify_min_SVA ?= $(kg_req_classify_SVA)
kg_req_classify_min_PARAMS := ADDR_W=12 RAM_BYTES_LOG2=4 PROTECT_TOP=4
kg_req_classify_min_TOP = kg_req_classify
kg_req_classify_min_SRCS = rtl/kg_req_classify.v $(kg_req_classify_min_SVA)
kg_req_classify_min_CPP = $(KG_REQ_CLASSIFY_CPP)
kg_req_classify_min_VFLAGS = $(addprefix -G,$(kg_req_classify_min_PARAMS)) \
	$(addprefix -CFLAGS -DTB_,$(kg_req_classify_min_PARAMS))
