# =============================================================================
# asc.mk : association unit test targets
# =============================================================================
# Included from the top Makefile and run from the repository root. Vectors
# come from the extractor model in dv/model.

VERILATOR ?= verilator
PYTHON    ?= python3
BUILD     ?= build

ASC_DIR      := dv/plx/unit/asc
ASC_BUILD    := $(BUILD)/plx_asc
ASC_F        := $(ASC_DIR)/tb_pk_plx_asc.f
ASC_SRCS     := $(filter-out -%,$(shell grep -v '^//' $(ASC_F))) rtl/include/pk_plx_defs.vh
ASC_GEN      := $(ASC_DIR)/gen_asc_vectors.py
ASC_SMALL    := 8

# model scenes and random scenes, at PLOT_MAX 256 and at the smallest PLOT_MAX
ASC_CASES    ?= plx_extended_targets plx_split_pair plx_sticky_cut plx_cut_split \
                plx_cut_extent plx_merge_late plx_band plx_flush_full plx_azimuth_wrap \
                plx_sector_reverse plx_overflow_merged plx_seq_wrap plx_malformed \
                plx_record plx_record_stall plx_reset_midsweep plx_enable_midsweep \
                plx_flush_midsweep plx_config_midsweep plx_gap_r_raise plx_extent_merge \
                plx_cut_middle_close plx_cut_first_cell plx_cfar_reset plx_back_to_back \
                plx_gap_r_limits plx_gap_az_limits plx_split_drop \
                random_1 random_2 random_3 random_4 random_5 random_6 random_7 random_8
ASC_CASES_S  ?= plx_capacity plx_lost_rejected plx_id_churn plx_same_cycle \
                plx_close_queue_full random_21_8 random_22_8 random_23_8
ASC_SEEDS    ?= 1 2
ASC_VFLAGS   ?=

.PHONY: test-plx-asc test-plx-asc-build

$(ASC_BUILD)/%.txt: $(ASC_GEN)
	@mkdir -p $(ASC_BUILD)
	$(PYTHON) $(ASC_GEN) --scene $* --out $@

$(ASC_BUILD)/obj/Vtb: $(ASC_SRCS) $(ASC_F)
	@mkdir -p $(ASC_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-lint -Wno-style $(ASC_VFLAGS) \
	    --Mdir $(ASC_BUILD)/obj --top-module tb -f $(ASC_F) -o Vtb

$(ASC_BUILD)/obj_p$(ASC_SMALL)/Vtb: $(ASC_SRCS) $(ASC_F)
	@mkdir -p $(ASC_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-lint -Wno-style $(ASC_VFLAGS) \
	    -GPLOT_MAX=$(ASC_SMALL) --Mdir $(ASC_BUILD)/obj_p$(ASC_SMALL) --top-module tb \
	    -f $(ASC_F) -o Vtb

test-plx-asc-build: $(ASC_BUILD)/obj/Vtb $(ASC_BUILD)/obj_p$(ASC_SMALL)/Vtb

test-plx-asc: $(ASC_BUILD)/obj/Vtb $(ASC_BUILD)/obj_p$(ASC_SMALL)/Vtb \
              $(foreach c,$(ASC_CASES) $(ASC_CASES_S),$(ASC_BUILD)/$(c).txt)
	@set -e; for seed in $(ASC_SEEDS); do \
	    for c in $(ASC_CASES); do \
	        $(ASC_BUILD)/obj/Vtb +vectors=$(ASC_BUILD)/$$c.txt +seed=$$seed; \
	    done; \
	    for c in $(ASC_CASES_S); do \
	        $(ASC_BUILD)/obj_p$(ASC_SMALL)/Vtb +vectors=$(ASC_BUILD)/$$c.txt +seed=$$seed; \
	    done; \
	done
