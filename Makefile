# Crocus-EC build and test targets

SHELL := /bin/bash
BUILD := build
JOBS ?= $(shell nproc)
SEED ?= 1
LOOP_LIST ?= steps
export TMPDIR ?= /tmp

RTL_F := rtl/cec.f
TOP := cec_top
CFLAGS_MODEL := -O2 -std=c99 -Wall -Wextra -Werror -Idv/model

# Testbench builds: warnings stay visible, assertions and timing on
VTB_OPT ?= -O1
VTB_COV ?= --coverage-line --coverage-user dv/coverage/cec_cov.vlt
# The C++ of run-once code is compiled at -O0, because gcc at -O1 takes more than
# eight minutes on the single function that registers the coverage points.
VTB := verilator --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style $(VTB_COV) \
	+incdir+rtl +incdir+dv/model -CFLAGS "-I$(CURDIR)/dv/model -I$(CURDIR)/sw" \
	-MAKEFLAGS "OPT_FAST=$(VTB_OPT) OPT_GLOBAL=$(VTB_OPT) OPT_SLOW=-O0"

# Testbench C++ is compiled through ccache when it is installed, so the Verilator
# runtime and the C models are compiled once for all builds. The cache lives in
# the build folder, which works without a home directory.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
endif

# Every simulation run writes its own coverage data, named after its make target.
# A testbench built with coverage and run without the file name writes
# coverage.dat into the working folder, so no run may leave it out.
COV_DIR := $(BUILD)/cov
COV_FILE = +verilator+coverage+file+$(COV_DIR)/$@.dat

MODEL_SRC := dv/model/cec_model.c dv/model/cec_model_loops.c dv/model/cec_model_mon.c \
	dv/model/cec_model_double.c

.PHONY: all lint elab test coverage model-test model-test-build echo echo-build echo-default echo-256 loop-run regs-test \
	regs-test-build tb-build echo-rtl bringup-full longrun-full loopstep-full bringup-seeds synth loops mutants mutants-draw equiv clean syn-unit-coef_store \
	syn-unit-coef_store-build syn-tb-build formal netlist-fresh netlist-smoke netlist-engine netlist-engine-build netlist-xcheck \
	netlist-xcheck-build netlist-xcheck-fault pnr pnr-check

all: lint elab test

