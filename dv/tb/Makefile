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

TB_SV := $(TB_DIR)/sq_tb_apb.sv $(TB_DIR)/sq_tb_axi_mem.sv $(TB_DIR)/sq_tb_watchdog.sv $(TB_DIR)/sq_tb_cost_mon.sv $(TB_DIR)/sq_tb_top.sv
TB_C := $(wildcard $(TB_DIR)/*.c)
MODEL_C := $(wildcard $(MODEL_DIR)/*.c)
VERILATOR_ROOT ?= $(shell verilator --getenv VERILATOR_ROOT)
C_INCLUDES := -I$(TB_DIR) -I$(MODEL_DIR) -I$(ROOT)/sw -I$(VERILATOR_ROOT)/include/vltstd
CFLAGS := -O2 -std=gnu11 -Wall -Wno-unused-function $(C_INCLUDES)
C_LIB := $(BUILD)/libsq_tb.a
C_OBJS := $(patsubst $(TB_DIR)/%.c,$(BUILD)/c/tb_%.o,$(TB_C)) $(patsubst $(MODEL_DIR)/%.c,$(BUILD)/c/model_%.o,$(MODEL_C))

VFLAGS := --main --exe --timing --assert -O2 --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -Wno-DECLFILENAME -Wno-UNUSEDSIGNAL \
	--top-module sq_tb_top -j $(JOBS) --Mdir $(OBJ) -o sq_tb_top \
	-CFLAGS -O2 \
	$(DUT_PARAMS) $(EXTRA_VFLAGS)

# a build folder verilated with other parameters is verilated again
PARAMS_STAMP := $(BUILD)/dut_params
$(shell mkdir -p $(BUILD) && { echo '$(DUT_PARAMS)' | cmp -s - $(PARAMS_STAMP) || echo '$(DUT_PARAMS)' > $(PARAMS_STAMP); })

.PHONY: all run ci long d4 list clean

all: $(SIM)

# the C parts relink without verilating again
$(OBJ)/Vsq_tb_top.mk: $(RTL_DEPS) $(TB_SV) $(PARAMS_STAMP)
	mkdir -p $(OBJ)
	cd $(ROOT) && verilator $(VFLAGS) $(RTL_ARGS) $(TB_SV) $(C_LIB) > $(BUILD)/build.log 2>&1 || { tail -40 $(BUILD)/build.log; exit 1; }

$(SIM): $(OBJ)/Vsq_tb_top.mk $(C_LIB)
	rm -f $@
	$(MAKE) -C $(OBJ) -f Vsq_tb_top.mk -j $(JOBS) >> $(BUILD)/build.log 2>&1 || { tail -40 $(BUILD)/build.log; exit 1; }

$(C_LIB): $(C_OBJS)
	rm -f $@
	ar rcs $@ $^

C_DEPS := $(wildcard $(TB_DIR)/*.h) $(MODEL_DIR)/sq_model.h $(ROOT)/sw/sq_regs.h

$(BUILD)/c/tb_%.o: $(TB_DIR)/%.c $(C_DEPS)
	@mkdir -p $(dir $@)
	$(CC) $(CFLAGS) -c $< -o $@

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
