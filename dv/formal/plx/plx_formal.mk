# =============================================================================
# plx_formal.mk : plot extractor proof targets
# =============================================================================
# Run from the repository root. The bounded proofs and the reach cover take
# pk_plx_asc at PLOT_MAX = 4, the ids and lists proofs again at PLOT_MAX = 8,
# the id budget and the three-pass plan at PLOT_MAX = 2 and the cell proof at
# PLOT_MAX = 8. The store's read data is cut, so the pass sees any store
# contents (the cell proof ties the N field to a shadow of the writes), and
# the report unit is replaced by a model of the close queue. The sequencing,
# pool and close port properties are proved for every depth by PDR with every
# data comparison free. The id pool and the list reader are also proved alone
# for every depth, each under assumptions on its ports that the bounded proof
# of the whole unit asserts, so the id ownership and list order of the whole
# unit hold only up to that bound. The kind and bound of each proof are given
# above its target.

BUILD_DIR ?= build

PLX_FORMAL_DIR := $(BUILD_DIR)/formal
PLX_FORMAL_SBY := dv/formal/plx/plx_asc.sby
PLX_IDS_SBY    := dv/formal/plx/plx_ids.sby
PLX_LISTS_SBY  := dv/formal/plx/plx_lists.sby
PLX_CELLS_SBY  := dv/formal/plx/plx_cells.sby

.PHONY: formal-plx formal-plx-all formal-plx-ids formal-plx-lists formal-plx-cells \
        formal-plx-cover formal-plx-ids-prove formal-plx-ids-bmc formal-plx-ids-bmc8 \
        formal-plx-ids-budget formal-plx-ids-cover formal-plx-lists-prove formal-plx-lists-bmc \
        formal-plx-lists-bmc8 formal-plx-lists-cover \
        formal-plx-seq formal-plx-seq4 formal-plx-seq8 formal-plx-plan formal-plx-plan-ids \
        formal-plx-plan-lists formal-plx-plan-cover \
        formal-plx-cells-all formal-plx-cells-in formal-plx-cells-in-records \
        formal-plx-cells-in-fifo formal-plx-cells-in-sweep formal-plx-cells-in-cover \
        formal-plx-cells-in-full \
        formal-plx-cells-run formal-plx-cells-run-prove formal-plx-cells-run-cover \
        formal-plx-cells-fin formal-plx-cells-fin-prove formal-plx-cells-fin-cover

formal-plx:
	@$(MAKE) --no-print-directory -j2 formal-plx-all

formal-plx-all: formal-plx-cells-in-full formal-plx-ids formal-plx-lists formal-plx-cells formal-plx-cover \
                formal-plx-seq formal-plx-plan formal-plx-cells-all

# -----------------------------------------------------------------------------
# Ids: every id in exactly one place
# -----------------------------------------------------------------------------
formal-plx-ids: formal-plx-ids-prove formal-plx-ids-bmc formal-plx-ids-bmc8 formal-plx-ids-budget \
                formal-plx-ids-cover

# id pool alone: k-induction, length 1, PLOT_MAX = 4 (smtbmc bitwuzla)
formal-plx-ids-prove:
	@sh dv/formal/prove.sh plx-ids-prove $(PLX_IDS_SBY) ids_prove $(PLX_FORMAL_DIR)/plx_ids_prove

# whole unit: bounded, depth 32, PLOT_MAX = 4 (smtbmc bitwuzla)
formal-plx-ids-bmc:
	@sh dv/formal/prove.sh plx-ids $(PLX_FORMAL_SBY) ids_bmc $(PLX_FORMAL_DIR)/plx_ids

# whole unit: bounded, depth 23, PLOT_MAX = 8 (abc bmc3)
formal-plx-ids-bmc8:
	@sh dv/formal/prove.sh plx-ids8 $(PLX_FORMAL_SBY) ids8_bmc $(PLX_FORMAL_DIR)/plx_ids8