# Synthesis RAM wrappers on the macro models, in place of the behavioral wrappers
SYN_RAMS := syn/cec_ram_1p.v syn/cec_ram_2p.v $(sort $(wildcard dv/macros/*.v))
SYN_RTL := $(filter-out rtl/cec_ram_%,$(shell cat $(RTL_F))) $(SYN_RAMS)

lint:
	@for file in $(filter %.v,$(shell cat $(RTL_F))) syn/cec_ram_1p.v syn/cec_ram_2p.v; do \
	  test -f $$file && verible-verilog-format --verify $$file || \
	    { echo "lint: $$file is missing or not in Verible's format"; exit 1; }; \
	done
	verilator --lint-only -Wall -f $(RTL_F) --top-module $(TOP)
	slang -q -Werror -f $(RTL_F) --top $(TOP)
	verilator --lint-only -Wall $(SYN_RTL) --top-module $(TOP)
	slang -q -Werror $(SYN_RTL) --top $(TOP)

elab:
	scripts/elab.sh $(RTL_F) $(TOP)

test:
	scripts/run_tests.sh

# Line and branch coverage of make test, per RTL module, with the checkers' cover points.
# The data of an earlier make test is used, and make test is run first when it is missing.
coverage:
	@[ -f $(BUILD)/logs/tests.txt ] || scripts/run_tests.sh || true
	python3 scripts/coverage.py

# C models
$(BUILD)/model/test_model $(BUILD)/model/echo_run: $(BUILD)/model/%: dv/model/%.c $(MODEL_SRC) dv/model/*.h
	@mkdir -p $(@D)
	gcc $(CFLAGS_MODEL) $< $(MODEL_SRC) -lm -o $@

model-test-build: $(BUILD)/model/test_model

model-test: model-test-build
	$(BUILD)/model/test_model

$(BUILD)/model/loop_run: dv/model/loop_run.c dv/model/cec_model_double.c dv/model/cec_model_double.h
	@mkdir -p $(@D)
	gcc $(CFLAGS_MODEL) dv/model/loop_run.c dv/model/cec_model_double.c -lm -o $@

# Closed timing and gain loops of the double model through the bring-up order (outside CI)
loop-run: $(BUILD)/model/loop_run
	scripts/loop_run.sh $(BUILD)/model/loop_run $(LOOP_LIST)

# Phase steps against the phase window, on the same runner (outside CI)
.PHONY: loop-window
loop-window: $(BUILD)/model/loop_run
	scripts/loop_run.sh $(BUILD)/model/loop_run window

echo-build: $(BUILD)/model/echo_run

echo: echo-build
	$(BUILD)/model/echo_run

# The same run split into the default-length and the 256-tap cases
echo-default: echo-build
	$(BUILD)/model/echo_run --default-taps

echo-256: echo-build
	$(BUILD)/model/echo_run --long-taps

# Register header against the RTL register map, and against the register
# tables of the interface document
$(BUILD)/regs/Vcec_regs_tb: sw/cec_regs.h dv/tests/regs/cec_regs_tb.sv dv/tests/regs/cec_regs_dpi.c rtl/cec_defs.vh
	@mkdir -p $(BUILD)/regs
	$(VTB) -Mdir $(BUILD)/regs --top-module cec_regs_tb dv/tests/regs/cec_regs_tb.sv dv/tests/regs/cec_regs_dpi.c

regs-test-build: $(BUILD)/regs/Vcec_regs_tb

regs-test: regs-test-build
	@mkdir -p $(COV_DIR)
	python3 dv/tests/regs/doc_regs.py doc/interface.rst sw/cec_regs.h $(BUILD)/regs/doc
	$(BUILD)/regs/Vcec_regs_tb $(COV_FILE)

# The mutant runs rebuild the unit and top-level testbenches of make test after a
# one-line change. These builds are split into small files and never grouped, so
# that a rebuild compiles only the changed pieces again through ccache.
VTB_SPLIT := --output-split 3000 --output-split-cfuncs 3000 --output-groups 0

# Unit testbenches: dv/unit/<name>/files.f, top module cec_<name>_tb
UNIT_DEPS := $(wildcard rtl/*.v rtl/*.vh dv/sva/*.sv dv/unit/*/* dv/coverage/*.vlt) dv/model/cec_model_loops.c dv/model/cec_model.h

# The scheduler testbench keeps its loops rolled. It inlines its cycle task at a
# dozen calls, and with every 48-port loop unrolled the C++ takes several times
# longer to compile than the rolled build takes to compile and run.
UNIT_VTB_sched := --unroll-count 4

$(BUILD)/unit-%/built: $(UNIT_DEPS)
	@mkdir -p $(@D)
	$(VTB) $(VTB_SPLIT) $(UNIT_VTB_$*) -Mdir $(@D) --top-module cec_$*_tb -f dv/unit/$*/files.f
	@touch $@

unit-%-build: $(BUILD)/unit-%/built
	@true

.PRECIOUS: $(BUILD)/unit-%/built

unit-%: unit-%-build
	@mkdir -p $(COV_DIR)
	$(BUILD)/unit-$*/Vcec_$*_tb +seed=$(SEED) $(COV_FILE)

# AFE interface block assembly in Icarus, whose four-state nets show a second
# driver on a bit as X where Verilator keeps one of the values
AFE_IF_TB := dv/unit/afe_if/cec_afe_if_tb.sv rtl/cec_afe_if.v rtl/cec_ram_2p.v

$(BUILD)/unit-afe_if/tb.vvp: $(AFE_IF_TB) rtl/cec_defs.vh
	@mkdir -p $(@D)
	iverilog -g2012 -Wall -Irtl -o $@ $(AFE_IF_TB)

unit-afe_if-build: $(BUILD)/unit-afe_if/tb.vvp
	@true

unit-afe_if: unit-afe_if-build
	vvp -n $(BUILD)/unit-afe_if/tb.vvp | tee $(BUILD)/unit-afe_if/run.log
	grep -q '^PASS' $(BUILD)/unit-afe_if/run.log

# Coefficient store testbench on the synthesis RAM wrappers
SYN_COEF_SRC := $(filter-out rtl/cec_ram_%,$(shell cat dv/unit/coef_store/files.f)) $(SYN_RAMS)

$(BUILD)/syn-unit-coef_store/built: $(UNIT_DEPS) $(SYN_RAMS)
	@mkdir -p $(@D)
	$(VTB) -DCEC_SYN_RAMS -Mdir $(@D) --top-module cec_coef_store_tb $(SYN_COEF_SRC)
	@touch $@

syn-unit-coef_store-build: $(BUILD)/syn-unit-coef_store/built

syn-unit-coef_store: syn-unit-coef_store-build
	@mkdir -p $(COV_DIR)
	$(BUILD)/syn-unit-coef_store/Vcec_coef_store_tb +seed=$(SEED) $(COV_FILE)

# Top-level testbench, every bound checker included, random initial state
TB_SRC := dv/model/cec_model_pkg.sv dv/tb/cec_tb_if.sv dv/tb/cec_tb_pkg.sv dv/tb/cec_tb_afe.sv \
	dv/tb/cec_tb_axis_sink.sv $(wildcard dv/sva/*.sv) dv/tb/cec_tb_top.sv dv/model/cec_model.c \
	dv/model/cec_model_loops.c dv/model/cec_model_mon.c
TB_DEPS := $(wildcard rtl/*.v rtl/*.vh dv/tb/* dv/tests/*.svh dv/sva/*.sv dv/model/* dv/coverage/*.vlt)
TB_VTB := --x-assign unique --x-initial unique --timescale 1ns/1ps -Idv/tb -Idv/tests --top-module cec_tb_top
TB_SEED = +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$(SEED)

$(BUILD)/top/cec_tb: $(TB_DEPS)
	@mkdir -p $(BUILD)/top
	$(VTB) $(VTB_SPLIT) $(TB_VTB) -f $(RTL_F) $(TB_SRC) -Mdir $(BUILD)/top -o cec_tb

tb-build: $(BUILD)/top/cec_tb

top-%: tb-build
	@mkdir -p $(COV_DIR)
	$(BUILD)/top/cec_tb +test=$* $(TB_SEED) $(COV_FILE)

# powerup at several power-up states, one run per seed, with the runs' coverage data merged
POWERUP_SEEDS ?= 1 2 3 4 5 6

top-powerup: tb-build
	@mkdir -p $(COV_DIR)
	@status=0; \
	for seed in $(POWERUP_SEEDS); do \
	  $(BUILD)/top/cec_tb +test=powerup +seed=$$seed +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +verilator+coverage+file+$(COV_DIR)/$@-seed$$seed.dat || status=1; \
	done; \
	verilator_coverage -write $(COV_DIR)/$@.dat $(POWERUP_SEEDS:%=$(COV_DIR)/$@-seed%.dat) || status=1; \
	exit $$status

# The same testbench on the synthesis RAM wrappers. PLUSARGS=+ram_collisions has
# the two-port macro models print every read that meets a write.
PLUSARGS ?=

$(BUILD)/syn-top/cec_tb: $(TB_DEPS) $(SYN_RAMS)
	@mkdir -p $(BUILD)/syn-top
	$(VTB) $(TB_VTB) $(SYN_RTL) $(TB_SRC) -Mdir $(BUILD)/syn-top -o cec_tb

syn-tb-build: $(BUILD)/syn-top/cec_tb

syn-top-%: syn-tb-build
	@mkdir -p $(COV_DIR)
	$(BUILD)/syn-top/cec_tb +test=$* $(TB_SEED) $(COV_FILE) $(PLUSARGS)

# Echo training on the RTL for the full 60,000 symbols (about ten minutes)
echo-rtl: tb-build
	@mkdir -p $(COV_DIR)
	$(BUILD)/top/cec_tb +test=echo +symbols=60000 $(TB_SEED) $(COV_FILE)

# Bring-up, long run and step tests at the specification's lengths
BRINGUP_FULL := bringup longrun loopstep

$(addsuffix -full,$(BRINGUP_FULL)): %-full: tb-build
	@mkdir -p $(COV_DIR)
	$(BUILD)/top/cec_tb +test=$* +full $(TB_SEED) $(COV_FILE)

# The full-length bring-up at seeds 1 to 4, two seeds at a time, one log per seed in $(BUILD)/seeds. Each
# seed's failed checks, result and simulator errors are repeated with the seed, for the known-failures list.
BRINGUP_SEEDS ?= 1 2 3 4
BRINGUP_SEED_JOBS ?= 2

bringup-seeds: tb-build
	@mkdir -p $(BUILD)/seeds
	@$(MAKE) --no-print-directory -j $(BRINGUP_SEED_JOBS) $(addprefix bringup-seed-,$(BRINGUP_SEEDS)); \
	status=0; \
	for seed in $(BRINGUP_SEEDS); do \
	  log=$(BUILD)/seeds/bringup-full-seed$$seed.log; \
	  grep -h -E '^\[[0-9]+\] ERROR |^(PASS|FAIL) |%(Error|Fatal)' $$log | sed "s/^/bringup-seeds: seed $$seed: /"; \
	  line=$$(grep -h -e "^PASS" -e "^FAIL" $$log | tail -n 1); \
	  [ -n "$$line" ] || echo "bringup-seeds: seed $$seed: no result, see $$log"; \
	  case "$$line" in PASS*) ;; *) status=1 ;; esac; \
	done; \
	exit $$status

bringup-seed-%: tb-build
	@mkdir -p $(BUILD)/seeds $(COV_DIR)
	-$(BUILD)/top/cec_tb +test=bringup +full +seed=$* +verilator+rand+reset+2 +verilator+seed+$* \
		+verilator+coverage+file+$(COV_DIR)/bringup-full-seed$*.dat > $(BUILD)/seeds/bringup-full-seed$*.log 2>&1

# Synthesis and pre-layout timing of one unit
UNIT ?= cec_top
synth:
	syn/synth.sh $(UNIT)

# Gate-level runs on the whole-engine netlist in build/synth/cec_top, outside CI.
# The netlist is synthesized with its hierarchy kept if it is missing, and a
# netlist from other sources than rtl/ and the synthesis RAM wrappers stops the run.
SYN_NETLIST := build/synth/cec_top/results/ihp-sg13g2/cec_top/base/1_2_yosys.v
STDCELL_LIB := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib
STDCELL_VERILOG := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
MACRO_MODELS := $(sort $(wildcard dv/macros/*.v))
NETLIST_TB_SRC := $(filter-out dv/sva/%,$(TB_SRC))

$(SYN_NETLIST):
	SYNTH_HIERARCHICAL=1 syn/synth.sh cec_top

netlist-fresh: $(SYN_NETLIST)
	@diff <(sha1sum -- rtl/* syn/cec_ram_*.v) <(tail -n +2 build/synth/cec_top/sources.sha1) >/dev/null || \
	  { echo "netlist-fresh: $(SYN_NETLIST) is not from the current rtl/ and syn/, run SYNTH_HIERARCHICAL=1 make synth UNIT=cec_top"; exit 1; }

# Verilator takes the cells from the PDK Liberty, flattened into the units by yosys.
# The units keep their hierarchy, which the flow marks with keep_hierarchy.
$(BUILD)/netlist/cec_top_gates.v: $(SYN_NETLIST) $(MACRO_MODELS) | netlist-fresh
	@mkdir -p $(@D)
	yosys -q -l $(@D)/flatten.log -p "read_liberty -ignore_miss_func $(STDCELL_LIB); \
	  read_verilog -lib $(filter %_bist.v,$(MACRO_MODELS)); read_verilog $(SYN_NETLIST); \
	  hierarchy -top cec_top; flatten; write_verilog -noattr $@"

$(BUILD)/netlist-top/cec_tb: $(BUILD)/netlist/cec_top_gates.v $(MACRO_MODELS) $(TB_DEPS)
	@mkdir -p $(@D)
	$(VTB) $(TB_VTB) $(BUILD)/netlist/cec_top_gates.v $(MACRO_MODELS) $(NETLIST_TB_SRC) -Mdir $(@D) -o cec_tb

netlist-engine-build: netlist-fresh $(BUILD)/netlist-top/cec_tb

netlist-engine: netlist-engine-build
	@mkdir -p $(COV_DIR)
	$(BUILD)/netlist-top/cec_tb +test=smoke $(TB_SEED) $(COV_FILE)

# The whole engine does not verilate within 12 GB, so the smoke test runs unit
# by unit: each unit's part of the same netlist in the RTL top, which uses the
# synthesis RAM wrappers, with the unit's own bound checker left out. The
# largest units come first, so that parallel runs end close together.
NETLIST_UNITS := ff_array adapt fb_slicer ctrl mon sched out_mon hist_store afe_if loops coef_store fb_state \
	row_seq

$(BUILD)/netlist-unit-%/cec_unit.v: $(BUILD)/netlist/cec_top_gates.v scripts/netlist_unit.py
	@mkdir -p $(@D)
	python3 scripts/netlist_unit.py $* $< $@

# Unit builds have no coverage counters, and Verilator exits before the C++ is
# compiled, because it holds 2.5 to 4.6 GB that the compilers can use.
NETLIST_BUILD_JOBS ?= 3
NETLIST_VTB := verilator --cc --exe --main --timing --assert -j $(NETLIST_BUILD_JOBS) -Wno-fatal -Wno-lint \
	-Wno-style +incdir+rtl +incdir+dv/model -CFLAGS "-I$(CURDIR)/dv/model -I$(CURDIR)/sw"

$(BUILD)/netlist-unit-%/cec_tb: $(BUILD)/netlist-unit-%/cec_unit.v $(TB_DEPS) $(SYN_RAMS)
	$(NETLIST_VTB) $(TB_VTB) $< $(filter-out rtl/cec_$*.v,$(SYN_RTL)) $(filter-out dv/sva/cec_$*_chk.sv,$(TB_SRC)) \
		-Mdir $(@D) -o cec_tb
	$(MAKE) --no-print-directory -C $(@D) -f Vcec_tb_top.mk -j $(NETLIST_BUILD_JOBS) \
		OPT_FAST=$(VTB_OPT) OPT_GLOBAL=$(VTB_OPT) OPT_SLOW=-O0

.PRECIOUS: $(BUILD)/netlist-unit-%/cec_unit.v $(BUILD)/netlist-unit-%/cec_tb

netlist-unit-%: netlist-fresh $(BUILD)/netlist-unit-%/cec_tb
	$(BUILD)/netlist-unit-$*/cec_tb +test=smoke $(TB_SEED)

# NETLIST_JOBS units are built and run at a time. A large unit's build peaks at
# up to 5 GB, so raise it only where that memory is free.
NETLIST_JOBS ?= 1
NETLIST_SMOKE := $(addprefix netlist-smoke-,$(NETLIST_UNITS))
.PHONY: $(NETLIST_SMOKE)

# The flattened netlist is made once before the units start, so that parallel
# unit builds never write it at the same time.
netlist-smoke: netlist-fresh $(BUILD)/netlist/cec_top_gates.v
	@rm -f $(BUILD)/netlist-smoke.failed
	@$(MAKE) --no-print-directory -j $(NETLIST_JOBS) $(NETLIST_SMOKE)
	@test ! -e $(BUILD)/netlist-smoke.failed || \
	  { echo "netlist-smoke: failed:$$(cat $(BUILD)/netlist-smoke.failed)"; exit 1; }

$(NETLIST_SMOKE): netlist-smoke-%: $(BUILD)/netlist/cec_top_gates.v
	@$(MAKE) --no-print-directory netlist-unit-$* > $(BUILD)/netlist-unit-$*.log 2>&1 && \
	  grep -q "^PASS" $(BUILD)/netlist-unit-$*.log && echo "netlist-smoke: cec_$* passed" || \
	  { echo "netlist-smoke: cec_$* failed, see $(BUILD)/netlist-unit-$*.log"; \
	    echo -n " cec_$*" >> $(BUILD)/netlist-smoke.failed; }

# Icarus takes the PDK's cell models, with every register starting at X. The
# first prerequisite is the netlist.
XCHECK_TB := dv/netlist/cec_netlist_xcheck_tb.v

define xcheck_build
@mkdir -p $(@D)
rm -f $@
iverilog -g2012 -gno-specify -o $@ $(XCHECK_TB) $< $(MACRO_MODELS) \
	$(STDCELL_VERILOG)/sg13g2_udp.v $(STDCELL_VERILOG)/sg13g2_stdcell.v 2>&1 | \
	{ grep -v "sorry: ifnone with an edge-sensitive path" || true; }
@test -s $@
endef

$(BUILD)/netlist-x/xcheck.vvp: $(SYN_NETLIST) $(MACRO_MODELS) $(XCHECK_TB)
	$(xcheck_build)

netlist-xcheck-build: netlist-fresh $(BUILD)/netlist-x/xcheck.vvp

netlist-xcheck: netlist-xcheck-build
	vvp -n $(BUILD)/netlist-x/xcheck.vvp | tee $(BUILD)/netlist-x/xcheck.log
	grep -q "^PASS netlist xcheck" $(BUILD)/netlist-x/xcheck.log

# A deliberate test bug on a copy of the netlist: the TVALID flop takes its own
# output as D, so it is never reset. The target passes when the check catches it.
$(BUILD)/netlist-x/fault/cec_top.v: $(SYN_NETLIST)
	@mkdir -p $(@D)
	sed '/\\m_axis_tvalid\$$_SDFF_PP0_ /,/);/ s/\.D([^)]*)/.D(m_axis_tvalid)/' $< > $@
	! cmp -s $< $@

$(BUILD)/netlist-x/fault/xcheck.vvp: $(BUILD)/netlist-x/fault/cec_top.v $(MACRO_MODELS) $(XCHECK_TB)
	$(xcheck_build)

netlist-xcheck-fault: netlist-fresh $(BUILD)/netlist-x/fault/xcheck.vvp
	vvp -n $(BUILD)/netlist-x/fault/xcheck.vvp | tee $(BUILD)/netlist-x/fault/xcheck.log || true
	grep -q "^FAIL netlist xcheck" $(BUILD)/netlist-x/fault/xcheck.log
	grep -q "^XCHECK: m_axis_tvalid is x" $(BUILD)/netlist-x/fault/xcheck.log

# Loop responses for the behavioral AFE, regenerated on request only
loops:
	python3 -m pip install --quiet scipy
	python3 dv/gen/loops.py

mutants-draw:
	python3 scripts/mutants.py draw

# The equivalence proofs run first, since the run skips the rows they hold
mutants: equiv
	python3 scripts/mutants.py run --ci

# SymbiYosys proofs at small sizes, every dv/formal/*.sby, each task under
# FORMAL_TIMEOUT seconds (3600 by default)
FORMAL_TIMEOUT ?= 3600
formal:
	FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) scripts/formal.sh

# Equivalence proofs of surviving mutants, one eqy file per row in dv/formal.
# The gate is the row's mutated file, written fresh from the table. Each proof
# is its own target, so make -j runs them side by side. eqy is kept off the job
# server of make -j for the same reason as sby in scripts/formal.sh.
EQY_TIMEOUT ?= 2400
EQY_JOBS ?= $(JOBS)
EQUIV_ROWS := $(sort $(basename $(notdir $(wildcard dv/formal/M*.eqy))))

equiv: $(addprefix equiv-,$(EQUIV_ROWS))

equiv-%:
	@mkdir -p $(BUILD)/formal
	@rm -rf $(BUILD)/formal/$*
	@TIMEFORMAT='%0R s wall, %0U s user, %0S s system'; \
	if python3 scripts/mutants.py apply $* $(BUILD)/formal/$* && \
	   { time timeout $(EQY_TIMEOUT) env -u MAKEFLAGS -u MFLAGS eqy -f -j $(EQY_JOBS) -d $(BUILD)/formal/$*/work dv/formal/$*.eqy \
	     >$(BUILD)/formal/$*.log 2>&1; } 2>$(BUILD)/formal/$*.time && \
	   grep -q "DONE (PASS, rc=0)" $(BUILD)/formal/$*.log; then \
	  echo "equiv: $* proved equivalent in $$(cat $(BUILD)/formal/$*.time)"; \
	else \
	  echo "equiv: $* not proved, see $(BUILD)/formal/$*.log"; \
	  exit 1; \
	fi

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

# PNR_RUNS takes run folders or folders of runs from other checkouts
PNR_RUNS ?= $(BUILD)/pnr
pnr-check:
	python3 scripts/pnr_check.py $(PNR_RUNS)
