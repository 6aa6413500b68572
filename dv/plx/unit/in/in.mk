# =============================================================================
# in.mk : input unit test targets
# =============================================================================
# Included from the top Makefile and run from the repository root. The
# vectors come from the plot extractor model in dv/model, and the simulator
# target uses sim_run from the tools include.

VERILATOR ?= verilator
PYTHON    ?= python3
BUILD_DIR ?= build

PLX_IN_DIR    := dv/plx/unit/in
PLX_IN_BUILD  := $(BUILD_DIR)/plx_in
PLX_IN_F      := $(PLX_IN_DIR)/tb_pk_plx_in.f
PLX_IN_SRCS   := $(filter-out +%,$(shell grep -v '^//' $(PLX_IN_F))) rtl/include/pk_plx_defs.vh
PLX_IN_SEEDS  ?= 1 2 3
PLX_IN_SWEEPS ?= 200
PLX_IN_VECS   := $(foreach seed,$(PLX_IN_SEEDS),$(PLX_IN_BUILD)/stim_$(seed).txt)

.PHONY: test-plx-in test-plx-in-build test-plx-in-verilator test-plx-in-sim

test-plx-in: test-plx-in-verilator test-plx-in-sim

# Every build that test-plx-in runs on, without a run
test-plx-in-build: $(PLX_IN_BUILD)/obj/Vtb $(PLX_IN_VECS)
	$(if $(sim_build),,$(error sim_build is not defined, include the tools make file))
	$(call sim_build,-f $(PLX_IN_F),tb)

# -----------------------------------------------------------------------------
# Vectors and the Verilator build
# -----------------------------------------------------------------------------
$(PLX_IN_BUILD)/stim_%.txt: $(PLX_IN_DIR)/gen_in_vectors.py
	@mkdir -p $(PLX_IN_BUILD)
	PYTHONPATH=dv/model $(PYTHON) $< --seed $* --sweeps $(PLX_IN_SWEEPS) \
	    --stim $@ --expect $(PLX_IN_BUILD)/expect_$*.txt

$(PLX_IN_BUILD)/obj/Vtb: $(PLX_IN_SRCS) $(PLX_IN_F)
	@mkdir -p $(PLX_IN_BUILD)
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-lint -Wno-style \
	    --Mdir $(PLX_IN_BUILD)/obj --top-module tb -f $(PLX_IN_F) -o Vtb

# Slow passes without item stalls fill the FIFO, fast passes with stalls
# exercise the item handshake.
test-plx-in-verilator: $(PLX_IN_BUILD)/obj/Vtb $(PLX_IN_VECS)
	@set -e; for seed in $(PLX_IN_SEEDS); do \
	    $(PLX_IN_BUILD)/obj/Vtb +seed=$$seed +stall=0 +pass=800 \
	        +stim=$(PLX_IN_BUILD)/stim_$$seed.txt +expect=$(PLX_IN_BUILD)/expect_$$seed.txt; \
	    $(PLX_IN_BUILD)/obj/Vtb +seed=$$seed +stall=40 +pass=5 \
	        +stim=$(PLX_IN_BUILD)/stim_$$seed.txt +expect=$(PLX_IN_BUILD)/expect_$$seed.txt; \
	done

# -----------------------------------------------------------------------------
# Team simulator
# -----------------------------------------------------------------------------
test-plx-in-sim: $(PLX_IN_VECS)
	$(if $(sim_run),,$(error sim_run is not defined, include the tools make file))
	@set -e; for seed in $(PLX_IN_SEEDS); do \
	    $(call sim_run,-f $(PLX_IN_F),tb,$$seed,+seed=$$seed +stall=0 +pass=800 \
	        +stim=$(PLX_IN_BUILD)/stim_$$seed.txt +expect=$(PLX_IN_BUILD)/expect_$$seed.txt); \
	done
