SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c

ROOT := $(abspath ../..)
BUILD ?= $(ROOT)/build/array

.PHONY: all test clean

all: test

test:
	bash $(ROOT)/dv/array/run.sh --build $(BUILD)

clean:
	rm -rf $(BUILD)
