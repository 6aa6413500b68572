# =============================================================================
# Makefile : lint, tests, elaboration, coverage, formal and mutant targets
# =============================================================================

BUILD_DIR    ?= build
PYTHON       ?= python3
VERILATOR    ?= verilator
SLANG        ?= slang
NPROC        := $(shell nproc)

RTL_F        := rtl/pk_cfar.f
TOP          := pk_cfar
SMALL_PARAMS := WIN_MAX=8 BUF_DEPTH=32

# Verilator builds draw on make's job server when make runs with -j, and
# otherwise compile on every core.
VL_BUILD_JOBS = $(if $(filter -j%,$(MAKEFLAGS)),,--build-jobs 0)

PLX_F        := rtl/plx/pk_plx.f
PLX_TOP      := pk_plx
PLX_SIZES    := 256 8

CMAP_F       := rtl/cmap/pk_cmap.f
CMAP_TOP     := pk_cmap

include tools/tools.mk
include tools/flow.mk
include dv/unit/log2/log2.mk
-include dv/unit/rank/rank.mk
include dv/unit/cen/cen.mk
include dv/tb/tb.mk
include dv/plx/plx.mk
include dv/cmap/cmap.mk
include dv/coverage/coverage.mk
-include dv/formal/formal.mk
include dv/stats/stats.mk
-include dv/cmap/stats.mk
include dv/plx/unit/in/in.mk
include dv/plx/unit/run/run.mk
include dv/plx/unit/asc/asc.mk
include dv/plx/unit/fin/fin.mk
include dv/plx/unit/csr/csr.mk
include dv/cmap/unit/cmap_unit.mk
include dv/cmap/unit/top/top.mk
include dv/coverage/cmap_coverage.mk

.PHONY: check lint lint-verilator lint-slang test test-model test-plx-units elab mutants \
        mutants-draw mutants-draw-plx mutants-draw-cmap mutants-equiv edge-far clean

# -----------------------------------------------------------------------------
# Everything CI runs
# -----------------------------------------------------------------------------
# The stages share one job server of NPROC slots, so that the mutant rows, the
# proofs, the coverage runs and the tests fill the cores together. make starts
# goals in order, so the longest proof and the builds that the Verilator runs
# wait on go first, and the mutant rows fill the cores behind them. Each
# target's output is printed whole when it ends, and every run keeps its log.
CHECK_TARGETS := formal test coverage coverage-plx coverage-cmap mutants lint elab
CHECK_EARLY    = $(TB_VL_BINS) $(COV_OUT)/vl1/Vtb $(COV_OUT)/vl4/Vtb
CHECK_DIR     := $(BUILD_DIR)/check

$(CHECK_DIR)/%.passed: %
	@mkdir -p $(@D) && touch $@

check:
	@rm -rf $(CHECK_DIR)
	+@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -j$(NPROC) \
	    --output-sync=target -k $(CHECK_DIR)/formal.passed $(CHECK_EARLY) \
	    $(CHECK_TARGETS:%=$(CHECK_DIR)/%.passed); \
	passed=$$(ls $(CHECK_DIR) 2>/dev/null | wc -l); \
	echo "check: $$passed passed, $$(( $(words $(CHECK_TARGETS)) - passed )) failed"; \
	[ $$passed -eq $(words $(CHECK_TARGETS)) ]

# -----------------------------------------------------------------------------
# Lint, on the full-size and the reduced build
# -----------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall -f $(RTL_F) --top-module $(TOP) \
	    $(addprefix -G,$(SMALL_PARAMS))
	$(foreach size,$(PLX_SIZES),$(VERILATOR) --lint-only -Wall -f $(PLX_F) \
	    --top-module $(PLX_TOP) -GPLOT_MAX=$(size) &&) true
	$(VERILATOR) --lint-only -Wall -f $(CMAP_F) --top-module $(CMAP_TOP)

lint-slang:
	$(SLANG) -q -f $(RTL_F) --top $(TOP)
	$(SLANG) -q -f $(RTL_F) --top $(TOP) $(addprefix -G,$(SMALL_PARAMS))
	$(foreach size,$(PLX_SIZES),$(SLANG) -q -f $(PLX_F) --top $(PLX_TOP) \
	    -GPLOT_MAX=$(size) &&) true
	$(SLANG) -q -f $(CMAP_F) --top $(CMAP_TOP)

# -----------------------------------------------------------------------------
# Elaboration check of the whole design
# -----------------------------------------------------------------------------
elab:
	@$(SYNTH_TOOL_CHECK) || { echo "elab: synthesis tool missing"; exit 1; }
	$(call elab_run,$(TOP),-f $(RTL_F))
	$(call elab_run,$(TOP),-f $(RTL_F),$(addprefix -G ,$(SMALL_PARAMS)))
	$(call elab_run,$(PLX_TOP),-f $(PLX_F),-G PLOT_MAX=256)
	$(call elab_run,$(PLX_TOP),-f $(PLX_F),-G PLOT_MAX=8)
	$(call elab_run,$(CMAP_TOP),-f $(CMAP_F))

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
PLX_UNIT_TESTS := test-plx-in test-plx-run test-plx-asc test-plx-fin test-plx-csr

