# =============================================================================
# stats.mk : clutter map false alarms in the model
# =============================================================================
# Map-only mode on lognormal clutter at RS = 0, after convergence, against the
# closed form of the clutter map interface specification, Section 13.

CMAP_STATS := $(PYTHON) dv/cmap/cmap_stats.py

.PHONY: stats-cmap

stats-cmap:
	$(CMAP_STATS) --k 3 --groups 2 --sigma 0.7 --offset 2.0
	$(CMAP_STATS) --k 0 --groups 1 --sigma 0.355 --offset 1.5
	$(CMAP_STATS) --k 7 --groups 2 --sigma 0.7 --offset 2.0 --bins 8 --warmup 900
