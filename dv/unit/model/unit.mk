# Engine reference model

MODEL_SRC_DIR := dv/model
MODEL_BUILD_DIR := $(BUILD)/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -pthread
MODEL_HEADERS := $(wildcard $(MODEL_SRC_DIR)/*.h)
MODEL_LIB_OBJECTS := $(addprefix $(MODEL_BUILD_DIR)/,ftd_code.o ftd_channel.o ftd_engine_model.o ftd_float_model.o \
  ftd_sync_model.o ftd_system_model.o)
MODEL_OBJECTS := $(MODEL_LIB_OBJECTS) $(MODEL_BUILD_DIR)/model_selftest.o $(MODEL_BUILD_DIR)/accuracy.o

# Include path and library for the unit harnesses that link the model
FTD_MODEL_INC := $(MODEL_SRC_DIR)
FTD_MODEL_LIB := $(MODEL_BUILD_DIR)/libftd_model.a

# Accuracy run settings
MODEL_ACCURACY_FRAMES ?= 2000
MODEL_ACCURACY_THREADS ?= 3

UNIT_TESTS += model_selftest

.PHONY: model_selftest model_accuracy

$(MODEL_OBJECTS): $(MODEL_BUILD_DIR)/%.o: $(MODEL_SRC_DIR)/%.cpp $(MODEL_HEADERS)
	@mkdir -p $(@D)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(FTD_MODEL_LIB): $(MODEL_LIB_OBJECTS)
	rm -f $@
	ar rcs $@ $^

$(MODEL_BUILD_DIR)/model_selftest: $(MODEL_BUILD_DIR)/model_selftest.o $(FTD_MODEL_LIB)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $^ -o $@

$(MODEL_BUILD_DIR)/accuracy: $(MODEL_BUILD_DIR)/accuracy.o $(FTD_MODEL_LIB)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $^ -o $@

model_selftest: $(MODEL_BUILD_DIR)/model_selftest
	$(MODEL_BUILD_DIR)/model_selftest dv/tests/cases

# Long run, not part of CI
model_accuracy: $(MODEL_BUILD_DIR)/accuracy
	$(MODEL_BUILD_DIR)/accuracy --cases dv/tests/cases --frames $(MODEL_ACCURACY_FRAMES) \
		--threads $(MODEL_ACCURACY_THREADS)
