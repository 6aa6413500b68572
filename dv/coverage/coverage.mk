# =============================================================================
# coverage.mk : line, branch and cover point coverage of the RTL
# =============================================================================
# Included from the top Makefile after tb.mk, whose case list, case folders,
# reset tests and same-cycle tests it reuses. Every case runs on a coverage
# build of the top-level testbench with the test plan's cover points bound in.

BUILD_DIR ?= build
PYTHON    ?= python3
VERILATOR ?= verilator
RTL_F     ?= rtl/pk_cfar.f

COV_DIR     := dv/coverage
COV_OUT     := $(BUILD_DIR)/cov
COV_MIN     ?= 90
COV_SEED    ?= 1
COV_TOOL    ?= verilator_coverage
COV_PLAN    := doc/test_plan.rst
COV_EXCLUDE := $(COV_DIR)/exclusions.txt

# Compiled without optimisation, since the C++ build takes far longer than
# every run together.
COV_VERILATOR  = $(VERILATOR) --binary --timing --assert $(VL_BUILD_JOBS) \
                 --coverage-line --coverage-user --output-split 4000 \
                 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# The testbench's own waivers apply. Coverage counters inside a checker
# function called with $past make Verilator report a side effect, which can
# only skew the count of that function's lines, outside rtl/.
COV_VLT_WAIVE := $(TB_VLT_WAIVE) -Wno-SIDEEFFECT

