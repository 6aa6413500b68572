# =============================================================================
# flow.mk : synthesis and layout targets on the team tools
# =============================================================================

ifndef SYNTH_TOOL_CHECK
include $(dir $(lastword $(MAKEFILE_LIST)))tools.mk
endif

BUILD_DIR   ?= build
RTL_LIST    ?= rtl/pk_cfar.f
RTL_SOURCES := $(wildcard rtl/*.v rtl/*/*.v rtl/include/*.vh) $(RTL_LIST)
SDC_FILE    ?= syn/pk_cfar.sdc

# -----------------------------------------------------------------------------
# Synthesis at the slow corner
# -----------------------------------------------------------------------------
SYNTH_DIR    ?= $(BUILD_DIR)/synth
SYNTH_TOP    ?= pk_cfar
SYNTH_PARAMS ?= WIN_MAX=48 BUF_DEPTH=4096
SYNTH_STAGES ?= 1
SYNTH_UNITS  ?= pk_ing pk_win pk_rank pk_cen pk_thr pk_exc pk_rpt pk_csr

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

$(SYNTH_SUMMARY): $(RTL_SOURCES) $(SDC_FILE) $(TOOLS_DIR)/synth.tcl
	@$(SYNTH_TOOL_CHECK) || { echo "synthesis tool not found"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	@rm -f $@
	@$(call synth_run,$(SYNTH_TOP),$(SYNTH_DIR),lists=$(RTL_LIST),$(SYNTH_PARAMS),$(SYNTH_STAGES),$(SYNTH_DIR)/$(SYNTH_TOP).log,$(SDC_FILE))

# Units alone, each as a top under the block's constraints, at their default
# full-size parameters.
UNIT_DIR := $(SYNTH_DIR)/units
UNIT_SOURCES = $(sort $(wildcard rtl/*/*.v))

synth-units: $(foreach u,$(SYNTH_UNITS),$(UNIT_DIR)/$(u).summary)
	@for s in $^; do \
	    awk '$$1 ~ /^(top|cells|area_um2|worst_slack_ns|worst_slack_ideal_ns|critical_from|critical_to)$$/ { printf "%s ", $$2 } END { print "" }' $$s; \
	done
	@status=0; for s in $^; do $(call synth_check,$$s) || status=1; done; exit $$status

$(UNIT_DIR)/%.summary: $(RTL_SOURCES) $(SDC_FILE) $(TOOLS_DIR)/synth.tcl
	@$(SYNTH_TOOL_CHECK) || { echo "synthesis tool not found"; exit 1; }
	@mkdir -p $(UNIT_DIR)
	@rm -f $@
	@$(call synth_run,$*,$(UNIT_DIR),"files=$(UNIT_SOURCES)" include=rtl/include,,$(SYNTH_STAGES),$(UNIT_DIR)/$*.log,$(SDC_FILE))
