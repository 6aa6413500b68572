# =============================================================================
# cmap_unit.mk : clutter map unit tests and unit lint
# =============================================================================
# Included from the top Makefile and run from the repository root. The AXI
# engine runs against a memory model of the testbench, the row update against
# vectors from gen_upd_vectors.py, and the register unit through directed
# accesses. Each runs in Verilator and in the simulator through sim_run from
# the tools include.

VERILATOR ?= verilator
SLANG     ?= slang
PYTHON    ?= python3
BUILD_DIR ?= build

CMAP_UNIT_DIR := dv/cmap/unit
VL_UNIT_FLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-lint -Wno-style \
                 --x-initial unique --x-assign unique

.PHONY: test-cmap-axi test-cmap-axi-verilator test-cmap-axi-sim \
        test-cmap-upd test-cmap-upd-verilator test-cmap-upd-sim \
        test-cmap-csr test-cmap-csr-verilator test-cmap-csr-sim \
        test-cmap-units test-cmap-units-build lint-cmap-units \
        test-cmap-axi-build test-cmap-upd-build test-cmap-csr-build

test-cmap-units: test-cmap-axi test-cmap-upd test-cmap-csr

# -----------------------------------------------------------------------------
# AXI row engine
# -----------------------------------------------------------------------------
CMAP_AXI_BUILD := $(BUILD_DIR)/cmap_axi
CMAP_AXI_F     := $(CMAP_UNIT_DIR)/axi/tb_pk_cmap_axi.f
CMAP_AXI_SRCS  := $(filter-out +%,$(shell grep -v '^//' $(CMAP_AXI_F))) rtl/include/pk_cmap_defs.vh
CMAP_AXI_SEEDS ?= 1 2 3 4

# Random ready, latency and errors on every channel. Then a slow memory that
# must see four bursts outstanding each way, and resets in mid-burst with
# a row command taken in the first cycle after each.
CMAP_AXI_RUNS := \
    $(foreach seed,$(CMAP_AXI_SEEDS),+seed=$(seed)) \
    +seed=11:+ready_pct=100:+grant_pct=100:+lat_min=200:+lat_max=400:+err_pct=0:+gap_max=0:+need_full=1 \
    +seed=12:+ready_pct=15:+grant_pct=30:+lat_max=2000:+rows=12 \
    +seed=13:+ready_pct=90:+grant_pct=20:+err_pct=50 \
    +seed=21:+reset_at=200:+ready_pct=40 \
    +seed=22:+reset_at=900:+ready_pct=80:+grant_pct=50:+lat_max=300
CMAP_AXI_SIM_RUNS := +seed=1 +seed=21:+reset_at=200:+ready_pct=40 \
    +seed=11:+ready_pct=100:+grant_pct=100:+lat_min=200:+lat_max=400:+err_pct=0:+gap_max=0:+need_full=1

$(CMAP_AXI_BUILD)/obj/Vtb: $(CMAP_AXI_SRCS) $(CMAP_AXI_F)
	@mkdir -p $(CMAP_AXI_BUILD)
	$(VERILATOR) $(VL_UNIT_FLAGS) --Mdir $(CMAP_AXI_BUILD)/obj --top-module tb \
	    -f $(CMAP_AXI_F) -o Vtb

test-cmap-axi: test-cmap-axi-verilator test-cmap-axi-sim

test-cmap-axi-verilator: $(CMAP_AXI_BUILD)/obj/Vtb
	@set -e; for run in $(CMAP_AXI_RUNS); do \
	    $(CMAP_AXI_BUILD)/obj/Vtb +verilator+rand+reset+2 $$(echo $$run | tr ':' ' '); \
	done

test-cmap-axi-sim:
	$(if $(sim_run),,$(error sim_run is not defined, include the tools make file))
	@set -e; for run in $(CMAP_AXI_SIM_RUNS); do \
	    seed=$$(echo $$run | sed 's/^+seed=\([0-9]*\).*/\1/'); \
	    $(call sim_run,-f $(CMAP_AXI_F),tb,$$seed,$$(echo $$run | tr ':' ' ')); \
	done
	$(call sim_run_random,-f $(CMAP_AXI_F),tb,5,+seed=5 +reset_at=400,pk_cmap_axi)

# -----------------------------------------------------------------------------
# Row update
# -----------------------------------------------------------------------------
CMAP_UPD_BUILD := $(BUILD_DIR)/cmap_upd
CMAP_UPD_F     := $(CMAP_UNIT_DIR)/upd/tb_pk_cmap_upd.f
CMAP_UPD_SRCS  := $(filter-out +%,$(shell grep -v '^//' $(CMAP_UPD_F))) rtl/include/pk_cmap_defs.vh
CMAP_UPD_GEN   := $(CMAP_UNIT_DIR)/upd/gen_upd_vectors.py
CMAP_UPD_SEEDS ?= 1 2 3
CMAP_UPD_VECS  := $(foreach seed,$(CMAP_UPD_SEEDS),$(CMAP_UPD_BUILD)/vectors_$(seed).txt)

$(CMAP_UPD_BUILD)/vectors_%.txt: $(CMAP_UPD_GEN)
	@mkdir -p $(CMAP_UPD_BUILD)
	$(PYTHON) $< --seed $* --out $@