# whole unit, id budget with a full list and a full queue: bounded, depth 36,
# PLOT_MAX = 2 (smtbmc bitwuzla)
formal-plx-ids-budget:
	@sh dv/formal/prove.sh plx-budget $(PLX_FORMAL_SBY) budget_bmc $(PLX_FORMAL_DIR)/plx_budget

# id pool alone: spill, refill and reuse (cover, depth 30)
formal-plx-ids-cover:
	@sh dv/formal/prove.sh plx-ids-cover $(PLX_IDS_SBY) ids_cover $(PLX_FORMAL_DIR)/plx_ids_cover

# -----------------------------------------------------------------------------
# Sequencing, pool and close port
# -----------------------------------------------------------------------------
formal-plx-seq: formal-plx-seq4 formal-plx-seq8

# whole unit, data comparisons free: PDR, PLOT_MAX = 4
formal-plx-seq4:
	@sh dv/formal/prove.sh plx-seq4 $(PLX_FORMAL_SBY) seq_pdr4 $(PLX_FORMAL_DIR)/plx_seq4

# whole unit, data comparisons free: PDR, PLOT_MAX = 8
formal-plx-seq8:
	@sh dv/formal/prove.sh plx-seq8 $(PLX_FORMAL_SBY) seq_pdr8 $(PLX_FORMAL_DIR)/plx_seq8

# -----------------------------------------------------------------------------
# Three passes to a merge at a full close queue, PLOT_MAX = 2
# -----------------------------------------------------------------------------
formal-plx-plan: formal-plx-plan-ids formal-plx-plan-lists formal-plx-plan-cover

# ids: bounded, depth 48 (smtbmc bitwuzla)
formal-plx-plan-ids:
	@sh dv/formal/prove.sh plx-plan-ids $(PLX_FORMAL_SBY) plan_ids $(PLX_FORMAL_DIR)/plx_plan_ids

# lists: bounded, depth 48 (smtbmc bitwuzla)
formal-plx-plan-lists:
	@sh dv/formal/prove.sh plx-plan-lists $(PLX_FORMAL_SBY) plan_lists \
	    $(PLX_FORMAL_DIR)/plx_plan_lists

# reach: a drop at a full queue, a merge at a full queue with PLOT_MAX plots
# open, and a new plot on the id that merge gave back (cover, depth 48)
formal-plx-plan-cover:
	@sh dv/formal/prove.sh plx-plan-cover $(PLX_FORMAL_SBY) plan_cover \
	    $(PLX_FORMAL_DIR)/plx_plan_cover

# -----------------------------------------------------------------------------
# Lists: ascending disjoint intervals, rising boundaries
# -----------------------------------------------------------------------------
formal-plx-lists: formal-plx-lists-prove formal-plx-lists-bmc formal-plx-lists-bmc8 \
                  formal-plx-lists-cover

# list reader and one bank: k-induction, length 3, PLOT_MAX = 8 (smtbmc yices)
formal-plx-lists-prove:
	@sh dv/formal/prove.sh plx-lists-prove $(PLX_LISTS_SBY) lists_prove \
	    $(PLX_FORMAL_DIR)/plx_lists_prove

# whole unit: bounded, depth 31, PLOT_MAX = 4 (smtbmc bitwuzla)
formal-plx-lists-bmc:
	@sh dv/formal/prove.sh plx-lists $(PLX_FORMAL_SBY) lists_bmc $(PLX_FORMAL_DIR)/plx_lists

# whole unit: bounded, depth 22, PLOT_MAX = 8 (abc bmc3)
formal-plx-lists-bmc8:
	@sh dv/formal/prove.sh plx-lists8 $(PLX_FORMAL_SBY) lists8_bmc $(PLX_FORMAL_DIR)/plx_lists8

# list reader: a full bank read, a second read of a rewritten bank (cover, depth 24)
formal-plx-lists-cover:
	@sh dv/formal/prove.sh plx-lists-cover $(PLX_LISTS_SBY) lists_cover \
	    $(PLX_FORMAL_DIR)/plx_lists_cover

# cells: bounded, depth 20 (abc bmc3)
formal-plx-cells:
	@sh dv/formal/prove.sh plx-cells $(PLX_FORMAL_SBY) cells_bmc $(PLX_FORMAL_DIR)/plx_cells

