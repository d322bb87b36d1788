# =============================================================================
# Makefile : lint, test and elaboration of Pittsboro-PTRC
# =============================================================================

include tools/tools.mk

BUILDS    := min default max layout min_stp min_odd
OUT       := build
LISTS     := $(wildcard dv/lists/*.list)
VERILATOR ?= verilator
SLANG     ?= slang

.PHONY: all ci lint test elab elab-side-link coverage formal mutants mutants-draw synth tools-check hash-pkg lint-macros lint-side-link model $(addprefix lint-,$(BUILDS)) \
        $(addprefix elab-,$(BUILDS))

all: ci

# Coverage runs beside the other stages (scripts/ci.sh)
ci:
	scripts/ci.sh $(OUT)/ci

# -----------------------------------------------------------------------------
# Tool presence
# -----------------------------------------------------------------------------
tools-check:
	@for t in $(TOOLS_NEEDED) $(VERILATOR) $(SLANG); do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; \
	done

# -----------------------------------------------------------------------------
# Lint of every build
# -----------------------------------------------------------------------------
# Useless-cast warnings are off because a cast that is needed at one build's
# widths is redundant at another's. Verilator waivers and their reasons are in
# rtl/lint/verilator.vlt.
lint: $(addprefix lint-,$(BUILDS)) lint-macros lint-side-link

$(addprefix lint-,$(BUILDS)): lint-%: tools-check
	$(VERILATOR) --lint-only -Wall --top-module pbr_top rtl/lint/verilator.vlt -f rtl/pbr_$*.f
	$(SLANG) --top pbr_top -Wextra -Wno-useless-cast -Werror -f rtl/pbr_$*.f

# The default build with its tables on the register-file macros, as synthesis
# maps them
lint-macros: tools-check
	$(VERILATOR) --lint-only -Wall --top-module pbr_top rtl/lint/verilator.vlt +define+PBR_RAM_MACROS \
	  -f rtl/pbr_default.f -f syn/macro_models.f
	$(SLANG) --top pbr_top -Wextra -Wno-useless-cast -Werror -DPBR_RAM_MACROS -f rtl/pbr_default.f \
	  -f syn/macro_models.f

# The side link on its own, with the primitives that it uses, until it is
# part of the gate
SIDE_LINK_FILES := rtl/pbr_sync.sv rtl/pbr_eb2.sv rtl/pbr_ram_flops.sv -f rtl/pbr_side_link.f

lint-side-link: tools-check
	$(VERILATOR) --lint-only -Wall --top-module pbr_side_link rtl/lint/verilator.vlt rtl/lint/side_link.vlt \
	  $(SIDE_LINK_FILES)
	$(SLANG) --top pbr_side_link -Wextra -Wno-useless-cast -Werror $(SIDE_LINK_FILES)

# -----------------------------------------------------------------------------
# Self-checking tests under the simulator of record
# -----------------------------------------------------------------------------
test: tools-check
	scripts/run_tests.sh $(SIM_RUN) $(OUT)/test $(LISTS)

# -----------------------------------------------------------------------------
# Synthesis read of the whole design
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(BUILDS)) elab-side-link

$(addprefix elab-,$(BUILDS)): elab-%: tools-check
	@mkdir -p $(OUT)/elab
	$(call ELAB_RUN,$*) > $(OUT)/elab/$*.log 2>&1 || { cat $(OUT)/elab/$*.log; exit 1; }
	@echo "elab $*: clean"

elab-side-link: tools-check
	@mkdir -p $(OUT)/elab
	$(call ELAB_UNIT_RUN,pbr_side_link,$(SIDE_LINK_FILES)) > $(OUT)/elab/side_link.log 2>&1 \
	  || { cat $(OUT)/elab/side_link.log; exit 1; }
	@echo "elab side_link: clean"

# -----------------------------------------------------------------------------
# Protocol models of the side link, outside CI
# -----------------------------------------------------------------------------
model:
	scripts/model.sh $(OUT)/model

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
FORMAL_JOBS_PARALLEL ?= $(or $(JOBS),$(shell nproc))

formal:
	@mkdir -p $(OUT)/formal
	@printf '%s\n' $(notdir $(FORMAL_JOBS)) | TMPDIR=/tmp xargs -P $(FORMAL_JOBS_PARALLEL) -I{} sh -c '\
	  job={}; name=$${job%.sby}; \
	  if (cd formal && timeout 1200 sby -f -d ../$(OUT)/formal/$$name $$job > ../$(OUT)/formal/$$name.log 2>&1); then \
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
# after the build and the options. The pair limits can only be left out with
# the self-trade levels, as in SYNTH_OPTIONS="PBR_PAIR_LIMIT_EN=0
# PBR_STP_LEVELS=0". SYNTH_THREADS sets the thread count (4 by default).
SYNTH_BUILD   ?= default
SYNTH_OPTIONS ?=
SYNTH_NAME    := $(SYNTH_BUILD)$(subst =,-,$(subst $() ,,$(foreach option,$(SYNTH_OPTIONS),_$(option))))
SYNTH_OUT     := $(OUT)/synth/$(SYNTH_NAME)

synth: tools-check
	@mkdir -p $(SYNTH_OUT)
	$(call SYNTH_RUN,$(SYNTH_BUILD),$(SYNTH_OUT),$(SYNTH_OPTIONS)) > $(SYNTH_OUT)/synth.log 2>&1 \
	  || { tail -20 $(SYNTH_OUT)/synth.log; exit 1; }
	@cat $(SYNTH_OUT)/size.rpt $(SYNTH_OUT)/run.rpt

# -----------------------------------------------------------------------------
# Place and route of the layout build, unit by unit
# -----------------------------------------------------------------------------
# Runs outside CI. Units that are only wiring (pbr_top, pbr_commit_group) are
# no layout unit. UNIT names units by their module names in the netlist and
# skips the netlist simulations.
PNR_BUILD ?= layout
PNR_UNITS ?= pbr_ingress pbr_report_ingest pbr_sequencer pbr_symbol_resolver \
             pbr_static_check pbr_response pbr_audit pbr_egress pbr_control \
             pbr_order_book pbr_exposure pbr_hierarchy pbr_pair_table pbr_throttle \
             pbr_verdict pbr_mass_cancel
PNR_CORES ?= 4
PNR_JOBS  ?= 2
UNIT      ?=
PNR_OUT   := $(OUT)/pnr/$(PNR_BUILD)
PNR_NET   := $(PNR_OUT)/synth/pbr_top_$(PNR_BUILD).v
PNR_LIST  := $(PNR_OUT)/synth/units.txt
PNR_FLOW  := $(PNR_OUT)/flow
PNR_SRC   := $(wildcard rtl/*.sv) rtl/pbr_files.f rtl/pbr_$(PNR_BUILD).f tools/synth.tcl \
             tools/border_times.tcl syn/port_borders.txt

.PHONY: pnr pnr-synth pnr-gate pnr-units pnr-budgets pnr-cts pnr-latency

pnr: $(if $(UNIT),,pnr-gate) pnr-units

pnr-synth: $(PNR_NET)

$(PNR_NET): $(PNR_SRC) | tools-check
	@for t in $(PNR_TOOLS); do command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done
	@rm -rf $(PNR_OUT)/synth && mkdir -p $(PNR_OUT)/synth
	$(call PNR_SYNTH_RUN,$(PNR_BUILD),$(PNR_OUT)/synth,$(PNR_UNITS),syn/port_borders.txt) > $(PNR_OUT)/synth/synth.log 2>&1 \
	  || { tail -20 $(PNR_OUT)/synth/synth.log; exit 1; }
	python3 scripts/unit_netlist.py $@ --list "$(PNR_UNITS)" > $(PNR_LIST)
	@cat $(PNR_OUT)/synth/size.rpt

# The commit group port arrivals, from the crossing times of the synthesis
# above and the routed units that the last make pnr left in the flow folder.
# Synthesis keeps the flow folder, so the routed units of the previous RTL
# correct the budgets of the next. Each unit keeps the crossing times of the
# synthesis that it was cut from.
PNR_PERIOD := $(shell sed -n 's/^set clk_period *\([0-9.]*\).*/\1/p' syn/layout.sdc)

pnr-budgets: $(PNR_NET)
	python3 scripts/port_budgets.py syn/port_borders.txt $(PNR_OUT)/synth/border_times.txt $(PNR_PERIOD) \
	  syn/port_budgets.txt $(PNR_FLOW) $(PNR_OUT)/units

pnr-gate: $(PNR_NET)
	$(call GATE_SIM_RUN,$(PNR_BUILD),$(PNR_NET),dv/tb/gate_reset.f,pbr_tb_gate_reset,1,$(PNR_OUT)/gate/reset_x)
	$(call GATE_SIM_RUN,$(PNR_BUILD),$(PNR_NET),dv/tb/top.f,pbr_tb_top,61,$(PNR_OUT)/gate/smoke,+TEST=smoke)

# Units run side by side and share PNR_CORES, and a failed unit does not stop
# the others. Each routed unit is proved inside pbr_top with the other units
# as black boxes, because a unit with interface ports cannot be the top.
PNR_EACH = units="$(or $(UNIT),$$(cat $(PNR_LIST)))"; \
	[ -n "$$units" ] || { echo "FAIL: no layout units"; exit 1; }; \
	jobs=$$(echo $$units | wc -w); [ $$jobs -le $(PNR_JOBS) ] || jobs=$(PNR_JOBS); \
	cores=$$(( $(PNR_CORES) / jobs )); [ $$cores -ge 1 ] || cores=1; \
	$(MAKE) --no-print-directory -k -j $$jobs PNR_UNIT_CORES=$$cores \
	  $$(for unit in $$units; do echo $(1)-$$unit; done)

pnr-units: $(PNR_NET)
	@$(call PNR_EACH,pnr-unit); \
	python3 scripts/pnr_report.py $(PNR_FLOW) $(PNR_OUT)/eq $$units

pnr-unit-%: $(PNR_NET)
	@rm -rf $(PNR_OUT)/units/$* $(PNR_OUT)/eq/$* $(foreach dir,logs objects reports results,$(PNR_FLOW)/$(dir)/asap7/pbr_layout/$*)
	@mkdir -p $(PNR_OUT)/units/$* $(PNR_FLOW)
	python3 scripts/unit_netlist.py $(PNR_NET) $* $(PNR_OUT)/units/$*/$*.v
	cp $(PNR_OUT)/synth/border_times.txt $(PNR_OUT)/units/$*/
	$(call PNR_FLOW_RUN,$(PNR_FLOW),$(PNR_OUT)/units/$*/$*.v,$*,$(PNR_UNIT_CORES)) > $(PNR_OUT)/units/$*/flow.log 2>&1 \
	  || { tail -20 $(PNR_OUT)/units/$*/flow.log; exit 1; }
	@boxes=$$(python3 scripts/unit_netlist.py $(PNR_NET) --context $* \
	  $(PNR_FLOW)/results/asap7/pbr_layout/$*/6_final.v $(PNR_OUT)/units/$*/context.v "$(PNR_UNITS)") && \
	$(call EQ_RUN,$(PNR_BUILD),$(PNR_OUT)/units/$*/context.v,$(PNR_OUT)/synth/stages,$(PNR_OUT)/eq/$*,$$boxes)

# -----------------------------------------------------------------------------
# Port clock latency of each unit
# -----------------------------------------------------------------------------
# make pnr-cts takes the units through clock tree synthesis only, with no
# port latency, and make pnr-latency writes the mean insertion of each
# unit's registers into the latency table from those clock tree reports.
pnr-cts: $(PNR_NET)
	@$(call PNR_EACH,pnr-cts)

pnr-cts-%: $(PNR_NET)
	@rm -rf $(PNR_OUT)/units/$* $(PNR_OUT)/eq/$* $(foreach dir,logs objects reports results,$(PNR_FLOW)/$(dir)/asap7/pbr_layout/$*)
	@mkdir -p $(PNR_OUT)/units/$* $(PNR_FLOW)
	python3 scripts/unit_netlist.py $(PNR_NET) $* $(PNR_OUT)/units/$*/$*.v
	cp $(PNR_OUT)/synth/border_times.txt $(PNR_OUT)/units/$*/
	PORT_LATENCY_MEASURE=1 $(call PNR_FLOW_RUN,$(PNR_FLOW),$(PNR_OUT)/units/$*/$*.v,$*,$(PNR_UNIT_CORES)) cts \
	  > $(PNR_OUT)/units/$*/flow.log 2>&1 || { tail -20 $(PNR_OUT)/units/$*/flow.log; exit 1; }
	@cat $(PNR_FLOW)/reports/asap7/pbr_layout/$*/4_cts_insertion.rpt

pnr-latency: $(PNR_NET)
	python3 scripts/port_latency.py $(PNR_FLOW) syn/port_latency.txt $$(cat $(PNR_LIST))
