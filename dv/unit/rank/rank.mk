# =============================================================================
# rank.mk : ranking unit test targets
# =============================================================================
# Included from the top Makefile and run from the repository root. The
# simulator target uses sim_run from the tools include.

VERILATOR ?= verilator
BUILD_DIR ?= build

RANK_DIR    := dv/unit/rank
RANK_BUILD  := $(BUILD_DIR)/rank
RANK_F      := $(RANK_DIR)/tb_pk_rank.f
RANK_SRCS   := $(filter-out +%,$(shell grep -v '^//' $(RANK_F))) rtl/include/pk_defs.vh
RANK_SEEDS  ?= 1 2 3
RANK_SWEEPS ?= 40

.PHONY: test-rank test-rank-build test-rank-verilator test-rank-sim lint-rank

test-rank: test-rank-verilator test-rank-sim

# -----------------------------------------------------------------------------
# Verilator build, also used for coverage
# -----------------------------------------------------------------------------
# Compiled without optimisation. The sorter's C++ takes about five times as
# long at -Os, far more than the runs gain, and every sorter mutant rebuilds it.
$(RANK_BUILD)/obj/Vtb: $(RANK_SRCS) $(RANK_F)
	@mkdir -p $(RANK_BUILD)
	+$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-lint -Wno-style \
	    $(VL_BUILD_JOBS) -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	    --Mdir $(RANK_BUILD)/obj --top-module tb -f $(RANK_F) -o Vtb \
	    >$(RANK_BUILD)/build.log 2>&1 || { tail -n 20 $(RANK_BUILD)/build.log; exit 1; }

test-rank-build: $(RANK_BUILD)/obj/Vtb
	$(call sim_build,-f $(RANK_F),tb)

test-rank-verilator: $(RANK_BUILD)/obj/Vtb
	@set -e; for seed in $(RANK_SEEDS); do \
	    $(RANK_BUILD)/obj/Vtb +seed=$$seed +sweeps=$(RANK_SWEEPS); \
	done

# -----------------------------------------------------------------------------
# Team simulator
# -----------------------------------------------------------------------------
test-rank-sim:
	$(if $(sim_run),,$(error sim_run is not defined, include the tools make file))
	@set -e; for seed in $(RANK_SEEDS); do \
	    $(call sim_run,-f $(RANK_F),tb,$$seed,+seed=$$seed +sweeps=$(RANK_SWEEPS)); \
	done

lint-rank:
	$(VERILATOR) --lint-only -Wall -Irtl/include --top-module pk_rank \
	    rtl/common/pk_mul2.v rtl/rank/pk_sorter.v rtl/rank/pk_rank_sum.v rtl/rank/pk_rank.v
