# =============================================================================
# cmap_formal.mk : clutter map proof targets
# =============================================================================
# Run from the repository root. The AXI engine is proved alone against a
# memory that answers only the bursts it was given and is otherwise free,
# with row commands on the 2,048-byte row pitch of 1 to 256 beats and a
# reset in any cycle. Each property group is proved by k-induction at depth
# 2 with invariants that tie the engine's counters to the bursts in flight.
# The cell path is proved alone for every depth, under the rules by which
# the visit unit loads a group. The whole block, with every RAM read free,
# groups of 1 to 3 cells in four bins and CTRL the only register written, is
# checked for a bounded depth, which includes those rules, the read after
# write order, the ownership of the buffers and accumulators, the return,
# and the AXI valids low while rst_n is low.

BUILD_DIR ?= build

CMAP_FORMAL_DIR := $(BUILD_DIR)/formal
CMAP_AXI_SBY    := dv/formal/cmap/cmap_axi.sby
CMAP_CELL_SBY   := dv/formal/cmap/cmap_cell.sby
CMAP_TOP_SBY    := dv/formal/cmap/cmap_top.sby

.PHONY: formal-cmap formal-cmap-all formal-cmap-axi formal-cmap-axi-held formal-cmap-axi-form \
        formal-cmap-axi-wlast formal-cmap-axi-out formal-cmap-axi-cover formal-cmap-cell \
        formal-cmap-top formal-cmap-top-cover

formal-cmap:
	@$(MAKE) --no-print-directory -j2 formal-cmap-all

# The bounded check of the whole block takes longest, so it starts first.
formal-cmap-all: formal-cmap-top formal-cmap-axi formal-cmap-cell formal-cmap-top-cover

# -----------------------------------------------------------------------------
# AXI master protocol
# -----------------------------------------------------------------------------
formal-cmap-axi: formal-cmap-axi-held formal-cmap-axi-form formal-cmap-axi-wlast \
                 formal-cmap-axi-out formal-cmap-axi-cover

# valid held with a stable payload on AR, AW and W (k-induction, depth 2)
formal-cmap-axi-held:
	@sh dv/formal/prove.sh cmap-axi-held $(CMAP_AXI_SBY) axi_held $(CMAP_FORMAL_DIR)/cmap_axi_held

# INCR, 8 bytes, AxLEN <= 15, no 4 KiB crossing, full strobes (k-induction, depth 2)
formal-cmap-axi-form:
	@sh dv/formal/prove.sh cmap-axi-form $(CMAP_AXI_SBY) axi_form $(CMAP_FORMAL_DIR)/cmap_axi_form

# W behind its AW, WLAST on the last beat only (k-induction, depth 2)
formal-cmap-axi-wlast:
	@sh dv/formal/prove.sh cmap-axi-wlast $(CMAP_AXI_SBY) axi_wlast $(CMAP_FORMAL_DIR)/cmap_axi_wlast

# at most 4 bursts outstanding each way, quiet in reset (k-induction, depth 2)
formal-cmap-axi-out:
	@sh dv/formal/prove.sh cmap-axi-out $(CMAP_AXI_SBY) axi_out $(CMAP_FORMAL_DIR)/cmap_axi_out

# reach: four bursts outstanding each way, a row read and write ending together
# (cover, depth 60)
formal-cmap-axi-cover:
	@sh dv/formal/prove.sh cmap-axi-cover $(CMAP_AXI_SBY) axi_cover $(CMAP_FORMAL_DIR)/cmap_axi_cover

# -----------------------------------------------------------------------------
# Return latency, read after write and ownership
# -----------------------------------------------------------------------------
# cell path: return 6 cycles after its tap beat, valid as its group was
# decided, threshold 0 when invalid (k-induction, depth 8)
formal-cmap-cell:
	@sh dv/formal/prove.sh cmap-cell $(CMAP_CELL_SBY) cell_prove $(CMAP_FORMAL_DIR)/cmap_cell

# whole block, AXI valids low while rst_n is low: bounded, depth 24 (smtbmc yices)
formal-cmap-top:
	@sh dv/formal/prove.sh cmap-top $(CMAP_TOP_SBY) top_bmc $(CMAP_FORMAL_DIR)/cmap_top

# reach: an update start (cover, depth 24)
formal-cmap-top-cover:
	@sh dv/formal/prove.sh cmap-top-cover $(CMAP_TOP_SBY) top_cover $(CMAP_FORMAL_DIR)/cmap_top_cover
