# =============================================================================
# flow.mk : synthesis and layout targets on the team tools
# =============================================================================

ifndef SYNTH_TOOL_CHECK
include $(dir $(lastword $(MAKEFILE_LIST)))tools.mk
endif

BUILD_DIR   ?= build
RTL_LIST    ?= rtl/pk_cfar.f
RTL_SOURCES := $(wildcard rtl/*.v rtl/*/*.v rtl/include/*.vh) $(RTL_LIST)
PK_SDC      ?= syn/pk_cfar.sdc

# -----------------------------------------------------------------------------
# Synthesis at the slow corner
# -----------------------------------------------------------------------------
SYNTH_DIR    ?= $(BUILD_DIR)/synth
SYNTH_TOP    ?= pk_cfar
SYNTH_PARAMS ?= WIN_MAX=48 BUF_DEPTH=4096
SYNTH_STAGES ?= 1
SYNTH_UNITS  ?= pk_ing pk_win pk_win_tap pk_rank pk_cen pk_thr pk_exc pk_rpt pk_csr

# A summary without a slack line, or with negative slack, fails the target.
# $(call synth_check,SUMMARY)
synth_check = awk '$$1 == "worst_slack_ns" { found = 1; slack = $$2 } \
              END { if (!found) { print "no slack in " FILENAME; exit 1 } \
                    if (slack + 0 < 0) { print "negative setup slack in " FILENAME; exit 1 } }' $(1)

SYNTH_SUMMARY := $(SYNTH_DIR)/$(SYNTH_TOP).summary

.PHONY: synth synth-units

synth: $(SYNTH_SUMMARY)
	@cat $<
	@$(call synth_check,$<)

$(SYNTH_SUMMARY): $(RTL_SOURCES) $(PK_SDC) $(TOOLS_DIR)/synth.tcl
	@$(SYNTH_TOOL_CHECK) || { echo "synthesis tool not found"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@rm -f $@
	@$(call synth_run,$(SYNTH_TOP),$(SYNTH_DIR),lists=$(RTL_LIST),$(SYNTH_PARAMS),$(SYNTH_STAGES),$(SYNTH_DIR)/$(SYNTH_TOP).log,$(PK_SDC))

# Units alone, each as a top under the block's constraints, at their default
# full-size parameters.
UNIT_DIR := $(SYNTH_DIR)/units
UNIT_SOURCES = $(sort $(wildcard rtl/*/*.v))

synth-units: $(foreach u,$(SYNTH_UNITS),$(UNIT_DIR)/$(u).summary)
	@for s in $^; do \
	    awk '$$1 ~ /^(top|cells|area_um2|worst_slack_ns|worst_slack_ideal_ns|critical_from|critical_to)$$/ { printf "%s ", $$2 } END { print "" }' $$s; \
	done
	@status=0; for s in $^; do $(call synth_check,$$s) || status=1; done; exit $$status

$(UNIT_DIR)/%.summary: $(RTL_SOURCES) $(PK_SDC) $(TOOLS_DIR)/synth.tcl
	@$(SYNTH_TOOL_CHECK) || { echo "synthesis tool not found"; exit 1; }
	@mkdir -p $(UNIT_DIR)
	@rm -f $@
	@$(call synth_run,$*,$(UNIT_DIR),"files=$(UNIT_SOURCES)" include=rtl/include,,$(SYNTH_STAGES),$(UNIT_DIR)/$*.log,$(PK_SDC))

# -----------------------------------------------------------------------------
# Plot extractor at the slow corner
# -----------------------------------------------------------------------------
PLX_SYNTH_DIR    ?= $(SYNTH_DIR)/plx
PLX_SYNTH_LIST   ?= rtl/plx/pk_plx.f
PLX_SYNTH_PARAMS ?= PLOT_MAX=256
PLX_SDC          ?= syn/pk_plx.sdc
PLX_SUMMARY      := $(PLX_SYNTH_DIR)/pk_plx.summary

.PHONY: synth-plx

synth-plx: $(PLX_SUMMARY)
	@cat $<
	@$(call synth_check,$<)

