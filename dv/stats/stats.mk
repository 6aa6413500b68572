# =============================================================================
# stats.mk : false-alarm and false-censoring acceptance targets
# =============================================================================
# Included from the top Makefile and run from the repository root. The
# simulator target needs sim_run from the tool settings. The testbench must
# write every decision it sees to the file given by +declog=FILE, one line
# per decision in the expected-decision format. Every register-load file in
# the constants folder is one acceptance point of the same name.

PYTHON    ?= python3
BUILD_DIR ?= build

STATS_DIR     := dv/stats
STATS_BUILD   := $(BUILD_DIR)/stats
STATS_RUN     := $(PYTHON) $(STATS_DIR)/run_stats.py
STATS_CONST   := dv/tests/cases/constants
STATS_JOBS    ?= 8
STATS_SEED    ?= 1
STATS_SIM_F   ?= -f rtl/pk_cfar.f -f dv/tb/tb.f
STATS_POINTS  := $(basename $(notdir $(wildcard $(STATS_CONST)/*.txt)))
STATS_RTL     := $(STATS_BUILD)/rtl
STATS_RESULTS := $(foreach p,$(STATS_POINTS),$(STATS_RTL)/$(p)/result.json)

.PHONY: stats stats-model stats-rtl stats-rtl-points constants constants-check

stats: stats-model stats-rtl

# -----------------------------------------------------------------------------
# Bit-exact model on the committed constants
# -----------------------------------------------------------------------------
stats-model:
	@mkdir -p $(STATS_BUILD)/model
	$(STATS_RUN) model --jobs $(STATS_JOBS) --out $(STATS_BUILD)/model

# -----------------------------------------------------------------------------
# Testbench on the RTL, one case folder and decision log per point
# -----------------------------------------------------------------------------
# A point whose run fails still gets a result that records the failure, and
# a point without a result counts as failed in the report. Until the
# testbench writes +declog, a run that matched every expected decision is
# analysed on dec_exp.txt, which then equals the RTL's decision stream.
stats-rtl:
	-$(MAKE) -f $(firstword $(MAKEFILE_LIST)) -k -j$(STATS_JOBS) stats-rtl-points
	$(STATS_RUN) report --source rtl --out $(STATS_RTL)

stats-rtl-points: $(STATS_RESULTS)

$(STATS_RTL)/%/result.json: $(STATS_CONST)/%.txt $(STATS_DIR)/run_stats.py
	$(if $(sim_run),,$(error sim_run is not defined, include the tool settings))
	@rm -rf $(STATS_RTL)/$* && mkdir -p $(STATS_RTL)/$*
	$(STATS_RUN) case $* $(STATS_RTL)/$*/case
	-$(call sim_run,$(STATS_SIM_F),tb,$(STATS_SEED),+case=$(STATS_RTL)/$*/case \
	    +declog=$(STATS_RTL)/$*/dec.txt) > $(STATS_RTL)/$*/sim.log 2>&1
	$(STATS_RUN) rtl $* --out $(STATS_RTL)

# -----------------------------------------------------------------------------
# Constants by Monte Carlo
# -----------------------------------------------------------------------------
# Writes the register-load files into the build tree and compares them with
# the committed ones. Intermediate results are cached per clutter point.
constants-check:
	STATS_BUILD=$(STATS_BUILD) $(PYTHON) dv/model/mc_constants.py --jobs $(STATS_JOBS) \
	    --write $(STATS_BUILD)/constants --check
	diff -r -x '.*' $(STATS_BUILD)/constants $(STATS_CONST)

constants:
	STATS_BUILD=$(STATS_BUILD) $(PYTHON) dv/model/mc_constants.py --jobs $(STATS_JOBS) \
	    --write $(STATS_CONST) --check
