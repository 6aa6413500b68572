# =============================================================================
# tb.mk : top-level testbench and timing targets
# =============================================================================
# Every run goes through run_case.sh, which passes it only on exit status 0
# and a final "TB PASS" line. The simulator runs come from sim_run and
# sim_run_random in the tools include. Each run is a make target of its own,
# so make -j runs them side by side.

BUILD_DIR     ?= build
PYTHON        ?= python3
VERILATOR     ?= verilator
SIM_VERILATOR ?= $(VERILATOR) --binary --timing --assert
# The checkers look back up to 16 cycles with $$past and compare narrow
# counters with integer constants. The RTL itself is linted with -Wall.
TB_VLT_WAIVE  := -Wno-TICKCOUNT -Wno-WIDTHEXPAND
RTL_F         ?= rtl/pk_cfar.f

TB_DIR        := dv/tb
TB_OUT        := $(BUILD_DIR)/tb
TB_CASE_DIR   := $(TB_OUT)/cases
TB_LOG_DIR    := $(TB_OUT)/logs
TB_RUN_DIR    := $(TB_OUT)/runs
TB_TIMING_DIR := $(TB_OUT)/timing
TB_VL_BINS    := $(TB_OUT)/vl1/Vtb $(TB_OUT)/vl4/Vtb
TB_SEED       ?= 1

# -----------------------------------------------------------------------------
# Selection
# -----------------------------------------------------------------------------
TB_SIMS          ?= verilator sim
TB_CASES         ?= $(shell $(PYTHON) dv/model/gen_case.py list)
TB_RESET_TESTS   := reset_input reset_detect reset_sink reset_edge
TB_RESET_CASE    ?= reset_defaults
# The same-cycle rows drive their own traffic and only load this case.
TB_SAME_TESTS    := same_cycle
TB_SAME_CASE     ?= reset_defaults
TB_RANDOM_CASES  ?= smoke_ca reset_defaults
TB_TIMING_CASES  ?= timing_4096 smoke_ca ca_family acosd_accad excision review_edges
TB_TIMING_SIM    ?= sim
TB_SWEEP_BUDGET  := 33000
TEST             ?= case

