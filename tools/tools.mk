# =============================================================================
# tools.mk : house tool commands for the Makefile
# =============================================================================

# Simulator of record: one test per call
SIM_RUN      := tools/sim.sh

# Synthesis read of the whole design: latches, loops, undriven and
# multiply driven nets are errors
ELAB_RUN      = gatesyn lint --top pbr_top --rules chip --no-latches -f rtl/pbr_$(1).f

# Tool presence, checked before any target that needs them
TOOLS_NEEDED := poppy gatesyn

# Synthesis and timing of one build at the slow corner, with the build's
# options overridden by a list of NAME=VALUE
SYNTH_RUN     = SYNTH_DEFINES='$(3)' gatesyn tools/synth.tcl $(1) $(2)