$(PLX_SUMMARY): $(RTL_SOURCES) $(PLX_SDC) $(TOOLS_DIR)/synth.tcl
	@$(SYNTH_TOOL_CHECK) || { echo "synthesis tool not found"; exit 1; }
	@mkdir -p $(PLX_SYNTH_DIR)
	@rm -f $@
	@$(call synth_run,pk_plx,$(PLX_SYNTH_DIR),lists=$(PLX_SYNTH_LIST),$(PLX_SYNTH_PARAMS),$(SYNTH_STAGES),$(PLX_SYNTH_DIR)/pk_plx.log,$(PLX_SDC),$(IHP_PLX_SRAM_SLOW))

# -----------------------------------------------------------------------------
# Layout under the stock flow, then equivalence of the routed netlist
# -----------------------------------------------------------------------------
# The full block synthesizes to about 160,000 cells, so it is laid out unit
# by unit from the unit netlists of synth-units, all from syn/config.mk.
PNR_DIR     ?= $(BUILD_DIR)/pnr
PNR_UNITS   ?= $(SYNTH_UNITS)
PNR_CONFIG  ?= syn/config.mk
FLOW_HOME   ?= /opt/orfs/flow
LAYPNR      := $(shell command -v laypnr)
PNR_INPUTS  := $(PNR_CONFIG) $(wildcard syn/*.tcl) $(PK_SDC)
EQ_LIBS     := $(IHP_SLOW_LIB) $(IHP_SRAM_SLOW)

# The flow's own make must not see this make's command-line variables. The
# call changes folder, so run it in a subshell.
# $(call pnr_flow,TOP,NETLIST,WORK)
pnr_flow = mkdir -p $(3) && cd $(3) && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL PDK_ROOT=$(PDK_ROOT) \
           make -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
           PNR_TOP=$(1) PNR_NETLIST=$(abspath $(2)) OPENROAD_EXE=$(LAYPNR) \
           NUM_CORES=$(NPROC) WORK_HOME=$(abspath $(3)) >flow.log 2>&1 \
           || { tail -n 20 $(abspath $(3))/flow.log; echo "layout of $(1) failed, see $(3)/flow.log"; exit 1; }

# eqcheck wants its inputs one folder below its working folder, without
# links. The proof is strict: an unknown value of the reference must match
# whatever it holds (golden_x: free), and a reference that holds one at all
# fails, with its sources listed by ref_x.py. The proof still runs then, so
# its own verdict is in the log too. LIBS and SOURCE WORDS default to those
# of the detector's units.
# $(call eq_run,TOP,NETLIST,STAGES,EQDIR[,LIBS,SOURCE WORDS,BUDGET_S])
eq_run = rm -rf $(4) && mkdir -p $(4)/in && cp $(2) $(4)/in/net.v && cp -r $(3) $(4)/in/stages \
         && gatesyn ref --top $(1) $(foreach l,$(if $(5),$(5),$(EQ_LIBS)),--lib $(l)) -D PK_USE_MACROS \
            --findings $(4)/in/ref.findings --json $(4)/in/ref.json -o $(4)/in/ref.v \
            $(if $(6),$(6),-I rtl/include $(UNIT_SOURCES) rtl/pk_cfar.v) >$(4)/ref.log 2>&1 \
         || { tail -n 5 $(4)/ref.log; echo "reference of $(1) not written, see $(4)/ref.log"; exit 1; }; \
         printf '%s\n' "input_paths:" "  - ['in/ref.v', 'in/ref.v.boxes']" "  - ['in/net.v', 'in/ref.v.boxes']" \
           "verilog_design1_top: '$(1)'" "verilog_design2_top: '$(1)'" \
           "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach l,$(if $(5),$(5),$(EQ_LIBS)),'$(l)'))]" \
           "mode: replace" "golden_x: free" "coarse_cells: true" "clock: ['clk']" \
           "hints: ['in/stages']" "budget_wall_s: $(if $(7),$(7),1800)" "report_json: report.json" >$(4)/job.yaml; \
         ( cd $(4) && eqcheck --config job.yaml >eqcheck.log 2>&1 ); proof=$$?; \
         python3 $(TOOLS_DIR)/ref_x.py $(4)/in/ref.findings $(4)/in/ref.json >$(4)/x_sources.txt 2>&1; unknown=$$?; \
         { echo "$(1) eqcheck exit $$proof"; echo "$(1) unknown-value check exit $$unknown"; sed 's/^/$(1) /' $(4)/x_sources.txt; } >$(4)/verdict.txt; \
         status=0; \
         if [ $$unknown -ne 0 ]; then sed 's/^/$(1) /' $(4)/x_sources.txt; echo "reference of $(1) holds unknown values, see $(4)/x_sources.txt"; status=1; fi; \
         if [ $$proof -ne 0 ]; then tail -n 5 $(4)/eqcheck.log; echo "equivalence of $(1) not proved (eqcheck exit $$proof), see $(4)"; status=1; fi; \
         exit $$status

comma := ,

.PHONY: pnr

pnr: $(foreach u,$(PNR_UNITS),$(PNR_DIR)/$(u)/signoff.txt)
	@cat $^

# Each step leaves its own file, so a later step can be redone alone. The
# stamps hold the wall time of their step in seconds.
.PRECIOUS: $(PNR_DIR)/%/layout.stamp $(PNR_DIR)/%/layout.txt

$(PNR_DIR)/%/layout.stamp: $(UNIT_DIR)/%.summary $(PNR_INPUTS)
	@test -n "$(LAYPNR)" || { echo "router not found"; exit 1; }
	@rm -f $@
	@start=$$(date +%s); ( $(call pnr_flow,$*,$(UNIT_DIR)/$*.v,$(PNR_DIR)/$*) ) || exit 1; \
	    echo "layout_s $$(( $$(date +%s) - start ))" >$@

$(PNR_DIR)/%/layout.txt: $(PNR_DIR)/%/layout.stamp $(TOOLS_DIR)/corner_slack.tcl $(TOOLS_DIR)/pnr_check.py
	@rm -f $@
	@$(call corner_run,$(PNR_DIR)/$*/logs/ihp-sg13g2/$*/base,$(PNR_DIR)/$*/results/ihp-sg13g2/$*/base,$(PNR_DIR)/$*/corners.txt)
	@python3 $(TOOLS_DIR)/pnr_check.py $(PNR_DIR)/$*/logs/ihp-sg13g2/$*/base $(PNR_DIR)/$*/corners.txt \
	    $(PNR_DIR)/$*/results/ihp-sg13g2/$*/base >$@.new \
	    || { cat $@.new; exit 1; }
	@mv $@.new $@
	@cat $@

