SHELL := bash

STEP_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
SNR_ROOT  ?= $(abspath $(STEP_DIR)/../..)
BUILD_DIR ?= $(SNR_ROOT)/build/step
CASES     ?= $(SNR_ROOT)/dv/tests/cases/step
PYTHON    ?= python3
CXX       ?= g++
CXXFLAGS  ?= -std=c++17 -O2 -Wall -Wextra

MODEL_DIR  := $(SNR_ROOT)/dv/model
LIB_SRCS   := $(addprefix $(STEP_DIR)/,step_case.cpp step_builder.cpp step_program.cpp)
MAIN_SRCS  := $(STEP_DIR)/step_main.cpp
MODEL_SRCS := $(addprefix $(MODEL_DIR)/,snr_numeric.cpp snr_ops.cpp snr_top.cpp)
HDRS       := $(wildcard $(STEP_DIR)/*.h) $(MODEL_DIR)/snr_model.h

OBJ_DIR := $(BUILD_DIR)/obj
OBJS    := $(patsubst $(STEP_DIR)/%.cpp,$(OBJ_DIR)/%.o,$(LIB_SRCS) $(MAIN_SRCS)) \
           $(patsubst $(MODEL_DIR)/%.cpp,$(OBJ_DIR)/model_%.o,$(MODEL_SRCS))
BIN     := $(BUILD_DIR)/step_main

.PHONY: all run grad train20 clean
all: $(BIN)

$(BIN): $(OBJS)
	$(CXX) $(CXXFLAGS) -o $@ $(OBJS)

$(OBJ_DIR)/%.o: $(STEP_DIR)/%.cpp $(HDRS) | $(OBJ_DIR)
	$(CXX) $(CXXFLAGS) -I$(STEP_DIR) -I$(MODEL_DIR) -c $< -o $@

$(OBJ_DIR)/model_%.o: $(MODEL_DIR)/%.cpp $(MODEL_DIR)/snr_model.h | $(OBJ_DIR)
	$(CXX) $(CXXFLAGS) -I$(MODEL_DIR) -c $< -o $@

$(OBJ_DIR):
	mkdir -p $@

# STEP TARGETS
# The large build's reference program is the written-out, reordered one
# that train20 runs.
run: $(BIN)
	$(BIN) run --build small --case $(CASES)/mini
	$(BIN) run --build small --case $(CASES)/reference
	$(BIN) run --build large --case $(CASES)/reference

# Each build's gradients go to their own folder, then the comparison.
grad: $(BIN)
	@status=0; \
	for build in large small; do \
	  out=$(BUILD_DIR)/grad_$$build; mkdir -p $$out; \
	  echo "== $$build build"; \
	  $(BIN) grad --build $$build --case $(CASES)/reference --out $$out || status=1; \
	  PYTHONDONTWRITEBYTECODE=1 $(PYTHON) $(STEP_DIR)/grad_check.py --hw $$out || status=1; \
	done; \
	exit $$status

train20: $(BIN)
	@mkdir -p $(BUILD_DIR)/train20
	$(BIN) train --steps 20 --build large --case $(CASES)/reference --out $(BUILD_DIR)/train20

clean:
	rm -rf $(BUILD_DIR)
