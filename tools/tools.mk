# =============================================================================
# tools.mk : house tool commands for the Makefile
# =============================================================================

# Simulator of record: one test per call
SIM_RUN      := tools/sim.sh

# Synthesis read of the whole design: latches, loops, undriven and
# multiply driven nets are errors
ELAB_RUN      = gatesyn lint --top pbr_top --rules chip --no-latches -f rtl/pbr_$(1).f

# The same read of one unit on its own: TOP FILES
ELAB_UNIT_RUN = gatesyn lint --top $(1) --rules chip --no-latches $(2)

# Tool presence, checked before any target that needs them
TOOLS_NEEDED := poppy gatesyn
PNR_TOOLS    := laypnr eqcheck

# Synthesis and timing of one build at the slow corner, with the build's
# options overridden by a list of NAME=VALUE
SYNTH_RUN     = SYNTH_DEFINES='$(3)' gatesyn tools/synth.tcl $(1) $(2)

# Synthesis for layout: BUILD OUTDIR UNITS BORDERS. Each unit keeps the
# ports of its text, the inner stages guide the equivalence check, and the
# worst path through each border of the list gives its crossing time.
PNR_SYNTH_RUN = SYNTH_STAGES=1 SYNTH_UNITS='$(3)' SYNTH_BORDERS='$(4)' gatesyn tools/synth.tcl $(1) $(2)

# Stock place and route flow of one unit, with the router standing in for
# OpenROAD: WORKDIR NETLIST UNIT CORES. The flow's make runs without the
# flags of this one, because its stage rules lose their order under -j.
PNR_FLOW_RUN  = MAKEFLAGS= $(MAKE) -C $(1) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
                UNIT=$(3) SYNTH_NETLIST_FILES=$(abspath $(2)) OPENROAD_EXE=$$(command -v laypnr) \
                NUM_CORES=$(4)

# Netlist against the RTL, with black boxes: BUILD NETLIST STAGES WORKDIR BOXES
EQ_RUN        = tools/eqcheck.sh $(1) $(2) $(3) $(4) $(5)

# Synthesized netlist from unknown state: BUILD NETLIST TB_LIST TOP SEED WORKDIR ARGS
GATE_SIM_RUN  = tools/gate_sim.sh $(1) $(2) $(3) $(4) $(5) $(6) $(7)
