SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT := $(abspath ../..)
BUILD ?= $(ROOT)/build/gj

.PHONY: all test sweep cases clean

all: test

test:
	bash $(ROOT)/dv/gj/run.sh --build $(BUILD)

sweep:
	bash $(ROOT)/dv/gj/run.sh --build $(BUILD) --sweep

cases:
	python3 $(ROOT)/dv/gj/gen_cases.py --out $(ROOT)/dv/tests/cases/gj

clean:
	rm -rf $(BUILD)
