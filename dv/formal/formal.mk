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

# One target per proof, so that make -j runs them side by side
# $(call formal_proof,NAME,SBY_FILE,TASK)
define formal_proof
.PHONY: proof-$(1)
proof-$(1):
	@$(FORMAL_PROVE) $(1) $(FORMAL_SBY)/$(2) $(3) $(FORMAL_DIR)/$(subst -,_,$(1))
endef

formal: formal-rank formal-detector formal-ingest formal-report
	@echo "formal: all proofs passed"

# -----------------------------------------------------------------------------
# Detector chain: sequencer schedule, CUT level, slot beat to decision
# -----------------------------------------------------------------------------
# The schedule and pipeline proofs are unbounded and meet at the slot beat,
# so together they give the CUT read to decision latency of every sweep.
$(eval $(call formal_proof,detector-schedule,detector/detector.sby,seq_ind))
$(eval $(call formal_proof,detector-schedule-cover,detector/detector.sby,seq_cover))
$(eval $(call formal_proof,detector-pipeline,detector/detector.sby,pipe))
$(eval $(call formal_proof,detector-pipeline-cover,detector/detector.sby,pipe_cover))
$(eval $(call formal_proof,detector-level,detector/detector.sby,level_bmc))

formal-detector: proof-detector-schedule proof-detector-schedule-cover proof-detector-pipeline \
                 proof-detector-pipeline-cover proof-detector-level

# -----------------------------------------------------------------------------
# Ingest: integration, bank ownership, hand-over
# -----------------------------------------------------------------------------
$(eval $(call formal_proof,ingest,ingest/ingest.sby,bmc))
$(eval $(call formal_proof,ingest-cover,ingest/ingest.sby,cover))

formal-ingest: proof-ingest proof-ingest-cover

# -----------------------------------------------------------------------------
# Reports: detection FIFO, summary queue, stream framing
# -----------------------------------------------------------------------------
$(eval $(call formal_proof,report-frame,report/report.sby,frame))
$(eval $(call formal_proof,report-records,report/report.sby,records))
$(eval $(call formal_proof,report-summaries,report/report.sby,summaries))
$(eval $(call formal_proof,report-cover,report/report.sby,cover))

formal-report: proof-report-frame proof-report-records proof-report-summaries proof-report-cover
