# =============================================================================
# plx.mk : plot extractor testbench targets
# =============================================================================
# Every run goes through dv/tb/run_case.sh, which passes it only on exit
# status 0 and a final "TB PASS" line. The simulator runs come from sim_run
# and sim_run_random in the tools include.

BUILD_DIR      ?= build
PYTHON         ?= python3
VERILATOR      ?= verilator
PLX_VERILATOR  ?= $(VERILATOR) --binary --timing --assert --build-jobs 2
PLX_VLT_WAIVE  := -Wno-TICKCOUNT -Wno-WIDTHEXPAND

PLX_RTL_F      ?= rtl/plx/pk_plx.f
CFAR_RTL_F     ?= rtl/pk_cfar.f
PLX_TB_DIR     := dv/plx/tb
PLX_RUN        := dv/tb/run_case.sh
PLX_GEN        ?= dv/model/gen_plx_case.py
CFAR_GEN       ?= dv/model/gen_case.py
CHAIN_GEN      ?= dv/model/chain_scenes.py
PLX_OUT        := $(BUILD_DIR)/plx
PLX_CASE_DIR   := $(PLX_OUT)/cases
PLX_CHAIN_DIR  := $(PLX_OUT)/chain_cases
PLX_LOG_DIR    := $(PLX_OUT)/logs
# extra sources or include folders for every build
PLX_EXTRA      ?=

# -----------------------------------------------------------------------------
# Selection
# -----------------------------------------------------------------------------
PLX_SIMS         ?= verilator sim
PLX_SEED         ?= 1
PLX_JOBS         ?= 2
PLX_CASES        ?= $(shell $(PYTHON) $(PLX_GEN) list)
PLX_RESET_CASES  ?= plx_sticky_cut plx_extended_targets plx_seal_walk
PLX_RANDOM_CASES ?= plx_sticky_cut plx_merge_late
PLX_SINK_CASES   ?= plx_extended_targets plx_split_pair plx_overflow_merged
PLX_SINK_PCT     ?= 60
# Chained scenes (chain_ names) come from CHAIN_GEN with their own seeds,
# other chained cases from the detector's generator. Some scenes run again
# with a slow plot sink.
PLX_CHAIN_SCENES ?= $(shell $(PYTHON) $(CHAIN_GEN) list)
PLX_CHAIN_CASES  ?= smoke_ca ca_family $(PLX_CHAIN_SCENES)
PLX_CHAIN_SINK_CASES ?= chain_extended chain_split_pair chain_dense
PLX_CHAIN_SINK_PCT   ?= 25
# Held-link runs: the testbench holds the link between the two blocks for
# stretches of about PLX_CHAIN_HOLD cycles, PLX_CHAIN_FREE apart, so that
# pk_cfar drops records and merges summaries. Their cases must be written
# for a report sink that is not always ready.
PLX_CHAIN_HOLD_CASES ?= chain_held_link
PLX_CHAIN_HOLD       ?= 6000
PLX_CHAIN_FREE       ?= 3000
# The random themes run in PLX_CASES. Seeds kept from soak runs and named
# cases that fail run in test-plx alone, because coverage-plx fails on any
# failing run.
PLX_RAND_THEMES  ?= $(shell $(PYTHON) $(PLX_GEN) themes)
PLX_KEPT_CASES   ?= $(shell $(PYTHON) $(PLX_GEN) kept)

