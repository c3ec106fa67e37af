# Crocus-EC build and test targets

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
SEED ?= 1
export TMPDIR ?= /tmp

RTL_F := rtl/cec.f
TOP := cec_top
CFLAGS_MODEL := -O2 -std=c99 -Wall -Wextra -Werror -Idv/model

# Testbench builds: warnings stay visible, assertions and timing on.
# The mutant run passes a lighter VTB_OPT and VTB_SPLIT.
VTB_OPT ?= -O1
VTB_SPLIT ?=
VTB := verilator --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style $(VTB_SPLIT) \
	+incdir+rtl +incdir+dv/model -CFLAGS "$(VTB_OPT) -I$(CURDIR)/dv/model -I$(CURDIR)/sw"

MODEL_SRC := dv/model/cec_model.c dv/model/cec_model_loops.c dv/model/cec_model_mon.c \
	dv/model/cec_model_double.c

.PHONY: all lint elab test model-test model-test-build echo echo-build echo-default echo-256 regs-test \
	regs-test-build tb-build echo-rtl synth loops mutants mutants-draw equiv clean syn-unit-coef_store \
	syn-unit-coef_store-build syn-tb-build pnr pnr-check

all: lint elab test

# Synthesis RAM wrappers on the macro models, in place of the behavioral wrappers
SYN_RAMS := syn/cec_ram_1p.v syn/cec_ram_2p.v $(sort $(wildcard dv/macros/*.v))
SYN_RTL := $(filter-out rtl/cec_ram_%,$(shell cat $(RTL_F))) $(SYN_RAMS)

lint:
	verilator --lint-only -Wall -f $(RTL_F) --top-module $(TOP)
	slang -q -Werror -f $(RTL_F) --top $(TOP)
	verilator --lint-only -Wall $(SYN_RTL) --top-module $(TOP)
	slang -q -Werror $(SYN_RTL) --top $(TOP)

elab:
	scripts/elab.sh $(RTL_F) $(TOP)

test:
	scripts/run_tests.sh

# C models
$(BUILD)/model/test_model: dv/model/test_model.c $(MODEL_SRC) dv/model/*.h
	@mkdir -p $(@D)
	gcc $(CFLAGS_MODEL) dv/model/test_model.c $(MODEL_SRC) -lm -o $@

$(BUILD)/model/echo_run: dv/model/echo_run.c $(MODEL_SRC) dv/model/*.h
	@mkdir -p $(@D)
	gcc $(CFLAGS_MODEL) dv/model/echo_run.c $(MODEL_SRC) -lm -o $@

model-test-build: $(BUILD)/model/test_model

model-test: model-test-build
	$(BUILD)/model/test_model

echo-build: $(BUILD)/model/echo_run

echo: echo-build
	$(BUILD)/model/echo_run

# The same run split into the default-length and the 256-tap cases
echo-default: echo-build
	$(BUILD)/model/echo_run --default-taps

echo-256: echo-build
	$(BUILD)/model/echo_run --long-taps

# Register header against the RTL register map
$(BUILD)/regs/Vcec_regs_tb: sw/cec_regs.h dv/tests/regs/cec_regs_tb.sv dv/tests/regs/cec_regs_dpi.c rtl/cec_defs.vh
	@mkdir -p $(BUILD)/regs
	$(VTB) -Mdir $(BUILD)/regs --top-module cec_regs_tb dv/tests/regs/cec_regs_tb.sv dv/tests/regs/cec_regs_dpi.c

regs-test-build: $(BUILD)/regs/Vcec_regs_tb

regs-test: regs-test-build
	$(BUILD)/regs/Vcec_regs_tb

# Unit testbenches: dv/unit/<name>/files.f, top module cec_<name>_tb
UNIT_DEPS := $(wildcard rtl/*.v rtl/*.vh dv/sva/*.sv dv/unit/*/*)

$(BUILD)/unit-%/built: $(UNIT_DEPS)
	@mkdir -p $(@D)
	$(VTB) -Mdir $(@D) --top-module cec_$*_tb -f dv/unit/$*/files.f
	@touch $@

unit-%-build: $(BUILD)/unit-%/built
	@true

.PRECIOUS: $(BUILD)/unit-%/built

unit-%: unit-%-build
	$(BUILD)/unit-$*/Vcec_$*_tb +seed=$(SEED)

# Coefficient store testbench on the synthesis RAM wrappers
SYN_COEF_SRC := $(filter-out rtl/cec_ram_%,$(shell cat dv/unit/coef_store/files.f)) $(SYN_RAMS)

$(BUILD)/syn-unit-coef_store/built: $(UNIT_DEPS) $(SYN_RAMS)
	@mkdir -p $(@D)
	$(VTB) -DCEC_SYN_RAMS -Mdir $(@D) --top-module cec_coef_store_tb $(SYN_COEF_SRC)
	@touch $@

syn-unit-coef_store-build: $(BUILD)/syn-unit-coef_store/built

syn-unit-coef_store: syn-unit-coef_store-build
	$(BUILD)/syn-unit-coef_store/Vcec_coef_store_tb +seed=$(SEED)

# Top-level testbench, every bound checker included, random initial state
TB_SRC := dv/model/cec_model_pkg.sv dv/tb/cec_tb_if.sv dv/tb/cec_tb_pkg.sv dv/tb/cec_tb_afe.sv \
	dv/tb/cec_tb_axis_sink.sv $(wildcard dv/sva/*.sv) dv/tb/cec_tb_top.sv dv/model/cec_model.c \
	dv/model/cec_model_loops.c dv/model/cec_model_mon.c
TB_DEPS := $(wildcard rtl/*.v rtl/*.vh dv/tb/* dv/tests/*.svh dv/sva/*.sv dv/model/*)

$(BUILD)/top/cec_tb: $(TB_DEPS)
	@mkdir -p $(BUILD)/top
	$(VTB) --x-assign unique --x-initial unique --timescale 1ns/1ps -Idv/tb -Idv/tests \
		--top-module cec_tb_top -f $(RTL_F) $(TB_SRC) -Mdir $(BUILD)/top -o cec_tb

tb-build: $(BUILD)/top/cec_tb

top-%-build: tb-build
	@true

top-%: tb-build
	$(BUILD)/top/cec_tb +test=$* +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

# The same testbench on the synthesis RAM wrappers
$(BUILD)/syn-top/cec_tb: $(TB_DEPS) $(SYN_RAMS)
	@mkdir -p $(BUILD)/syn-top
	$(VTB) --x-assign unique --x-initial unique --timescale 1ns/1ps -Idv/tb -Idv/tests \
		--top-module cec_tb_top $(SYN_RTL) $(TB_SRC) -Mdir $(BUILD)/syn-top -o cec_tb

syn-tb-build: $(BUILD)/syn-top/cec_tb

syn-top-%: syn-tb-build
	$(BUILD)/syn-top/cec_tb +test=$* +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Echo training on the RTL for the full 60,000 symbols (about ten minutes)
echo-rtl: tb-build
	$(BUILD)/top/cec_tb +test=echo +symbols=60000 +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Synthesis and pre-layout timing of one unit
UNIT ?= cec_top
synth:
	syn/synth.sh $(UNIT)

# Loop responses for the behavioral AFE, regenerated on request only
loops:
	python3 -m pip install --quiet scipy
	python3 dv/gen/loops.py

mutants-draw:
	python3 scripts/mutants.py draw

mutants:
	python3 scripts/mutants.py run --ci

# Equivalence proofs of surviving mutants, one eqy file per row in dv/formal.
# The gate is the row's mutated file, written fresh from the table.
EQY_TIMEOUT ?= 1200
equiv:
	@failed=0; \
	for config in dv/formal/M*.eqy; do \
	  id=$$(basename $$config .eqy); \
	  rm -rf $(BUILD)/formal/$$id; \
	  if python3 scripts/mutants.py apply $$id $(BUILD)/formal/$$id && \
	     timeout $(EQY_TIMEOUT) eqy -f -j $(JOBS) -d $(BUILD)/formal/$$id/work $$config \
	       >$(BUILD)/formal/$$id.log 2>&1 && \
	     grep -q "DONE (PASS, rc=0)" $(BUILD)/formal/$$id.log; then \
	    echo "equiv: $$id proved equivalent"; \
	  else \
	    echo "equiv: $$id not proved, see $(BUILD)/formal/$$id.log"; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed

clean:
	rm -rf $(BUILD)

# Layout of one unit, or of every unit in PNR_UNITS, one after another
PNR_UNITS ?= cec_row_seq cec_fb_state cec_coef_store cec_afe_if cec_hist_store cec_out_mon cec_loops
pnr:
ifeq ($(origin UNIT),command line)
	syn/pnr.sh $(UNIT)
else
	@status=0; for unit in $(PNR_UNITS); do syn/pnr.sh $$unit || status=1; done; exit $$status
endif

pnr-check:
	python3 scripts/pnr_check.py $(BUILD)/pnr
