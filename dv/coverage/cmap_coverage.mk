# =============================================================================
# cmap_coverage.mk : clutter map line, branch and cover point coverage
# =============================================================================
# Every chained case of test-cmap and the runs of the three unit tests, in
# Verilator alone, on coverage builds with every bound checker of the clutter
# map. The merge is judged on rtl/cmap/ and the cover points of the clutter
# map section of the test plan, which cmap_grp_chk carries.

CMAP_COV_OUT     := $(BUILD_DIR)/cmap_cov
CMAP_COV_JOBS    ?= 2
CMAP_COV_EXCLUDE := $(COV_DIR)/cmap_exclusions.txt
CMAP_COV_FLAGS   := $(CMAP_VLT_WAIVE) -Wno-SIDEEFFECT --x-assign unique --x-initial unique
CMAP_COV_UNIT    := --timescale 1ns/1ps -Wno-lint -Wno-style --x-initial unique --x-assign unique

.PHONY: coverage-cmap coverage-cmap-build coverage-cmap-report

$(CMAP_COV_OUT)/vl%/Vtb_cmap: $(CMAP_SOURCES)
	@mkdir -p $(CMAP_COV_OUT)
	$(COV_VERILATOR) $(CMAP_COV_FLAGS) -Mdir $(CMAP_COV_OUT)/vl$* $(cmap_list) \
	    --top-module tb_cmap -GINSTANCES=$* -o Vtb_cmap \
	    >$(CMAP_COV_OUT)/vl$*.log 2>&1 || { tail -n 20 $(CMAP_COV_OUT)/vl$*.log; exit 1; }

# $(call cmap_cov_unit,UNIT)
define cmap_cov_unit
$(CMAP_COV_OUT)/unit_$(1)/Vtb: $(CMAP_SOURCES) $(CMAP_UNIT_DIR)/$(1)/tb_pk_cmap_$(1).f
	@mkdir -p $(CMAP_COV_OUT)
	$$(COV_VERILATOR) $$(CMAP_COV_UNIT) -Mdir $(CMAP_COV_OUT)/unit_$(1) --top-module tb \
	    -f $(CMAP_UNIT_DIR)/$(1)/tb_pk_cmap_$(1).f -o Vtb \
	    >$(CMAP_COV_OUT)/unit_$(1).log 2>&1 || { tail -n 20 $(CMAP_COV_OUT)/unit_$(1).log; exit 1; }
endef

$(foreach unit,axi upd csr,$(eval $(call cmap_cov_unit,$(unit))))

coverage-cmap-build: cmap-cases $(CMAP_UPD_VECS)
	+@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -j $(CMAP_COV_JOBS) \
	    $(CMAP_COV_OUT)/vl1/Vtb_cmap $(CMAP_COV_OUT)/vl2/Vtb_cmap \
	    $(foreach unit,axi upd csr,$(CMAP_COV_OUT)/unit_$(unit)/Vtb)

# Runs: every chained case, then the unit runs of test-cmap-units
coverage-cmap: coverage-cmap-build
	@rm -rf $(CMAP_COV_OUT)/runs $(CMAP_COV_OUT)/logs $(CMAP_COV_OUT)/failed.txt
	@mkdir -p $(CMAP_COV_OUT)/runs $(CMAP_COV_OUT)/logs
	@{ for c in $(cmap_cases); do echo "$$c case $(CMAP_CASE_DIR)/$$c"; done; \
	   for r in $(CMAP_AXI_RUNS); do \
	       echo "axi_$$(echo $$r | tr ':+=' '_  ' | tr -d ' ') unit $(CMAP_COV_OUT)/unit_axi/Vtb $$(echo $$r | tr ':' ' ')"; \
	   done; \
	   for s in $(CMAP_UPD_SEEDS); do \
	       echo "upd_$$s unit $(CMAP_COV_OUT)/unit_upd/Vtb +vectors=$(CMAP_UPD_BUILD)/vectors_$$s.txt"; \
	   done; \
	   echo "csr unit $(CMAP_COV_OUT)/unit_csr/Vtb"; } \
	 | PYTHON=$(PYTHON) xargs -P $(CMAP_COV_JOBS) -L 1 sh -c \
	     'name=$$0 kind=$$1 target=$$2; shift 2; \
	      $(COV_DIR)/run_cmap_cov.sh $(CMAP_COV_OUT) $$name $$kind $$target $(CMAP_SEED) "$$@"'
	@status=0; $(CMAP_COV_REPORT) || status=1; \
	if [ -s $(CMAP_COV_OUT)/failed.txt ]; then \
	    echo "coverage-cmap: runs failed: $$(tr '\n' ' ' <$(CMAP_COV_OUT)/failed.txt)"; status=1; fi; \
	exit $$status

coverage-cmap-report:
	@$(CMAP_COV_REPORT)

CMAP_COV_REPORT = $(PYTHON) $(COV_DIR)/cov_report.py --out $(CMAP_COV_OUT)/report --tool $(COV_TOOL) \
                  --min $(COV_MIN) --exclusions $(CMAP_COV_EXCLUDE) --plan $(COV_PLAN) \
                  --rtl rtl/cmap/ --cover-module cmap_grp_chk,cmap_map_cov --plan-prefix c_cmap_ \
                  --plan-section "10.5 Cover points" $(CMAP_COV_OUT)/runs/*.dat
