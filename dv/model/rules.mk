MODEL_CC ?= gcc
MODEL_CXX ?= g++
MODEL_DIR := dv/model
MODEL_OUT := $(BUILD)/model
MODEL_CFLAGS := -std=c99 -O2 -Wall -Wextra -fPIC
MODEL_HDR := $(wildcard $(MODEL_DIR)/*.h)
MODEL_SRC := $(filter-out $(MODEL_DIR)/ej_model_dpi.c $(MODEL_DIR)/ej_model_cli.c $(MODEL_DIR)/ej_model_selftest.c,\
  $(wildcard $(MODEL_DIR)/*.c))
MODEL_SVDPI = $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)/include

TESTS += test-model

.PHONY: test-model model-lib

model-lib: $(MODEL_OUT)/libejmodel.so

$(MODEL_OUT)/libejmodel.so: $(MODEL_SRC) $(MODEL_HDR)
	@mkdir -p $(MODEL_OUT)
	$(MODEL_CC) $(MODEL_CFLAGS) -shared -o $@ $(MODEL_SRC) -lm

$(MODEL_OUT)/ej_model_selftest: $(MODEL_DIR)/ej_model_selftest.c $(MODEL_SRC) $(MODEL_HDR)
	@mkdir -p $(MODEL_OUT)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_DIR)/ej_model_selftest.c $(MODEL_SRC) -lm

$(MODEL_OUT)/ej_model_cli: $(MODEL_DIR)/ej_model_cli.c $(MODEL_SRC) $(MODEL_HDR)
	@mkdir -p $(MODEL_OUT)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_DIR)/ej_model_cli.c $(MODEL_SRC) -lm

# the dpi wrappers need svdpi.h, so they are only compiled here as a check
$(MODEL_OUT)/ej_model_dpi.o: $(MODEL_DIR)/ej_model_dpi.c $(MODEL_HDR)
	@mkdir -p $(MODEL_OUT)
	$(MODEL_CC) $(MODEL_CFLAGS) -I$(MODEL_SVDPI)/vltstd -c -o $@ $<

# verilator builds the model with its c++ compiler, so check that too
$(MODEL_OUT)/cxx.stamp: $(MODEL_SRC) $(MODEL_DIR)/ej_model_dpi.c $(MODEL_HDR)
	@mkdir -p $(MODEL_OUT)
	$(MODEL_CXX) -x c++ -std=c++11 -fsyntax-only -Wall -I$(MODEL_SVDPI)/vltstd $(MODEL_SRC) $(MODEL_DIR)/ej_model_dpi.c
	touch $@

test-model: $(MODEL_OUT)/ej_model_selftest $(MODEL_OUT)/ej_model_dpi.o $(MODEL_OUT)/cxx.stamp $(MODEL_OUT)/libejmodel.so $(MODEL_OUT)/ej_model_cli
	$(MODEL_OUT)/ej_model_selftest
