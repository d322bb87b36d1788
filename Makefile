# =============================================================================
# Makefile : lint, test and elaboration of Pittsboro-PTRC
# =============================================================================

include tools/tools.mk

BUILDS    := min default max layout
OUT       := build
LISTS     := $(wildcard dv/lists/*.list)
VERILATOR ?= verilator
SLANG     ?= slang

.PHONY: all ci lint test elab coverage formal mutants mutants-draw synth tools-check hash-pkg $(addprefix lint-,$(BUILDS)) \
        $(addprefix elab-,$(BUILDS))

all: ci

ci: lint test elab coverage formal mutants

# -----------------------------------------------------------------------------
# Tool presence
# -----------------------------------------------------------------------------
tools-check:
	@for t in $(TOOLS_NEEDED) $(VERILATOR) $(SLANG); do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; \
	done

# -----------------------------------------------------------------------------
# Lint of every shipped build
# -----------------------------------------------------------------------------
# Useless-cast warnings are off because a cast that is needed at one build's
# widths is redundant at another's. Verilator waivers and their reasons are in
# rtl/lint/verilator.vlt.
lint: $(addprefix lint-,$(BUILDS))

$(addprefix lint-,$(BUILDS)): lint-%: tools-check
	$(VERILATOR) --lint-only -Wall --top-module pbr_top rtl/lint/verilator.vlt -f rtl/pbr_$*.f
	$(SLANG) --top pbr_top -Wextra -Wno-useless-cast -Werror -f rtl/pbr_$*.f

# -----------------------------------------------------------------------------
# Self-checking tests under the simulator of record
# -----------------------------------------------------------------------------
test: tools-check
	scripts/run_tests.sh $(SIM_RUN) $(OUT)/test $(LISTS)

# -----------------------------------------------------------------------------
# Synthesis read of the whole design
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%: tools-check
	@mkdir -p $(OUT)/elab
	$(call ELAB_RUN,$*) > $(OUT)/elab/$*.log 2>&1 || { cat $(OUT)/elab/$*.log; exit 1; }
	@echo "elab $*: clean"

# -----------------------------------------------------------------------------
# Generated hash masks
# -----------------------------------------------------------------------------
hash-pkg:
	python3 scripts/gen_hash_pkg.py rtl/pbr_hash_pkg.sv

# -----------------------------------------------------------------------------
# Line and branch coverage of the top-level tests
# -----------------------------------------------------------------------------
coverage:
	scripts/coverage.sh $(OUT)/coverage

# -----------------------------------------------------------------------------
# Formal proofs at small sizes
# -----------------------------------------------------------------------------
FORMAL_JOBS := $(wildcard formal/*.sby)

# Jobs run side by side. TMPDIR is kept short because the proof engine's
# ABC hangs on a long one.
FORMAL_JOBS_PARALLEL ?= $(shell nproc)

formal:
	@mkdir -p $(OUT)/formal
	@printf '%s\n' $(notdir $(FORMAL_JOBS)) | TMPDIR=/tmp xargs -P $(FORMAL_JOBS_PARALLEL) -I{} sh -c '\
	  job={}; name=$${job%.sby}; \
	  if (cd formal && timeout 600 sby -f -d ../$(OUT)/formal/$$name $$job > ../$(OUT)/formal/$$name.log 2>&1); then \
	    echo "formal $$job: pass"; \
	  else \
	    echo "formal $$job: FAIL, see $(OUT)/formal/$$name.log"; exit 1; \
	  fi' || { echo "formal: at least one job failed"; exit 1; }

# -----------------------------------------------------------------------------
# Deliberate test bugs, applied to copies of the RTL
# -----------------------------------------------------------------------------
mutants: tools-check
	scripts/mutants_run.sh $(SIM_RUN) $(OUT)/mutants

mutants-draw:
	python3 scripts/mutants_draw.py

# -----------------------------------------------------------------------------
# Synthesis of the full-size design at the slow corner
# -----------------------------------------------------------------------------
# SYNTH_OPTIONS overrides the build's options, as in
# SYNTH_OPTIONS="PBR_THROTTLE_EN=0", and the reports go to a folder named
# after the build and the options.
SYNTH_BUILD   ?= default
SYNTH_OPTIONS ?=
SYNTH_NAME    := $(SYNTH_BUILD)$(subst =,-,$(foreach option,$(SYNTH_OPTIONS),_$(option)))
SYNTH_OUT     := $(OUT)/synth/$(SYNTH_NAME)

synth: tools-check
	@mkdir -p $(SYNTH_OUT)
	$(call SYNTH_RUN,$(SYNTH_BUILD),$(SYNTH_OUT),$(SYNTH_OPTIONS)) > $(SYNTH_OUT)/synth.log 2>&1 \
	  || { tail -20 $(SYNTH_OUT)/synth.log; exit 1; }
	@cat $(SYNTH_OUT)/worst_slack.rpt