$(CMAP_UPD_BUILD)/obj/Vtb: $(CMAP_UPD_SRCS) $(CMAP_UPD_F)
	@mkdir -p $(CMAP_UPD_BUILD)
	$(VERILATOR) $(VL_UNIT_FLAGS) --Mdir $(CMAP_UPD_BUILD)/obj --top-module tb \
	    -f $(CMAP_UPD_F) -o Vtb

test-cmap-upd: test-cmap-upd-verilator test-cmap-upd-sim

test-cmap-upd-verilator: $(CMAP_UPD_BUILD)/obj/Vtb $(CMAP_UPD_VECS)
	@set -e; for seed in $(CMAP_UPD_SEEDS); do \
	    $(CMAP_UPD_BUILD)/obj/Vtb +verilator+seed+$$seed +verilator+rand+reset+2 \
	        +vectors=$(CMAP_UPD_BUILD)/vectors_$$seed.txt; \
	done

test-cmap-upd-sim: $(CMAP_UPD_VECS)
	$(if $(sim_run),,$(error sim_run is not defined, include the tools make file))
	@set -e; for seed in $(CMAP_UPD_SEEDS); do \
	    $(call sim_run,-f $(CMAP_UPD_F),tb,$$seed,+vectors=$(CMAP_UPD_BUILD)/vectors_$$seed.txt); \
	done
	$(call sim_run_random,-f $(CMAP_UPD_F),tb,7,+vectors=$(CMAP_UPD_BUILD)/vectors_1.txt,pk_cmap_upd)

# -----------------------------------------------------------------------------
# Register unit
# -----------------------------------------------------------------------------
CMAP_CSR_BUILD := $(BUILD_DIR)/cmap_csr
CMAP_CSR_F     := $(CMAP_UNIT_DIR)/csr/tb_pk_cmap_csr.f
CMAP_CSR_SRCS  := $(filter-out +%,$(shell grep -v '^//' $(CMAP_CSR_F))) rtl/include/pk_cmap_defs.vh

$(CMAP_CSR_BUILD)/obj/Vtb: $(CMAP_CSR_SRCS) $(CMAP_CSR_F)
	@mkdir -p $(CMAP_CSR_BUILD)
	$(VERILATOR) $(VL_UNIT_FLAGS) --Mdir $(CMAP_CSR_BUILD)/obj --top-module tb \
	    -f $(CMAP_CSR_F) -o Vtb

test-cmap-csr: test-cmap-csr-verilator test-cmap-csr-sim

test-cmap-csr-verilator: $(CMAP_CSR_BUILD)/obj/Vtb
	$(CMAP_CSR_BUILD)/obj/Vtb +verilator+rand+reset+2

test-cmap-csr-sim:
	$(if $(sim_run),,$(error sim_run is not defined, include the tools make file))
	$(call sim_run,-f $(CMAP_CSR_F),tb,1,)
	$(call sim_run_random,-f $(CMAP_CSR_F),tb,3,,pk_cmap_csr)

# Each unit's builds without a run, so that a build error is told from a
# failing test
test-cmap-axi-build: $(CMAP_AXI_BUILD)/obj/Vtb
	$(if $(sim_build),,$(error sim_build is not defined, include the tools make file))
	$(call sim_build,-f $(CMAP_AXI_F),tb)

test-cmap-upd-build: $(CMAP_UPD_BUILD)/obj/Vtb $(CMAP_UPD_VECS)
	$(if $(sim_build),,$(error sim_build is not defined, include the tools make file))
	$(call sim_build,-f $(CMAP_UPD_F),tb)

test-cmap-csr-build: $(CMAP_CSR_BUILD)/obj/Vtb
	$(if $(sim_build),,$(error sim_build is not defined, include the tools make file))
	$(call sim_build,-f $(CMAP_CSR_F),tb)

# Every build that test-cmap-units runs on, without a run
test-cmap-units-build: $(CMAP_AXI_BUILD)/obj/Vtb $(CMAP_UPD_BUILD)/obj/Vtb $(CMAP_UPD_VECS) \
                       $(CMAP_CSR_BUILD)/obj/Vtb
	$(if $(sim_build),,$(error sim_build is not defined, include the tools make file))
	$(call sim_build,-f $(CMAP_AXI_F),tb)
	$(call sim_build,-f $(CMAP_UPD_F),tb)
	$(call sim_build,-f $(CMAP_CSR_F),tb)

# -----------------------------------------------------------------------------
# Lint of each unit alone
# -----------------------------------------------------------------------------
CMAP_LINT_UNITS := pk_cmap_axi:rtl/common/pk_fifo.v \
                   pk_cmap_upd:rtl/cmap/pk_cmap_div.v \
                   pk_cmap_div: \
                   pk_cmap_csr:

lint-cmap-units:
	@set -e; for unit in $(CMAP_LINT_UNITS); do \
	    top=$${unit%%:*}; extra=$${unit#*:}; \
	    $(VERILATOR) --lint-only -Wall -Irtl/include $$extra rtl/cmap/$$top.v --top-module $$top; \
	    $(SLANG) -q -Irtl/include $$extra rtl/cmap/$$top.v --top $$top; \
	done