COV_SOURCES := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/checkers/*.sv dv/checkers/*.f) dv/tb/tb.f \
               $(wildcard rtl/*.v rtl/*/*.v rtl/include/*.vh) $(RTL_F)

# Runs: every named case, the reset tests, the same-cycle tests and the
# random initial state cases
COV_CASES       ?= $(TB_CASES)
COV_RESET_TESTS ?= $(TB_RESET_TESTS)
COV_RESET_CASE  ?= $(TB_RESET_CASE)
COV_SAME_TESTS  ?= $(TB_SAME_TESTS)
COV_SAME_CASE   ?= $(TB_SAME_CASE)
COV_RANDOM      ?= $(TB_RANDOM_CASES)

.PHONY: coverage coverage-build coverage-report coverage-start

# -----------------------------------------------------------------------------
# Builds, one per instance count
# -----------------------------------------------------------------------------
$(COV_OUT)/vl%/Vtb: $(COV_SOURCES)
	@mkdir -p $(COV_OUT)
	+$(COV_VERILATOR) $(COV_VLT_WAIVE) -Mdir $(COV_OUT)/vl$* -f $(RTL_F) -f dv/tb/tb.f \
	    dv/checkers/pk_cfar_cov.sv --top-module tb -GINSTANCES=$* \
	    --x-assign unique --x-initial unique -o Vtb \
	    >$(COV_OUT)/vl$*.log 2>&1 || { tail -n 20 $(COV_OUT)/vl$*.log; exit 1; }

# The model writes the cases while the two builds compile.
coverage-build: tb-cases $(COV_OUT)/vl1/Vtb $(COV_OUT)/vl4/Vtb

# -----------------------------------------------------------------------------
# Runs side by side, one coverage file each, then the report
# -----------------------------------------------------------------------------
# $(call cov_run,NAME,CASE,TEST,RANDOM)
define cov_run
COV_RUNS += cov-run-$(1)
.PHONY: cov-run-$(1)
cov-run-$(1): coverage-start coverage-build
	@$(COV_DIR)/run_cov.sh $(COV_OUT) $(1) $(TB_CASE_DIR)/$(2) $(3) $(COV_SEED) $(4)
endef

COV_RUNS :=
$(foreach c,$(COV_CASES),$(eval $(call cov_run,$(c),$(c),case,)))
$(foreach t,$(COV_RESET_TESTS),$(eval $(call cov_run,$(t),$(COV_RESET_CASE),$(t),)))
$(foreach t,$(COV_SAME_TESTS),$(eval $(call cov_run,$(t),$(COV_SAME_CASE),$(t),)))
$(foreach c,$(COV_RANDOM),$(eval $(call cov_run,$(c)_random,$(c),case,random)))

coverage-start:
	@rm -rf $(COV_OUT)/runs $(COV_OUT)/logs $(COV_OUT)/failed.txt
	@mkdir -p $(COV_OUT)/runs $(COV_OUT)/logs

# A run without its coverage file counts as failed, as does one in failed.txt.
coverage: $(COV_RUNS)
	@status=0; $(COV_REPORT) || status=1; \
	missing=$$({ for r in $(patsubst cov-run-%,%,$(COV_RUNS)); do \
	    [ -s $(COV_OUT)/runs/$$r.dat ] || echo $$r; done; \
	    cat $(COV_OUT)/failed.txt 2>/dev/null; } | sort -u); \
	if [ -n "$$missing" ]; then echo "coverage: runs failed: $$(echo $$missing)"; status=1; fi; \
	echo "coverage: $$(( $(words $(COV_RUNS)) - $$(echo $$missing | wc -w) )) of $(words $(COV_RUNS)) runs passed"; \
	exit $$status

# the report alone, on the runs already made
coverage-report:
	@$(COV_REPORT)

COV_REPORT = $(PYTHON) $(COV_DIR)/cov_report.py --out $(COV_OUT)/report --tool $(COV_TOOL) \
             --min $(COV_MIN) --exclusions $(COV_EXCLUDE) --plan $(COV_PLAN) --plan-skip c_plx_ \
             $(COV_OUT)/runs/*.dat

# =============================================================================
# Plot extractor
# =============================================================================
# Every run of test-plx, in Verilator alone, on coverage builds with
# pk_plx_cov bound in. Each run writes its own coverage file, and the merge
# is judged on rtl/plx/ and the plot extractor rows of the test plan.
PLX_COV_OUT     := $(BUILD_DIR)/plx_cov
PLX_COV_JOBS    ?= $(NPROC)
PLX_COV_EXCLUDE := $(COV_DIR)/plx_exclusions.txt
PLX_COV_SOURCES := $(PLX_SOURCES) dv/plx/checkers/pk_plx_cov.sv
# The chain carries the detector's checkers, which need the same waiver as
# its own coverage build.
PLX_COV_WAIVE   := $(PLX_VLT_WAIVE) -Wno-SIDEEFFECT

.PHONY: coverage-plx coverage-plx-build coverage-plx-report

$(PLX_COV_OUT)/vl_p%/Vtb_plx: $(PLX_COV_SOURCES)
	@mkdir -p $(PLX_COV_OUT)
	$(COV_VERILATOR) $(PLX_COV_WAIVE) -Mdir $(PLX_COV_OUT)/vl_p$* $(PLX_EXTRA) -f $(PLX_RTL_F) \
	    -f $(PLX_TB_DIR)/tb_plx.f dv/plx/checkers/pk_plx_cov.sv --top-module tb_plx -GPLOT_MAX=$* \
	    --x-assign unique --x-initial unique -o Vtb_plx \
	    >$(PLX_COV_OUT)/vl_p$*.log 2>&1 || { tail -n 20 $(PLX_COV_OUT)/vl_p$*.log; exit 1; }

$(PLX_COV_OUT)/vl_chain/Vtb_chain: $(PLX_CHAIN_SOURCES) dv/plx/checkers/pk_plx_cov.sv
	@mkdir -p $(PLX_COV_OUT)
	$(COV_VERILATOR) $(PLX_COV_WAIVE) -Wno-MODDUP -Mdir $(PLX_COV_OUT)/vl_chain $(PLX_EXTRA) \
	    -f $(CFAR_RTL_F) -f $(PLX_RTL_F) -f $(PLX_TB_DIR)/tb_chain.f dv/plx/checkers/pk_plx_cov.sv \
	    --top-module tb_chain --x-assign unique --x-initial unique -o Vtb_chain \
	    >$(PLX_COV_OUT)/vl_chain.log 2>&1 || { tail -n 20 $(PLX_COV_OUT)/vl_chain.log; exit 1; }

# One build per PLOT_MAX that the cases ask for, and the chain.
coverage-plx-build: plx-cases
	@sizes=$$(awk '$$1 == "plot_max" { print $$2 }' \
	    $(foreach c,$(plx_all_cases),$(PLX_CASE_DIR)/$(c)/params.txt) | sort -u); \
	[ -n "$$sizes" ] || { echo "coverage-plx: no plot_max in the cases"; exit 1; }; \
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -j $(PLX_COV_JOBS) \
	    $$(for p in $$sizes; do echo $(PLX_COV_OUT)/vl_p$$p/Vtb_plx; done) \
	    $(if $(PLX_CHAIN_CASES),$(PLX_COV_OUT)/vl_chain/Vtb_chain)

coverage-plx: coverage-plx-build
	@rm -rf $(PLX_COV_OUT)/runs $(PLX_COV_OUT)/logs $(PLX_COV_OUT)/failed.txt
	@mkdir -p $(PLX_COV_OUT)/runs $(PLX_COV_OUT)/logs
	@{ for c in $(PLX_CASES); do echo "$$c $(PLX_CASE_DIR)/$$c case - -"; done; \
	   for c in $(PLX_SINK_CASES); do echo "$${c}_sink $(PLX_CASE_DIR)/$$c case - $(PLX_SINK_PCT)"; done; \
	   for c in $(PLX_RESET_CASES); do echo "$${c}_reset $(PLX_CASE_DIR)/$$c reset - -"; done; \
	   for c in $(PLX_RANDOM_CASES); do echo "$${c}_random $(PLX_CASE_DIR)/$$c case random -"; done; \
	   for c in $(PLX_CHAIN_CASES); do echo "$${c}_chain $(PLX_CHAIN_DIR)/$$c chain - -"; done; } \
	 | PYTHON=$(PYTHON) xargs -P $(PLX_COV_JOBS) -L 1 sh -c \
	     '$(COV_DIR)/run_plx_cov.sh $(PLX_COV_OUT) "$$0" "$$1" "$$2" $(PLX_SEED) "$$3" "$$4"'
	@status=0; $(PLX_COV_REPORT) || status=1; \
	if [ -s $(PLX_COV_OUT)/failed.txt ]; then \
	    echo "coverage-plx: runs failed: $$(tr '\n' ' ' <$(PLX_COV_OUT)/failed.txt)"; status=1; fi; \
	exit $$status

coverage-plx-report:
	@$(PLX_COV_REPORT)

PLX_COV_REPORT = $(PYTHON) $(COV_DIR)/cov_report.py --out $(PLX_COV_OUT)/report --tool $(COV_TOOL) \
                 --min $(COV_MIN) --exclusions $(PLX_COV_EXCLUDE) --plan $(COV_PLAN) \
                 --rtl rtl/plx/ --cover-module pk_plx_cov --plan-prefix c_plx_ \
                 $(PLX_COV_OUT)/runs/*.dat