# reach at PLOT_MAX = 4: a pass with open plots, a close, a full list, a second
# pass over a written list, an id reused after a close, a flush after two
# passes and a close dropped at a full queue (cover, depth 40)
formal-plx-cover:
	@sh dv/formal/prove.sh plx-cover $(PLX_FORMAL_SBY) pass_cover $(PLX_FORMAL_DIR)/plx_cover

# -----------------------------------------------------------------------------
# Cell conservation from the input port to the plot records
# -----------------------------------------------------------------------------
# These proofs take pk_plx_in, pk_plx_run and pk_plx_fin alone, the report
# unit at PLOT_MAX = 4. Each proves the item stream that the next one
# assumes, and the association's share is formal-plx-cells above.
formal-plx-cells-all: formal-plx-cells-in formal-plx-cells-run formal-plx-cells-fin

formal-plx-cells-in: formal-plx-cells-in-full formal-plx-cells-in-records \
                     formal-plx-cells-in-fifo formal-plx-cells-in-sweep formal-plx-cells-in-cover

# records: one verdict per record, item order (k-induction, depth 4)
formal-plx-cells-in-records:
	@sh dv/formal/prove.sh plx-cells-in-records $(PLX_CELLS_SBY) in_records \
	    $(PLX_FORMAL_DIR)/plx_cells_in_records

# fifo: one symbolic record through the FIFO (k-induction, depth 4)
formal-plx-cells-in-fifo:
	@sh dv/formal/prove.sh plx-cells-in-fifo $(PLX_CELLS_SBY) in_fifo \
	    $(PLX_FORMAL_DIR)/plx_cells_in_fifo

# sweep: a symbolic detection leaves in the sweep of its sequence (bounded, depth 20)
formal-plx-cells-in-sweep:
	@sh dv/formal/prove.sh plx-cells-in-sweep $(PLX_CELLS_SBY) in_sweep \
	    $(PLX_FORMAL_DIR)/plx_cells_in_sweep

# reach: a sent and a consumed detection, an error (cover, depth 24)
formal-plx-cells-in-cover:
	@sh dv/formal/prove.sh plx-cells-in-cover $(PLX_CELLS_SBY) in_cover \
	    $(PLX_FORMAL_DIR)/plx_cells_in_cover

# reach: a full input FIFO from one fixed sweep (cover, depth 116), started first
formal-plx-cells-in-full:
	@sh dv/formal/prove.sh plx-cells-in-full $(PLX_CELLS_SBY) in_full \
	    $(PLX_FORMAL_DIR)/plx_cells_in_full

formal-plx-cells-run: formal-plx-cells-run-prove formal-plx-cells-run-cover

# run: cells of detections and runs (k-induction, depth 4)
formal-plx-cells-run-prove:
	@sh dv/formal/prove.sh plx-cells-run $(PLX_CELLS_SBY) run_prove \
	    $(PLX_FORMAL_DIR)/plx_cells_run

# reach: valley, extent and boundary cuts, a full item buffer (cover, depth 24)
formal-plx-cells-run-cover:
	@sh dv/formal/prove.sh plx-cells-run-cover $(PLX_CELLS_SBY) run_cover \
	    $(PLX_FORMAL_DIR)/plx_cells_run_cover

formal-plx-cells-fin: formal-plx-cells-fin-prove formal-plx-cells-fin-cover

# fin: closes, verdicts, records and drops (k-induction, depth 4, PLOT_MAX = 4)
formal-plx-cells-fin-prove:
	@sh dv/formal/prove.sh plx-cells-fin $(PLX_CELLS_SBY) fin_prove \
	    $(PLX_FORMAL_DIR)/plx_cells_fin

# reach: a drop, its count pushed, a rejection and a record (cover, depth 24)
formal-plx-cells-fin-cover:
	@sh dv/formal/prove.sh plx-cells-fin-cover $(PLX_CELLS_SBY) fin_cover \
	    $(PLX_FORMAL_DIR)/plx_cells_fin_cover
