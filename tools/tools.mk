# Tool commands for the Makefile

ASAP7_DIR ?= $(FLOW_HOME)/platforms/asap7

# Simulation
SIM_TOOLS := poppy
SIM_ONE := tools/sim.sh

# Elaboration checks for latches, loops and drivers
ELAB_TOOLS := gatesyn
elab_cmd = gatesyn lint --top $(1) --rules chip --no-latches -f $(2)

# Synthesis to ASAP7 at the slow corner, macros last
SYNTH_TOOLS := gatesyn
SYNTH_LIBS := \
  $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(ASAP7_DIR)/lib/NLDM/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(ASAP7_DIR)/lib/NLDM/fakeram7_256x256.lib \
  $(ASAP7_DIR)/lib/NLDM/fakeram_512x8.lib \
  $(ASAP7_DIR)/lib/NLDM/fakeregfile_32x46.lib
SYNTH_THREADS ?= 2
synth_cmd = GJ_LIBS="$(SYNTH_LIBS)" GJ_THREADS=$(SYNTH_THREADS) gatesyn tools/synth.tcl $(1) $(2) $(3) $(4)

# Synthesis of a layout unit, with parameters and the stages for the equivalence checker
pnr_synth_cmd = GJ_LIBS="$(SYNTH_LIBS)" GJ_PARAMS="$(5)" GJ_STAGES=$(6) gatesyn tools/synth.tcl $(1) $(2) $(3) $(4)

# Layout by the router under the stock OpenROAD flow
PNR_TOOLS := gatesyn laypnr eqcheck yosys
PNR_FLOW_VARS = OPENROAD_EXE=$(shell command -v laypnr) POST_FINAL_REPORT_TCL=$(abspath tools/pnr_signoff.tcl)

# Equivalence of a routed netlist with its RTL
pnr_equiv_cmd = tools/pnr_equiv.sh $(1) $(2) $(3) $(4) "$(SYNTH_LIBS)" $(5)

# A testbench on a synthesized netlist, from unknown register values
gate_sim_cmd = tools/gate_sim.sh $(1) $(2) $(3) $(4) $(5)
