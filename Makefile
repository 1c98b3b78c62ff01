BUILD ?= build
JOBS ?= 4

VERILATOR ?= verilator
VFLAGS := -Wall -Irtl/include

TOPS := spw_l1d_train spw_l1d_infer

# reduced unit sizes, linted alone, as unit:NAME=value,...
LINT_UNITS := spw_tag_arb:LANES=8 spw_tag_pipe:LANES=8 spw_amo:LANES=8 spw_wb:FIFO=32,WBB=2 spw_fe:LANES=4 \
	spw_park_pool:MSHRS=8,MSHR_W=3,PAYLOADS=2,PAYLOAD_W=1 spw_xbar:LANES=8 spw_l2_mux:DATA_W=64 \
	spw_mshr:MSHRS=4,MSHR_W=2,PARK=16,PARK_W=4,PAYLOADS=2,PAYLOAD_W=1
LINT_SOURCES = $(shell cat rtl/spw_l1d_train.f rtl/spw_l1d_infer.f | awk '!seen[$$0]++')

SYN_TOP ?= spw_l1d_train
SYN_BUILD = $(abspath $(BUILD))/syn
SYN_FLOW = $(MAKE) -C $(SYN_BUILD) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_BUILD) DESIGN_NAME=$(SYN_TOP)

PNR_BUILD ?= $(abspath $(BUILD))/pnr
PNR_CORES ?= 3
PNR_UNITS ?= spw_write_hold spw_plru spw_rst_sync spw_fence spw_regs spw_amo_alu \
	spw_fill_stage spw_l2_port spw_axi_port spw_amo spw_bank spw_xbar spw_wb spw_wt \
	spw_park_pool spw_tag_store spw_fe spw_l2_mux spw_mshr spw_tag_arb
# the tag pipeline has no size under 40,000 cells, so it is not run but
# still fails the report.
PNR_UNFIT ?= spw_tag_pipe
PNR_FLOW = $(MAKE) --no-print-directory -C $(PNR_BUILD) -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/pnr.mk) WORK_HOME=$(PNR_BUILD) NUM_CORES=$(PNR_CORES)

# port budgets of the laid-out units, derived from synthesized tops
BUDGET_NETLISTS ?= $(foreach top,$(TOPS),$(SYN_BUILD)/results/asap7/$(top)/base/1_2_yosys.v)
BUDGET_COMMIT ?= $(shell git rev-parse --short HEAD)
BUDGET_UNITS = $(PNR_UNITS) $(PNR_UNFIT)
BUDGET_BUILD = $(abspath $(BUILD))/budgets

GATE_NETLIST ?= $(SYN_BUILD)/results/asap7/$(SYN_TOP)/base/1_2_yosys.v
GATE_TEST ?= random_fences
GATE_CHECKS ?= reset top
GATE_BLOCKS ?= spw_fe spw_xbar spw_park_pool spw_fill_stage spw_mshr spw_wb spw_tag_arb spw_tag_pipe spw_amo spw_bank spw_l2_port
GATE_JOBS ?= 3

.PHONY: all lint test elab model synth budgets pnr gates mutants formal coverage clean

all: lint test elab

