# Schooner-CHE build

BUILD ?= build
NPROC ?= $(shell nproc)
SEED ?= 1

.DEFAULT_GOAL := all

include tools/tools.mk

# Shipped builds: top module and file list
UNITS = \
  sch_hash:rtl/hash/sch_hash.f \
  sch_mem:rtl/mem/sch_mem.f \
  sch_reg:rtl/reg/sch_reg.f \
  sch_qm:rtl/qm/sch_qm.f \
  sch_cmp:rtl/cmp/sch_cmp.f \
  sch_cpl:rtl/cpl/sch_cpl.f \
  sch_ctx:rtl/ctx/sch_ctx.f \
  sch_bfs:rtl/bfs/sch_bfs.f \
  sch_mov:rtl/mov/sch_mov.f \
  sch_fau:rtl/fau/sch_fau.f \
  sch_top:rtl/top/sch_top.f

unit_top = $(word 1,$(subst :, ,$(1)))
unit_list = $(word 2,$(subst :, ,$(1)))

VERILATOR_LINT = verilator --lint-only -Wall rtl/lint/waivers.vlt
SLANG_LINT = slang --quiet

# Verilator benches. The generated C++ is split into small files and built
# at low optimization, because one compile of the unsplit top-level bench
# took over ten minutes. Never add -march=native: gcc 12 miscompiles under it
# on some hosts.
VL_SPLIT = --output-split 20000 --output-split-cfuncs 2000
VL_OPT ?= OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VL_BUILD = verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -j $(NPROC) $(VL_SPLIT) -MAKEFLAGS "$(VL_OPT)" \
  -f @F@ --top-module @T@ -Mdir @D@ -o sim

# Tests run at once
JOBS ?= $(NPROC)

.PHONY: all lint test elab model mutants synth clean

all: lint test elab

lint:
	@set -e; for u in $(UNITS); do \
	  top=$${u%%:*}; list=$${u#*:}; \
	  echo "lint $$top (Verilator)"; $(VERILATOR_LINT) -f $$list --top-module $$top; \
	  echo "lint $$top (slang)"; $(SLANG_LINT) -f $$list --top $$top; \
	done; echo "lint: clean"

test:
	@SIM_CMD='$(call SIM_RUN,@F@,@T@,@S@,@A@)' VL_BUILD='$(VL_BUILD)' \
	  SIM_RANDOM_INIT='$(call SIM_RANDOM_INIT,@S@,@M@)' \
	  BUILD=$(BUILD) JOBS=$(JOBS) dv/run_tests.sh dv/tests.list

elab:
	@set -e; mkdir -p $(BUILD)/elab; for u in $(UNITS); do \
	  top=$${u%%:*}; list=$${u#*:}; \
	  echo "elab $$top"; \
	  $(call ELAB_RUN,$$list,$$top) > $(BUILD)/elab/$$top.log 2>&1 \
	    || { tail -n 30 $(BUILD)/elab/$$top.log; exit 1; }; \
	done; echo "elab: clean"

MODEL_RUNS = \
  sch_protocol \
  sch_protocol:RESETS=0,ACK_WITH_WRITE=true,MOVE_ERRORS_ONLY=true,ERRORS=2 \
  '!sch_protocol:MOVE_RUNS_DIRTY=true' \
  '!sch_protocol:RESETS=0,ACK_WITH_WRITE=true,MOVE_ERRORS_ONLY=true,ERRORS=2,DIRTY_REWRITE_ANYTIME=true' \
  sch_fau_pipe \
  sch_fau_pipe:ENDLESS=true,VALS=1,OUT=1,HOST_OUT=1,WAIT_BOUND=16,IDLE_BOUND=6 \
  sch_fau_pipe:ENDLESS=true,VALS=1,MAXLAT=1,WAIT_BOUND=16,IDLE_BOUND=6 \
  '!sch_fau_pipe:ENDLESS=true,VALS=1,MAXLAT=1,WAIT_BOUND=16,IDLE_BOUND=6,DRAIN=false,ENG_OUT=2'

model:
	@command -v rumur >/dev/null || { echo "missing tool: rumur (Debian package rumur)"; exit 1; }
	@MODEL_BUILD=$(BUILD)/model model/check.sh $(MODEL_RUNS)
	@python3 model/loadfactor.py

synth:
	@set -e; mkdir -p $(BUILD)/synth; for u in $(SYNTH_UNITS); do \
	  top=$${u%%:*}; list=$${u#*:}; mkdir -p $(BUILD)/synth/$$top; \
	  echo "synth $$top"; \
	  $(call SYNTH_RUN,$$list,$$top,syn/sch.sdc,$(BUILD)/synth/$$top/netlist.v,$(BUILD)/synth/$$top) \
	    -D SCH_ASAP7_MACROS > $(BUILD)/synth/$$top/synth.log 2>&1 \
	    || { tail -n 30 $(BUILD)/synth/$$top/synth.log; exit 1; }; \
	done

SYNTH_UNITS ?= sch_fau:rtl/fau/sch_fau.f

# Planted faults, each in a copy of the tree (dv/mutants/mutants.tsv)
MUTANTS ?=

mutants:
	@SIM_CMD='$(call SIM_RUN,@F@,@T@,@S@,@A@)' \
	  SIM_RANDOM_INIT='$(call SIM_RANDOM_INIT,@S@,@M@)' \
	  BUILD=$(BUILD) dv/mutants/run.sh $(MUTANTS)

clean:
	rm -rf $(BUILD)
