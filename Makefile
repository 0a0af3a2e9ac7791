# Schooner-CHE build

BUILD ?= build
NPROC ?= $(shell nproc)
SEED ?= 1

.DEFAULT_GOAL := all

# A netlist or list that a failed recipe leaves behind is removed, so that a
# later run cannot take it as made
.DELETE_ON_ERROR:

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
# without optimization, because the regression's Verilator tests run for
# seconds. Every bench is built with line and user coverage, so that one build
# in $(BUILD)/test serves both make test and make coverage.
# Never add -march=native: gcc 12 miscompiles under it on some hosts.
VL_SPLIT = --output-split 20000 --output-split-cfuncs 2000
VL_OPT ?= OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VL_BUILD = verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -j $(NPROC) $(VL_SPLIT) -MAKEFLAGS "$(VL_OPT)" \
  --coverage-line --coverage-user dv/coverage/coverage.vlt \
  -f @F@ --top-module @T@ -Mdir @D@ -o sim

# Tests run at once, and the list they are taken from
JOBS ?= $(NPROC)
TEST_LIST ?= dv/tests.list

.PHONY: all check lint test elab model formal formal-ci mutants mutants-sim synth perf coverage pnr gates-smoke gates-reset clean

all: lint test elab

# The test command of CI: lint and elaboration beside the tests, then the
# mutants that simulation settles
check:
	@BUILD=$(BUILD) dv/check.sh

lint:
	@set -e; for u in $(UNITS); do \
	  top=$${u%%:*}; list=$${u#*:}; \
	  echo "lint $$top (Verilator)"; $(VERILATOR_LINT) -f $$list --top-module $$top; \
	  echo "lint $$top (slang)"; $(SLANG_LINT) -f $$list --top $$top; \
	done; echo "lint: clean"

test:
	@SIM_CMD='$(call SIM_RUN,@F@,@T@,@S@,@A@)' VL_BUILD='$(VL_BUILD)' \
	  SIM_RANDOM_INIT='$(call SIM_RANDOM_INIT,@S@,@M@)' \
	  BUILD=$(BUILD) JOBS=$(JOBS) dv/run_tests.sh $(TEST_LIST)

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
  sch_protocol:RESETS=0,ACK_WITH_WRITE=true,MOVE_ERRORS_ONLY=true,ERRORS=2,SLVERR_MAY_APPLY=true \
  sch_protocol:RESETS=0,ACK_WITH_WRITE=true,MOVE_ERRORS_ONLY=true,ERRORS=2,CLEAR_RETRIES=0,SLVERR_MAY_APPLY=true \
  '!sch_protocol:RESETS=0,ACK_WITH_WRITE=true,MOVE_ERRORS_ONLY=true,ERRORS=2,SLVERR_MAY_APPLY=true,REVERT_COPY_FIRST=true' \
  sch_protocol:RESETS=1,ACK_WITH_WRITE=true,MOVE_ERRORS_ONLY=true,ERRORS=2,SLVERR_MAY_APPLY=true \
  '!sch_protocol:RESETS=1,ACK_WITH_WRITE=true,MOVE_ERRORS_ONLY=true,ERRORS=2,SLVERR_MAY_APPLY=true,RELEASE_BEFORE_REWRITE=true' \
  sch_fau_pipe \
  sch_fau_pipe:ENDLESS=true,VALS=1,OUT=1,HOST_OUT=1,WAIT_BOUND=16,IDLE_BOUND=6 \
  sch_fau_pipe:ENDLESS=true,VALS=1,MAXLAT=1,WAIT_BOUND=16,IDLE_BOUND=6 \
  '!sch_fau_pipe:ENDLESS=true,VALS=1,MAXLAT=1,WAIT_BOUND=16,IDLE_BOUND=6,DRAIN=false,ENG_OUT=2'

model:
	@command -v rumur >/dev/null || { echo "missing tool: rumur (Debian package rumur)"; exit 1; }
	@MODEL_BUILD=$(BUILD)/model model/check.sh $(MODEL_RUNS)
	@python3 model/loadfactor.py

# SymbiYosys proofs (formal/proofs.list), one task per job. PROOFS picks tasks
# by name (qm_bmc).
# FORMAL_TIMEOUT is the limit of each task in seconds.
FORMAL_JOBS ?= 6
FORMAL_TIMEOUT ?= 3600

formal:
	@BUILD=$(BUILD) PROOFS="$(PROOFS)" JOBS=$(FORMAL_JOBS) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) \
	  formal/run.sh formal/proofs.list