$(PNR_DIR)/%/signoff.txt: $(PNR_DIR)/%/layout.txt $(TOOLS_DIR)/ref_x.py
	@rm -f $@
	@start=$$(date +%s); ( $(call eq_run,$*,$(PNR_DIR)/$*/results/ihp-sg13g2/$*/base/6_final.v,$(UNIT_DIR)/$*.stages,$(abspath $(PNR_DIR)/$*/eq)) ); \
	    status=$$?; echo "eqcheck_s $$(( $$(date +%s) - start ))" >$(PNR_DIR)/$*/eq.stamp; exit $$status
	@{ cat $<; echo "$* routed netlist equivalent to the RTL, no unknown value in its reference," \
	    "$$(cat $(PNR_DIR)/$*/layout.stamp) $$(cat $(PNR_DIR)/$*/eq.stamp)"; } >$@

# laypnr times the routed design again at each corner of the flow, with the
# kit's Liberty files that synthesis reads, and fails if the flow read others.
# The macro files default to those of the sweep buffer.
# $(call corner_run,LOGS,RESULTS,OUT[,SRAM_SLOW,SRAM_FAST])
corner_run = CORNER_LOGS=$(abspath $(1)) CORNER_RESULTS=$(abspath $(2)) CORNER_OUT=$(abspath $(3)) \
             CORNER_LIBS_slow="$(IHP_SLOW_LIB) $(if $(4),$(4),$(IHP_SRAM_SLOW))" \
             CORNER_LIBS_fast="$(IHP_FAST_LIB) $(if $(5),$(5),$(IHP_SRAM_FAST))" \
             $(LAYPNR) -exit $(TOOLS_DIR)/corner_slack.tcl >$(3:.txt=.log) 2>&1 \
             || { tail -n 5 $(3:.txt=.log); echo "corner timing failed, see $(3:.txt=.log)"; exit 1; }

# -----------------------------------------------------------------------------
# Synthesized netlist in the simulator
# -----------------------------------------------------------------------------
# The full-size netlist runs one top-level case from X with the kit's cell
# and SRAM models. The port checker fails the run when a control output is
# unknown after reset.
GATE_DIR  ?= $(BUILD_DIR)/gate
GATE_CASE ?= smoke_ca
GATE_SEED ?= 1
PYTHON    ?= python3

