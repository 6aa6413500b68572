# =============================================================================
# plx_formal.mk : plot extractor proof targets
# =============================================================================
# Run from the repository root. The bounded proofs and the reach cover take
# pk_plx_asc at PLOT_MAX = 8. The store's read data is cut, so the pass sees
# any store contents (the cell proof ties the N field to a shadow of the
# writes), and the report unit is replaced by assumptions on the fin_*
# ports. The id pool and the list reader are also proved alone for every
# depth, each under assumptions on its ports that the bounded proof of the
# whole unit asserts, so the ids and lists properties as a whole hold only
# up to that bound. The kind and bound of each proof are given above its
# target.

BUILD_DIR ?= build

PLX_FORMAL_DIR := $(BUILD_DIR)/formal
PLX_FORMAL_SBY := dv/formal/plx/plx_asc.sby
PLX_IDS_SBY    := dv/formal/plx/plx_ids.sby
PLX_LISTS_SBY  := dv/formal/plx/plx_lists.sby

.PHONY: formal-plx formal-plx-all formal-plx-ids formal-plx-lists formal-plx-cells \
        formal-plx-cover formal-plx-ids-prove formal-plx-ids-bmc formal-plx-ids-cover \
        formal-plx-lists-prove formal-plx-lists-bmc formal-plx-lists-cover

formal-plx:
	@$(MAKE) --no-print-directory -j2 formal-plx-all

formal-plx-all: formal-plx-ids formal-plx-lists formal-plx-cells formal-plx-cover

# -----------------------------------------------------------------------------
# Ids: every id in exactly one place
# -----------------------------------------------------------------------------
formal-plx-ids: formal-plx-ids-prove formal-plx-ids-bmc formal-plx-ids-cover

# id pool alone: k-induction, length 1, PLOT_MAX = 4 (smtbmc bitwuzla)
formal-plx-ids-prove:
	@sh dv/formal/prove.sh plx-ids-prove $(PLX_IDS_SBY) ids_prove $(PLX_FORMAL_DIR)/plx_ids_prove

# whole unit: bounded, depth 23, PLOT_MAX = 8 (abc bmc3)
formal-plx-ids-bmc:
	@sh dv/formal/prove.sh plx-ids $(PLX_FORMAL_SBY) ids_bmc $(PLX_FORMAL_DIR)/plx_ids

# id pool alone: spill, refill and reuse (cover, depth 30)
formal-plx-ids-cover:
	@sh dv/formal/prove.sh plx-ids-cover $(PLX_IDS_SBY) ids_cover $(PLX_FORMAL_DIR)/plx_ids_cover

# -----------------------------------------------------------------------------
# Lists: ascending disjoint intervals, rising boundaries
# -----------------------------------------------------------------------------
formal-plx-lists: formal-plx-lists-prove formal-plx-lists-bmc formal-plx-lists-cover

# list reader and one bank: k-induction, length 3, PLOT_MAX = 8 (smtbmc yices)
formal-plx-lists-prove:
	@sh dv/formal/prove.sh plx-lists-prove $(PLX_LISTS_SBY) lists_prove \
	    $(PLX_FORMAL_DIR)/plx_lists_prove

# whole unit: bounded, depth 22, PLOT_MAX = 8 (abc bmc3)
formal-plx-lists-bmc:
	@sh dv/formal/prove.sh plx-lists $(PLX_FORMAL_SBY) lists_bmc $(PLX_FORMAL_DIR)/plx_lists

# list reader: a full bank read, a second read of a rewritten bank (cover, depth 24)
formal-plx-lists-cover:
	@sh dv/formal/prove.sh plx-lists-cover $(PLX_LISTS_SBY) lists_cover \
	    $(PLX_FORMAL_DIR)/plx_lists_cover

# cells: bounded, depth 20 (abc bmc3)
formal-plx-cells:
	@sh dv/formal/prove.sh plx-cells $(PLX_FORMAL_SBY) cells_bmc $(PLX_FORMAL_DIR)/plx_cells

# reach: a pass with open plots, a close, a full list, a second pass over a
# written list, an id reused after a close (cover, depth 40)
formal-plx-cover:
	@sh dv/formal/prove.sh plx-cover $(PLX_FORMAL_SBY) pass_cover $(PLX_FORMAL_DIR)/plx_cover
