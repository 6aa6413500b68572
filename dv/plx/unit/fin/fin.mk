# =============================================================================
# fin.mk : report unit test targets
# =============================================================================
# Included from the top Makefile and run from the repository root.

VERILATOR ?= verilator
PYTHON    ?= python3
BUILD     ?= build

FIN_DIR    := dv/plx/unit/fin
FIN_BUILD  := $(BUILD)/plx_fin
FIN_F      := $(FIN_DIR)/tb_pk_plx_fin.f
FIN_SRCS   := $(filter-out +%,$(shell grep -v '^//' $(FIN_F))) rtl/include/pk_plx_defs.vh
FIN_SEEDS  ?= 1 2 3
FIN_PLOTS  ?= 3000
FIN_SIZES  := 8 256
FIN_VECS   := $(foreach seed,$(FIN_SEEDS),$(FIN_BUILD)/vectors_$(seed).txt)
FIN_BINS   := $(foreach size,$(FIN_SIZES),$(FIN_BUILD)/obj_$(size)/Vtb)

.PHONY: test-plx-fin test-plx-fin-build

# -----------------------------------------------------------------------------
# Vectors and the compiled testbench, at the smallest and the default PLOT_MAX
# -----------------------------------------------------------------------------
$(FIN_BUILD)/vectors_%.txt: $(FIN_DIR)/gen_fin_vectors.py
	@mkdir -p $(FIN_BUILD)
	$(PYTHON) $< --seed $* --plots $(FIN_PLOTS) --out $@

$(FIN_BUILD)/obj_%/Vtb: $(FIN_SRCS) $(FIN_F)
	@mkdir -p $(FIN_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-lint -Wno-style --x-initial unique \
	    --x-assign unique -GPLOT_MAX=$* --Mdir $(FIN_BUILD)/obj_$* --top-module tb \
	    -f $(FIN_F) -o Vtb

test-plx-fin-build: $(FIN_BINS)

# -----------------------------------------------------------------------------
# Random stalls on every port, the rate with every port ready, and a reset
# in mid-traffic followed by a push in the first cycle after it
# -----------------------------------------------------------------------------
test-plx-fin: $(FIN_BINS) $(FIN_VECS)
	@set -e; for size in $(FIN_SIZES); do for seed in $(FIN_SEEDS); do \
	    $(FIN_BUILD)/obj_$$size/Vtb +verilator+seed+$$seed +verilator+rand+reset+2 \
	        +vectors=$(FIN_BUILD)/vectors_$$seed.txt +ready_pct=70; \
	    $(FIN_BUILD)/obj_$$size/Vtb +verilator+seed+$$seed +verilator+rand+reset+2 \
	        +vectors=$(FIN_BUILD)/vectors_$$seed.txt +ready_pct=20 +grant_pct=90; \
	done; \
	$(FIN_BUILD)/obj_$$size/Vtb +verilator+rand+reset+2 \
	    +vectors=$(FIN_BUILD)/vectors_1.txt +mode=rate; \
	$(FIN_BUILD)/obj_$$size/Vtb +verilator+seed+5 +verilator+rand+reset+2 \
	    +vectors=$(FIN_BUILD)/vectors_2.txt +reset_at=500 \
	    +after=$(FIN_BUILD)/vectors_3.txt +ready_pct=40; \
	done
