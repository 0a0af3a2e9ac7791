# Commands of the simulation, elaboration and synthesis tools
#
# The rest of the build refers to these variables only, so a change of tool
# stays in this folder.

# Simulation: $(call SIM_RUN,file list,top,seed,extra words)
# The cache keeps each bench's compiled image, so that only the first test of
# a bench compiles it. The simulator checks the sources before it takes an image.
SIM_EXE ?= poppy
SIM_CACHE ?= $(BUILD)/sim_cache
SIM_RUN = $(SIM_EXE) sim -f $(1) --top $(2) --seed $(3) --cache $(SIM_CACHE) $(4)
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)

# Elaboration check: $(call ELAB_RUN,file list,top)
ELAB_EXE ?= gatesyn
ELAB_RUN = $(ELAB_EXE) lint --top $(2) --rules chip --no-latches --check-all -f $(1)

# Synthesis: $(call SYNTH_RUN,file list,top,sdc,netlist,report folder)
# The script writes netlist.v to the report folder and its reports to the log.
SYNTH_EXE ?= gatesyn
SYNTH_THREADS ?= 4
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_SS_LIBS = \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
ASAP7_MACRO_LIBS = $(foreach m, \
  fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64,$(ASAP7_LIB_DIR)/$(m).lib)
# SYNTH_PARAMS sets parameters of the top, as NAME=VALUE words.
SYNTH_PARAMS ?=
SYNTH_RUN = $(SYNTH_EXE) tools/synth.tcl $(2) $(1) $(3) $(5) $(SYNTH_THREADS) \
  $(foreach p,$(SYNTH_PARAMS),-G $(p)) $(ASAP7_SS_LIBS) $(ASAP7_MACRO_LIBS)

# Synthesis log check: $(call SYNTH_LOG_CHECK,log)
# Synthesis only warns of an SDC command that it cannot run (SDC-002), so
# any such warning on a line of a constraints file fails the check. The one
# exception is its note that -reference_pin is read as the clock at that
# pin, which is what the constraints mean by it.
SYNTH_LOG_CHECK = ! grep -E 'SDC-002\] [^ ]+\.sdc:' $(1) \
  | grep -v -e '-reference_pin is read as the clock at that pin' | grep -q .

# Check that the tools are installed
.PHONY: tools-check
tools-check:
	@for tool in $(SIM_EXE) $(ELAB_EXE) $(SYNTH_EXE) laypnr eqcheck; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# Layout: the stock OpenROAD flow with the router in OpenROAD's place
# $(call PNR_RUN,top,netlist,work folder). The flow's own make is called with
# the outer make's flags cleared, so that they do not reach its variables.
PNR_EXE ?= $(shell command -v laypnr)
PNR_CORES ?= 3
PNR_RUN = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk SCH_ROOT=$(CURDIR) \
  DESIGN_NAME=$(1) SYNTH_NETLIST_FILES=$(abspath $(2)) WORK_HOME=$(abspath $(3)) \
  OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES)

# Equivalence of a netlist with its RTL, macros compared at their pins:
# $(call EQ_RUN,file list,top,netlist,stages folder,work folder)
EQ_WALL ?= 3600
EQ_RUN = EQ_WALL=$(EQ_WALL) EQ_THREADS=$(PNR_CORES) EQ_PARAMS='$(SYNTH_PARAMS)' tools/eqcheck.sh $(1) $(2) $(3) $(4) $(5) \
  $(ASAP7_SS_LIBS) -- $(ASAP7_MACRO_LIBS)