.PHONY: gate

gate: $(SYNTH_SUMMARY)
	@$(SIM_TOOL_CHECK) || { echo "simulator not found"; exit 1; }
	@rm -rf $(GATE_DIR)/$(GATE_CASE) && mkdir -p $(GATE_DIR)
	$(PYTHON) dv/model/gen_case.py $(GATE_CASE) $(GATE_DIR)/$(GATE_CASE) --seed $(GATE_SEED)
	dv/tb/run_case.sh $(GATE_DIR)/gate_$(GATE_CASE).log \
	    $(call gate_sim_run,-f dv/tb/tb_gate.f $(SYNTH_DIR)/$(SYNTH_TOP).v,tb,$(GATE_SEED),+case=$(GATE_DIR)/$(GATE_CASE) +seed=$(GATE_SEED) +test=case)

# The plot extractor's netlist of synth-plx runs one case at PLOT_MAX=256 in
# the same way, with its own port checker and the macro families of its RAMs.
PLX_GATE_DIR  ?= $(BUILD_DIR)/gate/plx
PLX_GATE_CASE ?= plx_record
PLX_GATE_SEED ?= 1

.PHONY: gate-plx

gate-plx: $(PLX_SUMMARY)
	@$(SIM_TOOL_CHECK) || { echo "simulator not found"; exit 1; }
	@rm -rf $(PLX_GATE_DIR)/$(PLX_GATE_CASE) && mkdir -p $(PLX_GATE_DIR)
	$(PYTHON) dv/model/gen_plx_case.py $(PLX_GATE_CASE) $(PLX_GATE_DIR)/$(PLX_GATE_CASE)
	dv/tb/run_case.sh $(PLX_GATE_DIR)/gate_$(PLX_GATE_CASE).log \
	    $(call gate_sim_run,-f dv/plx/tb/tb_gate_plx.f $(PLX_SYNTH_DIR)/pk_plx.v,tb_plx,$(PLX_GATE_SEED),+case=$(PLX_GATE_DIR)/$(PLX_GATE_CASE) +seed=$(PLX_GATE_SEED) +test=case,$(IHP_PLX_SRAM_MODELS))

# The clutter map's netlist of synth-cmap runs one chained case in the same
# way. The netlist has lost the group and visit probes that the checker
# replays, so it is renamed and runs beside an RTL copy of pk_cmap on the same
# inputs, which supplies them. Every output of the netlist must match the
# copy, and its control outputs must be known once reset is released.
CMAP_GATE_DIR  ?= $(BUILD_DIR)/gate/cmap
CMAP_GATE_CASE ?= cmap_land_point
CMAP_GATE_SEED ?= 1
CMAP_GATE_NET  := $(CMAP_GATE_DIR)/pk_cmap_net.v
CMAP_GATE_LOG  := $(CMAP_GATE_DIR)/gate_$(CMAP_GATE_CASE)

.PHONY: gate-cmap

gate-cmap: $(CMAP_SUMMARY)
	@$(SIM_TOOL_CHECK) || { echo "simulator not found"; exit 1; }
	@rm -rf $(CMAP_GATE_DIR) && mkdir -p $(CMAP_GATE_DIR)
	sed 's/^module pk_cmap(/module pk_cmap_net(/' $(CMAP_SYNTH_DIR)/pk_cmap.v >$(CMAP_GATE_NET)
	@grep -q '^module pk_cmap_net(' $(CMAP_GATE_NET) || { echo "no pk_cmap module in $(CMAP_SYNTH_DIR)/pk_cmap.v"; exit 1; }
	PYTHONPATH=dv/model $(PYTHON) dv/model/gen_cmap_case.py $(CMAP_GATE_CASE) --out $(CMAP_GATE_DIR)
	dv/tb/run_case.sh $(CMAP_GATE_LOG).out sh -c "$(call gate_sim_run,-f dv/cmap/tb/tb_gate_cmap.f $(CMAP_GATE_NET),tb_cmap,$(CMAP_GATE_SEED),+case=$(CMAP_GATE_DIR)/$(CMAP_GATE_CASE) +seed=$(CMAP_GATE_SEED) +log=$(CMAP_GATE_LOG).log,$(IHP_PLX_SRAM_MODELS)) && $(PYTHON) dv/cmap/cmap_check.py $(CMAP_GATE_DIR)/$(CMAP_GATE_CASE) $(CMAP_GATE_LOG).log"

