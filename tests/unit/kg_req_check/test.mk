# kg_req_check: default parameters, and a small RAM with protection so that arming mid-pause shows.
KG_REQ_CHECK_CPP := tests/unit/kg_req_check/tb_kg_req_check.cpp
# Random initial state: the checker must not rely on its flops before the first reset.
KG_REQ_CHECK_ARGS := +verilator+rand+reset+2 +verilator+seed+7
kg_req_check_SVA ?= rtl/sva/kg_req_check_sva.sv

UNIT_TESTS += kg_req_check
kg_req_check_SRCS = rtl/kg_req_classify.v rtl/kg_req_check.v $(kg_req_check_SVA)
kg_req_check_CPP = $(KG_REQ_CHECK_CPP)
kg_req_check_ARGS = $(KG_REQ_CHECK_ARGS)

# Variant parameters go to Verilator (-G) and to the model (-D) from one list.
UNIT_TESTS += kg_req_check_protect
kg_req_check_protect_SVA ?= $(kg_req_check_SVA)
kg_req_check_protect_PARAMS := ADDR_W=16 RAM_BYTES_LOG2=8 PROTECT_TOP=20
kg_req_check_protect_TOP = kg_req_check
kg_req_check_protect_SRCS = rtl/kg_req_classify.v rtl/kg_req_check.v $(kg_req_check_protect_SVA)
kg_req_check_protect_CPP = $(KG_REQ_CHECK_CPP)
kg_req_check_protect_ARGS = $(KG_REQ_CHECK_ARGS)
kg_req_check_protect_VFLAGS = $(addprefix -G,$(kg_req_check_protect_PARAMS)) \
	$(addprefix -CFLAGS -DTB_,$(kg_req_check_protect_PARAMS))
