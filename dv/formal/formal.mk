# =============================================================================
# formal.mk : proof targets at the reduced build size
# =============================================================================
# Every proof runs at WIN_MAX = 8 in its own folder and prints one line with
# its result and bound. Only PASS counts, so a failure, an error, a timeout or
# an undecided proof fails the target. make formal runs the proofs side by
# side, on the calling make's job server when there is one, and otherwise
# FORMAL_JOBS at a time.
#
# Proof sizes
#   rank              N = 8
#   detector          N = 8, sweep buffer of 32 cells (L = 24 to 32)
#   ingest            sweep buffer of 8 cells (L = 4 to 8), M = 1 to 16
#   report            N = 8, detection FIFO of 4 records, summary queue of 2
#   plx               PLOT_MAX = 8 (association, input, run and list reader),
#                     PLOT_MAX = 4 (association, id pool and report unit),
#                     PLOT_MAX = 2 (id budget across association and report,
#                     three passes to a merge at a full close queue)
#   cmap              AXI engine at full size, rows of 1 to 256 beats

FORMAL_DIR   ?= $(BUILD_DIR)/formal
FORMAL_JOBS  ?= 8
FORMAL_PROVE := sh dv/formal/prove.sh
FORMAL_SBY   := dv/formal

-include dv/formal/rank/rank_formal.mk
-include dv/formal/plx/plx_formal.mk
-include dv/formal/cmap/cmap_formal.mk

.PHONY: formal formal-all formal-detector formal-no-loss formal-ingest formal-report \
        formal-detector-schedule formal-detector-schedule-cover formal-detector-pipeline \
        formal-detector-pipeline-cover formal-detector-level formal-detector-level-cover \
        formal-ingest-ownership formal-ingest-data formal-ingest-cover formal-report-frame \
        formal-report-records formal-report-summaries formal-report-cover

formal:
	@$(MAKE) --no-print-directory $(if $(filter -j%,$(MAKEFLAGS)),,-j$(FORMAL_JOBS)) formal-all
	@echo "formal: all proofs passed"

# The level cover takes longest, so it starts first.
formal-all: formal-detector-level-cover formal-rank formal-detector formal-ingest formal-report \
            formal-plx-all formal-cmap-all

# -----------------------------------------------------------------------------
# Detector chain: no cell lost or duplicated, CUT level
# -----------------------------------------------------------------------------
# formal-no-loss proves that every cell 0 to L-1 of a sweep read from the
# bank yields exactly one decision, in range order, a fixed time after its
# read, and that no other decision appears. The schedule proof covers the
# bank read to the slot beat and the pipeline proof the slot beat to the
# decision port. Each proves, for every cycle, the interface that the other
# assumes, through registered signals, so the two compose. The level proof
# follows one bank read to its slot beat in every sweep and checks the CUT's
# range and level there.
formal-detector: formal-no-loss formal-detector-level formal-detector-level-cover

formal-no-loss: formal-detector-schedule formal-detector-schedule-cover \
                formal-detector-pipeline formal-detector-pipeline-cover

formal-detector-schedule:
	@$(FORMAL_PROVE) detector-schedule $(FORMAL_SBY)/detector/detector.sby seq_ind \
	    $(FORMAL_DIR)/detector_schedule

formal-detector-schedule-cover:
	@$(FORMAL_PROVE) detector-schedule-cover $(FORMAL_SBY)/detector/detector.sby seq_cover \
	    $(FORMAL_DIR)/detector_schedule_cover

formal-detector-pipeline:
	@$(FORMAL_PROVE) detector-pipeline $(FORMAL_SBY)/detector/detector.sby pipe \
	    $(FORMAL_DIR)/detector_pipeline

formal-detector-pipeline-cover:
	@$(FORMAL_PROVE) detector-pipeline-cover $(FORMAL_SBY)/detector/detector.sby pipe_cover \
	    $(FORMAL_DIR)/detector_pipeline_cover

formal-detector-level:
	@$(FORMAL_PROVE) detector-level $(FORMAL_SBY)/detector/detector.sby level_ind \
	    $(FORMAL_DIR)/detector_level

formal-detector-level-cover:
	@$(FORMAL_PROVE) detector-level-cover $(FORMAL_SBY)/detector/detector.sby level_cover \
	    $(FORMAL_DIR)/detector_level_cover

# -----------------------------------------------------------------------------
# Ingest: bank ownership and hand-over, integration and read-back
# -----------------------------------------------------------------------------
formal-ingest: formal-ingest-ownership formal-ingest-data formal-ingest-cover

formal-ingest-ownership:
	@$(FORMAL_PROVE) ingest-ownership $(FORMAL_SBY)/ingest/ingest.sby ownership \
	    $(FORMAL_DIR)/ingest_ownership

formal-ingest-data:
	@$(FORMAL_PROVE) ingest-data $(FORMAL_SBY)/ingest/ingest.sby data $(FORMAL_DIR)/ingest_data

formal-ingest-cover:
	@$(FORMAL_PROVE) ingest-cover $(FORMAL_SBY)/ingest/ingest.sby cover $(FORMAL_DIR)/ingest_cover

# -----------------------------------------------------------------------------
# Reports: stream framing, detection FIFO, summary queue
# -----------------------------------------------------------------------------
formal-report: formal-report-frame formal-report-records formal-report-summaries \
               formal-report-cover

formal-report-frame:
	@$(FORMAL_PROVE) report-frame $(FORMAL_SBY)/report/report.sby frame $(FORMAL_DIR)/report_frame

formal-report-records:
	@$(FORMAL_PROVE) report-records $(FORMAL_SBY)/report/report.sby records \
	    $(FORMAL_DIR)/report_records

formal-report-summaries:
	@$(FORMAL_PROVE) report-summaries $(FORMAL_SBY)/report/report.sby summaries \
	    $(FORMAL_DIR)/report_summaries

formal-report-cover:
	@$(FORMAL_PROVE) report-cover $(FORMAL_SBY)/report/report.sby cover $(FORMAL_DIR)/report_cover
