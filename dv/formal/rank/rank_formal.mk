# =============================================================================
# rank_formal.mk : ranking proof targets
# =============================================================================
# Run from the repository root. formal-rank proves every property by
# k-induction at depth 3. formal-rank-bmc checks the same properties for 12
# cycles from reset.

BUILD_DIR ?= build

RANK_FORMAL_DIR := $(BUILD_DIR)/formal

.PHONY: formal-rank formal-rank-bmc

formal-rank:
	@sh dv/formal/prove.sh rank-prove dv/formal/rank/rank.sby prove $(RANK_FORMAL_DIR)/rank_prove

formal-rank-bmc:
	@sh dv/formal/prove.sh rank-bmc dv/formal/rank/rank.sby bmc $(RANK_FORMAL_DIR)/rank_bmc