TB_SOURCES := $(wildcard $(TB_DIR)/*.sv $(TB_DIR)/*.svh dv/checkers/*.sv) $(TB_DIR)/tb.f \
              $(wildcard dv/checkers/*.f rtl/*.v rtl/*/*.v rtl/include/*.vh) $(RTL_F)
TB_MODEL   := $(wildcard dv/model/*.py dv/model/pkmodel/*.py)

.PHONY: test-top test-top-build test-case timing tb-cases tb-build FORCE

# -----------------------------------------------------------------------------
# Builds and cases
# -----------------------------------------------------------------------------
# One Verilator binary per instance count, 1 or 4.
$(TB_OUT)/vl%/Vtb: $(TB_SOURCES)
	@mkdir -p $(TB_OUT)
	+$(SIM_VERILATOR) $(VL_BUILD_JOBS) $(TB_VLT_WAIVE) -Mdir $(TB_OUT)/vl$* -f $(RTL_F) -f $(TB_DIR)/tb.f --top-module tb \
	    -GINSTANCES=$* --x-assign unique --x-initial unique -o Vtb >$(TB_OUT)/vl$*.log 2>&1 \
	    || { tail -n 20 $(TB_OUT)/vl$*.log; exit 1; }

tb-build: $(TB_OUT)/vl1/Vtb

# Every case and build that test-top runs on, without a run
test-top-build: tb-cases $(if $(filter verilator,$(TB_SIMS)),$(TB_VL_BINS))
	$(tb_sim_check)
	$(if $(filter sim,$(TB_SIMS)),$(foreach n,1 4,$(call sim_build,-f $(RTL_F) -f $(TB_DIR)/tb.f -GINSTANCES=$(n),tb) &&) true)

$(TB_CASE_DIR)/%.stamp: $(TB_MODEL)
	rm -rf $(TB_CASE_DIR)/$* && mkdir -p $(TB_CASE_DIR)
	$(PYTHON) dv/model/gen_case.py $* $(TB_CASE_DIR)/$* --seed $(TB_SEED)
	touch $@

tb-cases: $(foreach c,$(TB_CASES),$(TB_CASE_DIR)/$(c).stamp)

# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------
# $(call tb_one,SIM,TEST,CASE,RANDOM,PLUSARGS,LOG) with SIM verilator or sim
# and RANDOM empty or "_random" for a random initial state in pk_cfar.
tb_one = dir=$(TB_CASE_DIR)/$(3); \
    inst=$$(awk '$$1 == "instances" { print $$2 }' $$dir/params.txt); \
    plus="+case=$$dir +seed=$(TB_SEED) +test=$(2) $(5)"; \
    printf '%-17s ' "$(1)$(4)"; \
    if [ "$(1)" = verilator ]; then \
        $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -s $(TB_OUT)/vl$$inst/Vtb && \
        $(TB_DIR)/run_case.sh $(6) $(TB_OUT)/vl$$inst/Vtb $$plus +verilator+seed+$(TB_SEED) \
            +verilator+error+limit+20 $(if $(4),+verilator+rand+reset+2); \
    else \
        $(TB_DIR)/run_case.sh $(6) $(call $(if $(4),sim_run_random,sim_run),-f $(RTL_F) -f $(TB_DIR)/tb.f -GINSTANCES=$$inst,tb,$(TB_SEED),$$plus,pk_cfar); \
    fi

# The lines of a run are printed in one piece, since runs go side by side,
# and RESULT holds "pass" only when the run passed.
# $(call tb_record,SIM,TEST,CASE,RANDOM,PLUSARGS,LOG,RESULT)
tb_record = rm -f $(7); mkdir -p $(dir $(7)); \
    out=$$({ $(call tb_one,$(1),$(2),$(3),$(4),$(5),$(6)); } 2>&1); status=$$?; \
    printf '%s\n' "$$out"; \
    [ $$status -ne 0 ] || echo pass >$(7)

# A run's name is SIM[_random]/TEST/CASE.
tb_sim  = $(firstword $(subst _, ,$(firstword $(subst /, ,$(1)))))
tb_rand = $(findstring _random,$(firstword $(subst /, ,$(1))))
tb_test = $(word 2,$(subst /, ,$(1)))
tb_case = $(word 3,$(subst /, ,$(1)))

# Pass count of a list of result files, every missing file a failure
# $(call tb_count,NAME,RESULTS)
tb_count = passed=$$(cat $(2) 2>/dev/null | grep -c '^pass$$'); \
    echo "$(1): $$passed of $(words $(2)) runs passed"; \
    [ $$passed -eq $(words $(2)) ]

tb_sim_check = $(if $(filter sim,$(TB_SIMS) $(TB_TIMING_SIM)),$(if $(sim_run),,$(error sim_run is not defined, include the tools make file)))

FORCE:

# -----------------------------------------------------------------------------
# Every case, the reset tests and random initial state
# -----------------------------------------------------------------------------
TB_RUNS := $(foreach c,$(TB_CASES),$(foreach s,$(TB_SIMS),$(s)/case/$(c))) \
           $(foreach t,$(TB_RESET_TESTS),$(foreach s,$(TB_SIMS),$(s)/$(t)/$(TB_RESET_CASE))) \
           $(foreach t,$(TB_SAME_TESTS),$(foreach s,$(TB_SIMS),$(s)/$(t)/$(TB_SAME_CASE))) \
           $(foreach c,$(TB_RANDOM_CASES),$(foreach s,$(TB_SIMS),$(s)_random/case/$(c)))
TB_RESULTS := $(patsubst %,$(TB_RUN_DIR)/%.result,$(TB_RUNS))

$(TB_RESULTS): tb-cases FORCE
$(filter $(TB_RUN_DIR)/verilator%,$(TB_RESULTS)): $(TB_VL_BINS)
$(TB_RESULTS): $(TB_RUN_DIR)/%.result:
	$(tb_sim_check)
	@$(call tb_record,$(call tb_sim,$*),$(call tb_test,$*),$(call tb_case,$*),$(call tb_rand,$*),,$(TB_LOG_DIR)/$(subst /,_,$*).log,$@)

test-top: $(TB_RESULTS)
	@$(call tb_count,test-top,$(TB_RESULTS))

# make test-case CASE=name [TEST=reset_input] [TB_SIMS=sim]
test-case: $(TB_CASE_DIR)/$(CASE).stamp
	$(tb_sim_check)
	@$(if $(CASE),,echo "test-case: give CASE=name"; exit 1;) \
	failed=0; \
	for s in $(TB_SIMS); do \
	    { $(call tb_one,$${s},$(TEST),$(CASE),,,$(TB_LOG_DIR)/$${s}_$(TEST)_$(CASE).log); } || failed=1; \
	done; \
	[ $$failed -eq 0 ]

# -----------------------------------------------------------------------------
# Sweep duration and decision latency
# -----------------------------------------------------------------------------
# The duration is measured from the input beat that completes the group, so
# it bounds the time from the bank hand-over. The latency from that beat to
# the first decision, and from a last decision to the next sweep's first, must
# each be one value across every sweep and case.
TB_TIMING_RESULTS := $(patsubst %,$(TB_TIMING_DIR)/$(TB_TIMING_SIM)/case/%.result,$(TB_TIMING_CASES))
TB_TIMING_LOGS    := $(patsubst %,$(TB_TIMING_DIR)/logs/$(TB_TIMING_SIM)_case_%.log,$(TB_TIMING_CASES))

$(TB_TIMING_RESULTS): tb-cases FORCE $(if $(filter verilator,$(TB_TIMING_SIM)),$(TB_VL_BINS))
$(TB_TIMING_RESULTS): $(TB_TIMING_DIR)/%.result:
	$(tb_sim_check)
	@$(call tb_record,$(call tb_sim,$*),$(call tb_test,$*),$(call tb_case,$*),,+sweep_budget=$(TB_SWEEP_BUDGET),$(TB_TIMING_DIR)/logs/$(subst /,_,$*).log,$@)

timing: $(TB_TIMING_RESULTS)
	@failed=0; \
	{ $(call tb_count,timing,$(TB_TIMING_RESULTS)); } || failed=1; \
	logs="$(TB_TIMING_LOGS)"; \
	awk -v budget=$(TB_SWEEP_BUDGET) ' \
	    /^TIMING .* cells=4096 / { for (i = 3; i <= NF; i++) { split($$i, kv, "="); f[kv[1]] = kv[2] } \
	        if (FILENAME ~ /_timing_4096\.log$$/) { full++; if (f["complete_to_last"] > worst) worst = f["complete_to_last"] } } \
	    /latency_complete_to_first=/ { split($$3, kv, "="); idle[kv[2]]++ } \
	    /latency_last_to_first=/ { split($$3, kv, "="); busy[kv[2]]++ } \
	    /spacing_min=/ { split($$3, lo, "="); split($$4, hi, "="); \
	        if (smin == "" || lo[2] + 0 < smin) smin = lo[2] + 0; if (hi[2] + 0 > smax) smax = hi[2] + 0 } \
	    END { status = 0; \
	        if (full == 0) { print "timing: no 4096-cell sweep measured in timing_4096"; status = 1 } \
	        else printf "timing: sweep of 4096 cells, %d cycles from the completing beat to the last decision (budget %d)\n", worst, budget; \
	        if (worst > budget) status = 1; \
	        n = 0; for (v in idle) { n++; printf "timing: completing beat to first decision %d cycles (%d cases)\n", v, idle[v] } \
	        if (n != 1) { print "timing: latency from the completing beat varies or was not measured"; status = 1 } \
	        n = 0; for (v in busy) { n++; printf "timing: last decision to next first decision %d cycles (%d cases)\n", v, busy[v] } \
	        if (n > 1) { print "timing: back-to-back latency varies"; status = 1 } \
	        printf "timing: decision spacing %s to %s cycles within a sweep\n", smin, smax; \
	        if (smin != 8 || smax != 8) status = 1; \
	        exit status }' $$logs || failed=1; \
	[ $$failed -eq 0 ]
