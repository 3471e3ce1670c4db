# Self-test of the C++ reference model: directed cycle-by-cycle cases from the specification.
MODEL_CXX ?= g++
MODEL_CXXFLAGS := -std=c++17 -O1 -Wall -Wextra -Werror

$(BUILD)/model/test_model: tests/model/test_model.cpp tests/model/kg_model.cpp tests/model/kg_model.h
	@mkdir -p $(dir $@)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -o $@ tests/model/test_model.cpp tests/model/kg_model.cpp

.PHONY: test-model
test-model: $(BUILD)/model/test_model
	$(BUILD)/model/test_model

EXTRA_TESTS += test-model