# -----------------------------------------------------------------------------
# Plot extractor netlist against its RTL
# -----------------------------------------------------------------------------
# The synthesized netlist of synth-plx is proved equal to the RTL at the same
# parameters, strictly as in the layout's equivalence step.
PLX_EQ_DIR      ?= $(BUILD_DIR)/eq/plx
PLX_EQ_BUDGET_S ?= 1800
PLX_EQ_LIBS     := $(IHP_SLOW_LIB) $(IHP_PLX_SRAM_SLOW)

.PHONY: eq-plx

eq-plx: $(PLX_SUMMARY) $(TOOLS_DIR)/ref_x.py
	@$(SYNTH_TOOL_CHECK) || { echo "synthesis tool not found"; exit 1; }
	@rm -f $(PLX_EQ_DIR).txt
	@start=$$(date +%s); \
	    ( $(call eq_run,pk_plx,$(PLX_SYNTH_DIR)/pk_plx.v,$(PLX_SYNTH_DIR)/pk_plx.stages,$(abspath $(PLX_EQ_DIR)),$(PLX_EQ_LIBS),-f $(PLX_SYNTH_LIST) $(addprefix -G ,$(PLX_SYNTH_PARAMS)),$(PLX_EQ_BUDGET_S)) ); \
	    status=$$?; seconds=$$(( $$(date +%s) - start )); \
	    [ $$status -eq 0 ] || { echo "eq-plx failed after $$seconds s"; exit 1; }; \
	    echo "pk_plx netlist equivalent to the RTL at $(PLX_SYNTH_PARAMS), no unknown value in its reference, eq_s $$seconds" \
	        | tee $(PLX_EQ_DIR).txt

# -----------------------------------------------------------------------------
# Plot extractor layout, unit by unit
# -----------------------------------------------------------------------------
# pk_plx synthesizes to about 71,000 cells, so each unit is synthesized alone
# from the block's file list at PLX_SYNTH_PARAMS and laid out under
# syn/config.mk, which takes syn/pk_plx.sdc and the macro families of
# IHP_PLX_SRAMS for every top named pk_plx_*. The association unit gives
# about 52,000 cells, so its own units go in its place (PLX_ASC_UNITS).
PLX_ASC_UNITS ?= pk_plx_asc
PLX_PNR_UNITS ?= pk_plx_in pk_plx_run $(PLX_ASC_UNITS) pk_plx_fin pk_plx_csr
PLX_UNIT_DIR  := $(SYNTH_DIR)/units/plx
PLX_PNR_DIR   := $(PNR_DIR)/plx
PLX_PNR_INPUTS = $(PNR_CONFIG) $(wildcard syn/*.tcl) $(PLX_SDC)
PLX_RTL       := $(wildcard rtl/plx/*.v rtl/common/*.v rtl/include/*.vh) $(PLX_SYNTH_LIST)

# Units without the block's size parameter take none.
plx_unit_params = $(if $(shell grep -ls 'parameter PLOT_MAX' rtl/plx/$(1).v),$(PLX_SYNTH_PARAMS))

PLX_UNIT_SUMMARIES := $(PLX_PNR_UNITS:%=$(PLX_UNIT_DIR)/%.summary)
PLX_SIGNOFFS       := $(PLX_PNR_UNITS:%=$(PLX_PNR_DIR)/%/signoff.txt)

.PHONY: synth-plx-units pnr-plx
.PRECIOUS: $(PLX_PNR_DIR)/%/layout.stamp $(PLX_PNR_DIR)/%/layout.txt

synth-plx-units: $(PLX_UNIT_SUMMARIES)
	@for s in $^; do \
	    awk '$$1 ~ /^(top|cells|macros|area_um2|worst_slack_ns|critical_to)$$/ { printf "%s ", $$2 } END { print "" }' $$s; \
	done
	@status=0; for s in $^; do $(call synth_check,$$s) || status=1; done; exit $$status

pnr-plx: $(PLX_SIGNOFFS)
	@cat $^

$(PLX_UNIT_SUMMARIES): $(PLX_UNIT_DIR)/%.summary: $(PLX_RTL) $(PLX_SDC) $(TOOLS_DIR)/synth.tcl
	@$(SYNTH_TOOL_CHECK) || { echo "synthesis tool not found"; exit 1; }
	@mkdir -p $(PLX_UNIT_DIR)
	@rm -f $@
	@$(call synth_run,$*,$(PLX_UNIT_DIR),lists=$(PLX_SYNTH_LIST),$(call plx_unit_params,$*),$(SYNTH_STAGES),$(PLX_UNIT_DIR)/$*.log,$(PLX_SDC),$(IHP_PLX_SRAM_SLOW))

$(PLX_PNR_UNITS:%=$(PLX_PNR_DIR)/%/layout.stamp): $(PLX_PNR_DIR)/%/layout.stamp: $(PLX_UNIT_DIR)/%.summary $(PLX_PNR_INPUTS)
	@test -n "$(LAYPNR)" || { echo "router not found"; exit 1; }
	@rm -f $@
	@start=$$(date +%s); ( $(call pnr_flow,$*,$(PLX_UNIT_DIR)/$*.v,$(PLX_PNR_DIR)/$*) ) || exit 1; \
	    echo "layout_s $$(( $$(date +%s) - start ))" >$@

$(PLX_PNR_UNITS:%=$(PLX_PNR_DIR)/%/layout.txt): $(PLX_PNR_DIR)/%/layout.txt: $(PLX_PNR_DIR)/%/layout.stamp $(TOOLS_DIR)/corner_slack.tcl $(TOOLS_DIR)/pnr_check.py
	@rm -f $@
	@$(call corner_run,$(PLX_PNR_DIR)/$*/logs/ihp-sg13g2/$*/base,$(PLX_PNR_DIR)/$*/results/ihp-sg13g2/$*/base,$(PLX_PNR_DIR)/$*/corners.txt,$(IHP_PLX_SRAM_SLOW),$(IHP_PLX_SRAM_FAST))
	@python3 $(TOOLS_DIR)/pnr_check.py $(PLX_PNR_DIR)/$*/logs/ihp-sg13g2/$*/base $(PLX_PNR_DIR)/$*/corners.txt \
	    $(PLX_PNR_DIR)/$*/results/ihp-sg13g2/$*/base >$@.new \
	    || { cat $@.new; exit 1; }
	@mv $@.new $@
	@cat $@