# The tasks that CI runs, longest first, each within FORMAL_CI_TIMEOUT
# seconds. The other sch_fau tasks stay out, because they run past that limit
# or have not finished (doc/formal.rst).
FORMAL_CI = mov_cover fau_bmc fau_alloc_prove qm_fence qm_bmc fau_front_dp_prove fau_sched_bmc \
  qm_cover fau_front_dp_cover fau_front_far_cover mov_prove fau_front_eng_cover fau_sched_live \
  fau_alloc_cover fau_front_eng_prove qm_prove fau_front_host_prove fau_front_far_prove \
  fau_sched_cover fau_front_host_cover
# The limit leaves room for the slowdown of running beside the tests: qm_fence
# takes about 720 s alone and ran past 1,500 s beside them on a loaded machine.
FORMAL_CI_TIMEOUT ?= 2400
FORMAL_CI_JOBS ?= 3

formal-ci:
	@BUILD=$(BUILD) PROOFS="$(FORMAL_CI)" JOBS=$(FORMAL_CI_JOBS) FORMAL_TIMEOUT=$(FORMAL_CI_TIMEOUT) \
	  formal/run.sh formal/proofs.list

synth:
	@set -e; mkdir -p $(BUILD)/synth; for u in $(SYNTH_UNITS); do \
	  top=$${u%%:*}; list=$${u#*:}; mkdir -p $(BUILD)/synth/$$top; \
	  echo "synth $$top"; \
	  netlist=$(BUILD)/synth/$$top/netlist.v; log=$(BUILD)/synth/$$top/synth.log; \
	  $(call SYNTH_RUN,$$list,$$top,syn/sch.sdc,$$netlist,$(BUILD)/synth/$$top) \
	    -D SCH_ASAP7_MACROS > $$log 2>&1 \
	    || { tail -n 30 $$log; rm -f $$netlist; exit 1; }; \
	  $(call SYNTH_LOG_CHECK,$$log) \
	    || { echo "synth $$top: a constraint was not applied, see $$log"; rm -f $$netlist; exit 1; }; \
	  grep "^synthesis: " $$log || { echo "synth $$top: no setup slack in the log"; rm -f $$netlist; exit 1; }; \
	done

# The whole design at full size by default, in one run of about 6 GB
SYNTH_UNITS ?= sch_top:rtl/top/sch_top.f

# Full-size performance runs under an optimized Verilator build, outside CI.
# PERF_LOG2 sets the table size (2^20 buckets is the size of the targets) and
# PERF_RUNS picks lookup, insert (the fill and the load-factor run) or both.
# A C++ sequencer clocks the model and drives the queues, and the card memory
# is a C++ model (dv/perf/README.rst).
PERF_LOG2 ?= 20
PERF_RUNS ?= lookup,insert
PERF_LOOKUPS ?= 200000
PERF_ARGS ?=
PERF_OPT ?= OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2
PERF_PGO ?= 1
PERF_DIR = $(BUILD)/perf/vl_tb_perf
PERF_PROFILE = $(abspath $(BUILD))/perf/profile
PERF_VL = verilator --cc --exe --build --savable -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -j $(NPROC) $(VL_SPLIT) -MAKEFLAGS "$(PERF_OPT)" \
  -CFLAGS -I$(CURDIR)/dv/perf -f dv/perf/tb_perf.f --top-module tb_perf -Mdir $(PERF_DIR) -o sim
PERF_FAIL = { tail -n 30 $(BUILD)/perf/build.log; exit 1; }

# With PERF_PGO=1 the model is built twice, first instrumented for a short
# run at 2^12 buckets and then with the profile of that run, because the
# profile makes the model about four times faster.
perf:
	@mkdir -p $(BUILD)/perf
ifeq ($(PERF_PGO),1)
	@echo "perf: build tb_perf with Verilator, instrumented"
	@rm -rf $(PERF_PROFILE) && rm -f $(PERF_DIR)/*.o $(PERF_DIR)/*.gch $(PERF_DIR)/sim
	@$(PERF_VL) -CFLAGS "-fprofile-generate=$(PERF_PROFILE)" \
	  -LDFLAGS "-fprofile-generate=$(PERF_PROFILE)" > $(BUILD)/perf/build.log 2>&1 || $(PERF_FAIL)
	@echo "perf: profile run at 2^12 buckets, log $(BUILD)/perf/profile.log"
	@$(PERF_DIR)/sim +verilator+seed+$(SEED) +verilator+rand+reset+2 +LOG2_BUCKETS=12 \
	  +RUNS=lookup,insert +LOOKUPS=20000 > $(BUILD)/perf/profile.log 2>&1 \
	  || { tail -n 30 $(BUILD)/perf/profile.log; exit 1; }
	@echo "perf: build tb_perf with Verilator, with the profile"
	@rm -f $(PERF_DIR)/*.o $(PERF_DIR)/*.gch $(PERF_DIR)/sim
	@$(PERF_VL) -CFLAGS "-fprofile-use=$(PERF_PROFILE) -fprofile-partial-training" \
	  -CFLAGS "-Wno-missing-profile -Wno-coverage-mismatch" \
	  > $(BUILD)/perf/build.log 2>&1 || $(PERF_FAIL)
else
	@echo "perf: build tb_perf with Verilator"
	@$(PERF_VL) > $(BUILD)/perf/build.log 2>&1 || $(PERF_FAIL)
endif
	@echo "perf: run at 2^$(PERF_LOG2) buckets, log $(BUILD)/perf/perf_$(PERF_LOG2).log"
	@{ $(PERF_DIR)/sim +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  +LOG2_BUCKETS=$(PERF_LOG2) +RUNS=$(PERF_RUNS) +LOOKUPS=$(PERF_LOOKUPS) $(PERF_ARGS) 2>&1; \
	  echo $$? > $(BUILD)/perf/status; } | tee $(BUILD)/perf/perf_$(PERF_LOG2).log; \
	  exit $$(cat $(BUILD)/perf/status)

# Line and branch coverage of every Verilator bench, with the cover points
# of the plan. It takes the builds of make test and the data of each test
# that make test ran under Verilator, and runs the others.
COV_BENCHES ?= tb tb_hash tb_bfs tb_fau tb_top
# Tests that fail under the coverage run, each listed in the known issues
COV_KNOWN ?=

coverage:
	@VL_BUILD='$(VL_BUILD)' COV_BENCHES='$(COV_BENCHES)' COV_KNOWN='$(COV_KNOWN)' \
	  BUILD=$(BUILD) JOBS=$(JOBS) \
	  dv/coverage/run.sh dv/tests.list

# Planted faults, each in a copy of the tree (dv/mutants/mutants.tsv)
MUTANTS ?=

mutants:
	@SIM_CMD='$(call SIM_RUN,@F@,@T@,@S@,@A@)' \
	  SIM_RANDOM_INIT='$(call SIM_RANDOM_INIT,@S@,@M@)' \
	  BUILD=$(BUILD) JOBS=$(NPROC) dv/mutants/run.sh $(MUTANTS)

# Rows settled by simulation, which CI runs. Proof rows (test eqy) run by name.
MUTANTS_SIM = $(shell awk -F'\t' '$$1 ~ /^m[0-9]/ && $$6 != "eqy" {print $$1}' dv/mutants/mutants.tsv)

mutants-sim:
	@$(MAKE) -s mutants MUTANTS="$(MUTANTS_SIM)"

# Layout of each unit at full size with the stock OpenROAD flow, outside CI.
# Each unit is synthesized, laid out and proved equal to its RTL, in its own
# folder build/pnr/UNIT, and the summary reads every unit's reports. sch_top
# holds only wiring between the units and their reset synchronizer, so it is
# not laid out. The gate-level checks below then run on the unit netlists of
# these layouts and on sch_top synthesized around them. PNR_UNITS picks
# units, and make -j2 runs two layouts at once. PNR_SYNTH=0 lays out the
# netlists that make synth left. SYNTH_PARAMS gives parameters of one unit's
# top, for a unit at a reduced size. The gate-level checks need every unit at
# full size, so a run of some units or at a reduced size leaves them out and
# says so.
PNR_SYNTH ?= 1
PNR_ALL_UNITS = sch_hash sch_mem sch_reg sch_qm sch_cmp sch_cpl sch_mov sch_ctx sch_bfs sch_fau
PNR_UNITS ?= $(PNR_ALL_UNITS)
PNR_GATES = $(if $(strip $(SYNTH_PARAMS)),0,$(if $(filter-out $(PNR_UNITS),$(PNR_ALL_UNITS)),0,1))

# The layout flow runs with make's flags cleared, so a dry run would lay out
# for real. It is refused.
PNR_DRY_RUN = $(if $(findstring n,$(firstword -$(MAKEFLAGS))),$(error make pnr does not take -n))

.PHONY: $(addprefix pnr-,$(PNR_ALL_UNITS))

pnr: $(addprefix pnr-,$(PNR_UNITS))
	@$(PNR_DRY_RUN)status=0; python3 syn/pnr_summary.py $(BUILD)/pnr $(PNR_UNITS) || status=1; \
	  if [ $(PNR_GATES) = 1 ]; then \
	    $(MAKE) -s gates-smoke || status=1; \
	    $(MAKE) -s gates-reset || status=1; \
	  fi; \
	  if [ $$status -ne 0 ]; then echo "pnr: fail"; exit 1; fi; \
	  if [ $(PNR_GATES) = 1 ]; then echo "pnr: pass"; else \
	    echo "pnr: the units named pass, and the gate-level checks were left out, because not every unit was laid out at full size"; fi

$(addprefix pnr-,$(PNR_ALL_UNITS)): pnr-%:
	@$(PNR_DRY_RUN)set -e; top=$*; list=$(call unit_list,$(filter $*:%,$(UNITS))); \
	  dir=$(BUILD)/pnr/$$top; rm -rf $$dir; mkdir -p $$dir; \
	  if [ $(PNR_SYNTH) = 1 ]; then echo "pnr $$top: synthesis"; \
	    $(MAKE) -s synth SYNTH_UNITS=$$top:$$list > $$dir/synth.log 2>&1 \
	    || { tail -n 20 $$dir/synth.log; echo synthesis > $$dir/flow_status; exit 0; }; fi; \
	  echo "pnr $$top: layout, log $$dir/flow.log"; \
	  status=0; $(call PNR_RUN,$$top,$(BUILD)/synth/$$top/netlist.v,$$dir) > $$dir/flow.log 2>&1 || status=$$?; \
	  echo $$status > $$dir/flow_status; \
	  if [ $$status -ne 0 ]; then tail -n 20 $$dir/flow.log; exit 0; fi; \
	  $(call EQ_RUN,$$list,$$top,$$dir/results/asap7/$$top/base/6_final.v,$(BUILD)/synth/$$top/stages,$$dir/eq) || true

# Gate-level checks of the synthesized whole design, outside CI: top_smoke
# with its memory dump check, and the control outputs after a reset from
# unknown state. Both run in four states with the ASAP7 cell models, without
# their timing, and with the macro models of dv/models. The design is
# synthesized unit by unit, as make pnr does, so that the checks run on the
# netlists that the layouts were built from, and sch_top on its own with the
# units as black boxes. make pnr runs both after its layouts. The netlists of
# sch_mem and sch_reg are built for their default IL_BIT, which is also
# sch_top's, so the overrides that the shell netlist keeps are dropped.
GATES_UNITS = $(filter-out sch_top:%,$(UNITS))
GATES_RTL = $(filter-out +%,$(shell cat rtl/top/sch_top.f)) $(wildcard rtl/include/*)
GATES_SHELL = $(BUILD)/gates/shell/netlist.v
GATES_NETLISTS = $(GATES_SHELL) $(foreach u,$(GATES_UNITS),$(BUILD)/synth/$(call unit_top,$(u))/netlist.v)
ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

$(BUILD)/synth/%/netlist.v: $(GATES_RTL) syn/sch.sdc
	@$(MAKE) -s synth SYNTH_UNITS=$(filter $*:%,$(UNITS))

$(GATES_SHELL): $(GATES_RTL) syn/sch.sdc tools/synth.tcl
	@mkdir -p $(@D)
	@echo "gates: synthesize sch_top with its units as boxes"
	@$(call SYNTH_RUN,rtl/top/sch_top.f,sch_top,syn/sch.sdc,$@,$(@D)) -D SCH_ASAP7_MACROS \
	  $(foreach u,$(GATES_UNITS),-B $(call unit_top,$(u))) > $(@D)/synth.log 2>&1 \
	  || { tail -n 30 $(@D)/synth.log; rm -f $@; exit 1; }
	@$(call SYNTH_LOG_CHECK,$(@D)/synth.log) \
	  || { echo "gates: a constraint was not applied, see $(@D)/synth.log"; rm -f $@; exit 1; }
	@sed -i -E "s/(sch_mem|sch_reg) #\(.IL_BIT\(32'sh00000000\)\) (u_mem|u_reg)/\1 \2/" $@
	@grep -q "^  sch_mem u_mem" $@ || { echo "gates: sch_mem instance not found in $@"; exit 1; }
	@grep -q "^  sch_reg u_reg" $@ || { echo "gates: sch_reg instance not found in $@"; exit 1; }

$(BUILD)/gates/%.f: $(GATES_NETLISTS)
	@printf '%s\n' $(abspath $(GATES_NETLISTS)) $(ASAP7_CELL_MODELS) '-f dv/models/models.f' > $@
	@if [ $* = tb_top ]; then printf '%s\n' '+define+TB_TOP_GATES' '-f dv/top/tb_top_dv.f' >> $@; \
	  else echo 'dv/gates/tb_gates_reset.sv' >> $@; fi

gates-smoke: $(BUILD)/gates/tb_top.f
	@dir=$(BUILD)/gates/top_smoke; rm -rf $$dir; mkdir -p $$dir/dump; \
	  echo "gates-smoke: top_smoke on the netlist, log $$dir/sim.log"; \
	  status=0; $(call SIM_RUN,$<,tb_top,$(SEED),+TEST=smoke +DUMP_DIR=$$dir/dump -nospecify) \
	    > $$dir/sim.log 2>&1 || status=$$?; \
	  tail -n 3 $$dir/sim.log; \
	  line=$$(grep -E '^([A-Za-z_-]+: )?[0-9]+ passed, [0-9]+ failed' $$dir/sim.log | tail -n 1); \
	  passed=$$(echo "$$line" | sed -E 's/^([A-Za-z_-]+: )?([0-9]+) passed.*/\2/'); \
	  failed=$$(echo "$$line" | sed -E 's/.* ([0-9]+) failed.*/\1/'); \
	  [ -n "$$line" ] && [ "$$passed" -gt 0 ] && [ "$$failed" -eq 0 ] \
	    || { echo "gates-smoke: no clean summary line"; exit 1; }; \
	  [ $$status -eq 0 ] || { echo "gates-smoke: simulator exit $$status"; exit 1; }; \
	  dv/top/check_dumps.sh $$dir/dump || { echo "gates-smoke: memory dump check failed"; exit 1; }; \
	  echo "gates-smoke: pass"

gates-reset: $(BUILD)/gates/tb_gates_reset.f
	@dir=$(BUILD)/gates/reset; rm -rf $$dir; mkdir -p $$dir; \
	  echo "gates-reset: control outputs after reset from unknown state, log $$dir/sim.log"; \
	  status=0; $(call SIM_RUN,$<,tb_gates_reset,$(SEED),-nospecify) > $$dir/sim.log 2>&1 || status=$$?; \
	  tail -n 3 $$dir/sim.log; \
	  grep -q '^1 passed, 0 failed' $$dir/sim.log || { echo "gates-reset: fail"; exit 1; }; \
	  [ $$status -eq 0 ] || { echo "gates-reset: simulator exit $$status"; exit 1; }; \
	  echo "gates-reset: pass"

clean:
	rm -rf $(BUILD)
