MODEL_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BUILD_DIR ?= $(MODEL_DIR)/../../build/model

CXX      ?= g++
CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra
JOBS     ?= 2

MODEL_SRCS := $(addprefix $(MODEL_DIR)/,snr_numeric.cpp snr_ops.cpp snr_top.cpp)
TEST_SRCS  := $(wildcard $(MODEL_DIR)/test/*.cpp)

MODEL_OBJS := $(patsubst $(MODEL_DIR)/%.cpp,$(BUILD_DIR)/%.o,$(MODEL_SRCS))
TEST_OBJS  := $(patsubst $(MODEL_DIR)/test/%.cpp,$(BUILD_DIR)/test/%.o,$(TEST_SRCS))
LIB        := $(BUILD_DIR)/libsnr_model.a
TEST_BIN   := $(BUILD_DIR)/snr_model_test

# run builds and runs the self-tests, lib is what a testbench links
.PHONY: all lib test run clean
all: lib test

lib: $(LIB)
test: $(TEST_BIN)

run: $(TEST_BIN)
	$(TEST_BIN)

$(LIB): $(MODEL_OBJS)
	ar rcs $@ $^

$(TEST_BIN): $(TEST_OBJS) $(LIB)
	$(CXX) $(CXXFLAGS) -o $@ $(TEST_OBJS) $(LIB)

$(BUILD_DIR)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_DIR)/snr_model.h | $(BUILD_DIR)/test
	$(CXX) $(CXXFLAGS) -I$(MODEL_DIR) -c $< -o $@

$(BUILD_DIR)/test/%.o: $(MODEL_DIR)/test/%.cpp $(MODEL_DIR)/snr_model.h $(MODEL_DIR)/test/check.h | $(BUILD_DIR)/test
	$(CXX) $(CXXFLAGS) -I$(MODEL_DIR) -c $< -o $@

$(BUILD_DIR)/test:
	mkdir -p $@

clean:
	rm -rf $(BUILD_DIR)
