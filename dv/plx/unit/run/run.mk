# =============================================================================
# run.mk : run builder unit test targets
# =============================================================================
# Included from the top Makefile and run from the repository root. The
# random vectors come from the plot extractor model in dv/model, and the
# simulator target uses sim_run from the tools include.

VERILATOR ?= verilator
PYTHON    ?= python3
BUILD_DIR ?= build

PLX_RUN_DIR   := dv/plx/unit/run
PLX_RUN_BUILD := $(BUILD_DIR)/plx_run
PLX_RUN_F     := $(PLX_RUN_DIR)/tb_pk_plx_run.f
PLX_RUN_SRCS  := $(filter-out +%,$(shell grep -v '^//' $(PLX_RUN_F))) rtl/include/pk_plx_defs.vh
PLX_RUN_SEEDS ?= 1 2 3
PLX_RUN_STALL ?= 30
PLX_RUN_CASES ?= 300
PLX_RUN_VECS  := $(foreach seed,$(PLX_RUN_SEEDS),$(PLX_RUN_BUILD)/vectors_$(seed).txt)

.PHONY: test-plx-run test-plx-run-build test-plx-run-verilator test-plx-run-sim

test-plx-run: test-plx-run-verilator test-plx-run-sim

# Every build that test-plx-run runs on, without a run
test-plx-run-build: $(PLX_RUN_BUILD)/obj/Vtb $(PLX_RUN_VECS)
	$(if $(sim_build),,$(error sim_build is not defined, include the tools make file))
	$(call sim_build,-f $(PLX_RUN_F),tb)

# -----------------------------------------------------------------------------
# Vectors and the Verilator build
# -----------------------------------------------------------------------------
$(PLX_RUN_BUILD)/vectors_%.txt: $(PLX_RUN_DIR)/gen_run_vectors.py
	@mkdir -p $(PLX_RUN_BUILD)
	PYTHONPATH=dv/model $(PYTHON) $< --seed $* --cases $(PLX_RUN_CASES) --out $@

$(PLX_RUN_BUILD)/obj/Vtb: $(PLX_RUN_SRCS) $(PLX_RUN_F)
	@mkdir -p $(PLX_RUN_BUILD)
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-lint -Wno-style \
	    --Mdir $(PLX_RUN_BUILD)/obj --top-module tb -f $(PLX_RUN_F) -o Vtb

test-plx-run-verilator: $(PLX_RUN_BUILD)/obj/Vtb $(PLX_RUN_VECS)
	@set -e; for seed in $(PLX_RUN_SEEDS); do \
	    $(PLX_RUN_BUILD)/obj/Vtb +seed=$$seed +stall=$(PLX_RUN_STALL) \
	        +vectors=$(PLX_RUN_BUILD)/vectors_$$seed.txt; \
	done

# -----------------------------------------------------------------------------
# Team simulator
# -----------------------------------------------------------------------------
test-plx-run-sim: $(PLX_RUN_VECS)
	$(if $(sim_run),,$(error sim_run is not defined, include the tools make file))
	@set -e; for seed in $(PLX_RUN_SEEDS); do \
	    $(call sim_run,-f $(PLX_RUN_F),tb,$$seed,+seed=$$seed +stall=$(PLX_RUN_STALL) \
	        +vectors=$(PLX_RUN_BUILD)/vectors_$$seed.txt); \
	done
