# =============================================================================
# cmap.mk : clutter map testbench targets
# =============================================================================
# Every run goes through dv/tb/run_case.sh, which passes it only on exit
# status 0 and a final "TB PASS" line. A chained run writes its log and the
# checker judges it afterwards. The simulator runs come from sim_run and
# sim_run_random in the tools include.

BUILD_DIR      ?= build
PYTHON         ?= python3
VERILATOR      ?= verilator
CMAP_VERILATOR ?= $(VERILATOR) --binary --timing --assert --build-jobs 2
CMAP_VLT_WAIVE := -Wno-TICKCOUNT -Wno-WIDTHEXPAND -Wno-MODDUP

CMAP_RTL_F     ?= rtl/cmap/pk_cmap.f
CMAP_CFAR_F    ?= rtl/pk_cfar.f
CMAP_PLX_F     ?= rtl/plx/pk_plx.f
CMAP_TB_DIR    := dv/cmap/tb
CMAP_GEN       := PYTHONPATH=dv/model $(PYTHON) dv/model/gen_cmap_case.py
CMAP_PERF_GEN  := $(PYTHON) dv/cmap/gen_cmap_perf.py
CMAP_CHECK     := $(PYTHON) dv/cmap/cmap_check.py
CMAP_RUN       := dv/tb/run_case.sh
CMAP_OUT       := $(BUILD_DIR)/cmap
CMAP_CASE_DIR  := $(CMAP_OUT)/cases
CMAP_LOG_DIR   := $(CMAP_OUT)/logs
CMAP_KNOWN     := dv/cmap/known_failures.txt

# -----------------------------------------------------------------------------
# Selection
# -----------------------------------------------------------------------------
# Every case runs on each simulator. Some run again with pk_plx behind the
# detector, and the memory model's self-test runs alone and shared.
CMAP_SIMS      ?= verilator sim
CMAP_SEED      ?= 1
CMAP_JOBS      ?= 2
CMAP_CASES     ?= $(shell $(CMAP_GEN) --list)
CMAP_PLX_CASES ?= cmap_land_point cmap_two_instances
CMAP_AXI_TESTS ?= single shared

# A list may also be given with commas (CMAP_CASES=cmap_wrap,cmap_k0), so
# that it fits one word of a mutant row's test.
cmap_comma     := ,
cmap_cases      = $(subst $(cmap_comma), ,$(CMAP_CASES))
cmap_plx_cases  = $(subst $(cmap_comma), ,$(CMAP_PLX_CASES))
cmap_axi_tests  = $(subst $(cmap_comma), ,$(CMAP_AXI_TESTS))

