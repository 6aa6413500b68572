# =============================================================================
# log2.mk : log2 converter unit test targets
# =============================================================================
# SIM_POPPY compiles and runs a testbench from "-f LIST +PLUSARGS" and exits
# non-zero on a failure. SIM_VERILATOR builds a binary from Verilator options.

BUILD_DIR     ?= build
PYTHON        ?= python3
VERILATOR     ?= verilator
SIM_VERILATOR ?= $(VERILATOR) --binary --timing --assert --build-jobs 0

LOG2_DIR     := dv/unit/log2
LOG2_OUT     := $(BUILD_DIR)/log2
LOG2_VECTORS := $(LOG2_OUT)/log2_vectors.hex

.PHONY: test-log2 test-log2-vectors test-log2-verilator test-log2-sim

test-log2: test-log2-verilator test-log2-sim

# Vectors are regenerated on every run, so the expected codes never go stale.
test-log2-vectors:
	mkdir -p $(LOG2_OUT)
	$(PYTHON) $(LOG2_DIR)/gen_log2_vectors.py --out $(LOG2_VECTORS)

test-log2-verilator: test-log2-vectors
	$(SIM_VERILATOR) -Mdir $(LOG2_OUT)/verilator -f $(LOG2_DIR)/log2.f --top-module tb -o Vtb
	$(LOG2_OUT)/verilator/Vtb +vectors=$(LOG2_VECTORS)

test-log2-sim: test-log2-vectors
	$(if $(SIM_POPPY),,$(error SIM_POPPY is not set))
	$(SIM_POPPY) -f $(LOG2_DIR)/log2.f +vectors=$(LOG2_VECTORS)
