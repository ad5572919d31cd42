SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:

SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
ROOT := $(abspath $(SYN_DIR)/..)
BUILD ?= $(ROOT)/build/syn
RTL_DIR ?= $(ROOT)/rtl
NUM_CORES ?= $(shell nproc)

# yosys-abc hangs on a dumb terminal or a long TMPDIR
FLOW_TERM := $(if $(filter-out dumb,$(TERM)),$(TERM),xterm)

# peak memory and wall time of every flow step
MEASURE = /usr/bin/time -v

# The flow runs serially even under make -j, because its rule for 1_2_yosys.v and 1_2_yosys.sdc
# would otherwise start Yosys once for each of the two files.
FLOW = env TMPDIR=/tmp TERM=$(FLOW_TERM) $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
       DESIGN_CONFIG=$(SYN_DIR)/config.mk SQ_RTL_DIR=$(RTL_DIR) NUM_CORES=$(NUM_CORES)

.PHONY: synth synth-report synth-unit synth-units unit-timing synth-glue synth-top top-timing pnr check-flow clean

# The flow keeps its elaborated design when only the configuration has changed, so a copy older
# than config.mk is removed first.
drop_stale = find $(1) -name 1_1_yosys_canonicalize.rtlil ! -newer $(SYN_DIR)/config.mk -delete \
             2>/dev/null || true

check-flow:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME must name the flow folder of OpenROAD-flow-scripts" >&2; exit 1; }

# one unit at full size; every unit's parameter defaults are those of the D = 16 build, so no top
# parameter is passed
UNIT ?= sq_array_stage
UNIT_TIMING = $(BUILD)/units/timing/$(UNIT)
synth-unit: check-flow
	$(call drop_stale,$(BUILD)/units/results/asap7/$(UNIT)_d16)
	mkdir -p $(UNIT_TIMING)
	$(MEASURE) -o $(UNIT_TIMING)/time_synth.txt $(FLOW) SQ_TOP=$(UNIT) SQ_PARAMS= \
	  WORK_HOME=$(BUILD)/units synth
	$(MAKE) --no-print-directory -f $(SYN_DIR)/Makefile unit-timing UNIT=$(UNIT)

# OpenSTA's write_timing_model searches the whole unit once for every input bit, which takes
# hours for the drain (24,844 input bits) and most of an hour for the operand staging (3,303).
# The whole-design timing reads these units as netlists instead of models.
NETLIST_UNITS ?= sq_array_drain sq_array_stage
export SQ_NETLIST_UNITS = $(NETLIST_UNITS)

# timing and models of a unit that is already synthesized
unit-timing: check-flow
	mkdir -p $(UNIT_TIMING)
	rm -f $(UNIT_TIMING)/*.rpt $(UNIT_TIMING)/model_*
	$(MEASURE) -o $(UNIT_TIMING)/time_sta.txt $(FLOW) SQ_TOP=$(UNIT) SQ_PARAMS= \
	  WORK_HOME=$(BUILD)/units run RUN_SCRIPT=$(SYN_DIR)/sta.tcl RUN_LOG_NAME_STEM=sta_synth \
	  SQ_STAGE=synth SQ_TIMING_DIR=$(UNIT_TIMING) SQ_MODEL=$(if $(filter $(UNIT),$(NETLIST_UNITS)),0,1)
	$(SYN_DIR)/report.sh unit $(BUILD)/units $(UNIT)

# The whole top at D = 16 (about four million cells) does not fit one synthesis run, so make synth
# takes it as a split from the same config and SDC: every unit but the array, and the array as its
# sub-units and one quad, which stands for all four in the totals. The logic between the runs is
# synthesized apart, with every run as a black box, and timed with the runs' models.
UNITS ?= sq_array_stage sq_gj sq_array_quad sq_array_drain sq_hbuf sq_post sq_cvt sq_dma sq_fpu \
         sq_array_coef sq_jobq sq_sched sq_array_seq sq_csr
TOP_TIMING = $(BUILD)/units/timing/sq_top
GLUE_NETLIST = $(BUILD)/units/results/asap7/sq_top_glue_d16/base/1_2_yosys.v
synth: synth-units
	$(MAKE) --no-print-directory -f $(SYN_DIR)/Makefile synth-report

# whole-design timing and the summary, from the runs that are there
synth-report: top-timing
	$(SYN_DIR)/report.sh synth $(BUILD)/units $(subst sq_array_quad,sq_array_quad:4,$(UNITS))

synth-units: $(addprefix synth-unit-,$(UNITS))

synth-unit-%:
	$(MAKE) --no-print-directory -f $(SYN_DIR)/Makefile synth-unit UNIT=$*

synth-unit-sq_array_quad: synth-unit-sq_array_cell

synth-glue: $(GLUE_NETLIST)

$(GLUE_NETLIST): $(wildcard $(RTL_DIR)/*.sv) $(SYN_DIR)/config.mk $(SYN_DIR)/constraint.sdc | check-flow
	$(call drop_stale,$(dir $(GLUE_NETLIST)))
	mkdir -p $(TOP_TIMING)
	$(MEASURE) -o $(TOP_TIMING)/time_synth.txt $(FLOW) SQ_BLACKBOXES="$(UNITS)" \
	  WORK_HOME=$(BUILD)/units $(GLUE_NETLIST)

# whole design at WC and BC in OpenSTA, which links the models to the black boxes by name
synth-top: top-timing
	$(SYN_DIR)/report.sh top $(BUILD)/units

top-timing: synth-glue
	rm -f $(TOP_TIMING)/*.rpt
	$(MEASURE) -o $(TOP_TIMING)/time_sta.txt $(FLOW) SQ_BLACKBOXES="$(UNITS)" \
	  WORK_HOME=$(BUILD)/units OPENROAD_EXE=$$(command -v sta) run RUN_SCRIPT=$(SYN_DIR)/top.tcl \
	  RUN_LOG_NAME_STEM=sta_top SQ_MODEL_DIR=$(BUILD)/units/timing SQ_TIMING_DIR=$(TOP_TIMING) \
	  SQ_UNIT_RESULTS=$(BUILD)/units/results/asap7

# 4 by 4 array, layout to detailed route
pnr: check-flow
	$(call drop_stale,$(BUILD)/d4/results)
	$(FLOW) D=4 WORK_HOME=$(BUILD)/d4 route
	$(FLOW) D=4 WORK_HOME=$(BUILD)/d4 run RUN_SCRIPT=$(SYN_DIR)/sta.tcl RUN_LOG_NAME_STEM=sta_route \
	  SQ_STAGE=route SQ_TIMING_DIR=$(BUILD)/d4/timing SQ_MODEL=0
	$(SYN_DIR)/report.sh pnr $(BUILD)/d4

clean:
	rm -rf $(BUILD)/d4 $(BUILD)/units