CMAP_SOURCES := $(wildcard $(CMAP_TB_DIR)/*.sv $(CMAP_TB_DIR)/*.f dv/cmap/checkers/*.sv \
                dv/cmap/checkers/*.f dv/tb/*.sv dv/tb/*.svh dv/checkers/*.sv rtl/*.v rtl/*/*.v rtl/include/*.vh) \
                $(wildcard $(CMAP_RTL_F)) $(CMAP_CFAR_F) $(CMAP_PLX_F)
CMAP_MODEL   := $(wildcard dv/model/*.py dv/model/cmapmodel/*.py dv/model/pkmodel/*.py)

cmap_list = -f $(CMAP_CFAR_F) -f $(CMAP_PLX_F) -f $(CMAP_RTL_F) -f $(CMAP_TB_DIR)/tb_cmap.f
cmap_axi_list = -f $(CMAP_TB_DIR)/tb_cmap_axi.f

.PHONY: test-cmap test-cmap-build cmap-one cmap-cases cmap-build perf-cmap

# -----------------------------------------------------------------------------
# Builds and cases
# -----------------------------------------------------------------------------
# One binary per instance count, 1 or 2.
$(CMAP_OUT)/vl%/Vtb_cmap: $(CMAP_SOURCES)
	@test -f $(CMAP_RTL_F) || { echo "cmap: $(CMAP_RTL_F) missing"; exit 1; }
	@mkdir -p $(CMAP_OUT)
	$(CMAP_VERILATOR) $(CMAP_VLT_WAIVE) -Mdir $(CMAP_OUT)/vl$* $(cmap_list) --top-module tb_cmap \
	    -GINSTANCES=$* --x-assign unique --x-initial unique -o Vtb_cmap >$(CMAP_OUT)/vl$*.log 2>&1 \
	    || { tail -n 20 $(CMAP_OUT)/vl$*.log; exit 1; }

$(CMAP_OUT)/vl_axi/Vtb_cmap_axi: $(wildcard $(CMAP_TB_DIR)/*.sv dv/cmap/checkers/*.sv) $(CMAP_TB_DIR)/tb_cmap_axi.f
	@mkdir -p $(CMAP_OUT)
	$(CMAP_VERILATOR) -Wno-TICKCOUNT -Wno-WIDTHEXPAND -Mdir $(CMAP_OUT)/vl_axi $(cmap_axi_list) \
	    --top-module tb_cmap_axi -o Vtb_cmap_axi >$(CMAP_OUT)/vl_axi.log 2>&1 \
	    || { tail -n 20 $(CMAP_OUT)/vl_axi.log; exit 1; }

$(CMAP_CASE_DIR)/%.stamp: $(CMAP_MODEL)
	rm -rf $(CMAP_CASE_DIR)/$* && mkdir -p $(CMAP_CASE_DIR)
	$(CMAP_GEN) $* --out $(CMAP_CASE_DIR)
	touch $@

cmap-cases:
	@$(if $(strip $(cmap_cases)),,echo "cmap-cases: no cases from the generator"; exit 1;) \
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory \
	    $(foreach c,$(cmap_cases),$(CMAP_CASE_DIR)/$(c).stamp)

# Only the builds that the selected cases run on
cmap-build: cmap-cases
	+@$(if $(filter verilator,$(CMAP_SIMS)),builds=$$(for c in $(cmap_cases); do \
	    awk '$$1 == "instances" { n = $$2 } END { print "$(CMAP_OUT)/vl" (n ? n : 1) "/Vtb_cmap" }' \
	        $(CMAP_CASE_DIR)/$$c/params.txt 2>/dev/null || echo $(CMAP_OUT)/vl1/Vtb_cmap; \
	    done | sort -u); \
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -j $(CMAP_JOBS) $$builds \
	    $(if $(strip $(cmap_axi_tests)),$(CMAP_OUT)/vl_axi/Vtb_cmap_axi))

# Every build that test-cmap runs on, without a run
test-cmap-build: cmap-build
	$(cmap_check_sim)
	$(if $(filter sim,$(CMAP_SIMS)),$(call sim_build,$(cmap_list) -GINSTANCES=1,tb_cmap))

# -----------------------------------------------------------------------------
# One run
# -----------------------------------------------------------------------------
# make cmap-one CMAP_SIM=verilator|sim CMAP_CASE=name [CMAP_PLX=1]
# make cmap-one CMAP_SIM=verilator|sim CMAP_TEST=axi CMAP_CASE=single|shared
# A case with "OPT random_init 1" in its cmap.txt starts pk_cmap from a
# random two-state value.
# CMAP_MAX_CYCLES lowers the testbench's cycle limit of a case. A fault that
# keeps the memory busy after the stimulus otherwise runs to the 40,000,000
# cycle default.
CMAP_SIM        ?= verilator
CMAP_TEST       ?= case
CMAP_PLX        ?=
CMAP_MAX_CYCLES ?=

cmap-one:
	@dir=$(CMAP_CASE_DIR)/$(CMAP_CASE); \
	name=$(CMAP_SIM)_$(CMAP_TEST)$(if $(CMAP_PLX),_plx)_$(CMAP_CASE); \
	log=$(CMAP_LOG_DIR)/$$name.out; \
	if [ "$(CMAP_TEST)" = axi ]; then \
	    plus="+test=$(CMAP_CASE) +seed=$(CMAP_SEED)"; \
	    if [ "$(CMAP_SIM)" = verilator ]; then \
	        cmd="$(CMAP_OUT)/vl_axi/Vtb_cmap_axi $$plus +verilator+seed+$(CMAP_SEED) +verilator+error+limit+20"; \
	    else \
	        cmd="$(call sim_run,$(cmap_axi_list),tb_cmap_axi,$(CMAP_SEED),$$plus)"; \
	    fi; \
	    kind=memory; \
	else \
	    inst=$$(awk '$$1 == "instances" { print $$2 }' $$dir/params.txt 2>/dev/null); \
	    inst=$${inst:-1}; \
	    random=$$(awk '$$1 == "OPT" && $$2 == "random_init" && $$3 == 1' $$dir/cmap*.txt 2>/dev/null); \
	    plus="+case=$$dir +seed=$(CMAP_SEED) +log=$(CMAP_LOG_DIR)/$$name.log $(if $(CMAP_PLX),+plx)"; \
	    plus="$$plus $(if $(CMAP_MAX_CYCLES),+max_cycles=$(CMAP_MAX_CYCLES))"; \
	    if [ "$(CMAP_SIM)" = verilator ]; then \
	        cmd="$(CMAP_OUT)/vl$$inst/Vtb_cmap $$plus +verilator+seed+$(CMAP_SEED) +verilator+error+limit+20"; \
	        [ -z "$$random" ] || cmd="$$cmd +verilator+rand+reset+2"; \
	    elif [ -z "$$random" ]; then \
	        cmd="$(call sim_run,$(cmap_list) -GINSTANCES=$$inst,tb_cmap,$(CMAP_SEED),$$plus)"; \
	    else \
	        cmd="$(call sim_run_random,$(cmap_list) -GINSTANCES=$$inst,tb_cmap,$(CMAP_SEED),$$plus,pk_cmap)"; \
	    fi; \
	    cmd="$$cmd && $(CMAP_CHECK) $$dir $(CMAP_LOG_DIR)/$$name.log"; \
	    kind=$(CMAP_TEST)$(if $(CMAP_PLX),/plx)$${random:+/random}; \
	fi; \
	out=$$($(CMAP_RUN) $$log sh -c "$$cmd" 2>&1); \
	status=$$?; \
	printf '%-4s %-10s %-13s %-20s %s\n' $$([ $$status -eq 0 ] && echo PASS || echo FAIL) \
	    $(CMAP_SIM) $$kind $(CMAP_CASE) "$$(echo "$$out" | head -n 1)"; \
	[ $$status -eq 0 ] || echo "$$out" | tail -n +2 | sed 's/^/    /'; \
	exit $$status

# -----------------------------------------------------------------------------
# Every case on both simulators
# -----------------------------------------------------------------------------
# A case listed in the known failures must fail in at least one of its runs,
# and any other failing case fails the target.
cmap_check_sim = $(if $(filter sim,$(CMAP_SIMS)),$(if $(sim_run),,$(error sim_run is not defined, include the tools make file)))

test-cmap: cmap-build
	$(cmap_check_sim)
	@test -f $(CMAP_KNOWN) || { echo "test-cmap: $(CMAP_KNOWN) missing"; exit 1; }; \
	mkdir -p $(CMAP_LOG_DIR); \
	runs=$(CMAP_OUT)/runs.txt; results=$(CMAP_OUT)/results.txt; \
	: >$$runs; \
	for s in $(CMAP_SIMS); do \
	    for t in $(cmap_axi_tests); do echo "CMAP_SIM=$$s CMAP_TEST=axi CMAP_CASE=$$t" >>$$runs; done; \
	    for c in $(cmap_cases); do echo "CMAP_SIM=$$s CMAP_CASE=$$c" >>$$runs; done; \
	    for c in $(cmap_plx_cases); do echo "CMAP_SIM=$$s CMAP_CASE=$$c CMAP_PLX=1" >>$$runs; done; \
	done; \
	xargs -P $(CMAP_JOBS) -L 1 $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -s cmap-one \
	    <$$runs >$$results 2>$(CMAP_OUT)/xargs.err; \
	cat $$results; \
	total=$$(wc -l <$$runs); passed=$$(grep -c '^PASS ' $$results); \
	status=0; \
	verdicts=$$(grep -c '^\(PASS\|FAIL\) ' $$results); \
	[ $$verdicts -eq $$total ] || { echo "test-cmap: $$verdicts results for $$total runs"; status=1; }; \
	known=$$(grep -v '^#' $(CMAP_KNOWN) | awk 'NF { print $$1 }'); \
	for c in $$(awk '$$1 == "FAIL" { print $$4 }' $$results | sort -u); do \
	    if echo "$$known" | grep -qx "$$c"; then \
	        echo "known failure: $$(grep "^$$c " $(CMAP_KNOWN))"; \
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
	echo "test-cmap: $$passed passed, $$((total - passed)) failed"; \
	exit $$status

# -----------------------------------------------------------------------------
# Rate against a slow memory
# -----------------------------------------------------------------------------
# make perf-cmap [CMAP_PERF_SIM=sim|verilator]
# A measurement like timing, so it is not part of check. Each run is a
# steady rotation against a memory of 1,000 cycles with random ready. Once
# the bins have learned, every group of a run at the radar's repetition
# interval must be mapped. Back-to-back groups at L = 64 report how many
# were left unmapped. Every run must also pass the checker.
CMAP_PERF_RUNS ?= $(shell $(CMAP_PERF_GEN) list)
CMAP_PERF_SIM  ?= sim
CMAP_PERF_DIR  := $(CMAP_OUT)/perf

$(CMAP_PERF_DIR)/cases/%.stamp: dv/cmap/gen_cmap_perf.py $(CMAP_MODEL)
	rm -rf $(CMAP_PERF_DIR)/cases/$* && mkdir -p $(CMAP_PERF_DIR)/cases
	$(CMAP_PERF_GEN) $* $(CMAP_PERF_DIR)/cases/$* --seed $(CMAP_SEED)
	touch $@

perf-cmap: $(foreach r,$(CMAP_PERF_RUNS),$(CMAP_PERF_DIR)/cases/$(r).stamp) \
           $(if $(filter verilator,$(CMAP_PERF_SIM)),$(CMAP_OUT)/vl1/Vtb_cmap)
	$(if $(filter sim,$(CMAP_PERF_SIM)),$(if $(sim_run),,$(error sim_run is not defined, include the tools make file)))
	@failed=0; \
	for r in $(CMAP_PERF_RUNS); do \
	    dir=$(CMAP_PERF_DIR)/cases/$$r; log=$(CMAP_PERF_DIR)/$(CMAP_PERF_SIM)_$$r.log; \
	    plus="+case=$$dir +seed=$(CMAP_SEED) +log=$$log"; \
	    if [ "$(CMAP_PERF_SIM)" = verilator ]; then \
	        cmd="$(CMAP_OUT)/vl1/Vtb_cmap $$plus +verilator+seed+$(CMAP_SEED) +verilator+error+limit+20"; \
	    else \
	        cmd="$(call sim_run,$(cmap_list) -GINSTANCES=1,tb_cmap,$(CMAP_SEED),$$plus)"; \
	    fi; \
	    cmd="$$cmd && $(CMAP_CHECK) $$dir $$log"; \
	    $(CMAP_RUN) $(CMAP_PERF_DIR)/$$r.out sh -c "$$cmd" >$(CMAP_PERF_DIR)/$$r.verdict 2>&1 \
	        || { echo "perf-cmap: $$r run failed"; sed 's/^/    /' $(CMAP_PERF_DIR)/$$r.verdict; failed=1; }; \
	    awk -v run=$$r ' \
	        FILENAME ~ /perf.txt$$/ { value[$$1] = $$2; next } \
	        $$1 == "G" { groups++; if ($$3 >= value["steady_from"]) { steady++; if ($$5 == 1) mapped++ } } \
	        END { if (groups == 0) { printf "perf-cmap: %s no group probe in the log\n", run; exit 1 } \
	            printf "perf-cmap: %s steady groups %d mapped %d unmapped %d\n", run, steady, mapped, steady - mapped; \
	            if (!value["back_to_back"] && (steady == 0 || mapped != steady)) exit 1 }' \
	        $$dir/perf.txt $$log || failed=1; \
	done; \
	[ $$failed -eq 0 ]
