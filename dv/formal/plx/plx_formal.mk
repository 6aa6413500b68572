# =============================================================================
# plx_formal.mk : plot extractor proof targets
# =============================================================================
# Run from the repository root. Every proof takes pk_plx_asc at PLOT_MAX = 8.
# The store's read data is cut, so the pass sees any store contents (the
# cell proof ties the N field to a shadow of the writes), and the report
# unit is replaced by assumptions on the fin_* ports. The kind and bound of
# each proof are given above its target.

BUILD_DIR ?= build

PLX_FORMAL_DIR := $(BUILD_DIR)/formal
PLX_FORMAL_SBY := dv/formal/plx/plx_asc.sby

.PHONY: formal-plx formal-plx-all formal-plx-ids formal-plx-lists formal-plx-cells \
        formal-plx-cover

formal-plx:
	@$(MAKE) --no-print-directory -j2 formal-plx-all

formal-plx-all: formal-plx-ids formal-plx-lists formal-plx-cells formal-plx-cover

# ids: bounded, depth 20 (abc bmc3)
formal-plx-ids:
	@sh dv/formal/prove.sh plx-ids $(PLX_FORMAL_SBY) ids_bmc $(PLX_FORMAL_DIR)/plx_ids

# lists: bounded, depth 20 (abc bmc3)
formal-plx-lists:
	@sh dv/formal/prove.sh plx-lists $(PLX_FORMAL_SBY) lists_bmc $(PLX_FORMAL_DIR)/plx_lists

# cells: bounded, depth 20 (abc bmc3)
formal-plx-cells:
	@sh dv/formal/prove.sh plx-cells $(PLX_FORMAL_SBY) cells_bmc $(PLX_FORMAL_DIR)/plx_cells

# reach: a pass with open plots, a close, a second pass (cover, depth 40)
formal-plx-cover:
	@sh dv/formal/prove.sh plx-cover $(PLX_FORMAL_SBY) pass_cover $(PLX_FORMAL_DIR)/plx_cover
