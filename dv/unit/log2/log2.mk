# =============================================================================
# log2.mk : log2 converter unit test targets
# =============================================================================
# The simulator run comes from sim_run in the tools include. SIM_VERILATOR
# builds a binary from Verilator options.

BUILD_DIR     ?= build
PYTHON        ?= python3
VERILATOR     ?= verilator
SIM_VERILATOR ?= $(VERILATOR) --binary --timing --assert

LOG2_DIR     := dv/unit/log2
LOG2_OUT     := $(BUILD_DIR)/log2
LOG2_VECTORS := $(LOG2_OUT)/log2_vectors.hex
LOG2_SEED    ?= 1

.PHONY: test-log2 test-log2-build test-log2-vectors test-log2-verilator test-log2-sim

test-log2: test-log2-verilator test-log2-sim

# Vectors are regenerated on every run, so the expected codes never go stale.
test-log2-vectors:
	mkdir -p $(LOG2_OUT)
	$(PYTHON) $(LOG2_DIR)/gen_log2_vectors.py --out $(LOG2_VECTORS)

test-log2-build:
	@mkdir -p $(LOG2_OUT)
	+$(SIM_VERILATOR) $(VL_BUILD_JOBS) -Mdir $(LOG2_OUT)/verilator -f $(LOG2_DIR)/log2.f --top-module tb -o Vtb \
	    >$(LOG2_OUT)/build.log 2>&1 || { tail -n 20 $(LOG2_OUT)/build.log; exit 1; }
	$(call sim_build,-f $(LOG2_DIR)/log2.f,tb)

test-log2-verilator: test-log2-vectors test-log2-build
	$(LOG2_OUT)/verilator/Vtb +vectors=$(LOG2_VECTORS)

test-log2-sim: test-log2-vectors
	$(if $(sim_run),,$(error sim_run is not defined, include the tools make file))
	$(call sim_run,-f $(LOG2_DIR)/log2.f,tb,$(LOG2_SEED),+vectors=$(LOG2_VECTORS))
