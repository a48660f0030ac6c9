# Qinghai-RNIC build and test entry points
SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RTL_F := rtl/qh_rnic.f
CHK_F := rtl/chk/chk.f
VFLAGS := --timing --assert -Wno-fatal --x-assign unique --x-initial unique -j $(JOBS)

.PHONY: all lint test elab model clean dv-build synth

DV_BUILD := $(BUILD)/dv
DV_OPT ?= -O2
DV_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/10ps \
	--x-assign unique --x-initial unique -j $(JOBS) -CFLAGS $(DV_OPT) -LDFLAGS -lz
DV_EXTRA ?=
DV_FLAGS += $(DV_EXTRA)
DV_SRC := $(shell find rtl dv -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.c')
UNITS := $(notdir $(patsubst %/,%,$(wildcard dv/unit/*/)))

all: lint test elab

lint:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(RTL_F) --top-module qh_rnic
	$(SLANG) --top qh_rnic -f $(RTL_F) -f $(CHK_F)

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	@! grep -E "Latch inferred|found logic loop|multiple conflicting drivers|is used but has no driver" $(BUILD)/elab/yosys.log

clean:
	rm -rf $(BUILD)

# Builds that fail leave no simulator behind, and dv/run_tests counts them as failed tests
test:
	-$(MAKE) -k -j 3 dv-build
	bash dv/run_tests $(DV_BUILD) $(UNITS)

dv-build: $(DV_BUILD)/top/sim $(foreach u,$(UNITS),$(DV_BUILD)/unit/$(u)/sim)

$(DV_BUILD)/top/sim: $(DV_SRC)
	rm -f $@
	mkdir -p $(DV_BUILD)/top
	$(VERILATOR) $(DV_FLAGS) -f $(RTL_F) -f $(CHK_F) -f dv/tb/tb.f --top-module qh_tb_top \
	  --Mdir $(DV_BUILD)/top -o sim > $(DV_BUILD)/top.build.log 2>&1 || \
	  { tail -30 $(DV_BUILD)/top.build.log; exit 1; }

$(DV_BUILD)/unit/%/sim: $(DV_SRC)
	rm -f $@
	mkdir -p $(DV_BUILD)/unit/$*
	$(VERILATOR) $(DV_FLAGS) -f dv/unit/$*/files.f --top-module tb_qh_$* \
	  --Mdir $(DV_BUILD)/unit/$* -o sim > $(DV_BUILD)/unit/$*.build.log 2>&1 || \
	  { tail -30 $(DV_BUILD)/unit/$*.build.log; exit 1; }

MODELS := $(basename $(notdir $(wildcard model/*.m)))

model:
	mkdir -p $(BUILD)/model
	@test -n "$(MODELS)" || { echo "no models in model/"; exit 1; }
	set -e; for m in $(MODELS); do \
	  rumur --output $(BUILD)/model/$$m.c model/$$m.m; \
	  gcc -O2 -mcx16 -o $(BUILD)/model/$$m $(BUILD)/model/$$m.c -lpthread; \
	  echo "== $$m"; timeout 300 $(BUILD)/model/$$m; \
	done

# Deliberate one-line faults from dv/mutants/mutants.tsv, each built and run on its own copy of the tree
.PHONY: mutants

mutants:
	python3 dv/mutants/run.py --build $(BUILD)/mutants

# ASAP7 synthesis through the OpenROAD flow, then SRAM, cell and timing tables (outside CI)
FLOW_HOME ?= /opt/orfs/flow
SYN_BUILD := $(abspath $(BUILD))/synth
SYN_FLOW := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_BUILD)
SYN_REPORTS := $(SYN_BUILD)/reports/asap7/qh_rnic/base

synth:
	mkdir -p $(SYN_BUILD)
	TMPDIR=/tmp $(SYN_FLOW) synth
	rm -f $(SYN_BUILD)/paths.tsv $(SYN_BUILD)/timing.txt
	$(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl NUM_CORES=2 > $(SYN_BUILD)/timing.log 2>&1
	python3 syn/tables.py --stat $(SYN_REPORTS)/synth_stat.txt --paths $(SYN_BUILD)/paths.tsv \
	  --log $(SYN_BUILD)/logs/asap7/qh_rnic/base/1_2_yosys.log --out $(SYN_BUILD)/tables.md

# Loss target run of about 30,000 packets, too long for CI
.PHONY: perf

perf: $(DV_BUILD)/top/sim
	$(DV_BUILD)/top/sim +test=loss_perf +verilator+seed+87 +verilator+rand+reset+2 \
	  +max_cycles=16000000 < /dev/null | tee $(DV_BUILD)/perf.log
	grep -q "^PASS" $(DV_BUILD)/perf.log
