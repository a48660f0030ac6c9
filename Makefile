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

.PHONY: all lint test elab model clean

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

MODELS := $(basename $(notdir $(wildcard model/*.m)))

model:
	mkdir -p $(BUILD)/model
	@test -n "$(MODELS)" || { echo "no models in model/"; exit 1; }
	set -e; for m in $(MODELS); do \
	  rumur --output $(BUILD)/model/$$m.c model/$$m.m; \
	  gcc -O2 -mcx16 -o $(BUILD)/model/$$m $(BUILD)/model/$$m.c -lpthread; \
	  echo "== $$m"; timeout 300 $(BUILD)/model/$$m; \
	done
