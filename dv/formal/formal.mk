# =============================================================================
# formal.mk : proof targets at the reduced build size
# =============================================================================
# Every proof runs at WIN_MAX = 8 and BUF_DEPTH = 32 and prints one line with
# its result and bound. Only PASS counts, so a failure, an error, a timeout or
# an undecided proof fails the target.

FORMAL_DIR   ?= $(BUILD_DIR)/formal
FORMAL_PROVE := sh dv/formal/prove.sh
FORMAL_SBY   := dv/formal

-include dv/formal/rank/rank_formal.mk

.PHONY: formal formal-detector formal-ingest formal-report

formal: formal-rank formal-detector formal-ingest formal-report
	@echo "formal: all proofs passed"

# -----------------------------------------------------------------------------
# Detector chain: sequencer schedule, CUT level, slot beat to decision
# -----------------------------------------------------------------------------
# The schedule and pipeline proofs are unbounded and meet at the slot beat,
# so together they give the CUT read to decision latency of every sweep.
formal-detector:
	@$(FORMAL_PROVE) detector-schedule $(FORMAL_SBY)/detector/detector.sby seq_ind \
	    $(FORMAL_DIR)/detector_schedule
	@$(FORMAL_PROVE) detector-schedule-cover $(FORMAL_SBY)/detector/detector.sby seq_cover \
	    $(FORMAL_DIR)/detector_schedule_cover
	@$(FORMAL_PROVE) detector-pipeline $(FORMAL_SBY)/detector/detector.sby pipe \
	    $(FORMAL_DIR)/detector_pipeline
	@$(FORMAL_PROVE) detector-pipeline-cover $(FORMAL_SBY)/detector/detector.sby pipe_cover \
	    $(FORMAL_DIR)/detector_pipeline_cover
	@$(FORMAL_PROVE) detector-level $(FORMAL_SBY)/detector/detector.sby level_bmc \
	    $(FORMAL_DIR)/detector_level

# -----------------------------------------------------------------------------
# Ingest: integration, bank ownership, hand-over
# -----------------------------------------------------------------------------
formal-ingest:
	@$(FORMAL_PROVE) ingest $(FORMAL_SBY)/ingest/ingest.sby bmc $(FORMAL_DIR)/ingest
	@$(FORMAL_PROVE) ingest-cover $(FORMAL_SBY)/ingest/ingest.sby cover $(FORMAL_DIR)/ingest_cover

# -----------------------------------------------------------------------------
# Reports: detection FIFO, summary queue, stream framing
# -----------------------------------------------------------------------------
formal-report:
	@$(FORMAL_PROVE) report-frame $(FORMAL_SBY)/report/report.sby frame $(FORMAL_DIR)/report_frame
	@$(FORMAL_PROVE) report-records $(FORMAL_SBY)/report/report.sby records \
	    $(FORMAL_DIR)/report_records
	@$(FORMAL_PROVE) report-summaries $(FORMAL_SBY)/report/report.sby summaries \
	    $(FORMAL_DIR)/report_summaries
	@$(FORMAL_PROVE) report-cover $(FORMAL_SBY)/report/report.sby cover $(FORMAL_DIR)/report_cover
