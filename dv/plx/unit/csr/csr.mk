# =============================================================================
# csr.mk : register unit test targets
# =============================================================================
# Included from the top Makefile and run from the repository root.

VERILATOR ?= verilator
BUILD     ?= build

CSR_DIR    := dv/plx/unit/csr
CSR_BUILD  := $(BUILD)/plx_csr
CSR_F      := $(CSR_DIR)/tb_pk_plx_csr.f
CSR_SRCS   := $(filter-out +%,$(shell grep -v '^//' $(CSR_F))) rtl/include/pk_plx_defs.vh
CSR_SIZES  := 8 256

.PHONY: test-plx-csr test-plx-csr-build

$(CSR_BUILD)/obj_%/Vtb: $(CSR_SRCS) $(CSR_F)
	@mkdir -p $(CSR_BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-lint -Wno-style --x-initial unique \
	    --x-assign unique -GPLOT_MAX=$* --Mdir $(CSR_BUILD)/obj_$* --top-module tb \
	    -f $(CSR_F) -o Vtb

test-plx-csr-build: $(foreach size,$(CSR_SIZES),$(CSR_BUILD)/obj_$(size)/Vtb)

test-plx-csr: $(foreach size,$(CSR_SIZES),$(CSR_BUILD)/obj_$(size)/Vtb)
	@set -e; for size in $(CSR_SIZES); do \
	    $(CSR_BUILD)/obj_$$size/Vtb +verilator+rand+reset+2; \
	done
