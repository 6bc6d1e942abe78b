MODEL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_BUILD ?= build/model
MODEL_CC ?= gcc
MODEL_CFLAGS ?= -std=c99 -O2 -Wall -Wextra -Werror -fPIC
MODEL_ROOT := $(abspath $(MODEL_DIR)/../..)
MODEL_REGS_DIR ?= $(MODEL_BUILD)/regs
MODEL_SRCS := $(addprefix $(MODEL_DIR)/,lpt_model.c model_util.c model_front.c model_back.c model_stream.c model_kalman.c model_host.c model_session.c model_failover.c)
MODEL_HDRS := $(addprefix $(MODEL_DIR)/,lpt_model.h model.h)
MODEL_LIB := $(MODEL_BUILD)/liblpt_model.so

# what a simulator build adds to its file list: the model sources and the header path
MODEL_SIM_FILES = $(MODEL_SRCS) -isystem $(MODEL_REGS_DIR)

.PHONY: model-lib model-test model-regs

model-regs: $(MODEL_REGS_DIR)/lpt_regs.h

model-lib: $(MODEL_LIB)

# register offsets come from the register tables through the generated header
$(MODEL_REGS_DIR)/lpt_regs.h: $(MODEL_ROOT)/sw/gen_regs.py $(wildcard $(MODEL_ROOT)/doc/regs/*.csv)
	mkdir -p $(MODEL_REGS_DIR)
	python3 $(MODEL_ROOT)/sw/gen_regs.py $(MODEL_ROOT)/doc/regs $@

$(MODEL_LIB): $(MODEL_SRCS) $(MODEL_HDRS) $(MODEL_REGS_DIR)/lpt_regs.h
	mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -isystem $(MODEL_REGS_DIR) -shared -o $@ $(MODEL_SRCS)

$(MODEL_BUILD)/test_model: $(MODEL_DIR)/test_model.c $(MODEL_SRCS) $(MODEL_HDRS) $(MODEL_REGS_DIR)/lpt_regs.h
	mkdir -p $(MODEL_BUILD)
	$(MODEL_CC) $(MODEL_CFLAGS) -isystem $(MODEL_REGS_DIR) -o $@ $(MODEL_DIR)/test_model.c $(MODEL_SRCS)

model-test: $(MODEL_BUILD)/test_model
	$(MODEL_BUILD)/test_model
