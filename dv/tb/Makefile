ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD ?= $(ROOT)/build/tb
OBJ := $(BUILD)/obj
SIM := $(OBJ)/sq_tb_top
JOBS ?= $(shell nproc)
# for example DUT_PARAMS=-GD=4 for the layout size, with its own BUILD
DUT_PARAMS ?=

TB_DIR := $(ROOT)/dv/tb
MODEL_DIR := $(ROOT)/dv/model

ifneq ($(wildcard $(ROOT)/rtl/sq_top.f),)
RTL_ARGS := -f $(ROOT)/rtl/sq_top.f
RTL_DEPS := $(ROOT)/rtl/sq_top.f $(wildcard $(ROOT)/rtl/*.sv)
else
RTL_PKG := $(ROOT)/rtl/sq_pkg.sv $(filter-out $(ROOT)/rtl/sq_pkg.sv,$(wildcard $(ROOT)/rtl/*_pkg.sv))
RTL_SV := $(RTL_PKG) $(filter-out $(RTL_PKG),$(wildcard $(ROOT)/rtl/*.sv))
RTL_ARGS := $(RTL_SV)
RTL_DEPS := $(RTL_SV)
endif

# the properties bound inside the units, which a netlist of the block leaves out
TB_PROPS ?= $(TB_DIR)/sq_tb_props.sv
TB_SV := $(TB_DIR)/sq_tb_if.sv $(TB_DIR)/sq_tb_pkg.sv $(TB_DIR)/sq_tb_env.sv $(TB_DIR)/sq_tb_axi_mem.sv \
	$(TB_DIR)/sq_tb_watchdog.sv $(TB_DIR)/sq_tb_cost_mon.sv $(TB_DIR)/sq_tb_reset_check.sv \
	$(TB_DIR)/sq_tb_array_mon.sv $(TB_DIR)/sq_tb_fetch_mon.sv $(TB_DIR)/sq_tb_reach_mon.sv $(TB_DIR)/sq_tb_top.sv $(TB_PROPS)
TB_INCLUDES := $(wildcard $(TB_DIR)/*.svh)
# the DPI layer includes the generated DPI header, so Verilator compiles it with the model
TB_CPP := $(TB_DIR)/sq_tb_dpi.cpp
MODEL_C := $(wildcard $(MODEL_DIR)/*.c)
VERILATOR_ROOT ?= $(shell verilator --getenv VERILATOR_ROOT)
C_INCLUDES := -I$(MODEL_DIR)
CFLAGS := -O2 -std=gnu11 -Wall -Wno-unused-function $(C_INCLUDES)
C_LIB := $(BUILD)/libsq_tb.a
C_OBJS := $(patsubst $(MODEL_DIR)/%.c,$(BUILD)/c/model_%.o,$(MODEL_C))

# Sources are named relative to the tree and the file grouping does not follow JOBS, so a mutant
# copy generates the same C++ as the tree except where its line changes code, and the compiler
# cache serves the rest.
OUTPUT_GROUPS ?= 4
VERILATE_SOURCES = $(patsubst $(ROOT)/%,%,$(RTL_ARGS) $(TB_SV) $(TB_CPP))

# The tests are short and the build is long, so the generated code is compiled for build time
# (the one-time setup code without optimization).
OPT_FLAGS ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1

# user coverage holds the cover points of the test plan, line coverage (with its branch points)
# measures the RTL for make coverage, and the exclusion file keeps the rest out of the figures
COVERAGE_FLAGS ?= --coverage-user --coverage-line dv/coverage/exclude.vlt

VFLAGS := --main --exe --timing --assert $(COVERAGE_FLAGS) -O2 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL \
	--top-module sq_tb_top --output-groups $(OUTPUT_GROUPS) --Mdir $(OBJ) -o sq_tb_top \
	-Idv/tb -CFLAGS -I$(MODEL_DIR) \
	$(DUT_PARAMS) $(EXTRA_VFLAGS)

# a build folder verilated with other parameters or flags is verilated again
PARAMS_STAMP := $(BUILD)/dut_params
STAMP_TEXT := $(DUT_PARAMS) $(VFLAGS) $(OPT_FLAGS)
$(shell mkdir -p $(BUILD) && { echo '$(STAMP_TEXT)' | cmp -s - $(PARAMS_STAMP) || echo '$(STAMP_TEXT)' > $(PARAMS_STAMP); })

.PHONY: all run ci long d4 list clean

all: $(SIM)

# the C parts relink without verilating again
$(OBJ)/Vsq_tb_top.mk: $(RTL_DEPS) $(TB_SV) $(TB_INCLUDES) $(TB_CPP) $(MODEL_DIR)/sq_model.h $(PARAMS_STAMP) \
		$(ROOT)/dv/coverage/exclude.vlt
	mkdir -p $(OBJ)
	cd $(ROOT) && verilator -j $(JOBS) $(VFLAGS) $(VERILATE_SOURCES) $(C_LIB) > $(BUILD)/build.log 2>&1 || { \
	  tail -40 $(BUILD)/build.log; echo "build failed: see $(BUILD)/build.log"; exit 1; }

$(SIM): $(OBJ)/Vsq_tb_top.mk $(C_LIB)
	rm -f $@
	$(MAKE) -C $(OBJ) -f Vsq_tb_top.mk -j $(JOBS) $(OPT_FLAGS) >> $(BUILD)/build.log 2>&1 || { \
	  tail -40 $(BUILD)/build.log; echo "build failed: see $(BUILD)/build.log"; exit 1; }

$(C_LIB): $(C_OBJS)
	rm -f $@
	ar rcs $@ $^

$(BUILD)/c/model_%.o: $(MODEL_DIR)/%.c $(wildcard $(MODEL_DIR)/*.h)
	@mkdir -p $(dir $@)
	$(CC) $(CFLAGS) -c $< -o $@

run: $(SIM)
	bash $(TB_DIR)/run.sh all

ci: $(SIM)
	bash $(TB_DIR)/run.sh ci

long: $(SIM)
	bash $(TB_DIR)/run.sh long

# builds its own simulator at D = 4
d4:
	bash $(TB_DIR)/run.sh d4

list: $(SIM)
	$(SIM) +test=none 2>/dev/null | tail -n +2 || true

clean:
	rm -rf $(BUILD)