test: test-model test-log2 test-rank test-cen test-top timing test-plx-units test-plx test-cmap-units test-cmap-top test-cmap
	@echo "test: all test targets passed"

test-model:
	$(PYTHON) -m pytest -q dv/model/tests

test-plx-units: $(PLX_UNIT_TESTS)

# -----------------------------------------------------------------------------
# False alarms cell by cell across the paper's clutter edge, EXC and GO
# -----------------------------------------------------------------------------
EDGE_FAR_SWEEPS ?= 400
EDGE_FAR_OUT    := $(BUILD_DIR)/edge_far

edge-far: $(TB_OUT)/vl1/Vtb
	@mkdir -p $(EDGE_FAR_OUT)
	@for point in k4m8 k10m16; do \
	    $(PYTHON) dv/model/edge_far.py case --point $$point --sweeps $(EDGE_FAR_SWEEPS) \
	        --out $(EDGE_FAR_OUT)/$$point >/dev/null || exit 1; \
	    $(TB_DIR)/run_case.sh $(EDGE_FAR_OUT)/$$point.log $(TB_OUT)/vl1/Vtb \
	        +case=$(EDGE_FAR_OUT)/$$point +seed=1 +test=case \
	        +declog=$(EDGE_FAR_OUT)/$$point.dec || exit 1; \
	    $(PYTHON) dv/model/edge_far.py log --point $$point --log $(EDGE_FAR_OUT)/$$point.dec \
	        --plan $(EDGE_FAR_OUT)/$$point/edge_far.txt > $(EDGE_FAR_OUT)/$$point.txt || exit 1; \
	    echo "edge-far $$point: $$(grep '^# ' $(EDGE_FAR_OUT)/$$point.txt | tr '\n' ' ')"; \
	done

# -----------------------------------------------------------------------------
# Mutants: deliberate one-line faults on copies of rtl/
# -----------------------------------------------------------------------------
# Rows draw on make's job server when make runs with -j.
mutants:
	+$(PYTHON) scripts/mutants.py run --build $(BUILD_DIR)/mutants -j $(NPROC)

mutants-draw:
	$(PYTHON) scripts/mutants.py draw --build $(BUILD_DIR)/mutants

# The plot extractor's rows, drawn by file group in rough proportion to the
# group's logic lines, as prefixes:count. pk_plx.v holds no operator to draw.
# A retired row is replaced from its own group and class with the seed
# plot-extractor-second.
PLX_MUTANT_DRAWS := pk_plx_in:6 pk_plx_run:2 pk_plx_asc:16 pk_plx_fin,pk_plx_div:4 pk_plx_csr:2
PLX_MUTANT_SEED  := plot-extractor

mutants-draw-plx:
	$(foreach draw,$(PLX_MUTANT_DRAWS),$(PYTHON) scripts/mutants.py draw \
	    --build $(BUILD_DIR)/mutants --units plx --seed $(PLX_MUTANT_SEED) \
	    --files $(word 1,$(subst :, ,$(draw))) --count $(word 2,$(subst :, ,$(draw))) &&) true

# The clutter map's rows, drawn by file group as prefixes:kinds:count, with
# kinds c (control), d (data) or cd (half each). The top's prefix ends in a
# dot so that it names pk_cmap.v alone. pk_cmap_div.v holds no operator to
# draw and pk_cmap_cnt.v too few logic lines for a row of its own. The cell
# path has one datapath line with an operator, so the top gives one more
# datapath row and one fewer control row to keep the halves even.
CMAP_MUTANT_DRAWS := pk_cmap_vis:cd:12 pk_cmap_axi:cd:4 pk_cmap_csr:cd:4 \
                     pk_cmap_upd,pk_cmap_div:cd:4 pk_cmap_cell:c:2 pk_cmap_cell:d:1 \
                     pk_cmap.:c:1 pk_cmap.:d:2
CMAP_MUTANT_SEED  := clutter-map
# Three rows of the visit unit lost their line when its buffer slots moved to
# pk_cmap_slot.v, and were replaced there, by class, with the seed
# clutter-map-second.
comma             := ,
cmap_draw_field    = $(word $(2),$(subst :, ,$(1)))
cmap_draw_kinds    = $(if $(filter cd,$(1)),control$(comma)data,$(if $(filter c,$(1)),control,data))

mutants-draw-cmap:
	$(foreach draw,$(CMAP_MUTANT_DRAWS),$(PYTHON) scripts/mutants.py draw \
	    --build $(BUILD_DIR)/mutants --units cmap --seed $(CMAP_MUTANT_SEED) \
	    --files $(call cmap_draw_field,$(draw),1) \
	    --kinds $(call cmap_draw_kinds,$(call cmap_draw_field,$(draw),2)) \
	    --count $(call cmap_draw_field,$(draw),3) &&) true

# Rows marked equivalent in the table, proved again. Outside check because the
# equivalence runs take several minutes each.
mutants-equiv:
	$(PYTHON) scripts/mutants.py equiv --build $(BUILD_DIR)/mutants \
	    --ids $$(awk -F'\t' '$$9 ~ /^equivalent/ { printf "%s%s", sep, $$1; sep = "," }' \
	    dv/mutants/mutants.tsv)

clean:
	rm -rf $(BUILD_DIR)