lint:
	@for top in $(TOPS); do \
	  echo "lint: verilator $$top"; \
	  $(VERILATOR) --lint-only $(VFLAGS) rtl/lint.vlt -f rtl/$$top.f --top-module $$top || exit 1; \
	  echo "lint: slang $$top"; \
	  slang -q -Irtl/include -f rtl/$$top.f --top $$top || exit 1; \
	done
	@for setting in $(LINT_UNITS); do \
	  unit=$${setting%%:*}; params=$$(echo $${setting#*:} | tr ',' ' '); \
	  echo "lint: verilator $$unit $$params"; \
	  $(VERILATOR) --lint-only $(VFLAGS) rtl/lint.vlt $(LINT_SOURCES) --top-module $$unit \
	    $$(for p in $$params; do printf ' -G%s' $$p; done) || exit 1; \
	  echo "lint: slang $$unit $$params"; \
	  slang -q -Irtl/include $(LINT_SOURCES) --top $$unit \
	    $$(for p in $$params; do printf ' -G %s' $$p; done) || exit 1; \
	done
	@echo "lint: clean"

# one run of every test serves make test, make coverage and make mutants
SUITE = $(BUILD)/test/suite.done
SUITE_INPUTS := $(shell find rtl dv/tb dv/sva dv/unit dv/model dv/tests -type f) \
	dv/sim.f dv/coverage_waivers.vlt dv/run_tests.sh

$(SUITE): $(SUITE_INPUTS)
	@BUILD=$(BUILD) JOBS=$(JOBS) VERILATOR=$(VERILATOR) sh dv/run_tests.sh suite

test: $(SUITE)
	@BUILD=$(BUILD) sh dv/run_tests.sh report

elab:
	@mkdir -p $(BUILD)/elab
	@for top in $(TOPS); do \
	  echo "elab: $$top"; \
	  yosys -q -l $(BUILD)/elab/$$top.log -p "read_slang -Irtl/include -f rtl/$$top.f --top $$top; tcl syn/elab.tcl" || exit 1; \
	done
	@echo "elab: clean"

model:
	@mkdir -p $(BUILD)/model
	@for m in model/*.m; do \
	  name=$$(basename $$m .m); \
	  echo "model: $$name"; \
	  rumur --threads 2 --output $(BUILD)/model/$$name.c $$m || exit 1; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread || exit 1; \
	  timeout 600 $(BUILD)/model/$$name || exit 1; \
	done

synth:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "synth: FLOW_HOME does not point at the flow"; exit 1; }
	@mkdir -p $(SYN_BUILD)
	$(SYN_FLOW) synth
	$(SYN_FLOW) run RUN_SCRIPT=$(abspath syn/timing.tcl) RUN_LOG_NAME_STEM=synth_timing
	sh syn/report.sh $(SYN_BUILD)/reports/asap7/$(SYN_TOP)/base

# a netlist is found by its path in the flow, results/asap7/<top>/base
budgets:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "budgets: FLOW_HOME does not point at the flow"; exit 1; }
	@mkdir -p $(SYN_BUILD) $(BUDGET_BUILD)
	@libs=$$($(SYN_FLOW) --no-print-directory print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: *//p'); \
	test -n "$$libs" || { echo "budgets: the flow gives no WC_LIB_FILES"; exit 1; }; \
	tables=; \
	for netlist in $(BUDGET_NETLISTS); do \
	  top=$$(basename $$(dirname $$(dirname $$netlist))); \
	  echo "budgets: $$top from $$netlist"; \
	  REPO_ROOT=$(CURDIR) DESIGN_NAME=$$top BUDGET_STEP=extract BUDGET_TOP=$$top \
	    BUDGET_NETLIST=$$netlist BUDGET_SDC=$${netlist%.v}.sdc BUDGET_LIBS="$$libs" \
	    BUDGET_UNITS="$(BUDGET_UNITS)" BUDGET_TABLE=$(BUDGET_BUILD)/$$top.txt \
	    sta -no_init -exit syn/budgets.tcl > $(BUDGET_BUILD)/$$top.log 2>&1 \
	  || { echo "budgets: $$top failed, see $(BUDGET_BUILD)/$$top.log"; exit 1; }; \
	  tables="$$tables $(BUDGET_BUILD)/$$top.txt"; \
	done; \
	mkdir -p syn/budgets; \
	BUDGET_STEP=write BUDGET_TABLES="$$tables" BUDGET_UNITS="$(BUDGET_UNITS)" \
	  BUDGET_DIR=syn/budgets BUDGET_SOURCE="commit $(BUDGET_COMMIT)" \
	  sta -no_init -exit syn/budgets.tcl

coverage: $(SUITE)
	@BUILD=$(BUILD) sh dv/coverage.sh

pnr:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: FLOW_HOME does not point at the flow"; exit 1; }
	@for unit in $(PNR_UNITS); do \
	  test -f syn/budgets/$$unit.sdc || { echo "pnr: no syn/budgets/$$unit.sdc, see make budgets"; exit 1; }; \
	done
	@mkdir -p $(PNR_BUILD)
	@for unit in $(PNR_UNITS); do \
	  echo "pnr: $$unit"; \
	  rm -f $(PNR_BUILD)/reports/asap7/$$unit/base/pnr_check.rpt; \
	  /usr/bin/time -f "%e %M" -o $(PNR_BUILD)/$$unit.time sh -c \
	    "$(PNR_FLOW) DESIGN_NAME=$$unit PNR_MAP=rvt $(PNR_BUILD)/results/asap7/$$unit/base/1_2_yosys.v \
	    && $(PNR_FLOW) DESIGN_NAME=$$unit finish" > $(PNR_BUILD)/$$unit.log 2>&1 \
	  && $(PNR_FLOW) DESIGN_NAME=$$unit run RUN_SCRIPT=$(abspath syn/pnr_check.tcl) \
	    RUN_LOG_NAME_STEM=pnr_check >> $(PNR_BUILD)/$$unit.log 2>&1 \
	  || echo "pnr: $$unit failed, see $(PNR_BUILD)/$$unit.log"; \
	done
	sh syn/pnr_report.sh $(PNR_BUILD) $(PNR_UNITS) $(PNR_UNFIT)

gates:
	@BUILD=$(BUILD) VERILATOR=$(VERILATOR) GATE_TEST=$(GATE_TEST) GATE_CHECKS="$(GATE_CHECKS)" \
	  GATE_BLOCKS="$(GATE_BLOCKS)" GATE_JOBS=$(GATE_JOBS) sh dv/gates/run.sh $(GATE_NETLIST)

mutants: $(SUITE)
	@BUILD=$(BUILD) JOBS=$(JOBS) VERILATOR=$(VERILATOR) bash dv/mutants/run.sh
	@BUILD=$(BUILD) bash dv/mutants/eqy/wb_sent.sh

formal:
	@BUILD=$(BUILD) JOBS=$(JOBS) bash dv/formal/run.sh

clean:
	rm -rf $(BUILD)