PLX_SOURCES := $(wildcard $(PLX_TB_DIR)/*.sv $(PLX_TB_DIR)/*.f dv/plx/checkers/*.sv \
               rtl/plx/*.v rtl/plx/*/*.v rtl/common/*.v rtl/include/*.vh) $(wildcard $(PLX_RTL_F))
PLX_CHAIN_SOURCES := $(PLX_SOURCES) $(wildcard rtl/*.v rtl/*/*.v dv/checkers/*.sv) $(CFAR_RTL_F) \
                     dv/tb/tb_pkg.sv dv/tb/tb_cfar_dut.svh dv/tb/tb_cfar_host.svh
PLX_MODEL   := $(wildcard dv/model/*.py dv/model/plxmodel/*.py dv/model/pkmodel/*.py)

.PHONY: test-plx test-plx-build test-plx-case plx-one plx-cases plx-build plx-soak

# -----------------------------------------------------------------------------
# Builds and cases
# -----------------------------------------------------------------------------
# One Verilator binary per PLOT_MAX.
$(PLX_OUT)/vl_p%/Vtb_plx: $(PLX_SOURCES)
	@mkdir -p $(PLX_OUT)
	$(PLX_VERILATOR) $(PLX_VLT_WAIVE) -Mdir $(PLX_OUT)/vl_p$* $(PLX_EXTRA) -f $(PLX_RTL_F) \
	    -f $(PLX_TB_DIR)/tb_plx.f --top-module tb_plx -GPLOT_MAX=$* --x-assign unique \
	    --x-initial unique -o Vtb_plx >$(PLX_OUT)/vl_p$*.log 2>&1 \
	    || { tail -n 20 $(PLX_OUT)/vl_p$*.log; exit 1; }

# Both file lists carry the shared wrappers in rtl/common, so the chain
# waives their second declaration.
$(PLX_OUT)/vl_chain/Vtb_chain: $(PLX_CHAIN_SOURCES)
	@mkdir -p $(PLX_OUT)
	$(PLX_VERILATOR) $(PLX_VLT_WAIVE) -Wno-MODDUP -Mdir $(PLX_OUT)/vl_chain $(PLX_EXTRA) -f $(CFAR_RTL_F) \
	    -f $(PLX_RTL_F) -f $(PLX_TB_DIR)/tb_chain.f --top-module tb_chain --x-assign unique \
	    --x-initial unique -o Vtb_chain >$(PLX_OUT)/vl_chain.log 2>&1 \
	    || { tail -n 20 $(PLX_OUT)/vl_chain.log; exit 1; }

$(PLX_CASE_DIR)/%.stamp: $(PLX_MODEL)
	rm -rf $(PLX_CASE_DIR)/$* && mkdir -p $(PLX_CASE_DIR)
	$(PYTHON) $(PLX_GEN) $* $(PLX_CASE_DIR)/$*
	touch $@

$(PLX_CHAIN_DIR)/%.stamp: $(PLX_MODEL)
	rm -rf $(PLX_CHAIN_DIR)/$* && mkdir -p $(PLX_CHAIN_DIR)
	$(if $(filter chain_%,$*),$(PYTHON) $(CHAIN_GEN) $* $(PLX_CHAIN_DIR)/$*,$(PYTHON) $(CFAR_GEN) $* \
	    $(PLX_CHAIN_DIR)/$* --seed $(PLX_SEED))
	touch $@

# The case lists are expanded only here, so that runs of single cases do not
# call the generators.
plx_all_cases = $(sort $(PLX_CASES) $(PLX_KEPT_CASES) $(PLX_SINK_CASES) $(PLX_RESET_CASES) \
                      $(PLX_RANDOM_CASES))

plx-cases:
	@$(if $(strip $(PLX_CASES)),,echo "plx-cases: no plot extractor cases from $(PLX_GEN)"; exit 1;) \
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory \
	    $(foreach c,$(plx_all_cases),$(PLX_CASE_DIR)/$(c).stamp) \
	    $(foreach c,$(sort $(PLX_CHAIN_CASES) $(PLX_CHAIN_HOLD_CASES)),$(PLX_CHAIN_DIR)/$(c).stamp)

# Binaries for every PLOT_MAX that the cases ask for, and the chain.
plx_sizes = sizes=$$(awk '$$1 == "plot_max" { print $$2 }' \
    $(foreach c,$(plx_all_cases),$(PLX_CASE_DIR)/$(c)/params.txt) /dev/null | sort -u)

plx-build: plx-cases
	@$(plx_sizes); \
	$(if $(plx_vl),$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -j $(PLX_JOBS) \
	    $$(for p in $$sizes; do echo $(PLX_OUT)/vl_p$$p/Vtb_plx; done) \
	    $(if $(PLX_CHAIN_CASES)$(PLX_CHAIN_HOLD_CASES),$(PLX_OUT)/vl_chain/Vtb_chain))

# Every case and build that test-plx runs on, without a run
test-plx-build: plx-build
	$(plx_check_sim)
	@$(if $(filter sim,$(PLX_SIMS)),$(plx_sizes); \
	for p in $$sizes; do \
	    $(call sim_build,$(PLX_EXTRA) -f $(PLX_RTL_F) -f $(PLX_TB_DIR)/tb_plx.f -GPLOT_MAX=$$p,tb_plx) \
	        || exit 1; \
	done; \
	$(if $(PLX_CHAIN_CASES)$(PLX_CHAIN_HOLD_CASES),$(call sim_build,$(PLX_EXTRA) -f $(CFAR_RTL_F) -f $(PLX_RTL_F) \
	    -f $(PLX_TB_DIR)/tb_chain.f,tb_chain),true),true)

# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------
# make plx-one PLX_SIM=verilator|sim PLX_TEST=case|reset|chain PLX_CASE=name
#              [PLX_INIT=_random] [PLX_SINK=percent] [PLX_HOLD=cycles]
# PLX_INIT=_random starts pk_plx from a random two-state value, PLX_SINK
# overrides the ready percentage of the case's plot sink, and PLX_HOLD holds
# the chain's link for stretches of about that many cycles, PLX_CHAIN_FREE
# apart.
PLX_SIM  ?= verilator
PLX_TEST ?= case
PLX_INIT ?=
PLX_SINK ?=
PLX_HOLD ?=

plx_dir    = $(if $(filter chain,$(PLX_TEST)),$(PLX_CHAIN_DIR),$(PLX_CASE_DIR))/$(PLX_CASE)
plx_top    = $(if $(filter chain,$(PLX_TEST)),tb_chain,tb_plx)
plx_list   = $(if $(filter chain,$(PLX_TEST)),-f $(CFAR_RTL_F) -f $(PLX_RTL_F) -f $(PLX_TB_DIR)/tb_chain.f,-f $(PLX_RTL_F) -f $(PLX_TB_DIR)/tb_plx.f -GPLOT_MAX=$$size)
plx_binary = $(if $(filter chain,$(PLX_TEST)),$(PLX_OUT)/vl_chain/Vtb_chain,$(PLX_OUT)/vl_p$$size/Vtb_plx)

# A chained run is judged by the model afterwards, on the beats it logged.
plx-one:
	@dir=$(plx_dir); \
	size=$$(awk '$$1 == "plot_max" { print $$2 }' $$dir/params.txt 2>/dev/null); \
	size=$${size:-256}; \
	name=$(PLX_SIM)$(PLX_INIT)_$(PLX_TEST)$(if $(PLX_SINK),_sink$(PLX_SINK))$(if $(PLX_HOLD),_hold$(PLX_HOLD))_$(PLX_CASE); \
	log=$(PLX_LOG_DIR)/$$name.log; \
	plus="+case=$$dir +seed=$(PLX_SEED) +test=$(PLX_TEST) $(if $(PLX_SINK),+sink_ready_pct=$(PLX_SINK)) \
	    $(if $(PLX_HOLD),+link_hold=$(PLX_HOLD) +link_free=$(PLX_CHAIN_FREE))"; \
	$(if $(filter chain,$(PLX_TEST)),plus="$$plus +chain_log=$(PLX_LOG_DIR)/$$name.beats";) \
	if [ "$(PLX_SIM)" = verilator ]; then \
	    cmd="$(plx_binary) $$plus +verilator+seed+$(PLX_SEED) +verilator+error+limit+20 \
	        $(if $(PLX_INIT),+verilator+rand+reset+2)"; \
	else \
	    cmd="$(call $(if $(PLX_INIT),sim_run_random,sim_run),$(PLX_EXTRA) $(plx_list),$(plx_top),$(PLX_SEED),$$plus,pk_plx)"; \
	fi; \
	$(if $(filter chain,$(PLX_TEST)),cmd="$$cmd && $(PYTHON) $(PLX_TB_DIR)/chain_check.py $(PLX_LOG_DIR)/$$name.beats";) \
	out=$$($(PLX_RUN) $$log sh -c "$$cmd" 2>&1); \
	status=$$?; \
	printf '%-4s %-18s %-10s %-19s %s\n' $$([ $$status -eq 0 ] && echo PASS || echo FAIL) \
	    "$(PLX_SIM)$(PLX_INIT)" $(PLX_TEST)$(if $(PLX_SINK),/$(PLX_SINK))$(if $(PLX_HOLD),/hold) $(PLX_CASE) "$$(echo "$$out" | head -n 1)"; \
	[ $$status -eq 0 ] || echo "$$out" | tail -n +2 | sed 's/^/    /'; \
	exit $$status

# -----------------------------------------------------------------------------
# Every case, reset in mid-traffic, random initial state and the chain
# -----------------------------------------------------------------------------
plx_check_sim = $(if $(filter sim,$(PLX_SIMS)),$(if $(sim_run),,$(error sim_run is not defined, include the tools make file)))

# A case listed in the known failures must fail in at least one of its runs,
# and any other failing case fails the target.
PLX_KNOWN := dv/plx/known_failures.txt

test-plx: plx-build
	$(plx_check_sim)
	@test -f $(PLX_KNOWN) || { echo "test-plx: $(PLX_KNOWN) missing"; exit 1; }; \
	mkdir -p $(PLX_LOG_DIR); \
	runs=$(PLX_OUT)/runs.txt; results=$(PLX_OUT)/results.txt; \
	: >$$runs; \
	for s in $(PLX_SIMS); do \
	    for c in $(PLX_CASES) $(PLX_KEPT_CASES); do echo "PLX_SIM=$$s PLX_TEST=case PLX_CASE=$$c PLX_INIT=" >>$$runs; done; \
	    for c in $(PLX_SINK_CASES); do echo "PLX_SIM=$$s PLX_TEST=case PLX_CASE=$$c PLX_INIT= PLX_SINK=$(PLX_SINK_PCT)" >>$$runs; done; \
	    for c in $(PLX_RESET_CASES); do echo "PLX_SIM=$$s PLX_TEST=reset PLX_CASE=$$c PLX_INIT=" >>$$runs; done; \
	    for c in $(PLX_RANDOM_CASES); do echo "PLX_SIM=$$s PLX_TEST=case PLX_CASE=$$c PLX_INIT=_random" >>$$runs; done; \
	    for c in $(PLX_CHAIN_CASES); do echo "PLX_SIM=$$s PLX_TEST=chain PLX_CASE=$$c PLX_INIT=" >>$$runs; done; \
	    for c in $(PLX_CHAIN_SINK_CASES); do echo "PLX_SIM=$$s PLX_TEST=chain PLX_CASE=$$c PLX_INIT= PLX_SINK=$(PLX_CHAIN_SINK_PCT)" >>$$runs; done; \
	    for c in $(PLX_CHAIN_HOLD_CASES); do echo "PLX_SIM=$$s PLX_TEST=chain PLX_CASE=$$c PLX_INIT= PLX_HOLD=$(PLX_CHAIN_HOLD)" >>$$runs; done; \
	done; \
	xargs -P $(PLX_JOBS) -L 1 $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -s plx-one \
	    <$$runs >$$results 2>$(PLX_OUT)/xargs.err; \
	cat $$results; \
	total=$$(wc -l <$$runs); passed=$$(grep -c '^PASS ' $$results); \
	status=0; \
	verdicts=$$(grep -c '^\(PASS\|FAIL\) ' $$results); \
	[ $$verdicts -eq $$total ] || { echo "test-plx: $$verdicts results for $$total runs"; status=1; }; \
	known=$$(grep -v '^#' $(PLX_KNOWN) | awk 'NF { print $$1 }'); \
	for c in $$(awk '$$1 == "FAIL" { print $$4 }' $$results | sort -u); do \
	    if echo "$$known" | grep -qx "$$c"; then \
	        echo "known failure: $$(grep "^$$c " $(PLX_KNOWN))"; \
	    else \
	        echo "unexpected failure: $$c"; status=1; \
	    fi; \
	done; \
	for c in $$known; do \
	    if awk -v c=$$c '$$1 ~ /^(PASS|FAIL)$$/ && $$4 == c' $$results | grep -q . && \
	        ! awk -v c=$$c '$$4 == c && $$1 == "FAIL"' $$results | grep -q .; then \
	        echo "listed as a known failure but passes: $$c"; status=1; \
	    fi; \
	done; \
	echo "test-plx: $$passed of $$total runs passed"; \
	exit $$status

# make test-plx-case CASE=name [TEST=case|reset|chain] [PLX_INIT=_random] [PLX_SIMS=sim]
plx_sub = $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory
plx_vl  = $(filter verilator,$(PLX_SIMS))

test-plx-case:
	$(plx_check_sim)
	@$(if $(CASE),,echo "test-plx-case: give CASE=name"; exit 1;) \
	test=$(or $(TEST),case); \
	if [ $$test = chain ]; then \
	    $(plx_sub) $(PLX_CHAIN_DIR)/$(CASE).stamp $(if $(plx_vl),$(PLX_OUT)/vl_chain/Vtb_chain) || exit 1; \
	else \
	    $(plx_sub) $(PLX_CASE_DIR)/$(CASE).stamp || exit 1; \
	    size=$$(awk '$$1 == "plot_max" { print $$2 }' $(PLX_CASE_DIR)/$(CASE)/params.txt); \
	    $(if $(plx_vl),$(plx_sub) $(PLX_OUT)/vl_p$$size/Vtb_plx || exit 1;) \
	fi; \
	failed=0; \
	for s in $(PLX_SIMS); do \
	    $(plx_sub) -s plx-one PLX_SIM=$$s PLX_TEST=$$test PLX_CASE=$(CASE) 2>/dev/null || failed=1; \
	done; \
	[ $$failed -eq 0 ]

# -----------------------------------------------------------------------------
# Pass and flush time against pk_cfar
# -----------------------------------------------------------------------------
# make perf-plx [PLX_PERF_SIM=sim|verilator] [PLX_PERF_SIZES="128 256"]
# A measurement like timing, so it is not part of check. pk_cfar feeds the
# extractor in the chain, FLUSH is written after every few summaries, and the
# monitor bound into pk_plx_in logs every pass and flush. Each case runs at
# every PLOT_MAX of PLX_PERF_SIZES. The cases 64 and 4096 are dense sweeps of
# that length. The walk case opens a plot on every fourth cell, each with a
# live boundary above it, and follows them with an empty sweep and a flush.
# The hold after the last item of a sweep (pass end and any flush after it)
# must stay within PLX_IN_HOLD = 2 PLOT_MAX + PLX_PASS_LAT cycles, which the
# monitor takes from the RTL, a flush must take at most PLOT_MAX cycles, the
# input FIFO must empty during every pass, and s_axis_tready must never fall
# while tvalid is high. The run also has to pass the chained testbench and
# the model's check. The walk figure is the longest time from the last item
# of a sweep to the end of its pass.
PLX_PERF_CASES   ?= 64 4096 walk
PLX_PERF_SIZES   ?= 128 256
PLX_PERF_SIM     ?= sim
PLX_PERF_GEN     := dv/model/gen_plx_perf.py
PLX_PERF_MON     := $(PLX_TB_DIR)/pk_plx_perf_mon.sv
PLX_PERF_DIR     := $(PLX_OUT)/perf
# pk_cfar sweep time, 8 L + 85 cycles
CFAR_CELL_CYCLES := 8
CFAR_SWEEP_EXTRA := 85

plx_perf_list = -f $(CFAR_RTL_F) -f $(PLX_RTL_F) -f $(PLX_TB_DIR)/tb_chain.f $(PLX_PERF_MON)

.PHONY: perf-plx

$(PLX_PERF_DIR)/cases/%.stamp: $(PLX_PERF_GEN) $(PLX_MODEL)
	rm -rf $(PLX_PERF_DIR)/cases/$* && mkdir -p $(PLX_PERF_DIR)/cases
	$(PYTHON) $(PLX_PERF_GEN) $* $(PLX_PERF_DIR)/cases/$* --seed $(PLX_SEED)
	touch $@

$(PLX_OUT)/vl_perf_p%/Vtb_chain: $(PLX_CHAIN_SOURCES) $(PLX_PERF_MON)
	@mkdir -p $(PLX_OUT)
	$(PLX_VERILATOR) $(PLX_VLT_WAIVE) -Wno-MODDUP -Mdir $(PLX_OUT)/vl_perf_p$* $(PLX_EXTRA) $(plx_perf_list) \
	    --top-module tb_chain -GPLOT_MAX=$* --x-assign unique --x-initial unique -o Vtb_chain \
	    >$(PLX_OUT)/vl_perf_p$*.log 2>&1 || { tail -n 20 $(PLX_OUT)/vl_perf_p$*.log; exit 1; }

# PLX_PERF_LOG replaces the run's log, to check the judgement on an edited one.
perf-plx: $(foreach c,$(PLX_PERF_CASES),$(PLX_PERF_DIR)/cases/$(c).stamp) \
          $(if $(filter verilator,$(PLX_PERF_SIM)),$(foreach p,$(PLX_PERF_SIZES),$(PLX_OUT)/vl_perf_p$(p)/Vtb_chain))
	$(if $(filter sim,$(PLX_PERF_SIM)),$(if $(sim_run),,$(error sim_run is not defined, include the tools make file)))
	@failed=0; \
	for p in $(PLX_PERF_SIZES); do \
	for c in $(PLX_PERF_CASES); do \
	    dir=$(PLX_PERF_DIR)/cases/$$c; log=$(PLX_PERF_DIR)/$(PLX_PERF_SIM)_p$${p}_$$c.log; \
	    beats=$(PLX_PERF_DIR)/p$${p}_$$c.beats; verdict=$(PLX_PERF_DIR)/p$${p}_$$c.verdict; \
	    every=$$(awk '$$1 == "flush_every" { print $$2 }' $$dir/params.txt); \
	    sweeps=$$(awk '$$1 == "sweeps" { print $$2 }' $$dir/params.txt); \
	    cells=$$(awk '$$1 == "cells" { print $$2 }' $$dir/params.txt); \
	    plus="+case=$$dir +seed=$(PLX_SEED) +test=chain +flush_every=$$every +chain_log=$$beats"; \
	    if [ "$(PLX_PERF_SIM)" = verilator ]; then \
	        cmd="$(PLX_OUT)/vl_perf_p$$p/Vtb_chain $$plus +verilator+seed+$(PLX_SEED) +verilator+error+limit+20"; \
	    else \
	        cmd="$(call sim_run,$(PLX_EXTRA) $(plx_perf_list) -GPLOT_MAX=$$p,tb_chain,$(PLX_SEED),$$plus)"; \
	    fi; \
	    cmd="$$cmd && $(PYTHON) $(PLX_TB_DIR)/chain_check.py --plot-max $$p $$beats"; \
	    if [ -z "$(PLX_PERF_LOG)" ]; then \
	        $(PLX_RUN) $$log sh -c "$$cmd" >$$verdict 2>&1 \
	            || { echo "perf-plx: PLOT_MAX=$$p $$c run failed"; sed 's/^/    /' $$verdict; failed=1; }; \
	    else \
	        log=$(PLX_PERF_LOG); \
	    fi; \
	    awk -v name=$$c -v size=$$p -v cells=$$cells -v sweeps=$$sweeps -v every=$$every \
	        -v sweep_time=$$(( $(CFAR_CELL_CYCLES) * cells + $(CFAR_SWEEP_EXTRA) )) ' \
	        function field(key,    i, kv) { \
	            for (i = 2; i <= NF; i++) { split($$i, kv, "="); if (kv[1] == key) return kv[2] + 0 } \
	            bad = bad " " key; return -1 } \
	        /^PERF pass / { passes++; v = field("cycles"); if (v > pass) pass = v; \
	            v = field("tail"); if (v > walk) walk = v; if (v > hold) hold = v; \
	            if (field("drained") != 1) full++; next } \
	        /^PERF flush / { v = field("cycles"); if (v > flush) flush = v; \
	            v = field("hold"); if (v > hold) hold = v; \
	            if (field("pass") > 0) { held++; v = field("pass") + field("cycles"); if (v > both) both = v } next } \
	        /^PERF end / { ends++; peak = field("fifo_peak"); depth = field("fifo_depth"); \
	            over = field("fifo_over"); low = field("tready_low"); open = field("open"); \
	            limit = field("hold_limit"); next } \
	        /^PERF / { bad = bad " unparsed"; next } \
	        END { status = 0; \
	            if (ends != 1 || bad != "" || cells <= 0) { printf "perf-plx: PLOT_MAX=%d %s monitor summary missing or unreadable (%s)\n", size, name, bad; exit 1 } \
	            if (passes != sweeps) { printf "perf-plx: PLOT_MAX=%d %s %d passes measured, %d sweeps sent\n", size, name, passes, sweeps; status = 1 } \
	            if (held < int((sweeps - 1) / every)) { printf "perf-plx: PLOT_MAX=%d %s %d flushes after a pass, expected %d\n", size, name, held, int((sweeps - 1) / every); status = 1 } \
	            if (full != 0) { printf "perf-plx: PLOT_MAX=%d %s the input FIFO did not drain in %d passes\n", size, name, full; status = 1 } \
	            if (open != 0) { printf "perf-plx: PLOT_MAX=%d %s a pass or flush was still open at the end\n", size, name; status = 1 } \
	            if (flush > size) { printf "perf-plx: PLOT_MAX=%d %s flush of %d cycles, above PLOT_MAX\n", size, name, flush; status = 1 } \
	            printf "perf-plx: PLOT_MAX=%d %-4s L=%d pass %d walk %d flush %d pass+flush %d sweep %d hold %d (limit %d) fifo_peak %d/%d tready_low %d\n", \
	                size, name, cells, pass, walk, flush, both, sweep_time, hold, limit, peak, depth, low; \
	            if (hold > limit || over != 0 || low != 0) status = 1; \
	            exit status }' $$log || failed=1; \
	done; \
	done; \
	[ $$failed -eq 0 ]

# -----------------------------------------------------------------------------
# Further seeds of every random scene
# -----------------------------------------------------------------------------
# make plx-soak [PLX_SOAK_SEEDS=20] [PLX_SOAK_FIRST=1] [PLX_SIMS=...]
# Runs each theme of PLX_RAND_THEMES on the seeds PLX_SOAK_FIRST onwards,
# outside check, and lists every failing theme and seed. A failing seed is
# kept as a named case before it is reported as a known failure.
PLX_SOAK_SEEDS ?= 20
PLX_SOAK_FIRST ?= 1
PLX_SOAK_OUT   := $(PLX_OUT)/soak

plx-soak:
	$(plx_check_sim)
	@$(if $(strip $(PLX_RAND_THEMES)),,echo "plx-soak: no random themes from $(PLX_GEN)"; exit 1;) \
	mkdir -p $(PLX_SOAK_OUT)/cases $(PLX_SOAK_OUT)/logs; \
	runs=$(PLX_SOAK_OUT)/runs.txt; results=$(PLX_SOAK_OUT)/results.txt; \
	: >$$runs; \
	for t in $(PLX_RAND_THEMES); do \
	    for k in $$(seq $(PLX_SOAK_FIRST) $$(( $(PLX_SOAK_FIRST) + $(PLX_SOAK_SEEDS) - 1 ))); do \
	        name=$${t}_s$$k; \
	        rm -rf $(PLX_SOAK_OUT)/cases/$$name; \
	        $(PYTHON) $(PLX_GEN) $$t $(PLX_SOAK_OUT)/cases/$$name --seed $$k \
	            || { echo "plx-soak: $$t seed $$k not generated"; exit 1; }; \
	        for s in $(PLX_SIMS); do echo "PLX_SIM=$$s PLX_TEST=case PLX_CASE=$$name" >>$$runs; done; \
	    done; \
	done; \
	sizes=$$(awk '$$1 == "plot_max" { print $$2 }' $(PLX_SOAK_OUT)/cases/*/params.txt | sort -u); \
	$(if $(plx_vl),$(plx_sub) -j $(PLX_JOBS) $$(for p in $$sizes; do echo $(PLX_OUT)/vl_p$$p/Vtb_plx; done) || exit 1;) \
	xargs -P $(PLX_JOBS) -L 1 $(plx_sub) -s plx-one PLX_CASE_DIR=$(PLX_SOAK_OUT)/cases \
	    PLX_LOG_DIR=$(PLX_SOAK_OUT)/logs <$$runs >$$results 2>$(PLX_SOAK_OUT)/xargs.err; \
	total=$$(wc -l <$$runs); passed=$$(grep -c '^PASS ' $$results); \
	grep -v '^PASS \|^    ' $$results; \
	status=0; \
	[ $$(grep -c '^\(PASS\|FAIL\) ' $$results) -eq $$total ] || { echo "plx-soak: results missing for some of $$total runs"; status=1; }; \
	for c in $$(awk '$$1 == "FAIL" { print $$4 }' $$results | sort -u); do \
	    echo "plx-soak: failing theme and seed: $${c%_s*} seed $${c##*_s}"; status=1; \
	done; \
	echo "plx-soak: $$passed of $$total runs passed, logs in $(PLX_SOAK_OUT)/logs"; \
	exit $$status
