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
             --min $(COV_MIN) --exclusions $(COV_EXCLUDE) --plan $(COV_PLAN) $(COV_OUT)/runs/*.dat
