BUILD ?= build
JOBS ?= 4
SEED ?= 1

VERILATOR ?= verilator
VFLAGS := -Wall -Irtl/include
SIMFLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Irtl/include -Idv/tb -Idv/sva --build-jobs $(JOBS) -CFLAGS -O1

TRAIN_F := rtl/spw_l1d_train.f
TOPS := spw_l1d_train spw_l1d_infer

.PHONY: all lint test elab model synth clean

all: lint test elab

lint:
	@for top in $(TOPS); do \
	  echo "lint: verilator $$top"; \
	  $(VERILATOR) --lint-only $(VFLAGS) rtl/lint.vlt -f rtl/$$top.f --top-module $$top || exit 1; \
	  echo "lint: slang $$top"; \
	  slang -q -Irtl/include -f rtl/$$top.f --top $$top || exit 1; \
	done
	@echo "lint: clean"

test:
	@BUILD=$(BUILD) JOBS=$(JOBS) VERILATOR=$(VERILATOR) sh dv/run_tests.sh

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

clean:
	rm -rf $(BUILD)
