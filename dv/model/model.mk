# RVWMO CHECKER SELF-TEST
MODEL_BUILD ?= $(or $(BUILD),build)/model
MODEL_CC ?= gcc
MODEL_CFLAGS := -std=c99 -O2 -Wall -Wextra -Idv/model
MODEL_TEST := $(MODEL_BUILD)/rvwmo_test
MODEL_LIST := $(MODEL_BUILD)/model_tests.txt
MODEL_SOURCES := dv/model/blsu_rvwmo_test.c dv/model/blsu_rvwmo.c dv/model/blsu_ref.c

.PHONY: model-build

model-build: $(MODEL_TEST) $(MODEL_LIST)

$(MODEL_TEST): $(MODEL_SOURCES) dv/model/blsu_rvwmo.h dv/model/blsu_ref.h
	@mkdir -p $(@D)
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $(MODEL_SOURCES)

$(MODEL_LIST): $(MODEL_TEST) dv/model/model.mk
	@mkdir -p $(@D)
	@echo "unit rvwmo $(MODEL_TEST) 1" > $@
