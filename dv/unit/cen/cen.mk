# =============================================================================
# cen.mk : censoring unit test targets
# =============================================================================
# Included from the top Makefile and run from the repository root. The
# simulator target needs sim_run, defined with the tool settings, called as
# $(call sim_run,FILE_LIST,TOP,SEED,PLUSARGS).

VERILATOR ?= verilator
PYTHON    ?= python3
BUILD     ?= build

CEN_DIR    := dv/unit/cen
CEN_BUILD  := $(BUILD)/cen
CEN_F      := $(CEN_DIR)/tb_pk_cen.f
CEN_SRCS   := $(filter-out +%,$(shell grep -v '^//' $(CEN_F))) rtl/include/pk_defs.vh
CEN_SEEDS  ?= 1 2 3
CEN_SWEEPS ?= 120
CEN_VFLAGS ?=
CEN_VECS   := $(foreach seed,$(CEN_SEEDS),$(CEN_BUILD)/vectors_$(seed).txt)
CEN_SMALL  := 8
CEN_VECS_S := $(foreach seed,$(CEN_SEEDS),$(CEN_BUILD)/vectors_w$(CEN_SMALL)_$(seed).txt)
CEN_VECS_I := $(CEN_BUILD)/vectors_interferers.txt

.PHONY: test-cen test-cen-build test-cen-sim lint-cen

# -----------------------------------------------------------------------------
# Vectors and the compiled testbench
# -----------------------------------------------------------------------------
$(CEN_BUILD)/vectors_%.txt: $(CEN_DIR)/gen_cen_vectors.py
	@mkdir -p $(CEN_BUILD)
	$(PYTHON) $< --seed $* --sweeps $(CEN_SWEEPS) --out $@

$(CEN_BUILD)/vectors_w$(CEN_SMALL)_%.txt: $(CEN_DIR)/gen_cen_vectors.py
	@mkdir -p $(CEN_BUILD)
	$(PYTHON) $< --seed $* --win-max $(CEN_SMALL) --sweeps $(CEN_SWEEPS) --out $@

# strong interferers at the top of the window, full-size build only
$(CEN_VECS_I): $(CEN_DIR)/gen_cen_vectors.py
	@mkdir -p $(CEN_BUILD)
	$(PYTHON) $< --set interferers --seed 1 --out $@

# full-size build and the smallest window the top can be built for
$(CEN_BUILD)/obj/Vtb: $(CEN_SRCS) $(CEN_F)
	@mkdir -p $(CEN_BUILD)
	+$(VERILATOR) --binary --timing --assert -Wno-lint -Wno-style -Wno-TICKCOUNT $(CEN_VFLAGS) \
	    $(VL_BUILD_JOBS) \
	    --Mdir $(CEN_BUILD)/obj --top-module tb -f $(CEN_F) -o Vtb \
	    >$(CEN_BUILD)/build.log 2>&1 || { tail -n 20 $(CEN_BUILD)/build.log; exit 1; }

$(CEN_BUILD)/obj_w$(CEN_SMALL)/Vtb: $(CEN_SRCS) $(CEN_F)
	@mkdir -p $(CEN_BUILD)
	+$(VERILATOR) --binary --timing --assert -Wno-lint -Wno-style -Wno-TICKCOUNT $(CEN_VFLAGS) \
	    $(VL_BUILD_JOBS) \
	    -GWIN_MAX=$(CEN_SMALL) --Mdir $(CEN_BUILD)/obj_w$(CEN_SMALL) --top-module tb \
	    -f $(CEN_F) -o Vtb \
	    >$(CEN_BUILD)/build_w$(CEN_SMALL).log 2>&1 || { tail -n 20 $(CEN_BUILD)/build_w$(CEN_SMALL).log; exit 1; }

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
test-cen-build: $(CEN_BUILD)/obj/Vtb $(CEN_BUILD)/obj_w$(CEN_SMALL)/Vtb

test-cen: $(CEN_BUILD)/obj/Vtb $(CEN_BUILD)/obj_w$(CEN_SMALL)/Vtb $(CEN_VECS) $(CEN_VECS_S) $(CEN_VECS_I)
	@status=0; \
	echo "cen: interferers"; \
	$(CEN_BUILD)/obj/Vtb +verilator+seed+1 +vectors=$(CEN_VECS_I) || status=1; \
	for seed in $(CEN_SEEDS); do \
	    echo "cen: seed $$seed"; \
	    $(CEN_BUILD)/obj/Vtb +verilator+seed+$$seed \
	        +vectors=$(CEN_BUILD)/vectors_$$seed.txt || status=1; \
	    echo "cen: seed $$seed, window $(CEN_SMALL)"; \
	    $(CEN_BUILD)/obj_w$(CEN_SMALL)/Vtb +verilator+seed+$$seed \
	        +vectors=$(CEN_BUILD)/vectors_w$(CEN_SMALL)_$$seed.txt || status=1; \
	done; \
	exit $$status

test-cen-sim: $(CEN_VECS) $(CEN_VECS_I)
	$(if $(sim_run),,$(error sim_run is not defined))
	@set -e; echo "cen: interferers"; \
	$(call sim_run,$(CEN_F),tb,1,+vectors=$(CEN_VECS_I)); \
	for seed in $(CEN_SEEDS); do \
	    echo "cen: seed $$seed"; \
	    $(call sim_run,$(CEN_F),tb,$$seed,+vectors=$(CEN_BUILD)/vectors_$$seed.txt); \
	done

lint-cen:
	$(VERILATOR) --lint-only -Wall -Irtl/include --top-module pk_cen \
	    rtl/common/pk_mul2.v rtl/cen/pk_cen_delay.v rtl/cen/pk_cen_test.v rtl/cen/pk_cen.v
