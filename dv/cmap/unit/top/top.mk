# =============================================================================
# top.mk : clutter map bring-up testbench targets
# =============================================================================
# Included from the top Makefile and run from the repository root. Every run
# goes through dv/tb/run_case.sh, and the simulator runs come from sim_run in
# the tools include.

VERILATOR ?= verilator
BUILD_DIR ?= build

CMAP_TOP_DIR    := dv/cmap/unit/top
CMAP_TOP_BUILD  := $(BUILD_DIR)/cmap_top
CMAP_TOP_F      := $(CMAP_TOP_DIR)/tb_pk_cmap_smoke.f
CMAP_TOP_SRCS   := $(wildcard rtl/cmap/*.v rtl/common/*.v rtl/include/pk_cmap_*.vh \
                   dv/cmap/checkers/*.sv dv/cmap/checkers/*.f $(CMAP_TOP_DIR)/*.sv) \
                   rtl/cmap/pk_cmap.f $(CMAP_TOP_F)
CMAP_TOP_SEEDS  ?= 1 2 3 4
# Slow memory with read and write errors, then a fast one with many errors
CMAP_TOP_SLOW   := +groups=800 +lat_min=200 +lat_max=1000 +rerr_pct=5 +werr_pct=5
CMAP_TOP_FAST   := +groups=1000 +lat_min=1 +lat_max=3 +ready_pct=100 +rerr_pct=20 +werr_pct=20

.PHONY: test-cmap-top test-cmap-top-verilator test-cmap-top-sim

test-cmap-top: test-cmap-top-verilator test-cmap-top-sim

$(CMAP_TOP_BUILD)/obj/Vtb: $(CMAP_TOP_SRCS)
	@mkdir -p $(CMAP_TOP_BUILD)
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-lint -Wno-style \
	    --Mdir $(CMAP_TOP_BUILD)/obj --top-module tb -f $(CMAP_TOP_F) -o Vtb \
	    >$(CMAP_TOP_BUILD)/build.log 2>&1 || { tail -n 20 $(CMAP_TOP_BUILD)/build.log; exit 1; }

test-cmap-top-verilator: $(CMAP_TOP_BUILD)/obj/Vtb
	@set -e; \
	dv/tb/run_case.sh $(CMAP_TOP_BUILD)/smoke.log $< +test=smoke; \
	dv/tb/run_case.sh $(CMAP_TOP_BUILD)/cut_same_bin.log $< +test=cut_same_bin; \
	dv/tb/run_case.sh $(CMAP_TOP_BUILD)/cut_geom.log $< +test=cut_geom; \
	for seed in $(CMAP_TOP_SEEDS); do \
	    dv/tb/run_case.sh $(CMAP_TOP_BUILD)/slow_$$seed.log $< +test=stress \
	        +verilator+seed+$$seed $(CMAP_TOP_SLOW); \
	    dv/tb/run_case.sh $(CMAP_TOP_BUILD)/fast_$$seed.log $< +test=stress \
	        +verilator+seed+$$seed $(CMAP_TOP_FAST); \
	done

test-cmap-top-sim:
	$(if $(sim_run),,$(error sim_run is not defined, include the tools make file))
	@set -e; \
	dv/tb/run_case.sh $(CMAP_TOP_BUILD)/sim_smoke.log \
	    $(call sim_run,-f $(CMAP_TOP_F),tb,1,+test=smoke); \
	dv/tb/run_case.sh $(CMAP_TOP_BUILD)/sim_cut_same_bin.log \
	    $(call sim_run,-f $(CMAP_TOP_F),tb,1,+test=cut_same_bin); \
	dv/tb/run_case.sh $(CMAP_TOP_BUILD)/sim_cut_geom.log \
	    $(call sim_run,-f $(CMAP_TOP_F),tb,1,+test=cut_geom); \
	dv/tb/run_case.sh $(CMAP_TOP_BUILD)/sim_slow.log \
	    $(call sim_run,-f $(CMAP_TOP_F),tb,1,+test=stress $(CMAP_TOP_SLOW))