$(PLX_SIGNOFFS): $(PLX_PNR_DIR)/%/signoff.txt: $(PLX_PNR_DIR)/%/layout.txt $(TOOLS_DIR)/ref_x.py
	@rm -f $@
	@start=$$(date +%s); ( $(call eq_run,$*,$(PLX_PNR_DIR)/$*/results/ihp-sg13g2/$*/base/6_final.v,$(PLX_UNIT_DIR)/$*.stages,$(abspath $(PLX_PNR_DIR)/$*/eq),$(PLX_EQ_LIBS),-f $(PLX_SYNTH_LIST) $(addprefix -G ,$(call plx_unit_params,$*)),$(PLX_EQ_BUDGET_S)) ); \
	    status=$$?; echo "eqcheck_s $$(( $$(date +%s) - start ))" >$(PLX_PNR_DIR)/$*/eq.stamp; exit $$status
	@{ cat $<; echo "$* routed netlist equivalent to the RTL, no unknown value in its reference," \
	    "$$(cat $(PLX_PNR_DIR)/$*/layout.stamp) $$(cat $(PLX_PNR_DIR)/$*/eq.stamp)"; } >$@

# -----------------------------------------------------------------------------
# Clutter map at the slow corner, and its layout whole
# -----------------------------------------------------------------------------
# The clutter map is laid out whole from syn/config.mk, which takes
# syn/pk_cmap.sdc for it, and only while it stays under the 40,000 cells of
# one layout.
CMAP_SYNTH_DIR    ?= $(SYNTH_DIR)/cmap
CMAP_SYNTH_LIST   ?= rtl/cmap/pk_cmap.f
CMAP_SYNTH_PARAMS ?=
CMAP_SDC          ?= syn/pk_cmap.sdc
CMAP_SUMMARY      := $(CMAP_SYNTH_DIR)/pk_cmap.summary
CMAP_PNR_DIR      := $(PNR_DIR)/pk_cmap
CMAP_CELLS_MAX    ?= 40000
CMAP_RTL          := $(wildcard rtl/cmap/*.v rtl/common/*.v rtl/include/*.vh) $(CMAP_SYNTH_LIST)

.PHONY: synth-cmap pnr-cmap
.PRECIOUS: $(CMAP_PNR_DIR)/layout.stamp $(CMAP_PNR_DIR)/layout.txt

synth-cmap: $(CMAP_SUMMARY)
	@cat $<
	@$(call synth_check,$<)

$(CMAP_SUMMARY): $(CMAP_RTL) $(CMAP_SDC) $(TOOLS_DIR)/synth.tcl
	@$(SYNTH_TOOL_CHECK) || { echo "synthesis tool not found"; exit 1; }
	@mkdir -p $(CMAP_SYNTH_DIR)
	@rm -f $@
	@$(call synth_run,pk_cmap,$(CMAP_SYNTH_DIR),lists=$(CMAP_SYNTH_LIST),$(CMAP_SYNTH_PARAMS),$(SYNTH_STAGES),$(CMAP_SYNTH_DIR)/pk_cmap.log,$(CMAP_SDC),$(IHP_PLX_SRAM_SLOW))

pnr-cmap: $(CMAP_PNR_DIR)/signoff.txt
	@cat $<

$(CMAP_PNR_DIR)/layout.stamp: $(CMAP_SUMMARY) $(PNR_CONFIG) $(wildcard syn/*.tcl) $(CMAP_SDC)
	@test -n "$(LAYPNR)" || { echo "router not found"; exit 1; }
	@$(call synth_check,$<)
	@cells=$$(awk '$$1 == "cells" { print $$2 }' $<); \
	    [ -n "$$cells" ] && [ $$cells -lt $(CMAP_CELLS_MAX) ] \
	    || { echo "pk_cmap has $${cells:-no count of} cells, not under $(CMAP_CELLS_MAX), so it is not laid out whole"; exit 1; }
	@rm -f $@
	@start=$$(date +%s); ( $(call pnr_flow,pk_cmap,$(CMAP_SYNTH_DIR)/pk_cmap.v,$(CMAP_PNR_DIR)) ) || exit 1; \
	    echo "layout_s $$(( $$(date +%s) - start ))" >$@

$(CMAP_PNR_DIR)/layout.txt: $(CMAP_PNR_DIR)/layout.stamp $(TOOLS_DIR)/corner_slack.tcl $(TOOLS_DIR)/pnr_check.py
	@rm -f $@
	@$(call corner_run,$(CMAP_PNR_DIR)/logs/ihp-sg13g2/pk_cmap/base,$(CMAP_PNR_DIR)/results/ihp-sg13g2/pk_cmap/base,$(CMAP_PNR_DIR)/corners.txt,$(IHP_PLX_SRAM_SLOW),$(IHP_PLX_SRAM_FAST))
	@python3 $(TOOLS_DIR)/pnr_check.py $(CMAP_PNR_DIR)/logs/ihp-sg13g2/pk_cmap/base $(CMAP_PNR_DIR)/corners.txt \
	    $(CMAP_PNR_DIR)/results/ihp-sg13g2/pk_cmap/base >$@.new \
	    || { cat $@.new; exit 1; }
	@mv $@.new $@
	@cat $@

$(CMAP_PNR_DIR)/signoff.txt: $(CMAP_PNR_DIR)/layout.txt $(TOOLS_DIR)/ref_x.py
	@rm -f $@
	@start=$$(date +%s); ( $(call eq_run,pk_cmap,$(CMAP_PNR_DIR)/results/ihp-sg13g2/pk_cmap/base/6_final.v,$(CMAP_SYNTH_DIR)/pk_cmap.stages,$(abspath $(CMAP_PNR_DIR)/eq),$(PLX_EQ_LIBS),-f $(CMAP_SYNTH_LIST) $(addprefix -G ,$(CMAP_SYNTH_PARAMS)),$(PLX_EQ_BUDGET_S)) ); \
	    status=$$?; echo "eqcheck_s $$(( $$(date +%s) - start ))" >$(CMAP_PNR_DIR)/eq.stamp; exit $$status
	@{ cat $<; echo "pk_cmap routed netlist equivalent to the RTL, no unknown value in its reference," \
	    "$$(cat $(CMAP_PNR_DIR)/layout.stamp) $$(cat $(CMAP_PNR_DIR)/eq.stamp)"; } >$@
