SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

BUILD ?= ../../build/model
CC ?= gcc
CFLAGS ?= -std=c99 -O2 -Wall -Wextra -Werror -fPIC -ffp-contract=off
PYTHON ?= python3

SOURCES := sq_fp.c sq_model_gj.c sq_model.c sq_model_dl.c
HEADERS := sq_model.h sq_fp.h sq_model_dl.h
OBJECTS := $(SOURCES:%.c=$(BUILD)/%.o)

.PHONY: all lib test clean

all: lib

lib: $(BUILD)/libsq_model.so $(BUILD)/libsq_model.a

$(BUILD)/%.o: %.c $(HEADERS)
	@mkdir -p $(BUILD)
	$(CC) $(CFLAGS) -c $< -o $@

$(BUILD)/libsq_model.so: $(OBJECTS)
	$(CC) -shared -o $@ $(OBJECTS) -lm

$(BUILD)/libsq_model.a: $(OBJECTS)
	rm -f $@
	ar rcs $@ $(OBJECTS)

$(BUILD)/test_jobs: test/test_jobs.c $(BUILD)/libsq_model.a
	$(CC) $(CFLAGS) -I. $< $(BUILD)/libsq_model.a -lm -o $@

$(BUILD)/test_dl_jobs: test/test_dl_jobs.c $(BUILD)/libsq_model.a
	$(CC) $(CFLAGS) -I. $< $(BUILD)/libsq_model.a -lm -o $@

test: lib $(BUILD)/test_jobs $(BUILD)/test_dl_jobs
	$(CXX) -fsyntax-only -Wall -Wextra -Werror -x c++ sq_model.h
	$(PYTHON) test/run_tests.py --build $(BUILD)

clean:
	rm -rf $(BUILD)
